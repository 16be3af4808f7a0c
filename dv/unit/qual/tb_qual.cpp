// Testbench for hx_qual_code and hx_qual_log2 against an independent reading of the quality arithmetic.
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <numeric>
#include <string>
#include <vector>

#include "Vtb_qual_top.h"
#include "tb_rng.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kStreams = 8;
constexpr int kSlots = 8;
constexpr int kMods = 5;
constexpr int kDiagWidth = 23;
constexpr int kSumWidth = 46;
constexpr int kReportLatency = 3;
constexpr int kLogLatency = 2;
constexpr int kLoadSpacing = 20;  // the fastest load rate the unit is given
constexpr int kReadyBound = 20;  // cycles from a load pulse to its slot's entry formed
constexpr int kReloadGap = 2;  // cycles from a slot's last job end to its next load
constexpr int kMaxReported = 20;
constexpr uint32_t kSigma2Min = 16;
constexpr uint32_t kSigma2Max = (1u << 24) - 1;
constexpr int32_t kDiagMax = (1 << (kDiagWidth - 1)) - 1;
constexpr uint64_t kSumMax = (uint64_t(1) << kSumWidth) - 1;
constexpr int kQuarterShift = 20;
constexpr int64_t kQuarterPerLog = 12330;  // 40 * log10(2) * 2^10
constexpr int kSnrBias = 40;
constexpr int kEvmBias = 240;
constexpr int kSumFrac = 24;
// square of the grid factor per modulation, 32 fraction bits, QPSK to 1024-QAM
constexpr int64_t kGridSquare[kMods] = {2147488281, 429484176, 102252544, 25260676, 6300100};

// REFERENCE
std::array<int, 128> g_table;

void build_table() {
  for (int f = 0; f < 128; ++f) {
    g_table[f] = int(std::floor(1024.0 * std::log2(1.0 + (2.0 * f + 1.0) / 256.0) + 0.5));
  }
}

int64_t log2_code(uint64_t x) {
  const int p = 63 - __builtin_clzll(x);
  const int f = int((x << 7) >> p) - 128;
  return 1024 * int64_t(p) + g_table[f];
}

int64_t floor_shift(int64_t value, int shift) {
  const int64_t step = int64_t(1) << shift;
  return value >= 0 ? value / step : -((-value + step - 1) / step);
}

int quarter_code(int64_t log_difference, int bias) {
  const int64_t q = floor_shift(log_difference * kQuarterPerLog + (int64_t(1) << (kQuarterShift - 1)), kQuarterShift);
  return int(std::clamp<int64_t>(q + bias, 0, 255));
}

int64_t noise_of(uint32_t sigma2, int mod) { return int64_t((uint64_t(sigma2) * uint64_t(kGridSquare[mod])) >> 18); }

struct Load {
  int slot = 0;
  int streams = 1;
  std::array<int, kStreams> mod{};
  std::array<int, kStreams> perm{};
  uint32_t sigma2 = kSigma2Min;
  std::array<int32_t, kStreams> diag{};
};

// per detection column
struct Entry {
  int streams = 0;
  std::array<int, kStreams> perm{};
  std::array<int, kStreams> snr{};
  std::array<int64_t, kStreams> offset{};
};

struct Report {
  int tag = 0;
  std::array<int, kStreams> snr{};
  std::array<int, kStreams> evm{};
};

struct End {
  int slot = 0;
  int tag = 0;
  int count = 1;
  std::array<uint64_t, kStreams> sum{};
};

// stimulus cases reached
struct Census {
  int d_negative = 0, d_zero = 0, d_one = 0, snr_low = 0, snr_high = 0, snr_mid = 0;
  int sum_zero = 0, sum_max = 0, evm_low = 0, evm_high = 0, evm_mid = 0;
  int sigma2_min = 0, sigma2_max = 0, diag_extreme = 0, count_one = 0, count_max = 0;
  int back_to_back = 0, first_cycle_load = 0;
  std::array<int, kMods> mods{};
  std::array<int, kStreams + 1> streams{};
};
Census census;

