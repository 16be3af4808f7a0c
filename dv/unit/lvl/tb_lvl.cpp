// Testbench for the level engines: one engine (HX_TB_ENGINE, position HX_POSITION)
// against tree_ref, or the whole chain (hx_tree) against the model's tree, which
// tree_ref must match as well.
#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "hx_model.h"
#include "tree_ref.h"

#ifdef HX_TB_ENGINE
#include "Vhx_lvl.h"
using Top = Vhx_lvl;
#else
#include "Vhx_tree.h"
using Top = Vhx_tree;
#endif

namespace {

constexpr int kSlots = hx::kNumSlots;
constexpr uint64_t kStallLimit = 20000;

std::mt19937_64 rng;

int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

template <class W>
void to_port(W& port, const hx::Words& words) {
  for (size_t i = 0; i < words.size(); ++i) port[i] = words[i];
}

template <class W>
hx::Words from_port(const W& port, int bits) {
  hx::Words words(hx::words_for(bits));
  for (size_t i = 0; i < words.size(); ++i) words[i] = port[i];
  return words;
}

int32_t clip(int64_t value, int bits) {
  const int64_t hi = (int64_t{1} << (bits - 1)) - 1;
  return static_cast<int32_t>(std::clamp(value, -hi - 1, hi));
}

// SCENARIO
enum class Style { kNormal, kCoarse, kTiny, kHuge };

struct Slot {
  hx::SlotDesc desc;
  hx::RMat r;
  hx::RColumns columns;
  Style style = Style::kNormal;
  bool loaded = false;
};

int32_t r_value(Style style, bool diag) {
  switch (style) {
    case Style::kCoarse: return 16 * (diag ? rand_int(1, 24) : rand_int(-12, 12));
    case Style::kTiny: return diag ? (chance(0.5) ? 0 : rand_int(1, 9)) : rand_int(-40, 40);
    case Style::kHuge: return diag ? rand_int(60000, 131071) : rand_int(-131072, 131071);
    default: return diag ? rand_int(1000, 14000) : rand_int(-6000, 6000);
  }
}

// full bundles of 8 streams (or 4), fixed K = 10, 256- and 1024-QAM, no backpressure
bool perf_mode = false;
bool reset_mode = false;  // a reset in the middle of every phase after the first
int perf_streams = 8;
// share of bundles with priors: half in random runs, none in contract runs, all with +prior
double prior_share = 0.5;
// every slot at fixed K by its tag: two phases give K = 1 to 7 and 9 to 15 on the slots
// used from the start and 8 and 16 on the slot loaded halfway
bool ksweep_mode = false;
// K fields of 0 and of 17 to 31, which the K controller takes as 1 and 16; the front end
// rejects such sets, so only this bench reaches the clamp
bool kclamp_mode = false;
// test_en_i held high from the first cycle, which opens every clock gate of the engines
bool test_mode = false;

Slot make_slot(uint8_t tag) {
  Slot s;
  s.style = static_cast<Style>(rand_int(0, 9) < 6 ? 0 : rand_int(1, 3));
  if (perf_mode) s.style = Style::kNormal;
  hx::SlotDesc& d = s.desc;
  d.tag = tag;
  d.streams = static_cast<uint8_t>(rand_int(1, 8));
  d.antennas = 8;
  // QPSK columns more often, so that lists are capped at small PAM sizes
  for (int i = 0; i < hx::kMaxStreams; ++i) {
    d.mod_det[i] = static_cast<uint8_t>(chance(0.3) ? 0 : rand_int(0, 4));
  }
  d.k_policy = static_cast<uint8_t>(rand_int(0, 3));
  // K of 1 and 2 a quarter of the time: single-survivor lists and capped levels follow them
  d.k_fixed = static_cast<uint8_t>(chance(0.25) ? rand_int(1, 2) : rand_int(1, 16));
  d.chan_k = static_cast<uint8_t>(chance(0.25) ? rand_int(1, 2) : rand_int(1, 16));
  d.k_gamma_low = static_cast<uint8_t>(rand_int(1, 16));
  d.k_gamma_mid = static_cast<uint8_t>(rand_int(1, 16));
  d.k_gamma_high = static_cast<uint8_t>(rand_int(1, 16));
  d.sic_en = chance(0.3);
  d.ltv = static_cast<uint32_t>(rand_int(0, 40000));
  d.htv = d.ltv + static_cast<uint32_t>(rand_int(0, 200000));
  if (ksweep_mode) {
    d.k_policy = hx::kKFixed;
    d.k_fixed = static_cast<uint8_t>(tag >= 200 ? 8 * (tag - 199) : tag % 16 + 1);
    d.sic_en = false;
    d.streams = static_cast<uint8_t>(8 - tag % 5);
  }
  if (kclamp_mode) {
    for (uint8_t* k : {&d.k_fixed, &d.chan_k, &d.k_gamma_low, &d.k_gamma_mid, &d.k_gamma_high}) {
      if (chance(0.6)) *k = static_cast<uint8_t>(chance(0.5) ? 0 : rand_int(17, 31));
    }
  }
  if (perf_mode) {
    d.streams = static_cast<uint8_t>(perf_streams);
    for (int i = 0; i < hx::kMaxStreams; ++i) d.mod_det[i] = static_cast<uint8_t>(rand_int(3, 4));
    d.k_policy = hx::kKFixed;
    d.k_fixed = 10;
    d.sic_en = false;
  }
  for (int b = 0; b < hx::kMaxStreams; ++b) {
    s.r.diag[b] = r_value(s.style, true);
    for (int a = 0; a < b; ++a) {
      s.r.off[hx::off_index(a, b)] = {r_value(s.style, false), r_value(s.style, false)};
    }
  }
  s.columns = lvlref::real_columns(d.streams, s.r);
  return s;
}

std::vector<hx::Bcast> slot_beats(const Slot& s, uint8_t slot) {
  std::vector<hx::Bcast> beats;
  hx::Bcast desc;
  desc.valid = true;
  desc.slot = slot;
  desc.kind = hx::kBcDesc;
  const hx::Words dw = hx::pack(s.desc);
  for (size_t i = 0; i < dw.size(); ++i) desc.payload[i] = dw[i];
  beats.push_back(desc);
  for (int b = 0; b < hx::kMaxStreams; ++b) {
    hx::Bcast col;
    col.valid = true;
    col.slot = slot;
    col.kind = hx::kBcRcol;
    col.index = static_cast<uint8_t>(b);
    col.last = b == hx::kMaxStreams - 1;
    const uint64_t mask = (uint64_t{1} << hx::kRWidth) - 1;
    hx::set_bits(col.payload.data(), 0, hx::kRWidth, static_cast<uint64_t>(s.r.diag[b]) & mask);
    for (int a = 0; a < b; ++a) {
      const hx::Cplx& c = s.r.off[hx::off_index(a, b)];
      hx::set_bits(col.payload.data(), 36 * a + 18, hx::kRWidth, static_cast<uint64_t>(c.i) & mask);
      hx::set_bits(col.payload.data(), 36 * a + 36, hx::kRWidth, static_cast<uint64_t>(c.q) & mask);
    }
    beats.push_back(col);
  }
  return beats;
}

// how a prior bundle's weights are drawn
enum class Weights { kRandom, kStrong, kZero, kContradict, kCount };

struct Bundle {
  uint8_t slot = 0;
  hx::Bundle bnd;
  hx::Prior prior;  // driven with every bundle, zero or ignored without the option
  Weights weights = Weights::kRandom;
  hx::Record root;
  std::vector<hx::Record> direct;  // the engine's input list itself, for directed cases
  bool reload_before = false;  // load the late slot contents before issuing this bundle
};

// Last level with SIC: parents at PED 1.0 and 1.1 whose first children, both
// symbol 1, come to 3.0 and 1.2, so SIC must still put the second one first.
Slot sic_inverted_slot(uint8_t tag) {
  Slot s;
  hx::SlotDesc& d = s.desc;
  d.tag = tag;
  d.streams = 8;
  d.antennas = 8;
  d.mod_det.fill(hx::k16Qam);
  d.k_policy = hx::kKFixed;
  d.k_fixed = 10;
  d.chan_k = 10;
  d.k_gamma_low = 10;
  d.k_gamma_mid = 5;
  d.k_gamma_high = 2;
  d.sic_en = true;
  for (int b = 0; b < hx::kMaxStreams; ++b) s.r.diag[b] = 8192;  // rr = 512
  s.columns = lvlref::real_columns(d.streams, s.r);
  return s;
}

Bundle sic_inverted_bundle(uint8_t slot, uint8_t tag) {
  Bundle b;
  b.slot = slot;
  b.bnd.slot = slot;
  b.bnd.tag = tag;
  b.bnd.members = 1;
  b.bnd.levels = 16;
  hx::Record first;
  first.live = true;
  first.ped = 16384;           // 1.0
  first.res[15] = 693 * 16;    // d = 181, square 32761, child PED 3.0
  hx::Record second = first;
  second.ped = 18022;          // 1.1
  second.res[15] = 552 * 16;   // d = 40, square 1600, child PED 1.2
  b.direct = {first, second};
  return b;
}

Bundle make_bundle(const Slot& s, uint8_t slot, uint8_t first_index) {
  Bundle b;
  const int n = s.desc.streams;
  const int levels = 2 * n;
  // full bundles half the time, so that the late positions of one engine's bench are reached
  const int members = perf_mode || chance(0.5) ? lvlref::bundle_members(n)
                                               : rand_int(1, lvlref::bundle_members(n));
  b.slot = slot;
  b.bnd.slot = slot;
  b.bnd.tag = s.desc.tag;
  b.bnd.first_index = first_index;
  b.bnd.members = static_cast<uint8_t>(members);
  b.bnd.levels = static_cast<uint8_t>(levels);
  b.bnd.job_end = chance(0.2);
  b.root.live = true;
  // noise scale per bundle: clean, moderate, or large enough to saturate PEDs
  const int mode = rand_int(0, 9);
  const int noise = mode < 4 ? 64 : (mode < 8 ? 2048 : 200000);
  for (int e = 0; e < hx::kMaxLevels; ++e) b.root.res[e] = rand_int(-(1 << 19), (1 << 19) - 1);
  b.bnd.prior = chance(prior_share);
  b.weights = static_cast<Weights>(rand_int(0, static_cast<int>(Weights::kCount) - 1));
  // Unused entries carry random bits, which the engines must ignore, and a bundle without
  // the option sometimes brings random weights as well.
  const bool garbage = !b.bnd.prior && chance(0.3);
  for (int e = 0; e < hx::kMaxLevels; ++e) {
    b.prior.level[e].neg = static_cast<uint8_t>(rand_int(0, 31));
    for (auto& w : b.prior.level[e].weight) w = garbage || chance(0.2) ? rand_int(0, (1 << 24) - 1) : 0;
  }
  for (int m = 0; m < members; ++m) {
    std::array<int, hx::kMaxLevels> sym{};
    for (int l = 0; l < levels; ++l) {
      const int pam = hx::pam_size(s.desc.mod_det[l / 2]);
      sym[l] = 2 * rand_int(0, pam - 1) - (pam - 1);
      if (!b.bnd.prior) continue;
      // weights of the level's label bits; contradicting priors favour the other value of
      // every bit of the symbol sent
      const int bits = hx::mod_bits(s.desc.mod_det[l / 2]);
      const int u = (sym[l] + pam - 1) / 2;
      const int label = u ^ (u >> 1);
      hx::PriorLevel& level = b.prior.level[m * levels + (levels - 1 - l)];
      const int scale = rand_int(0, 22);
      for (int t = 0; t < bits; ++t) {
        const int bit = (label >> (bits - 1 - t)) & 1;
        uint32_t w = 0;
        bool neg = chance(0.5);
        switch (b.weights) {
          case Weights::kRandom:
            w = static_cast<uint32_t>(rand_int(0, (1 << scale) - 1));
            neg = chance(0.7) ? bit : !bit;
            break;
          case Weights::kStrong:
            w = chance(0.3) ? (1u << 24) - 1 : static_cast<uint32_t>(rand_int(1 << 22, (1 << 24) - 1));
            break;
          case Weights::kZero:
            w = 0;
            break;
          default:
            w = static_cast<uint32_t>(rand_int(1 << 16, 1 << 23));
            neg = !bit;
            break;
        }
        level.weight[t] = w;
        level.neg = static_cast<uint8_t>((level.neg & ~(1u << t)) | (neg ? 1u << t : 0u));
      }
    }
    for (int j = 0; j < levels; ++j) {
      int64_t y = 0;
      for (int l = j; l < levels; ++l) y += int64_t{s.columns.r[j][l]} * sym[l];
      if (s.style == Style::kCoarse) {
        y += 16 * rand_int(-4, 4) * 8;
      } else {
        y += rand_int(-noise, noise);
      }
      b.root.res[m * levels + (levels - 1 - j)] = clip(y, hx::kResWidth);
    }
  }
  return b;
}

// DUT DRIVER
struct Bench {
  Top* top = nullptr;
  uint64_t cycle = 0;
  std::deque<hx::Bcast> beats;

