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

struct Bundle {
  uint8_t slot = 0;
  hx::Bundle bnd;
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
  for (int m = 0; m < members; ++m) {
    std::array<int, hx::kMaxLevels> sym{};
    for (int l = 0; l < levels; ++l) {
      const int pam = hx::pam_size(s.desc.mod_det[l / 2]);
      sym[l] = 2 * rand_int(0, pam - 1) - (pam - 1);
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
    if (a.rfind("+coverage=", 0) == 0) coverage_file = a.substr(10);
    if (a.rfind("+perf=", 0) == 0) {
      perf_mode = true;
      perf_streams = std::stoi(a.substr(6));
    }
  }
  rng.seed(seed);

  Top* top = new Top;
  Bench bench;
  bench.top = top;
  top->clk = 0;
  top->rst_ni = 0;
  top->test_en_i = 0;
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
    ++bundles_done;
    collecting.clear();
  };
#ifdef HX_TB_ENGINE
  constexpr int kPos = HX_POSITION;
  // producer: the list this engine receives, and records in flight for residuals
  std::vector<hx::Record> driving;
  hx::Bundle driving_bnd;
  size_t drive_index = 0;
  std::deque<hx::Record> res_delay(2);
  // heads wait two cycles for their residuals
  struct Head {
    bool valid = false;
    bool last = false;
    hx::Record rec;
    hx::Bundle bnd;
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
        for (int e = 0; e < kPos; ++e) list = lvlref::engine(e, bs.desc, bs.columns, b.bnd, list, nullptr);
      }
      expected.push_back(lvlref::engine(kPos, bs.desc, bs.columns, b.bnd, list, &want));
      if (!b.direct.empty() && (expected.back().size() != 2 || expected.back()[0].ped != 19622 ||
                                expected.back()[1].ped != 49145)) {
        std::printf("ERROR: the directed SIC case does not give PEDs 1.2 and 3.0 in order\n");
        ++errors;
      }
#else
      hx::TreeStats model_stats;
      pending.push_back(b);
      const Slot& sl = gen_slots[s];
      expected.push_back(hx::tree(sl.desc, hx::r_columns(sl.desc, sl.r), b.root, b.bnd, &model_stats));
      lvlref::Stats ref_stats;
      const auto ref_list = lvlref::tree(sl.desc, sl.columns, b.root, b.bnd, &ref_stats);
      if (ref_list != expected.back() || ref_stats.nodes != model_stats.nodes ||
          ref_stats.decisions != model_stats.decisions || ref_stats.k_sum != model_stats.k_sum) {
        std::printf("ERROR: model and tree_ref disagree on bundle %d of phase %d\n", i, phase);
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
      expected_bnd.push_back(b.bnd);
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
      if (!carry_on && may_issue && !pending.empty() && top->in_free_o <= 3 && chance(0.8)) {
        const Bundle b = pending.front();
        pending.pop_front();
        const Slot& sl = slots[b.slot];
        next_list = {b.root};
        if (!b.direct.empty()) {
          next_list = b.direct;
        } else {
          for (int e = 0; e < kPos; ++e) {
            next_list = lvlref::engine(e, sl.desc, sl.columns, b.bnd, next_list, nullptr);
          }
        }
        next_bnd = b.bnd;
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
          head_out.last = top->out_last_o;
          head_out.rec = hx::unpack_as<hx::Record>(from_port(top->out_rec_o, hx::kRecBits));
          if (top->out_first_o == out_open) {
            std::printf("ERROR cycle %llu: first flag out of place\n",
                        static_cast<unsigned long long>(bench.cycle));
            ++errors;
          }
          out_open = !top->out_last_o;
          head_out.bnd = hx::unpack_as<hx::Bundle>(hx::from_u64(top->out_bnd_o, hx::kBndBits));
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
    std::printf("  %-24s %llu\n", name, static_cast<unsigned long long>(count));
    const bool exempt = count == want.through_levels && !through_possible;
    // the reset and contract runs have their own checks; the random runs must cover each item
    if (count == 0 && phases * bundles_per_phase >= 300 && !perf_mode && !reset_mode && !exempt) {
      std::printf("ERROR: the run never exercised %s\n", name);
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