Entry reference_entry(const Load& load) {
  Entry entry;
  entry.streams = load.streams;
  entry.perm = load.perm;
  for (int d = 0; d < load.streams; ++d) {
    const int mod = load.mod[d];
    const int64_t power = int64_t(load.diag[d]) * load.diag[d];
    const int64_t noise = noise_of(load.sigma2, mod);
    const int64_t diff = power - noise;
    if (diff <= 0) {
      entry.snr[d] = 0;
      census.d_negative += diff < 0;
      census.d_zero += diff == 0;
    } else {
      census.d_one += diff == 1;
      const int64_t delta = log2_code(uint64_t(diff)) - log2_code(uint64_t(noise));
      entry.snr[d] = quarter_code(delta, kSnrBias);
      census.snr_low += entry.snr[d] == 0;
      census.snr_high += entry.snr[d] == 255;
      census.snr_mid += entry.snr[d] > 0 && entry.snr[d] < 255;
    }
    entry.offset[d] = log2_code(uint64_t(power)) - log2_code(uint64_t(kGridSquare[mod])) + kSumFrac * 1024;
    census.mods[mod]++;
    census.diag_extreme += load.diag[d] == -kDiagMax - 1 || std::abs(load.diag[d]) == 1;
  }
  census.streams[load.streams]++;
  census.sigma2_min += load.sigma2 == kSigma2Min;
  census.sigma2_max += load.sigma2 == kSigma2Max;
  return entry;
}

Report reference_report(const Entry& entry, const End& end) {
  Report report;
  report.tag = end.tag;
  for (int d = 0; d < entry.streams; ++d) {
    const int k = entry.perm[d];
    report.snr[k] = entry.snr[d];
    if (end.sum[d] == 0) {
      report.evm[k] = 0;
      census.sum_zero++;
      continue;
    }
    census.sum_max += end.sum[d] == kSumMax;
    const int64_t delta = log2_code(end.sum[d]) - log2_code(uint64_t(end.count)) - entry.offset[d];
    report.evm[k] = quarter_code(delta, kEvmBias);
    census.evm_low += report.evm[k] == 0;
    census.evm_high += report.evm[k] == 255;
    census.evm_mid += report.evm[k] > 0 && report.evm[k] < 255;
  }
  census.count_one += end.count == 1;
  census.count_max += end.count == 64;
  return report;
}