  void set_bcast() {
    hx::Bcast beat;
    if (!beats.empty()) {
      beat = beats.front();
      beats.pop_front();
    }
    to_port(top->bcast_i, hx::pack(beat));
  }
};

std::string describe(const hx::Record& r) {
  std::string s = "live=" + std::to_string(r.live) + " ped=" + std::to_string(r.ped) + " path=";
  for (int p = 0; p < hx::kMaxLevels; ++p) s += std::to_string(r.path[p]) + (p < 15 ? "," : "");
  s += " pass_live=" + std::to_string(r.pass_live) + " pass_ped=";
  for (int m = 0; m < hx::kMaxStreams; ++m) s += std::to_string(r.pass_ped[m]) + (m < 7 ? "," : "");
  s += " res=";
  for (int p = 0; p < hx::kMaxLevels; ++p) s += std::to_string(r.res[p]) + (p < 15 ? "," : "");
  return s;
}

// PRIOR-MODE REFERENCE
// Written from the sections on priors of doc/tree.rst: each parent's children in rank order
// and the minimum finder's picks over them. Bundles without priors go to tree_ref.
struct PriorCover {
  uint64_t levels = 0;          // detected levels of prior bundles
  uint64_t unordered = 0;       // levels whose survivors leave out of PED order
  uint64_t gamma_below = 0;     // gamma decisions with the second survivor below the first
  uint64_t saturated = 0;       // levels with a penalty of 2^24 - 1
  uint64_t side_flips = 0;      // levels where a penalty turned the choice between side heads
  uint64_t sic = 0;             // prior levels under SIC
  uint64_t gamma = 0;           // prior levels with a K decision from gamma
  uint32_t kout_seen = 0;       // bit k: a prior level kept k survivors
  uint32_t streams_seen = 0;    // bit n: a prior level of a slot with n streams
};

PriorCover prior_cover;

constexpr int64_t kPedMax = (1 << 24) - 1;

int64_t level_penalty(const hx::PriorLevel& level, int bits, int u) {
  const int label = u ^ (u >> 1);
  int64_t sum = 0;
  for (int t = 0; t < bits; ++t) {
    if (((label >> (bits - 1 - t)) & 1) != ((level.neg >> t) & 1)) sum += level.weight[t];
  }
  return std::min(sum, kPedMax);
}

std::vector<hx::Record> prior_engine(int position, const hx::SlotDesc& desc, const hx::RColumns& columns,
                                     const hx::Bundle& bundle, const hx::Prior& prior,
                                     const std::vector<hx::Record>& in, lvlref::Stats* stats) {
  if (!bundle.prior) return lvlref::engine(position, desc, columns, bundle, in, stats);
  const lvlref::Geometry g = lvlref::geometry(position, desc.streams);
  auto clear_done = [&](std::vector<hx::Record> list) {
    for (hx::Record& r : list) std::fill(r.res.begin(), r.res.begin() + position + 1, 0);
    return list;
  };
  if (g.member >= bundle.members) {
    if (stats != nullptr) stats->through_levels += 1;
    return clear_done(in);
  }
  const int j = g.level;
  const int q = static_cast<int>(in.size());
  std::vector<hx::Record> pass = in;
  if (g.first && g.member > 0) {
    const int m = g.member - 1;
    for (int x = 0; x < q; ++x) {
      pass[x].pass_live = static_cast<uint8_t>((pass[x].pass_live & ~(1u << m)) | (in[x].live ? 1u << m : 0u));
      pass[x].pass_ped[m] = in[x].ped;
    }
  }
  std::vector<hx::Record> parents;
  if (g.first) {
    parents.push_back(in[0]);
    parents[0].ped = 0;
  } else {
    for (const hx::Record& r : in)
      if (r.live) parents.push_back(r);
  }
  const int kin = static_cast<int>(parents.size());
  const int pam = hx::pam_size(desc.mod_det[j / 2]);
  const int bits = hx::mod_bits(desc.mod_det[j / 2]);
  const int64_t rr = std::max<int64_t>(0, columns.r[j][j]);
  std::vector<int64_t> penalty(pam);
  bool saturated = false;
  for (int u = 0; u < pam; ++u) {
    penalty[u] = level_penalty(prior.level[position], bits, u);
    saturated |= penalty[u] == kPedMax;
  }

  struct Child {
    int64_t ped;
    int slot;
    int rank;
    int u;
  };
  std::vector<std::vector<Child>> lists(kin);
  bool flipped = false;
  for (int slot = 0; slot < kin; ++slot) {
    const int64_t z = parents[slot].res[position];
    int u0 = 0;
    for (int k = 0; k <= pam - 2; ++k) u0 += z > rr * (2 * k - pam + 2);
    auto increment = [&](int u) {
      const int64_t d = z - rr * (2 * u - (pam - 1));
      return std::llabs(d) < (1 << 16) ? std::min((d * d + 128) >> 8, kPedMax) : kPedMax;
    };
    auto ped_of = [&](int u) { return std::min(int64_t{parents[slot].ped} + increment(u) + penalty[u], kPedMax); };
    auto plain_of = [&](int u) { return std::min(int64_t{parents[slot].ped} + increment(u), kPedMax); };
    std::vector<int> order{u0};
    int up = u0 + 1;
    int down = u0 - 1;
    while (up < pam || down >= 0) {
      const bool take_up = up < pam && (down < 0 || ped_of(up) < ped_of(down));
      if (up < pam && down >= 0 && take_up != (plain_of(up) < plain_of(down))) flipped = true;
      order.push_back(take_up ? up++ : down--);
    }
    for (int rank = 0; rank < pam; ++rank) lists[slot].push_back({ped_of(order[rank]), slot, rank, order[rank]});
  }

  // SIC on the best first child by full PED
  int best = 0;
  for (int slot = 1; slot < kin; ++slot)
    if (lists[slot][0].ped < lists[best][0].ped) best = slot;
  int agree = 0;
  for (int slot = 0; slot < kin; ++slot) agree += lists[slot][0].u == lists[best][0].u;
  const bool sic = desc.sic_en && kin >= 2 && 2 * agree > kin;

  // the minimum finder: one contender a slot, least (PED, slot) wins and moves on
  std::vector<Child> picks;
  std::vector<size_t> head(kin, 0);
  for (;;) {
    int win = -1;
    for (int slot = 0; slot < kin; ++slot) {
      const size_t limit = sic ? 1 : lists[slot].size();
      if (head[slot] >= limit) continue;
      if (win < 0 || lists[slot][head[slot]].ped < lists[win][head[win]].ped) win = slot;
    }
    if (win < 0) break;
    picks.push_back(lists[win][head[win]++]);
  }

  int kout = 0;
  if (sic) {
    kout = kin;
  } else {
    auto clamp_k = [](int k) { return k == 0 ? 1 : std::min(k, 16); };
    const int64_t first = picks[0].ped;
    const int64_t second = picks[1].ped;
    int gamma_k = second <= first + desc.ltv ? desc.k_gamma_low
                  : second <= first + desc.htv ? desc.k_gamma_mid
                                               : desc.k_gamma_high;
    gamma_k = std::max(2, clamp_k(gamma_k));
    const int chan = clamp_k(desc.chan_k);
    int request = 0;
    switch (desc.k_policy) {
      case hx::kKFixed: request = clamp_k(desc.k_fixed); break;
      case hx::kKChannel: request = chan; break;
      case hx::kKGamma: request = gamma_k; break;
      default: request = std::min(chan, gamma_k); break;
    }
    kout = std::min(request, kin * pam);
    const bool gamma_used = desc.k_policy == hx::kKGamma || (desc.k_policy == hx::kKMin && chan > 2);
    if (stats != nullptr) {
      stats->gamma_levels += desc.k_policy == hx::kKGamma || desc.k_policy == hx::kKMin;
      stats->capped_levels += kout < request;
    }
    if (stats != nullptr) {
      prior_cover.gamma_below += gamma_used && second < first;
      prior_cover.gamma += gamma_used;
    }
  }
  picks.resize(kout);
  if (stats != nullptr) {
    prior_cover.levels += 1;
    prior_cover.saturated += saturated;
    prior_cover.side_flips += flipped;
    prior_cover.sic += sic;
    prior_cover.kout_seen |= 1u << kout;
    prior_cover.streams_seen |= 1u << desc.streams;
    for (size_t x = 1; x < picks.size(); ++x) {
      if (picks[x].ped < picks[x - 1].ped) {
        prior_cover.unordered += 1;
        break;
      }
    }
    stats->nodes += kin;
    if (!sic)
      for (const Child& c : picks) stats->nodes += c.rank < pam - 1;
    stats->decisions += 1;
    stats->k_sum += kout;
    stats->sic_levels += sic;
    stats->zero_diag_levels += rr == 0;
    stats->passenger_only += std::max(0, q - kout);
    for (size_t x = 1; x < picks.size(); ++x) stats->tied_survivors += picks[x].ped == picks[x - 1].ped;
  }

  const int n = std::max(kout, q);
  std::vector<hx::Record> out(n);
  for (int x = 0; x < n; ++x) {
    hx::Record& o = out[x];
    if (x < kout) {
      const Child& c = picks[x];
      const hx::Record& parent = parents[c.slot];
      const int64_t value = 2 * c.u - (pam - 1);
      o.live = true;
      o.ped = static_cast<uint32_t>(c.ped);
      for (int p = g.base; p < hx::kMaxLevels; ++p) o.path[p] = parent.path[p];
      o.path[position] = static_cast<uint8_t>(c.u);
      o.res = parent.res;
      for (int d = 1; d <= j; ++d) {
        const int p = position + d;
        o.res[p] = clip(int64_t{parent.res[p]} - int64_t{columns.r[j - d][j]} * value, hx::kResWidth);
      }
    }
    if (x < q) {
      o.pass_live = pass[x].pass_live;
      o.pass_ped = pass[x].pass_ped;
      for (int p = 0; p < g.base; ++p) o.path[p] = pass[x].path[p];
    }
  }
  return clear_done(out);
}

std::vector<hx::Record> prior_tree(const hx::SlotDesc& desc, const hx::RColumns& columns, const hx::Record& root,
                                   const hx::Bundle& bundle, const hx::Prior& prior, lvlref::Stats* stats) {
  std::vector<hx::Record> list{root};
  for (int e = 0; e < hx::kMaxLevels; ++e) list = prior_engine(e, desc, columns, bundle, prior, list, stats);
  for (hx::Record& r : list) r.res.fill(0);
  return list;
}

// the priors an engine passes on: entries up to its own position are zero
hx::Prior passed_prior(const hx::Prior& prior, int position) {
  hx::Prior out = prior;
  for (int e = 0; e <= position; ++e) out.level[e] = hx::PriorLevel{};
  return out;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string coverage_file = "coverage.dat";
  int bundles_per_phase = 60;
  int phases = 6;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = std::stoull(a.substr(6));
    if (a.rfind("+bundles=", 0) == 0) bundles_per_phase = std::stoi(a.substr(9));
    if (a.rfind("+phases=", 0) == 0) phases = std::stoi(a.substr(8));
    if (a == "+reset") reset_mode = true;
    if (a == "+prior") prior_share = 1.0;
    if (a == "+ksweep") ksweep_mode = true;
    if (a == "+kclamp") kclamp_mode = true;
    if (a == "+test_en") test_mode = true;
    if (a.rfind("+coverage=", 0) == 0) coverage_file = a.substr(10);
    if (a.rfind("+perf=", 0) == 0) {
      perf_mode = true;
      perf_streams = std::stoi(a.substr(6));
    }
  }
  // the contract runs carry priors only when asked to
  if (perf_mode && prior_share < 1.0) prior_share = 0.0;
  rng.seed(seed);

