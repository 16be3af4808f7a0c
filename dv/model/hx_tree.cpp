#include <algorithm>

#include "hx_arith.h"
#include "hx_model.h"

namespace hx {

int bundle_members(int streams) { return streams > 4 ? 1 : kMaxLevels / (2 * streams); }

// REAL R
// Engine positions of one member run from the root level L-1 down to 0, and
// the real matrix is indexed by real level.

RColumns r_columns(const SlotDesc& desc, const RMat& rmat) {
  RColumns cols;
  int n = desc.streams;
  cols.levels = 2 * n;
  for (int b = 0; b < n; ++b) {
    cols.r[2 * b][2 * b] = rmat.diag[b];
    cols.r[2 * b + 1][2 * b + 1] = rmat.diag[b];
    for (int a = 0; a < b; ++a) {
      const Cplx& x = rmat.off[off_index(a, b)];
      cols.r[2 * a][2 * b] = x.i;
      cols.r[2 * a][2 * b + 1] = -x.q;
      cols.r[2 * a + 1][2 * b] = x.q;
      cols.r[2 * a + 1][2 * b + 1] = x.i;
    }
  }
  return cols;
}

namespace {

struct Child {
  uint32_t ped;
  int parent;
  int rank;
  int u;
};

// Distance d in units of 2^-11, increment in U10.14 rounded half up, plus
// the symbol's prior penalty
uint32_t child_ped(uint32_t parent_ped, int64_t d, uint32_t penalty) {
  uint64_t inc = std::min<uint64_t>((uint64_t(d * d) + (1u << 7)) >> 8, kPedMax);
  return uint32_t(std::min<uint64_t>(uint64_t(parent_ped) + inc + penalty, kPedMax));
}

// Children of one parent in rank order: first child, then the zigzag merge.
// The first child and each side's order follow the channel distance, and
// the choice between the two side heads the full PED.
std::vector<Child> children(uint32_t parent_ped, int64_t z, int64_t rr, int pam, int parent,
                            const std::array<uint32_t, 32>& penalty) {
  int u0 = 0;
  for (int k = 0; k <= pam - 2; ++k)
    if (z > rr * (2 * k - pam + 2)) ++u0;
  auto ped_of = [&](int u) { return child_ped(parent_ped, z - rr * (2 * u - (pam - 1)), penalty[u]); };

  std::vector<Child> list;
  list.push_back({ped_of(u0), parent, 0, u0});
  int up = u0 + 1;
  int down = u0 - 1;
  while (up < pam || down >= 0) {
    bool take_down;
    if (up >= pam) {
      take_down = true;
    } else if (down < 0) {
      take_down = false;
    } else {
      take_down = ped_of(down) <= ped_of(up);
    }
    int u = take_down ? down-- : up++;
    list.push_back({ped_of(u), parent, int(list.size()), u});
  }
  return list;
}

bool key_less(const Child& a, const Child& b) {
  if (a.ped != b.ped) return a.ped < b.ped;
  if (a.parent != b.parent) return a.parent < b.parent;
  return a.rank < b.rank;
}

int clamp_k(int k) { return std::clamp(k, 1, kMaxK); }

// Survivor order of the minimum finder: each parent's contender starts at
// its first child, the least (PED, parent slot) wins, and the winner's
// contender moves to its next child
std::vector<Child> picks(const std::vector<std::vector<Child>>& lists) {
  std::vector<Child> order;
  std::vector<size_t> head(lists.size(), 0);
  for (;;) {
    int best = -1;
    for (int p = 0; p < int(lists.size()); ++p) {
      if (head[p] >= lists[p].size()) continue;
      if (best < 0 || lists[p][head[p]].ped < lists[best][head[best]].ped) best = p;
    }
    if (best < 0) break;
    order.push_back(lists[best][head[best]++]);
  }
  return order;
}

}  // namespace

std::vector<Record> tree(const SlotDesc& desc, const RColumns& cols, const Record& root, const Bundle& bundle,
                         TreeStats* stats, int search_k) {
  return tree(desc, cols, root, bundle, Prior(), stats, search_k);
}

std::vector<Record> tree(const SlotDesc& desc, const RColumns& cols, const Record& root, const Bundle& bundle,
                         const Prior& prior, TreeStats* stats, int search_k) {
  const int levels = 2 * desc.streams;
  const int members = bundle.members;
  std::vector<Record> in{root};

  for (int e = 0; e < kMaxLevels; ++e) {
    if (e >= members * levels) continue;  // pass-through

    const int m = e / levels;
    const int j = levels - 1 - (e - m * levels);
    const int column = j / 2;
    const int pam = pam_size(desc.mod_det[column]);
    const bool first_engine = e == m * levels;
    std::array<uint32_t, 32> penalty{};
    if (bundle.prior)
      for (int u = 0; u < pam; ++u) penalty[u] = prior_penalty(prior.level[e], mod_bits(desc.mod_det[column]), u);

    // parents and passengers
    std::vector<Record> parents;
    std::vector<Record> passengers = in;
    if (first_engine) {
      Record parent = in[0];
      parent.ped = 0;
      parent.live = true;
      parents.push_back(parent);
      if (m > 0)
        for (Record& p : passengers) {
          p.pass_live = uint8_t((p.pass_live & ~(1u << (m - 1))) | (p.live ? 1u << (m - 1) : 0));
          p.pass_ped[m - 1] = p.ped;
        }
    } else {
      for (const Record& r : in)
        if (r.live) parents.push_back(r);
    }
    const int k_in = int(parents.size());
    const int q = int(passengers.size());

    // first children and sibling lists
    const int64_t rr = std::max<int64_t>(0, cols.r[j][j]);
    std::vector<std::vector<Child>> lists;
    for (int p = 0; p < k_in; ++p)
      lists.push_back(children(parents[p].ped, parents[p].res[e], rr, pam, p, penalty));

    // SIC
    bool sic = false;
    if (desc.sic_en && k_in >= 2 && search_k == 0) {
      int best = 0;
      for (int p = 1; p < k_in; ++p)
        if (key_less(lists[p][0], lists[best][0])) best = p;
      int agree = 0;
      for (int p = 0; p < k_in; ++p) agree += lists[p][0].u == lists[best][0].u;
      sic = 2 * agree > k_in;
    }

    std::vector<Child> pool;
    if (bundle.prior && !sic) {
      pool = picks(lists);
    } else {
      for (int p = 0; p < k_in; ++p) {
        if (sic) {
          pool.push_back(lists[p][0]);
        } else {
          pool.insert(pool.end(), lists[p].begin(), lists[p].end());
        }
      }
      std::sort(pool.begin(), pool.end(), key_less);
    }

    // K control
    int k_out;
    if (sic) {
      k_out = k_in;
    } else {
      int k_gamma;
      uint64_t first = pool[0].ped;
      uint64_t second = pool.size() > 1 ? pool[1].ped : kPedMax;
      if (second <= first + desc.ltv) {
        k_gamma = desc.k_gamma_low;
      } else if (second <= first + desc.htv) {
        k_gamma = desc.k_gamma_mid;
      } else {
        k_gamma = desc.k_gamma_high;
      }
      k_gamma = std::max(2, k_gamma);
      int requested;
      switch (desc.k_policy) {
        case kKFixed:
          requested = desc.k_fixed;
          break;
        case kKChannel:
          requested = desc.chan_k;
          break;
        case kKGamma:
          requested = k_gamma;
          break;
        default:
          requested = std::min<int>(desc.chan_k, k_gamma);
          break;
      }
      k_out = std::min(clamp_k(requested), int(pool.size()));
      if (search_k > 0) k_out = std::min(std::min(search_k, kMaxSearchK), int(pool.size()));
    }

    if (stats) {
      stats->decisions += 1;
      stats->k_sum += k_out;
      stats->nodes += k_in;
      if (!sic)
        for (int x = 0; x < k_out; ++x)
          if (pool[x].rank + 1 < pam) stats->nodes += 1;

      // saturation
      stats->survivors += k_out;
      for (int x = 0; x < k_out; ++x) {
        if (pool[x].ped != kPedMax) continue;
        stats->saturated += 1;
        const int64_t d = parents[pool[x].parent].res[e] - rr * (2 * pool[x].u - (pam - 1));
        if (child_ped(parents[pool[x].parent].ped, d, 0) < kPedMax) stats->penalty_saturated += 1;
      }
      if (k_out < int(pool.size()) && pool[k_out - 1].ped == kPedMax && pool[k_out].ped == kPedMax)
        stats->saturated_ties += 1;
    }

    // records
    const int count = std::max(k_out, q);
    std::vector<Record> out(count);
    for (int x = 0; x < count; ++x) {
      Record& rec = out[x];
      if (x < k_out) {
        const Child& c = pool[x];
        const Record& parent = parents[c.parent];
        int s = 2 * c.u - (pam - 1);
        rec.live = true;
        rec.ped = c.ped;
        for (int pos = m * levels; pos < kMaxLevels; ++pos) rec.path[pos] = parent.path[pos];
        rec.path[e] = uint8_t(c.u);
        rec.res = parent.res;
        for (int l = 0; l < j; ++l) {
          int pos = e + j - l;
          rec.res[pos] = int32_t(sat(int64_t(parent.res[pos]) - int64_t(cols.r[l][j]) * s, kResWidth));
        }
      }
      if (x < q) {
        const Record& p = passengers[x];
        rec.pass_live = p.pass_live;
        rec.pass_ped = p.pass_ped;
        for (int pos = 0; pos < m * levels; ++pos) rec.path[pos] = p.path[pos];
      }
    }
    in = std::move(out);
  }

  for (Record& r : in) r.res.fill(0);
  return in;
}

}  // namespace hx