// PORT ACCESS
template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      port[bit / 32] |= mask;
    } else {
      port[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
int get_byte(const VlWide<N>& port, int index) {
  return int((port[index / 4] >> (8 * (index % 4))) & 0xFF);
}

// STIMULUS
class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  tb::Rng& rng() { return rng_; }

  uint32_t sigma2() {
    if (rng_.chance(0.15)) {
      const uint32_t corners[] = {kSigma2Min, kSigma2Min + 1, kSigma2Max, kSigma2Max - 1};
      return corners[rng_.range(0, 3)];
    }
    const double bits = 4.0 + rng_.uniform() * 20.0;
    return std::clamp<uint32_t>(uint32_t(std::exp2(bits)), kSigma2Min, kSigma2Max);
  }

  // rq(d,d) aimed at an SNR code, spread over its whole range, or at a corner
  int32_t diag(uint32_t sigma2, int mod) {
    const double pick = rng_.uniform();
    int32_t magnitude = 1;
    if (pick < 0.6) {
      const double code = rng_.range(-30, 290);
      const double ratio = std::exp2((code - kSnrBias) * double(1 << kQuarterShift) / double(kQuarterPerLog) / 1024.0);
      const double power = double(noise_of(sigma2, mod)) * (1.0 + ratio);
      magnitude = int32_t(std::clamp(std::sqrt(power), 1.0, double(kDiagMax)));
    } else if (pick < 0.85) {
      magnitude = int32_t(std::clamp(std::exp2(rng_.uniform() * 22.0), 1.0, double(kDiagMax)));
    } else {
      const int32_t corners[] = {1, 3, kDiagMax, kDiagMax - 1};
      magnitude = corners[rng_.range(0, 3)];
      if (rng_.chance(0.25)) return -kDiagMax - 1;
    }
    // rq is odd by construction, but the unit takes any value other than zero
    if (rng_.chance(0.8)) magnitude |= 1;
    return rng_.chance(0.5) ? -magnitude : magnitude;
  }

  Load load(int streams, const std::array<int, kStreams>* perm) {
    Load load;
    load.streams = streams;
    load.sigma2 = sigma2();
    std::array<int, kStreams> order{};
    std::iota(order.begin(), order.end(), 0);
    if (perm) {
      order = *perm;
    } else {
      for (int i = streams - 1; i > 0; --i) std::swap(order[i], order[rng_.range(0, i)]);
    }
    for (int d = 0; d < kStreams; ++d) {
      if (d < streams) {
        load.mod[d] = rng_.range(0, kMods - 1);
        load.perm[d] = order[d];
        load.diag[d] = diag(load.sigma2, load.mod[d]);
      } else {
        // columns at and beyond the stream count carry anything
        load.mod[d] = rng_.range(0, 7);
        load.perm[d] = rng_.range(0, 7);
        load.diag[d] = rng_.range(-kDiagMax - 1, kDiagMax);
      }
    }
    if (rng_.chance(0.1)) exact_difference(load);
    return load;
  }

  // one column with P - S of exactly -1, 0, 1 or 2, found by choosing sigma2
  void exact_difference(Load& load) {
    const int d = rng_.range(0, load.streams - 1);
    const int64_t target = rng_.range(-1, 2);
    for (int attempt = 0; attempt < 20000; ++attempt) {
      const int mod = rng_.range(0, kMods - 1);
      const int32_t magnitude = int32_t(std::exp2(4.5 + rng_.uniform() * 14.0)) | 1;
      const int64_t noise = int64_t(magnitude) * magnitude - target;
      const int64_t sigma2 = ((noise << 18) + kGridSquare[mod] - 1) / kGridSquare[mod];
      if (sigma2 < kSigma2Min || sigma2 > kSigma2Max || noise_of(uint32_t(sigma2), mod) != noise) continue;
      load.sigma2 = uint32_t(sigma2);
      load.mod[d] = mod;
      load.diag[d] = rng_.chance(0.5) ? magnitude : -magnitude;
      return;
    }
  }

  uint64_t sum(const Entry& entry, int d, int count) {
    const double pick = rng_.uniform();
    if (pick < 0.1) {
      const int bits = rng_.range(0, kSumWidth);
      const uint64_t corners[] = {0, 1, kSumMax, uint64_t(1) << std::min(bits, kSumWidth - 1),
                                  (uint64_t(1) << bits) - (bits > 0 ? 1 : 0)};
      return corners[rng_.range(0, 4)];
    }
    if (pick < 0.4 || d >= entry.streams) {
      const int bits = rng_.range(1, kSumWidth);
      const uint64_t low = uint64_t(1) << (bits - 1);
      return low + (rng_.next() & (low - 1));
    }
    // aimed at an EVM code between below 0 and above 255
    const double code = rng_.range(-30, 290);
    const double log_sum = (code - kEvmBias) * double(1 << kQuarterShift) / double(kQuarterPerLog) / 1024.0 +
                           double(entry.offset[d]) / 1024.0 + std::log2(double(count));
    const double value = std::exp2(std::clamp(log_sum, 0.0, double(kSumWidth))) * (1.0 + 0.01 * rng_.uniform());
    return std::clamp<uint64_t>(uint64_t(value), 1, kSumMax);
  }

  int count() {
    if (rng_.chance(0.2)) return rng_.chance(0.5) ? 1 : 64;
    return rng_.range(1, 64);
  }

 private:
  tb::Rng rng_;
};

// BENCH
class Bench {
 public:
  explicit Bench(uint64_t seed) : stim_(seed), dut_(new Vtb_qual_top) {
    dut_->clk = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    reset(3);
  }

  ~Bench() { dut_->final(); }

  int errors() const { return errors_; }
  uint64_t now() const { return now_; }
  Stimulus& stim() { return stim_; }

  void fail(const std::string& message) {
    if (++errors_ <= kMaxReported) std::printf("cycle %" PRIu64 ": %s\n", now_, message.c_str());
  }

  // Reset for some cycles; whatever was in flight is dropped.
  void reset(int cycles) {
    dut_->rst_ni = 0;
    dut_->eval();
    for (int i = 0; i < cycles; ++i) cycle(nullptr, nullptr);
    dut_->rst_ni = 1;
    expected_.clear();
    logs_.clear();
    for (Slot& slot : slots_) slot = Slot{};
    last_load_ = -int64_t(kLoadSpacing);
  }

  // TRAFFIC
  // Loads from the queue at random spacing of at least kLoadSpacing, each followed by ends on its
  // slot once formed. end_chance is the chance of an end in a cycle where some slot can take one.
  struct Traffic {
    int extra_spacing = 10;
    double end_chance = 0.5;
    int ends_per_load = 2;
    int64_t reset_at = -1;  // cycle of a reset inside the run
    bool load_after_reset = true;
  };

  void run(std::deque<Load> loads, const Traffic& traffic) {
    int64_t next_load = std::max<int64_t>(now_, last_load_ + kLoadSpacing);
    const uint64_t start = now_;
    const uint64_t limit = now_ + 200 + uint64_t(loads.size()) * (kLoadSpacing + traffic.extra_spacing + 64);
    while (!loads.empty() || pending_ends() > 0 || !expected_.empty()) {
      if (now_ > limit) {
        fail("traffic did not finish");
        return;
      }
      if (traffic.reset_at >= 0 && now_ == start + uint64_t(traffic.reset_at)) {
        reset(2);
        if (traffic.load_after_reset && !loads.empty()) {
          // an access in the first cycle after reset
          census.first_cycle_load++;
          next_load = int64_t(now_);
        }
      }

      const Load* load = nullptr;
      Load chosen;
      if (!loads.empty() && int64_t(now_) >= next_load) {
        std::vector<int> free;
        for (int s = 0; s < kSlots; ++s) {
          if (slots_[s].ends_left == 0 && int64_t(now_) - slots_[s].last_end >= kReloadGap) free.push_back(s);
        }
        if (!free.empty()) {
          chosen = loads.front();
          loads.pop_front();
          chosen.slot = free[stim_.rng().range(0, int(free.size()) - 1)];
          load = &chosen;
          next_load = int64_t(now_) + kLoadSpacing + stim_.rng().range(0, traffic.extra_spacing);
        }
      }

      const End* end = nullptr;
      End job;
      std::vector<int> ready;
      for (int s = 0; s < kSlots; ++s) {
        if (slots_[s].formed && slots_[s].ends_left > 0 && !(load && load->slot == s)) ready.push_back(s);
      }
      if (!ready.empty() && stim_.rng().chance(traffic.end_chance)) {
        job.slot = ready[stim_.rng().range(0, int(ready.size()) - 1)];
        job.tag = stim_.rng().range(0, 255);
        job.count = stim_.count();
        for (int d = 0; d < kStreams; ++d) job.sum[d] = stim_.sum(slots_[job.slot].entry, d, job.count);
        end = &job;
      }
      if (load) slots_[load->slot].ends_left = stim_.rng().range(1, traffic.ends_per_load);
      cycle(load, end);
    }
    for (int i = 0; i < 4; ++i) cycle(nullptr, nullptr);
  }

  // LOGARITHM
  void log_input(uint64_t x) { log_queue_.push_back(x); }

  void run_logs() {
    while (!log_queue_.empty() || !logs_.empty()) cycle(nullptr, nullptr);
  }

  uint64_t logs_checked = 0;
  uint64_t reports_checked = 0;
  uint64_t loads_done = 0;
  uint64_t ready_latency_max = 0;

 private:
  struct Slot {
    bool loaded = false;
    bool formed = false;
    uint64_t load_cycle = 0;
    int ends_left = 0;
    int64_t last_end = -1000;
    Entry entry;
  };

  struct Due {
    uint64_t cycle;
    Report report;
  };

  struct LogDue {
    uint64_t cycle;
    uint64_t x;
  };

  int pending_ends() const {
    int total = 0;
    for (const Slot& slot : slots_) total += slot.ends_left;
    return total;
  }

  void drive(const Load* load, const End* end) {
    dut_->load_valid = load != nullptr;
    dut_->end_valid = end != nullptr;
    if (load) {
      dut_->load_slot = uint8_t(load->slot);
      dut_->load_streams = uint8_t(load->streams);
      uint32_t mods = 0;
      uint32_t perms = 0;
      for (int d = 0; d < kStreams; ++d) {
        mods |= uint32_t(load->mod[d]) << (3 * d);
        perms |= uint32_t(load->perm[d]) << (3 * d);
        put_bits(dut_->load_diag, kDiagWidth * d, kDiagWidth, uint64_t(uint32_t(load->diag[d])));
      }
      dut_->load_mod = mods;
      dut_->load_perm = perms;
      dut_->load_sigma2 = load->sigma2;
    }
    if (end) {
      dut_->end_slot = uint8_t(end->slot);
      dut_->end_tag = uint8_t(end->tag);
      dut_->end_count = uint8_t(end->count);
      for (int d = 0; d < kStreams; ++d) put_bits(dut_->end_sum, kSumWidth * d, kSumWidth, end->sum[d]);
    }
    dut_->log_valid = !log_queue_.empty() && dut_->rst_ni;
    if (dut_->log_valid) {
      dut_->log_x = log_queue_.front();
      logs_.push_back({now_ + kLogLatency, log_queue_.front()});
      log_queue_.pop_front();
    }
  }

  void check_report() {
    const bool due = !expected_.empty() && expected_.front().cycle == now_;
    if (!dut_->report_valid) {
      if (due) {
        fail("report missing for tag " + std::to_string(expected_.front().report.tag));
        expected_.pop_front();
      }
      return;
    }
    if (!due) {
      fail("report without a job end three cycles before");
      return;
    }
    const Report& want = expected_.front().report;
    Report got;
    for (int k = 0; k < kStreams; ++k) {
      got.snr[k] = get_byte(dut_->report, k);
      got.evm[k] = get_byte(dut_->report, kStreams + k);
    }
    got.tag = get_byte(dut_->report, 2 * kStreams);
    if (got.tag != want.tag) fail("report tag " + std::to_string(got.tag) + ", expected " + std::to_string(want.tag));
    for (int k = 0; k < kStreams; ++k) {
      if (got.snr[k] != want.snr[k]) {
        fail("tag " + std::to_string(want.tag) + " snr[" + std::to_string(k) + "] " + std::to_string(got.snr[k]) +
             ", expected " + std::to_string(want.snr[k]));
      }
      if (got.evm[k] != want.evm[k]) {
        fail("tag " + std::to_string(want.tag) + " evm[" + std::to_string(k) + "] " + std::to_string(got.evm[k]) +
             ", expected " + std::to_string(want.evm[k]));
      }
    }
    reports_checked++;
    expected_.pop_front();
  }

  void check_ready(const Load* load) {
    for (int s = 0; s < kSlots; ++s) {
      Slot& slot = slots_[s];
      const bool ready = (dut_->slot_ready >> s) & 1;
      const std::string name = "slot " + std::to_string(s);
      if (!dut_->rst_ni || !slot.loaded || (load && load->slot == s)) {
        if (ready) fail(name + " ready before its entry was formed");
      } else if (slot.formed) {
        if (!ready) fail(name + " ready fell without a load");
      } else if (ready) {
        slot.formed = true;
        ready_latency_max = std::max<uint64_t>(ready_latency_max, now_ - slot.load_cycle);
      } else if (now_ - slot.load_cycle > kReadyBound) {
        fail(name + " not ready " + std::to_string(kReadyBound) + " cycles after its load");
        slot.formed = true;
      }
    }
  }

  void check_log() {
    const bool due = !logs_.empty() && logs_.front().cycle == now_;
    if (bool(dut_->log_valid_out) != due) {
      fail("logarithm valid out of step");
      if (due) logs_.pop_front();
      return;
    }
    if (!due) return;
    const uint64_t x = logs_.front().x;
    const int64_t want = log2_code(x);
    if (int64_t(dut_->log_out) != want) {
      char text[96];
      std::snprintf(text, sizeof text, "LOG2(%" PRIu64 ") = %d, expected %" PRId64, x, int(dut_->log_out), want);
      fail(text);
    }
    logs_checked++;
    logs_.pop_front();
  }

  void cycle(const Load* load, const End* end) {
    drive(load, end);
    dut_->clk = 0;
    dut_->eval();
    check_ready(load);
    if (dut_->rst_ni) {
      check_report();
      check_log();
    } else if (dut_->report_valid || dut_->log_valid_out) {
      fail("valid output in reset");
    }
    if (load) {
      Slot& slot = slots_[load->slot];
      slot.loaded = true;
      slot.formed = false;
      slot.load_cycle = now_;
      slot.entry = reference_entry(*load);
      last_load_ = int64_t(now_);
      loads_done++;
    }
    if (end) {
      Slot& slot = slots_[end->slot];
      if (!expected_.empty() && expected_.back().cycle == now_ + kReportLatency - 1) census.back_to_back++;
      expected_.push_back({now_ + kReportLatency, reference_report(slot.entry, *end)});
      slot.ends_left--;
      slot.last_end = int64_t(now_);
    }
    dut_->clk = 1;
    dut_->eval();
    dut_->load_valid = 0;
    dut_->end_valid = 0;
    now_++;
  }

  Stimulus stim_;
  std::unique_ptr<Vtb_qual_top> dut_;
  uint64_t now_ = 0;
  int errors_ = 0;
  int64_t last_load_ = -int64_t(kLoadSpacing);
  std::array<Slot, kSlots> slots_{};
  std::deque<Due> expected_;
  std::deque<uint64_t> log_queue_;
  std::deque<LogDue> logs_;
};

int report(const char* phase, const Bench& bench, int before) {
  const int failed = bench.errors() - before;
  std::printf("%-12s %s (%d errors) at cycle %" PRIu64 "\n", phase, failed ? "FAIL" : "pass", failed, bench.now());
  return failed ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  build_table();
  uint64_t seed = 1;
  if (const char* arg = Verilated::commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  Bench bench(seed);
  tb::Rng& rng = bench.stim().rng();
  int failed = 0;
  int before = 0;

  // every leading-one position and table index, with random and extreme bits below
  before = bench.errors();
  for (uint64_t x = 1; x < (1u << 14); ++x) bench.log_input(x);
  for (int p = 7; p < kSumWidth; ++p) {
    for (uint64_t f = 0; f < 128; ++f) {
      const uint64_t top = (128 + f) << (p - 7);
      const uint64_t below = (uint64_t(1) << (p - 7)) - 1;
      bench.log_input(top);
      bench.log_input(top | below);
      bench.log_input(top | (rng.next() & below));
    }
  }
  bench.log_input(kSumMax);
  bench.run_logs();
  failed += report("log2", bench, before);

  // every stream count with every permutation, one job end per load
  before = bench.errors();
  {
    Bench::Traffic traffic;
    traffic.extra_spacing = 0;
    traffic.end_chance = 0.9;
    traffic.ends_per_load = 1;
    for (int n = 1; n <= kStreams; ++n) {
      std::deque<Load> loads;
      std::array<int, kStreams> perm{};
      std::iota(perm.begin(), perm.end(), 0);
      do {
        loads.push_back(bench.stim().load(n, &perm));
      } while (std::next_permutation(perm.begin(), perm.begin() + n));
      bench.run(std::move(loads), traffic);
    }
  }
  failed += report("perms", bench, before);

  // job ends every cycle, loads between them
  before = bench.errors();
  {
    Bench::Traffic traffic;
    traffic.extra_spacing = 4;
    traffic.end_chance = 1.0;
    traffic.ends_per_load = 24;
    std::deque<Load> loads;
    for (int i = 0; i < 3000; ++i) loads.push_back(bench.stim().load(rng.range(1, kStreams), nullptr));
    bench.run(std::move(loads), traffic);
  }
  failed += report("back2back", bench, before);

  // sparse random traffic
  before = bench.errors();
  {
    Bench::Traffic traffic;
    traffic.extra_spacing = 40;
    traffic.end_chance = 0.3;
    traffic.ends_per_load = 4;
    std::deque<Load> loads;
    for (int i = 0; i < 3000; ++i) loads.push_back(bench.stim().load(rng.range(1, kStreams), nullptr));
    bench.run(std::move(loads), traffic);
  }
  failed += report("random", bench, before);

  // reset in the middle of traffic, with a load in the first cycle after it
  before = bench.errors();
  for (int round = 0; round < 20; ++round) {
    Bench::Traffic traffic;
    traffic.extra_spacing = 6;
    traffic.end_chance = 0.8;
    traffic.ends_per_load = 8;
    traffic.reset_at = rng.range(30, 400);
    std::deque<Load> loads;
    for (int i = 0; i < 30; ++i) loads.push_back(bench.stim().load(rng.range(1, kStreams), nullptr));
    bench.run(std::move(loads), traffic);
  }
  failed += report("reset", bench, before);

  std::printf("loads %" PRIu64 ", reports %" PRIu64 ", logarithms %" PRIu64 ", slot formed at most %" PRIu64
              " cycles after its load\n",
              bench.loads_done, bench.reports_checked, bench.logs_checked, bench.ready_latency_max);
  std::printf("SNR: D<0 %d, D=0 %d, D=1 %d, code 0 %d, code 255 %d, between %d\n", census.d_negative, census.d_zero,
              census.d_one, census.snr_low, census.snr_high, census.snr_mid);
  std::printf("EVM: sum 0 %d, sum max %d, code 0 %d, code 255 %d, between %d\n", census.sum_zero, census.sum_max,
              census.evm_low, census.evm_high, census.evm_mid);
  std::printf("sigma2 min %d, max %d, extreme rq %d, N=1 %d, N=64 %d, back-to-back ends %d, first-cycle loads %d\n",
              census.sigma2_min, census.sigma2_max, census.diag_extreme, census.count_one, census.count_max,
              census.back_to_back, census.first_cycle_load);
  const bool reached = census.d_negative && census.d_zero && census.d_one && census.snr_low && census.snr_high &&
                       census.snr_mid && census.sum_zero && census.sum_max && census.evm_low && census.evm_high &&
                       census.evm_mid && census.sigma2_min && census.sigma2_max && census.diag_extreme &&
                       census.count_one && census.count_max && census.back_to_back && census.first_cycle_load &&
                       std::all_of(census.mods.begin(), census.mods.end(), [](int n) { return n > 0; });
  if (!reached) {
    bench.fail("the stimulus missed a corner case listed above");
    failed++;
  }
#if VM_COVERAGE
  if (const char* arg = Verilated::commandArgsPlusMatch("coverage=")) {
    if (*arg) VerilatedCov::write(arg + 10);
  }
#endif
  if (failed || bench.errors()) {
    std::printf("test-qual: FAIL (%d errors)\n", bench.errors());
    return 1;
  }
  std::printf("test-qual: PASS\n");
  return 0;
}