  Top* top = new Top;
  Bench bench;
  bench.top = top;
  top->clk = 0;
  top->rst_ni = 0;
  top->test_en_i = test_mode ? 1 : 0;
  top->eval();
  for (int i = 0; i < 3; ++i) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_ni = 1;
  top->eval();

  std::array<Slot, kSlots> slots{};
  std::deque<Bundle> pending;
  std::deque<std::vector<hx::Record>> expected;
  std::deque<hx::Bundle> expected_bnd;
  std::deque<hx::Prior> expected_pri;
  uint64_t zero_weight_bundles = 0;
  uint64_t contradicting_bundles = 0;
  uint64_t k_from_zero = 0;   // bundles whose K decisions ask for K = 0
  uint64_t k_from_above = 0;  // and for K above 16
  std::deque<uint64_t> taken_cycles;
  uint64_t max_latency = 0;
  uint64_t last_leaf_start = 0;
  uint64_t gaps = 0;
  uint64_t resets = 0;
  uint64_t reloads = 0;
  lvlref::Stats want;
  lvlref::Stats got;
  uint64_t errors = 0;
  uint64_t bundles_done = 0;
  uint64_t live_records = 0;
  uint64_t leaf_records = 0;
  uint64_t sat_records = 0;

  std::vector<hx::Record> collecting;
  auto check_bundle = [&]() {
    if (expected.empty()) {
      std::printf("ERROR cycle %llu: unexpected bundle\n", static_cast<unsigned long long>(bench.cycle));
      ++errors;
      collecting.clear();
      return;
    }
    const auto& want_list = expected.front();
    if (want_list.size() != collecting.size()) {
      std::printf("ERROR cycle %llu: bundle %llu has %zu records, expected %zu\n",
                  static_cast<unsigned long long>(bench.cycle),
                  static_cast<unsigned long long>(bundles_done), collecting.size(), want_list.size());
      ++errors;
    }
    for (size_t x = 0; x < std::min(want_list.size(), collecting.size()); ++x) {
      if (!(want_list[x] == collecting[x])) {
        std::printf("ERROR bundle %llu record %zu\n  got  %s\n  want %s\n",
                    static_cast<unsigned long long>(bundles_done), x,
                    describe(collecting[x]).c_str(), describe(want_list[x]).c_str());
        ++errors;
        break;
      }
    }
    for (const auto& r : collecting) {
      live_records += r.live;
      sat_records += r.live && r.ped == (1u << 24) - 1;
    }
    leaf_records += collecting.size();
    expected.pop_front();
    expected_bnd.pop_front();
    expected_pri.pop_front();
    ++bundles_done;
    collecting.clear();
  };
#ifdef HX_TB_ENGINE
  constexpr int kPos = HX_POSITION;
  // producer: the list this engine receives, and records in flight for residuals
  std::vector<hx::Record> driving;
  hx::Bundle driving_bnd;
  hx::Prior driving_pri;
  size_t drive_index = 0;
  std::deque<hx::Record> res_delay(2);
  // heads wait two cycles for their residuals
  struct Head {
    bool valid = false;
    bool first = false;
    bool last = false;
    hx::Record rec;
    hx::Bundle bnd;
    hx::Prior pri;
  };
  std::deque<Head> head_wait(2);
  bool out_open = false;
#endif

