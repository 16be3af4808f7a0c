#include "tree_ref.h"

#include <algorithm>
#include <cstdlib>
#include <tuple>

namespace lvlref {

namespace {

constexpr int64_t kPedMax = (1 << 24) - 1;
constexpr int64_t kResMax = (1 << 19) - 1;
constexpr int64_t kResMin = -(1 << 19);

int64_t sat_res(int64_t value) { return std::clamp(value, kResMin, kResMax); }

int clamp_k(int k) { return k == 0 ? 1 : std::min(k, 16); }

struct Child {
  int64_t ped = 0;
  int slot = 0;
  int rank = 0;
  int u = 0;
};

bool key_less(const Child& a, const Child& b) {
  return std::tie(a.ped, a.slot, a.rank) < std::tie(b.ped, b.slot, b.rank);
}

// Max-log penalty of index u: the weights of the label bits that disagree
// with their prior's sign, bit t being bit bits-1-t of the Gray label
int64_t penalty(const hx::PriorLevel& level, int bits, int u) {
  const int label = u ^ (u >> 1);
  int64_t sum = 0;
  for (int t = 0; t < bits; ++t) {
    const int bit = (label >> (bits - 1 - t)) & 1;
    const int sign = (level.neg >> t) & 1;
    if (bit != sign) sum += level.weight[t];
  }
  return std::min(sum, kPedMax);
}

// no later engine reads the residuals of this position or earlier ones, so they leave as zero
std::vector<hx::Record> clear_done(int position, std::vector<hx::Record> records) {
  for (hx::Record& rec : records) {
    std::fill(rec.res.begin(), rec.res.begin() + position + 1, 0);
  }
  return records;
}

}  // namespace

Geometry geometry(int position, int streams) {
  Geometry g;
  g.levels = 2 * streams;
  g.member = position / g.levels;
  g.base = g.member * g.levels;
  g.level = g.levels - 1 - (position - g.base);
  g.first = position == g.base;
  return g;
}

int bundle_members(int streams) { return streams > 4 ? 1 : 16 / (2 * streams); }

hx::RColumns real_columns(int streams, const hx::RMat& r) {
  hx::RColumns columns;
  columns.levels = 2 * streams;
  for (int b = 0; b < streams; ++b) {
    for (int a = 0; a <= b; ++a) {
      int32_t re = 0;
      int32_t im = 0;
      if (a == b) {
        re = r.diag[b];
      } else {
        const hx::Cplx& c = r.off[hx::off_index(a, b)];
        re = c.i;
        im = c.q;
      }
      // block [[Re, -Im], [Im, Re]] at rows 2a, 2a+1 and columns 2b, 2b+1
      columns.r[2 * a][2 * b] = re;
      columns.r[2 * a][2 * b + 1] = -im;
      columns.r[2 * a + 1][2 * b] = im;
      columns.r[2 * a + 1][2 * b + 1] = re;
    }
  }
  return columns;
}

std::vector<hx::Record> engine(int position, const hx::SlotDesc& desc,
                               const hx::RColumns& columns, const hx::Bundle& bundle,
                               const std::vector<hx::Record>& in, Stats* stats) {
  return engine(position, desc, columns, bundle, hx::Prior{}, in, stats);
}

std::vector<hx::Record> engine(int position, const hx::SlotDesc& desc,
                               const hx::RColumns& columns, const hx::Bundle& bundle,
                               const hx::Prior& prior, const std::vector<hx::Record>& in,
                               Stats* stats) {
  const Geometry g = geometry(position, desc.streams);
  if (g.member >= bundle.members) {
    if (stats != nullptr) stats->through_levels += 1;
    return clear_done(position, in);
  }
  const int j = g.level;
  const int q = static_cast<int>(in.size());

  // passengers
  std::vector<hx::Record> pass = in;
  if (g.first && g.member > 0) {
    const int m = g.member - 1;
    for (int x = 0; x < q; ++x) {
      pass[x].pass_live = static_cast<uint8_t>((pass[x].pass_live & ~(1u << m)) |
                                               (in[x].live ? (1u << m) : 0u));
      pass[x].pass_ped[m] = in[x].ped;
    }
  }

  // parents
  struct Parent {
    int64_t ped;
    const hx::Record* rec;
  };
  std::vector<Parent> parents;
  if (g.first) {
    parents.push_back({0, &in[0]});
  } else {
    for (const hx::Record& rec : in) {
      if (rec.live) {
        parents.push_back({rec.ped, &rec});
      }
    }
  }
  const int kin = static_cast<int>(parents.size());
  const int pam = hx::pam_size(desc.mod_det[j / 2]);
  const int64_t rr = std::max<int64_t>(0, columns.r[j][j]);

  // penalties of a prior bundle, zero otherwise
  std::vector<int64_t> pi(pam, 0);
  bool weighted = false;
  if (bundle.prior) {
    const int bits = hx::mod_bits(desc.mod_det[j / 2]);
    for (int u = 0; u < pam; ++u) {
      pi[u] = penalty(prior.level[position], bits, u);
      weighted |= pi[u] != 0;
    }
  }

  // children in zigzag order per parent
  std::vector<Child> all;
  std::vector<Child> firsts;
  std::vector<std::vector<Child>> lists(kin);
  for (int slot = 0; slot < kin; ++slot) {
    const int64_t z = parents[slot].rec->res[position];
    int u0 = 0;
    for (int k = 0; k <= pam - 2; ++k) {
      if (z > rr * (2 * k - pam + 2)) {
        ++u0;
      }
    }
    // distance in units of 2^-11, increment rounded half up to 2^-14, then the penalty
    auto ped_of = [&](int u) {
      const int64_t d = z - rr * (2 * u - (pam - 1));
      const int64_t inc = std::llabs(d) < (1 << 16) ? std::min((d * d + 128) >> 8, kPedMax) : kPedMax;
      return std::min(parents[slot].ped + inc + pi[u], kPedMax);
    };
    std::vector<int> order{u0};
    int up = u0 + 1;
    int down = u0 - 1;
    while (up < pam || down >= 0) {
      if (up < pam && (down < 0 || ped_of(up) < ped_of(down))) {
        order.push_back(up++);
      } else {
        order.push_back(down--);
      }
    }
    for (int rank = 0; rank < pam; ++rank) {
      Child c{ped_of(order[rank]), slot, rank, order[rank]};
      all.push_back(c);
      lists[slot].push_back(c);
      if (rank == 0) {
        firsts.push_back(c);
      }
    }
  }
  std::sort(all.begin(), all.end(), key_less);
  std::sort(firsts.begin(), firsts.end(), key_less);

  // minimum finder of a prior bundle: each slot offers its next child, and the
  // least (PED, slot) wins
  std::vector<size_t> next(kin, 0);
  auto pick = [&]() {
    int win = -1;
    for (int slot = 0; slot < kin; ++slot) {
      if (next[slot] == lists[slot].size()) {
        continue;
      }
      if (win < 0 || lists[slot][next[slot]].ped < lists[win][next[win]].ped) {
        win = slot;
      }
    }
    return lists[win][next[win]++];
  };

  // K control
  int count = 0;
  for (const Child& c : firsts) {
    count += c.u == firsts[0].u;
  }
  const bool sic = desc.sic_en && kin >= 2 && 2 * count > kin;
  std::vector<Child> survivors;
  int kout = 0;
  if (sic) {
    survivors = firsts;
    kout = kin;
  } else {
    // the first two survivors; with priors the second can be the cheaper
    if (bundle.prior) {
      survivors.push_back(pick());
      survivors.push_back(pick());
    } else {
      survivors.assign(all.begin(), all.begin() + 2);
    }
    const int64_t first = survivors[0].ped;
    const int64_t second = survivors[1].ped;
    const int chan = clamp_k(desc.chan_k);
    int gamma_k = 0;
    if (second <= first + desc.ltv) {
      gamma_k = desc.k_gamma_low;
    } else if (second <= first + desc.htv) {
      gamma_k = desc.k_gamma_mid;
    } else {
      gamma_k = desc.k_gamma_high;
    }
    gamma_k = std::max(2, clamp_k(gamma_k));
    int request = 0;
    switch (desc.k_policy) {
      case hx::kKFixed: request = clamp_k(desc.k_fixed); break;
      case hx::kKChannel: request = chan; break;
      case hx::kKGamma: request = gamma_k; break;
      default: request = std::min(chan, gamma_k); break;
    }
    kout = std::min(request, kin * pam);
    if (bundle.prior) {
      while (static_cast<int>(survivors.size()) < kout) {
        survivors.push_back(pick());
      }
      survivors.resize(kout);
    } else {
      survivors.assign(all.begin(), all.begin() + kout);
    }
    if (stats != nullptr) {
      stats->gamma_levels += desc.k_policy == hx::kKGamma || desc.k_policy == hx::kKMin;
      stats->capped_levels += kout < request;
    }
  }
  if (stats != nullptr) {
    stats->nodes += kin;
    if (!sic) {
      for (const Child& c : survivors) {
        stats->nodes += c.rank < pam - 1;
      }
    }
    stats->decisions += 1;
    stats->k_sum += kout;
    stats->sic_levels += sic;
    stats->zero_diag_levels += rr == 0;
    stats->passenger_only += std::max(0, q - kout);
    stats->weighted_levels += weighted;
    for (size_t x = 1; x < survivors.size(); ++x) {
      stats->tied_survivors += survivors[x].ped == survivors[x - 1].ped;
      stats->falling_survivors += survivors[x].ped < survivors[x - 1].ped;
    }
  }

  // records
  const int n = std::max(kout, q);
  std::vector<hx::Record> out(n);
  for (int x = 0; x < n; ++x) {
    hx::Record& o = out[x];
    if (x < kout) {
      const Child& c = survivors[x];
      const hx::Record& parent = *parents[c.slot].rec;
      const int64_t value = 2 * c.u - (pam - 1);
      o.live = true;
      o.ped = static_cast<uint32_t>(c.ped);
      for (int p = g.base; p < hx::kMaxLevels; ++p) {
        o.path[p] = parent.path[p];
      }
      o.path[position] = static_cast<uint8_t>(c.u);
      o.res = parent.res;
      for (int d = 1; d <= j; ++d) {
        const int p = position + d;
        o.res[p] = static_cast<int32_t>(sat_res(int64_t{parent.res[p]} -
                                                int64_t{columns.r[j - d][j]} * value));
      }
    }
    if (x < q) {
      o.pass_live = pass[x].pass_live;
      o.pass_ped = pass[x].pass_ped;
      for (int p = 0; p < g.base; ++p) {
        o.path[p] = pass[x].path[p];
      }
    }
  }
  return clear_done(position, out);
}

std::vector<hx::Record> tree(const hx::SlotDesc& desc, const hx::RColumns& columns,
                             const hx::Record& root, const hx::Bundle& bundle, Stats* stats) {
  return tree(desc, columns, root, bundle, hx::Prior{}, stats);
}

std::vector<hx::Record> tree(const hx::SlotDesc& desc, const hx::RColumns& columns,
                             const hx::Record& root, const hx::Bundle& bundle,
                             const hx::Prior& prior, Stats* stats) {
  std::vector<hx::Record> list{root};
  for (int e = 0; e < hx::kMaxLevels; ++e) {
    list = engine(e, desc, columns, bundle, prior, list, stats);
  }
  for (hx::Record& rec : list) {
    rec.res.fill(0);
  }
  return list;
}

}  // namespace lvlref