  for (int phase = 0; phase < phases && errors == 0; ++phase) {
    // new slot contents, loaded while the tree is idle
    for (int s = 0; s < kSlots; ++s) {
      slots[s] = make_slot(static_cast<uint8_t>(phase * kSlots + s));
      for (const hx::Bcast& b : slot_beats(slots[s], static_cast<uint8_t>(s))) {
        bench.beats.push_back(b);
      }
    }
    const double room_p = perf_mode || phase % 3 == 0 ? 1.0 : (phase % 3 == 1 ? 0.7 : 0.3);
#ifdef HX_TB_ENGINE
    if (kPos == hx::kMaxLevels - 1 && phase == 0) {
      slots[0] = sic_inverted_slot(0);
      bench.beats.erase(bench.beats.begin(), bench.beats.begin() + 9);
      const std::vector<hx::Bcast> beats = slot_beats(slots[0], 0);
      bench.beats.insert(bench.beats.begin(), beats.begin(), beats.end());
    }
#endif
    // The last slot gets new contents halfway through the phase, while bundles of
    // the other slots are in flight; the first half does not use it.
    constexpr int kLateSlot = kSlots - 1;
    const bool reload = !perf_mode;
    const int half = reload ? bundles_per_phase / 2 : 0;
    const Slot late = make_slot(static_cast<uint8_t>(200 + phase));
    std::array<Slot, kSlots> gen_slots = slots;
    for (int i = 0; i < bundles_per_phase; ++i) {
      if (reload && i == half) gen_slots[kLateSlot] = late;
      const int s = rand_int(0, i < half ? kSlots - 2 : kSlots - 1);
      Bundle b = make_bundle(gen_slots[s], static_cast<uint8_t>(s), static_cast<uint8_t>(i % 64));
      b.reload_before = reload && i == half;
#ifdef HX_TB_ENGINE
      if (kPos == hx::kMaxLevels - 1 && phase == 0 && i < 4) {
        b = sic_inverted_bundle(0, slots[0].desc.tag);
      }
      pending.push_back(b);
      const Slot& bs = gen_slots[b.slot];
      std::vector<hx::Record> list{b.root};
      if (!b.direct.empty()) {
        list = b.direct;
      } else {
        for (int e = 0; e < kPos; ++e) list = prior_engine(e, bs.desc, bs.columns, b.bnd, b.prior, list, nullptr);
      }
      expected.push_back(prior_engine(kPos, bs.desc, bs.columns, b.bnd, b.prior, list, &want));
      if (b.bnd.prior && lvlref::engine(kPos, bs.desc, bs.columns, b.bnd, b.prior, list, nullptr) != expected.back()) {
        std::printf("ERROR: tree_ref and the prior reference disagree on bundle %d of phase %d\n", i, phase);
        ++errors;
      }
      if (!b.direct.empty() && (expected.back().size() != 2 || expected.back()[0].ped != 19622 ||
                                expected.back()[1].ped != 49145)) {
        std::printf("ERROR: the directed SIC case does not give PEDs 1.2 and 3.0 in order\n");
        ++errors;
      }
#else
      hx::TreeStats model_stats;
      pending.push_back(b);
      const Slot& sl = gen_slots[s];
      expected.push_back(hx::tree(sl.desc, hx::r_columns(sl.desc, sl.r), b.root, b.bnd, b.prior, &model_stats));
      lvlref::Stats ref_stats;
      const auto ref_list = b.bnd.prior ? prior_tree(sl.desc, sl.columns, b.root, b.bnd, b.prior, &ref_stats)
                                        : lvlref::tree(sl.desc, sl.columns, b.root, b.bnd, &ref_stats);
      if (b.bnd.prior && lvlref::tree(sl.desc, sl.columns, b.root, b.bnd, b.prior, nullptr) != expected.back()) {
        std::printf("ERROR: model and tree_ref disagree on prior bundle %d of phase %d\n", i, phase);
        ++errors;
      }
      // zero weights must give the search of a bundle without priors, record for record
      if (b.bnd.prior && b.weights == Weights::kZero) {
        hx::Bundle plain = b.bnd;
        plain.prior = false;
        if (hx::tree(sl.desc, hx::r_columns(sl.desc, sl.r), b.root, plain) != expected.back()) {
          std::printf("ERROR: zero weights change the model's search on bundle %d of phase %d\n", i, phase);
          ++errors;
        }
      }
      if (ref_list != expected.back() || ref_stats.nodes != model_stats.nodes ||
          ref_stats.decisions != model_stats.decisions || ref_stats.k_sum != model_stats.k_sum) {
        std::printf("ERROR: model and %s disagree on bundle %d of phase %d\n",
                    b.bnd.prior ? "the prior reference" : "tree_ref", i, phase);
        if (std::getenv("TB_TRACE")) {
          std::printf("  nodes %llu/%llu k_sum %llu/%llu sizes %zu/%zu\n",
                      (unsigned long long)model_stats.nodes, (unsigned long long)ref_stats.nodes,
                      (unsigned long long)model_stats.k_sum, (unsigned long long)ref_stats.k_sum,
                      expected.back().size(), ref_list.size());
          for (size_t x = 0; x < std::min(ref_list.size(), expected.back().size()); ++x) {
            if (!(ref_list[x] == expected.back()[x])) {
              std::printf("  model %s\n  ref   %s\n", describe(expected.back()[x]).c_str(),
                          describe(ref_list[x]).c_str());
              break;
            }
          }
        }
        ++errors;
      }
      want.nodes += model_stats.nodes;
      want.decisions += model_stats.decisions;
      want.k_sum += model_stats.k_sum;
      want.sic_levels += ref_stats.sic_levels;
      want.gamma_levels += ref_stats.gamma_levels;
      want.capped_levels += ref_stats.capped_levels;
      want.tied_survivors += ref_stats.tied_survivors;
      want.passenger_only += ref_stats.passenger_only;
      want.through_levels += ref_stats.through_levels;
      want.zero_diag_levels += ref_stats.zero_diag_levels;
#endif
      // out-of-range K under the fixed and channel policies without SIC, where every decision
      // of the bundle takes its K from the clamp
      {
        const hx::SlotDesc& kd = gen_slots[b.slot].desc;
        bool decided = !kd.sic_en;
#ifdef HX_TB_ENGINE
        decided = decided && lvlref::geometry(kPos, kd.streams).member < b.bnd.members;
#endif
        const int asked = kd.k_policy == hx::kKFixed     ? kd.k_fixed
                          : kd.k_policy == hx::kKChannel ? kd.chan_k
                                                         : 1;
        k_from_zero += decided && asked == 0;
        k_from_above += decided && asked > hx::kMaxK;
      }
      expected_bnd.push_back(b.bnd);
      expected_pri.push_back(b.prior);
      zero_weight_bundles += b.bnd.prior && b.weights == Weights::kZero;
      contradicting_bundles += b.bnd.prior && b.weights == Weights::kContradict;
    }
    // let the slot loads finish before the first root
    uint64_t wait_load = 4;
    const uint64_t reset_at = reset_mode && phase > 0 ? bench.cycle + 80 + rand_int(0, 300) : 0;
    uint64_t resets_left = reset_at ? 1 : 0;
    uint64_t phase_leaves = 0;
    uint64_t last_progress = bench.cycle;

    while ((!pending.empty() || !expected.empty()) && errors == 0) {
      if (!pending.empty() && pending.front().reload_before) {
        pending.front().reload_before = false;
        slots[kLateSlot] = late;
        for (const hx::Bcast& b : slot_beats(late, kLateSlot)) bench.beats.push_back(b);
        wait_load = 4;
        ++reloads;
      }
      bench.set_bcast();
      const bool may_issue = wait_load == 0 && bench.beats.empty();
      if (wait_load > 0 && bench.beats.empty()) --wait_load;

#ifdef HX_TB_ENGINE
      // producer: records on consecutive cycles, a new bundle when the free count allows
      const bool in_valid = drive_index < driving.size();
      const hx::Record in_rec = in_valid ? driving[drive_index] : hx::Record{};
      const bool in_last = in_valid && drive_index + 1 == driving.size();
      const bool carry_on = in_valid && !in_last;
      bool start = false;
      std::vector<hx::Record> next_list;
      hx::Bundle next_bnd;
      hx::Prior next_pri;
      if (!carry_on && may_issue && !pending.empty() && top->in_free_o <= 3 && chance(0.8)) {
        const Bundle b = pending.front();
        pending.pop_front();
        const Slot& sl = slots[b.slot];
        next_list = {b.root};
        if (!b.direct.empty()) {
          next_list = b.direct;
        } else {
          for (int e = 0; e < kPos; ++e) {
            next_list = prior_engine(e, sl.desc, sl.columns, b.bnd, b.prior, next_list, nullptr);
          }
        }
        next_bnd = b.bnd;
        next_pri = b.prior;
        if (std::getenv("TB_TRACE")) {
          std::printf("cycle %llu start slot %d records %zu\n",
                      static_cast<unsigned long long>(bench.cycle), b.slot, next_list.size());
        }
        start = true;
        last_progress = bench.cycle;
      }
      top->in_valid_i = in_valid;
      top->in_first_i = in_valid && drive_index == 0;
      top->in_last_i = in_last;
      top->in_next_valid_i = carry_on || start;
      // the slot of the next record, and a changing value in cycles that announce none
      top->in_next_slot_i = start      ? next_bnd.slot
                            : carry_on ? driving_bnd.slot
                                       : static_cast<uint8_t>(bench.cycle % kSlots);
      hx::Record head = in_rec;
      head.res.fill(0);
      head.res[kPos] = in_rec.res[kPos];
      to_port(top->in_rec_i, hx::pack(head));
      top->in_bnd_i = static_cast<uint32_t>(hx::to_u64(hx::pack(driving_bnd)));
      {
        // The priors are valid with a bundle's first record only. Every other cycle drives
        // their complement, which the engine must never store.
        hx::Words pw = hx::pack(driving_pri);
        if (!(in_valid && drive_index == 0)) {
          for (uint32_t& w : pw) w = ~w;
          if (hx::kPriorBits % 32 != 0) pw.back() &= (1u << (hx::kPriorBits % 32)) - 1;
        }
        to_port(top->in_pri_i, pw);
      }
      {
        hx::Words rw(hx::words_for(hx::kMaxLevels * hx::kResWidth));
        for (int p = 0; p < hx::kMaxLevels; ++p) {
          hx::set_bits(rw.data(), p * hx::kResWidth, hx::kResWidth,
                       static_cast<uint64_t>(res_delay.front().res[p]) & ((1u << hx::kResWidth) - 1));
        }
        to_port(top->in_res_i, rw);
      }
      top->out_free_i = chance(room_p) ? 0 : (chance(0.5) ? rand_int(0, 7) : 7);
#else
      bool root_valid = may_issue && !pending.empty();
      top->root_valid_i = root_valid;
      if (root_valid) {
        to_port(top->root_rec_i, hx::pack(pending.front().root));
        to_port(top->root_pri_i, hx::pack(pending.front().prior));
        top->root_bnd_i = static_cast<uint32_t>(hx::to_u64(hx::pack(pending.front().bnd)));
      }
      top->leaf_room_i = chance(room_p);
#endif
      top->clk = 0;
      top->eval();

      // SAMPLE
#ifdef HX_TB_ENGINE
      if (in_valid) ++drive_index;
      if (start) {
        driving = next_list;
        driving_bnd = next_bnd;
        driving_pri = next_pri;
        drive_index = 0;
      }
      res_delay.pop_front();
      res_delay.push_back(in_rec);
      {
        const Head done = head_wait.front();
        head_wait.pop_front();
        if (done.valid) {
          hx::Record rec = done.rec;
          const hx::Words rw = from_port(top->out_res_o, hx::kMaxLevels * hx::kResWidth);
          for (int p = 0; p < hx::kMaxLevels; ++p) {
            rec.res[p] = static_cast<int32_t>(hx::sign_extend(
                hx::get_bits(rw.data(), p * hx::kResWidth, hx::kResWidth), hx::kResWidth));
          }
          if (kPos + 1 < hx::kMaxLevels && done.rec.res[kPos + 1] != rec.res[kPos + 1]) {
            std::printf("ERROR cycle %llu: next-level residual %d leaves before %d\n",
                        static_cast<unsigned long long>(bench.cycle), done.rec.res[kPos + 1],
                        rec.res[kPos + 1]);
            ++errors;
          }
          if (!expected_bnd.empty() && !(done.bnd == expected_bnd.front())) {
            std::printf("ERROR cycle %llu: bundle sideband differs\n",
                        static_cast<unsigned long long>(bench.cycle));
            ++errors;
          }
          if (done.first && !expected_pri.empty() &&
              !(done.pri == passed_prior(expected_pri.front(), kPos))) {
            std::printf("ERROR cycle %llu: passed-on priors differ\n",
                        static_cast<unsigned long long>(bench.cycle));
            ++errors;
          }
          collecting.push_back(rec);
          if (done.last) {
            check_bundle();
            last_progress = bench.cycle;
          }
        }
        Head head_out;
        head_out.valid = top->out_valid_o;
        if (std::getenv("TB_TRACE") && head_out.valid) {
          std::printf("cycle %llu out first %d last %d\n", static_cast<unsigned long long>(bench.cycle),
                      top->out_first_o, top->out_last_o);
        }
        if (head_out.valid) {
          head_out.first = top->out_first_o;
          head_out.last = top->out_last_o;
          head_out.rec = hx::unpack_as<hx::Record>(from_port(top->out_rec_o, hx::kRecBits));
          if (top->out_first_o == out_open) {
            std::printf("ERROR cycle %llu: first flag out of place\n",
                        static_cast<unsigned long long>(bench.cycle));
            ++errors;
          }
          out_open = !top->out_last_o;
          head_out.bnd = hx::unpack_as<hx::Bundle>(hx::from_u64(top->out_bnd_o, hx::kBndBits));
          head_out.pri = hx::unpack_as<hx::Prior>(from_port(top->out_pri_o, hx::kPriorBits));
        }
        head_wait.push_back(head_out);
      }
      got.nodes += top->stat_nodes_o;
      got.decisions += top->stat_decision_o;
      got.k_sum += top->stat_decision_o ? top->stat_k_o : 0;
#else
      if (root_valid && top->root_ready_o) {
        pending.pop_front();
        last_progress = bench.cycle;
        taken_cycles.push_back(bench.cycle);
      }
      if (top->leaf_valid_o && top->leaf_first_o) {
        const uint64_t latency = bench.cycle - taken_cycles.front();
        taken_cycles.pop_front();
        // the first bundle of a phase crosses an idle tree; later ones can wait for banks
        if (phase_leaves == 0) {
          max_latency = std::max(max_latency, latency);
        } else if (perf_mode && bench.cycle - last_leaf_start != 10) {
          ++gaps;
        }
        ++phase_leaves;
        last_leaf_start = bench.cycle;
      }
      if (top->leaf_valid_o) {
        hx::Record rec = hx::unpack_as<hx::Record>(from_port(top->leaf_rec_o, hx::kRecBits));
        if (top->leaf_first_o != collecting.empty()) {
          std::printf("ERROR cycle %llu: first flag out of place\n",
                      static_cast<unsigned long long>(bench.cycle));
          ++errors;
        }
        const hx::Bundle ob = hx::unpack_as<hx::Bundle>(hx::from_u64(top->leaf_bnd_o, hx::kBndBits));
        if (!expected_bnd.empty() && !(ob == expected_bnd.front())) {
          std::printf("ERROR cycle %llu: bundle sideband differs\n",
                      static_cast<unsigned long long>(bench.cycle));
          ++errors;
        }
        collecting.push_back(rec);
        if (top->leaf_last_o) {
          check_bundle();
          last_progress = bench.cycle;
        }
      }
      if (top->stat_o & 1u << 24) {
        const uint32_t stat = top->stat_o;
        got.nodes += (stat >> 14) & 0x3ff;
        got.decisions += (stat >> 9) & 0x1f;
        got.k_sum += stat & 0x1ff;
      }
#endif
      top->clk = 1;
      top->eval();
      ++bench.cycle;
      if (bench.cycle - last_progress > kStallLimit) {
        std::printf("ERROR: no progress for %llu cycles, %zu bundles outstanding\n",
                    static_cast<unsigned long long>(kStallLimit), expected.size());
        ++errors;
      }
      if (Verilated::gotFinish()) {
        std::printf("ERROR: simulation stopped by an assertion\n");
        ++errors;
      }
      if (resets_left > 0 && bench.cycle >= reset_at) {
        // Reset in mid-traffic: nothing may leave the tree during or after it, and the next
        // phase loads its slots from the first cycle after the reset.
        resets_left = 0;
        top->rst_ni = 0;
#ifdef HX_TB_ENGINE
        top->in_valid_i = 0;
        top->in_next_valid_i = 0;
#else
        top->root_valid_i = 0;
#endif
        for (int i = 0; i < 3; ++i) {
          top->clk = 0;
          top->eval();
#ifndef HX_TB_ENGINE
          if (top->leaf_valid_o || top->root_ready_o) {
            std::printf("ERROR cycle %llu: tree active in reset\n",
                        static_cast<unsigned long long>(bench.cycle));
            ++errors;
          }
#endif
          top->clk = 1;
          top->eval();
          ++bench.cycle;
        }
        top->clk = 0;
        top->rst_ni = 1;
        top->eval();
        ++resets;
        pending.clear();
        expected.clear();
        expected_bnd.clear();
        expected_pri.clear();
        taken_cycles.clear();
        collecting.clear();
        if (std::getenv("TB_TRACE")) {
          std::printf("reset at cycle %llu: nodes %llu/%llu\n", static_cast<unsigned long long>(bench.cycle),
                      static_cast<unsigned long long>(got.nodes), static_cast<unsigned long long>(want.nodes));
        }
        got = lvlref::Stats{};
        const lvlref::Stats covered_so_far = want;
        want = lvlref::Stats{};
        want.sic_levels = covered_so_far.sic_levels;
        want.gamma_levels = covered_so_far.gamma_levels;
        want.capped_levels = covered_so_far.capped_levels;
        want.tied_survivors = covered_so_far.tied_survivors;
        want.passenger_only = covered_so_far.passenger_only;
        want.through_levels = covered_so_far.through_levels;
        want.zero_diag_levels = covered_so_far.zero_diag_levels;
#ifdef HX_TB_ENGINE
        driving.clear();
        drive_index = 0;
        res_delay.assign(2, hx::Record{});
        head_wait.assign(2, Head{});
        out_open = false;
#endif
        last_progress = bench.cycle;
      }
    }
  }

  // drain the statistics pipeline
#ifdef HX_TB_ENGINE
  top->in_valid_i = 0;
  top->in_next_valid_i = 0;
#else
  top->root_valid_i = 0;
#endif
  for (int i = 0; i < 8 && errors == 0; ++i) {
    top->clk = 0;
    top->eval();
#ifdef HX_TB_ENGINE
    got.nodes += top->stat_nodes_o;
    got.decisions += top->stat_decision_o;
    got.k_sum += top->stat_decision_o ? top->stat_k_o : 0;
#else
    if (top->stat_o & 1u << 24) {
      const uint32_t stat = top->stat_o;
      got.nodes += (stat >> 14) & 0x3ff;
      got.decisions += (stat >> 9) & 0x1f;
      got.k_sum += stat & 0x1ff;
    }
#endif
    top->clk = 1;
    top->eval();
  }
  if (errors == 0 && (got.nodes != want.nodes || got.decisions != want.decisions ||
                      got.k_sum != want.k_sum)) {
    std::printf("ERROR: statistics nodes %llu/%llu decisions %llu/%llu k_sum %llu/%llu\n",
                static_cast<unsigned long long>(got.nodes),
                static_cast<unsigned long long>(want.nodes),
                static_cast<unsigned long long>(got.decisions),
                static_cast<unsigned long long>(want.decisions),
                static_cast<unsigned long long>(got.k_sum),
                static_cast<unsigned long long>(want.k_sum));
    ++errors;
  }
#ifndef HX_TB_ENGINE
  std::printf("  root to first leaf record across an idle tree, largest %llu cycles\n",
              static_cast<unsigned long long>(max_latency));
  if (perf_mode) {
    // 5 cycles from the root register through the top engine and K + 3 for each of the 15 others
    constexpr uint64_t kLatencyBound = 5 + 15 * (10 + 3);
    std::printf("  bundles not 10 cycles after the previous one: %llu\n",
                static_cast<unsigned long long>(gaps));
    if (max_latency > kLatencyBound || gaps > 0) {
      std::printf("ERROR: the K = 10 contract is %llu cycles and no gap\n",
                  static_cast<unsigned long long>(kLatencyBound));
      ++errors;
    }
  }
#endif
  const std::pair<const char*, uint64_t> covered[] = {
      {"SIC levels", want.sic_levels},         {"gamma levels", want.gamma_levels},
      {"capped levels", want.capped_levels},   {"tied survivors", want.tied_survivors},
      {"passenger-only records", want.passenger_only},
      {"pass-through levels", want.through_levels},
      {"levels with rr = 0", want.zero_diag_levels}, {"saturated survivors", sat_records}};
  bool through_possible = true;
#ifdef HX_TB_ENGINE
  // position 1, for one, is never past the last member
  through_possible = false;
  for (int n = 1; n <= hx::kMaxStreams; ++n) {
    through_possible |= lvlref::geometry(kPos, n).member >= lvlref::bundle_members(n);
  }
#endif
  for (const auto& [name, count] : covered) {
    std::printf("  %-26s %llu\n", name, static_cast<unsigned long long>(count));
    const bool exempt = count == want.through_levels && !through_possible;
    // the reset and contract runs have their own checks; the random runs must cover each item
    if (count == 0 && phases * bundles_per_phase >= 300 && !perf_mode && !reset_mode && !exempt) {
      std::printf("ERROR: the run never exercised %s\n", name);
      ++errors;
    }
  }
  const std::pair<const char*, uint64_t> prior_covered[] = {
      {"prior levels", prior_cover.levels},
      {"prior levels out of order", prior_cover.unordered},
      {"gamma, second below first", prior_cover.gamma_below},
      {"saturated penalties", prior_cover.saturated},
      {"side choices turned", prior_cover.side_flips},
      {"prior SIC levels", prior_cover.sic},
      {"prior gamma decisions", prior_cover.gamma},
      {"zero-weight bundles", zero_weight_bundles},
      {"contradicting bundles", contradicting_bundles}};
  for (const auto& [name, count] : prior_covered) {
    std::printf("  %-26s %llu\n", name, static_cast<unsigned long long>(count));
    if (count == 0 && prior_share > 0 && phases * bundles_per_phase >= 300 && !perf_mode && !reset_mode) {
      std::printf("ERROR: the run never exercised %s\n", name);
      ++errors;
    }
  }
  // prior levels with every survivor count from 1 to 16 and slots of every stream count
  const uint32_t all_k = ((1u << (hx::kMaxK + 1)) - 1) & ~1u;
  const uint32_t all_streams = ((1u << (hx::kMaxStreams + 1)) - 1) & ~1u;
  std::printf("  prior K_out seen           %05x of %05x%s\n", prior_cover.kout_seen, all_k,
              ksweep_mode ? "" : " (checked in the K sweep)");
  std::printf("  prior stream counts seen   %03x of %03x\n", prior_cover.streams_seen, all_streams);
  if (ksweep_mode && prior_share > 0 && prior_cover.kout_seen != all_k) {
    std::printf("ERROR: the prior levels missed a K_out\n");
    ++errors;
  }
#ifndef HX_TB_ENGINE
  if (prior_cover.streams_seen != all_streams && prior_share > 0 && phases * bundles_per_phase >= 300 &&
      !perf_mode && !reset_mode) {
    std::printf("ERROR: the prior levels missed a stream count\n");
    ++errors;
  }
#endif
  if (kclamp_mode) {
    std::printf("  bundles asking for K = 0   %llu\n", static_cast<unsigned long long>(k_from_zero));
    std::printf("  bundles asking for K > 16  %llu\n", static_cast<unsigned long long>(k_from_above));
    if (k_from_zero == 0 || k_from_above == 0) {
      std::printf("ERROR: the run never asked for a K of 0 or above 16\n");
      ++errors;
    }
  }
  std::printf("  slot loads in mid-traffic %llu\n", static_cast<unsigned long long>(reloads));
  if (reloads == 0 && !perf_mode && !reset_mode) {
    std::printf("ERROR: no slot was loaded in mid-traffic\n");
    ++errors;
  }
  if (reset_mode) {
    std::printf("  resets in mid-traffic     %llu\n", static_cast<unsigned long long>(resets));
    if (resets == 0) {
      std::printf("ERROR: no reset was applied\n");
      ++errors;
    }
  }
  if (test_mode) std::printf("  test_en_i held high\n");
  std::printf("%s: seed %llu, %llu bundles, %llu records (%llu live, %llu saturated), %llu cycles\n",
              errors ? "FAIL" : "PASS", static_cast<unsigned long long>(seed),
              static_cast<unsigned long long>(bundles_done),
              static_cast<unsigned long long>(leaf_records),
              static_cast<unsigned long long>(live_records),
              static_cast<unsigned long long>(sat_records),
              static_cast<unsigned long long>(bench.cycle));
  top->final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(coverage_file.c_str());
#endif
  delete top;
  return errors ? 1 : 0;
}
