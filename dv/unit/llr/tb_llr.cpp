// Testbench for hx_llr and hx_out: synthetic candidate lists against the model.
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_llr_top.h"
#include "hx_model.h"
#include "tb_rng.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

using hx::Words;

constexpr uint64_t kSeed = 20261220;
constexpr int kMaxReported = 20;
constexpr int kLlrLatency = 5;
constexpr int kHardLatency = 4;  // final record to hard decisions
constexpr int kOutLatency = 2;
constexpr int kDescLead = 2;  // cycles from a BcDesc beat to the first record of its slot
constexpr uint64_t kTimeout = 2000000;
constexpr int kStatusBeat = -1;  // ExpectedBeat::vector of a status beat
constexpr int kReportBeat = -2;  // and of a report beat
constexpr int kLaDepth = 64;  // bundles in the L_A FIFO
constexpr int kLaPopDelay = 2;  // final record to the cycle its L_A entry is freed

// PORT ACCESS
template <std::size_t N>
void put(VlWide<N>& port, const Words& words) {
  for (std::size_t i = 0; i < N; ++i) port[i] = i < words.size() ? words[i] : 0;
}
void put(QData& port, const Words& words) { port = hx::to_u64(words); }
void put(IData& port, const Words& words) { port = words.empty() ? 0 : words[0]; }

template <std::size_t N>
Words get(const VlWide<N>& port) {
  Words words(N);
  for (std::size_t i = 0; i < N; ++i) words[i] = port[i];
  return words;
}
Words get(QData value) { return hx::from_u64(value, 64); }

// INDEPENDENT REFERENCE
// The LLR arithmetic of doc/llr.rst, written around the hard decision and
// its counter-hypotheses, as a cross-check of the model.
constexpr int64_t kEnergyRecip[5] = {8388608, 1677722, 399458, 98690, 24600};

int64_t floor_divide(int64_t numerator, int64_t denominator) {
  const int64_t quotient = numerator / denominator;
  return (numerator % denominator != 0 && numerator < 0) ? quotient - 1 : quotient;
}

// metric cases reached by the stimulus
struct MetricCensus {
  int negative = 0;
  int negative_decisions = 0;  // negative hard decisions that a floor at zero would tie
  int saturated = 0;
};
MetricCensus census;

// extrinsic cases reached by the stimulus
struct PriorCensus {
  int extrinsic_values = 0;  // positions with both bit values in an extrinsic bundle
  int extrinsic_single = 0;  // positions with one value, given the clip value
  int extreme_priors = 0;  // L_A of +127 or -127 on a position with both values
  int against_decision = 0;  // extrinsic sign opposite to the hard decision
  int saturated = 0;  // extrinsic value at +127 or -127
  int posterior_saturated = 0;  // L_APP saturated where the extrinsic value is not
  int zero_prior_half = 0;  // zero prior on a negative half-code difference
};
PriorCensus prior_census;

struct RefCandidate {
  int64_t z = 0;
  std::vector<int> label;  // by output position
};

// With the prior and extrinsic options, a position with both bit values gives
// the minima difference less 16 L_A, its magnitude rounded half up and
// saturated once.
std::vector<hx::LlrVec> reference_llr(const hx::SlotDesc& desc, const std::vector<hx::Record>& records,
                                      const hx::Bundle& bundle, const hx::BundleLa& la) {
  const bool extrinsic = desc.prior && desc.extrinsic;
  const int n = desc.streams;
  const int levels = 2 * n;
  int bytes = 0;
  std::vector<int> column_start(n, 0);
  for (int stream = 0; stream < n; ++stream) {
    for (int column = 0; column < n; ++column) {
      if (desc.perm[column] == stream) {
        column_start[column] = bytes;
        bytes += 2 * (desc.mod_det[column] + 1);
      }
    }
  }
  const int64_t factor = int64_t(desc.inv_sigma2) * desc.llr_scale;

  std::vector<hx::LlrVec> out;
  for (int member = 0; member < bundle.members; ++member) {
    const bool last = member == bundle.members - 1;
    std::vector<RefCandidate> list;
    for (const hx::Record& rec : records) {
      if (!(last ? rec.live : ((rec.pass_live >> member) & 1))) continue;
      RefCandidate cand;
      cand.label.assign(bytes, 0);
      int64_t weight = 0;
      for (int column = 0; column < n; ++column) {
        const int bits = desc.mod_det[column] + 1;
        const int pam = 1 << bits;
        for (int axis = 0; axis < 2; ++axis) {
          const int level = 2 * column + axis;
          const int u = rec.path[member * levels + levels - 1 - level] % pam;
          const int64_t symbol = 2 * u - (pam - 1);
          weight += symbol * symbol * kEnergyRecip[desc.mod_det[column]];
          const int gray = u ^ (u >> 1);
          for (int t = 0; t < bits; ++t) {
            cand.label[column_start[column] + axis * bits + t] = (gray >> (bits - 1 - t)) & 1;
          }
        }
      }
      const int64_t ped = last ? rec.ped : rec.pass_ped[member];
      cand.z = std::min<int64_t>(floor_divide(ped * factor - weight * desc.llr_scale, int64_t(1) << 24), (1 << 20) - 1);
      census.negative += cand.z < 0;
      census.saturated += cand.z == (1 << 20) - 1;
      list.push_back(cand);
    }

    hx::LlrVec vec;
    vec.tag = bundle.tag;
    vec.index = uint8_t((bundle.first_index + member) & 63);
    vec.job_end = bundle.job_end && last;
    vec.bytes = uint8_t(bytes);
    if (!list.empty()) {
      std::size_t best = 0;
      for (std::size_t x = 1; x < list.size(); ++x) {
        if (list[x].z < list[best].z) best = x;
      }
      for (std::size_t x = 0; x < list.size(); ++x) {
        if (list[best].z < 0 && x != best && list[x].z > list[best].z && list[x].z < 0) {
          ++census.negative_decisions;
          break;
        }
      }
      for (int k = 0; k < bytes; ++k) {
        const int bit = list[best].label[k];
        bool countered = false;
        int64_t counter = 0;
        for (const RefCandidate& cand : list) {
          if (cand.label[k] != bit && (!countered || cand.z < counter)) {
            counter = cand.z;
            countered = true;
          }
        }
        int magnitude = countered ? int(std::min<int64_t>(127, (counter - list[best].z + 8) >> 4)) : desc.llr_clip;
        vec.llr[k] = int8_t(bit ? -magnitude : magnitude);
        if (!extrinsic) continue;
        if (!countered) {
          ++prior_census.extrinsic_single;
          continue;
        }
        const int prior = la[member * bytes + k];
        const int64_t spread = bit ? list[best].z - counter : counter - list[best].z;  // M1 - M0
        const int64_t difference = spread - 16 * prior;
        const int64_t rounded = std::min<int64_t>(127, ((difference < 0 ? -difference : difference) + 8) >> 4);
        const int64_t value = difference < 0 ? -rounded : rounded;
        ++prior_census.extrinsic_values;
        prior_census.extreme_priors += prior == 127 || prior == -127;
        prior_census.against_decision += bit ? value > 0 : value < 0;
        prior_census.saturated += value == 127 || value == -127;
        prior_census.posterior_saturated += magnitude == 127 && value != 127 && value != -127;
        prior_census.zero_prior_half += prior == 0 && spread < 0 && (-spread) % 16 == 8;
        vec.llr[k] = int8_t(value);
      }
    }
    out.push_back(vec);
  }
  return out;
}

// Hard decisions of doc/quality.rst: for each member the path positions of the
// record whose candidate has the least z, the lower record index winning a
// tie, and zero above members * levels.
hx::HardDec reference_hard(const hx::SlotDesc& desc, const std::vector<hx::Record>& records,
                           const hx::Bundle& bundle) {
  const int n = desc.streams;
  const int levels = 2 * n;
  const int64_t factor = int64_t(desc.inv_sigma2) * desc.llr_scale;
  hx::HardDec hard;
  hard.slot = bundle.slot;
  hard.tag = bundle.tag;
  hard.first_index = bundle.first_index;
  hard.members = bundle.members;
  hard.levels = bundle.levels;
  hard.job_end = bundle.job_end;
  hard.report = desc.report;
  for (int member = 0; member < bundle.members; ++member) {
    const bool last = member == bundle.members - 1;
    int best = -1;
    int64_t best_z = 0;
    for (int x = 0; x < int(records.size()); ++x) {
      const hx::Record& rec = records[x];
      if (!(last ? rec.live : ((rec.pass_live >> member) & 1))) continue;
      int64_t weight = 0;
      for (int column = 0; column < n; ++column) {
        const int pam = 2 << desc.mod_det[column];
        for (int axis = 0; axis < 2; ++axis) {
          const int64_t symbol = 2 * (rec.path[member * levels + levels - 1 - (2 * column + axis)] % pam) - (pam - 1);
          weight += symbol * symbol * kEnergyRecip[desc.mod_det[column]];
        }
      }
      const int64_t ped = last ? rec.ped : rec.pass_ped[member];
      const int64_t z =
          std::min<int64_t>(floor_divide(ped * factor - weight * desc.llr_scale, int64_t(1) << 24), (1 << 20) - 1);
      if (best < 0 || z < best_z) {
        best = x;
        best_z = z;
      }
    }
    if (best < 0) continue;
    for (int e = member * levels; e < (member + 1) * levels; ++e) hard.path[e] = records[best].path[e];
  }
  return hard;
}

// STIMULUS
struct BundleItem {
  int job = 0;
  hx::Bundle bnd;
  std::vector<hx::Record> records;
  hx::HardDec hard;  // expected, slot filled in when the bundle is driven
  hx::BundleLa la{};  // pushed for a prior bundle
  bool zero_la = false;
  int64_t pushed_at = -1;
};

struct Job {
  bool rejected = false;
  hx::SlotDesc desc;
  hx::Eoj eoj;
  hx::Report report;  // offered when eoj.report is set
  int slot = -1;
  int64_t loaded_at = -1;  // cycle of the BcDesc beat
  int64_t report_at = -1;  // first cycle the report is at the queue head
  bool done = false;
};

enum class PedMode { kModerate, kWide, kNegative, kSaturate, kRaw };

// a priori LLRs of a prior bundle: uniform, mostly +-127, against the sign of
// the bundle's a posteriori LLRs, all zero, or small
enum class LaMode { kRandom, kExtreme, kContradict, kZero, kSmall };

Words la_words(const hx::BundleLa& la) {
  Words words(hx::kMaxBits / 4, 0);
  for (int k = 0; k < hx::kMaxBits; ++k) words[k / 4] |= uint32_t(uint8_t(la[k])) << (8 * (k % 4));
  return words;
}

struct ExpectedVector {
  hx::LlrVec vec;
  bool bundle_head = false;
  int bundle = 0;
};

struct ExpectedBeat {
  hx::OutBeat beat;
  bool packet_head = false;
  int vector = kStatusBeat;  // serial of the vector, or a beat kind
  hx::Eoj eoj;
};

// report beat of interface.rst: byte k is SNR_k, byte 8 + k is EVM_k
hx::OutBeat report_beat(const hx::Report& report) {
  hx::OutBeat beat;
  for (int k = 0; k < 8; ++k) {
    beat.tdata[k / 4] |= uint32_t(report.snr[k]) << (8 * (k % 4));
    beat.tdata[2 + k / 4] |= uint32_t(report.evm[k]) << (8 * (k % 4));
  }
  beat.tkeep = 0xFFFF;
  beat.tlast = true;
  beat.tuser = uint16_t(0x8000 | report.tag);
  return beat;
}

class Bench {
 public:
  Bench()
      : context_(new VerilatedContext),
        dut_(new Vtb_llr_top(context_.get())),
        rng_(kSeed),
        report_rng_(kSeed + 1),
        prior_rng_(kSeed + 2) {
    context_->fatalOnError(true);
    dut_->clk = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    reset(3);
  }
  ~Bench() { dut_->final(); }

  int errors() const { return errors_; }

  // coverage builds leave coverage.dat in the working folder
  void write_coverage() {
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
  }

  void fail(const std::string& message) {
    ++errors_;
    if (errors_ <= kMaxReported) std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle_, message.c_str());
  }

  // SCENARIO SETTINGS
  double ready_chance = 1.0;
  double start_chance = 1.0;
  double bcast_noise = 0.3;
  double eoj_early = 1.0;  // chance that a record is offered before its vectors are out
  int fixed_interval = 0;  // cycles between bundle starts when non-zero
  bool exact_timing = false;
  // The report choices draw from their own generator, so the stimulus of the
  // other settings is the same with reports on or off.
  double report_share = 0.0;  // accepted jobs that take a report
  int report_delay = 12;  // at most this many cycles from the last hard decisions to the report
  double late_chance = 0.0;  // a report far later than that
  double qual_room_chance = 1.0;
  // The a priori LLRs and their pushes draw from a generator of their own too.
  // A prior bundle is pushed ahead of its first record, and at most la_lead
  // pushed bundles wait to start.
  int la_lead = 6;
  double push_chance = 0.7;

  // JOBS
  hx::SlotDesc random_desc(int streams, int mod) {
    hx::SlotDesc desc;
    desc.tag = 0;
    desc.streams = uint8_t(streams);
    desc.antennas = 8;
    std::vector<int> order(streams);
    for (int i = 0; i < streams; ++i) order[i] = i;
    for (int i = streams - 1; i > 0; --i) std::swap(order[i], order[rng_.range(0, i)]);
    for (int i = 0; i < 8; ++i) {
      desc.perm[i] = uint8_t(i < streams ? order[i] : i);
      desc.mod_det[i] = uint8_t(i < streams ? (mod < 0 ? rng_.range(0, 4) : mod) : rng_.range(0, 4));
    }
    int exponent = rng_.range(4, 23);
    desc.inv_sigma2 = uint32_t(std::min<uint64_t>((1ull << 24) - 1, (1ull << exponent) + rng_.next() % (1ull << exponent)));
    desc.sigma2 = uint32_t(rng_.next() & 0xFFFFFF);
    desc.llr_scale = uint8_t(rng_.chance(0.05) ? 0 : rng_.range(1, 255));
    desc.llr_clip = uint8_t(rng_.range(0, 127));
    desc.ltv = uint32_t(rng_.next() & 0xFFFFFF);  // fields hx_llr ignores
    desc.k_fixed = uint8_t(rng_.range(1, 16));
    return desc;
  }

  void add_rejected_job() {
    Job job;
    job.rejected = true;
    job.eoj.tag = next_tag_++;
    job.eoj.status = uint8_t(rng_.range(3, 7));
    job.eoj.set = uint8_t(rng_.range(0, 7));
    job.eoj.group = uint16_t(rng_.next());
    job.eoj.declared = uint8_t(rng_.range(0, 64));
    job.eoj.delivered = 0;
    job.eoj.sigma2_clamped = rng_.chance(0.5);
    jobs_.push_back(job);
    expect_status(int(jobs_.size()) - 1);
  }

  void add_job(const hx::SlotDesc& base, int vectors, int max_records, PedMode mode, LaMode la_mode = LaMode::kRandom) {
    Job job;
    job.desc = base;
    job.eoj.tag = next_tag_++;
    job.desc.tag = job.eoj.tag;
    job.eoj.delivered = uint8_t(vectors);
    job.eoj.declared = uint8_t(rng_.chance(0.8) ? vectors : rng_.range(vectors, 64));
    job.eoj.status = job.eoj.declared == vectors ? hx::kStOk : hx::kStTruncated;
    job.eoj.set = uint8_t(rng_.range(0, 7));
    job.eoj.group = uint16_t(rng_.next());
    job.eoj.holds_ref = true;
    job.eoj.sigma2_clamped = rng_.chance(0.2);
    if (report_share > 0.0 && report_rng_.chance(report_share)) {
      job.eoj.report = true;
      job.desc.report = true;
      job.report.tag = job.eoj.tag;
      for (int k = 0; k < 8; ++k) {
        job.report.snr[k] = uint8_t(report_rng_.next());
        job.report.evm[k] = uint8_t(report_rng_.next());
      }
      ++report_jobs;
    }
    jobs_.push_back(job);
    const int index = int(jobs_.size()) - 1;

    const int full = hx::bundle_members(base.streams);
    for (int first = 0; first < vectors; first += full) {
      BundleItem item;
      item.job = index;
      item.bnd.tag = job.eoj.tag;
      item.bnd.first_index = uint8_t(first);
      item.bnd.members = uint8_t(std::min(full, vectors - first));
      item.bnd.levels = uint8_t(2 * base.streams);
      item.bnd.job_end = first + item.bnd.members == vectors;
      const int count = max_records < 0 ? -max_records : rng_.range(1, max_records);
      item.records = random_records(job.desc, item.bnd.members, count, mode);
      item.bnd.prior = job.desc.prior;
      if (job.desc.prior) {
        item.la = random_la(job.desc, item.bnd, item.records, la_mode);
        item.zero_la = la_mode == LaMode::kZero;
      }
      bundles_.push_back(item);
      expect_bundle(bundles_.size() - 1);
    }
    expect_status(index);
  }

  // RUN
  bool idle() const {
    return next_bundle_ >= bundles_.size() && !in_bundle_ && expected_beats_.empty() && next_eoj_ >= jobs_.size() &&
           expected_hards_.empty() && report_queue_.empty();
  }

  void run_until_idle() {
    uint64_t start = cycle_;
    while (!idle()) {
      step();
      if (cycle_ - start > kTimeout) {
        fail("time-out with work left");
        return;
      }
    }
    for (int i = 0; i < 8; ++i) step();
  }

  void reset(int cycles) {
    dut_->rst_ni = 0;
    for (int i = 0; i < cycles; ++i) {
      drive_idle();
      dut_->clk = 0;
      dut_->eval();
      check_quiet();
      dut_->clk = 1;
      dut_->eval();
      ++cycle_;
    }
    dut_->rst_ni = 1;
    in_bundle_ = false;
    room_prev_ = false;
    qual_room_prev_ = false;
    report_next_ = false;
    status_due_ = false;
    eoj_offered_ = false;
    slot_busy_.assign(8, -1);
    first_after_reset_ = true;
    la_count_ = 0;
    la_pops_.clear();
  }

  // Drops everything in flight and resets the design in the middle of traffic.
  void reset_in_traffic(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
    reset(3);
    bundles_.clear();
    jobs_.clear();
    expected_vectors_.clear();
    expected_beats_.clear();
    next_bundle_ = 0;
    next_eoj_ = 0;
    next_load_ = 0;
    bundle_last_cycle_.clear();
    vector_take_cycle_.clear();
    expected_hards_.clear();
    report_queue_.clear();
    last_report_at_ = 0;
    vector_serial_ = 0;
    head_stamped_ = false;
    beat_stamped_ = false;
    held_ = false;
    next_push_ = 0;
    la_pushed_ = 0;
    la_started_ = 0;
  }

  int refused_starts = 0;
  int la_waits = 0;  // starts held back because the bundle's L_A was not pushed yet
  int la_full_waits = 0;  // pushes held back by a full L_A FIFO
  int la_count_max = 0;
  int prior_bundles = 0;
  int extrinsic_bundles = 0;
  int zero_prior_ups = 0;  // extrinsic values that differ from L_APP with zero priors
  int llr_latency_max = 0;
  int llr_latency_min = 1 << 30;
  int out_latency_max = 0;
  int vectors_checked = 0;
  int statuses_checked = 0;
  int hards_checked = 0;
  int reports_checked = 0;
  int report_jobs = 0;
  int late_reports = 0;
  int model_disagreements = 0;
  int room_starts = 0;  // bundle starts while the quality unit's room toggled

 private:
  std::vector<hx::Record> random_records(const hx::SlotDesc& desc, int members, int count, PedMode mode) {
    const int n = desc.streams;
    const int levels = 2 * n;
    std::vector<int> live_count(members);
    for (int m = 0; m < members; ++m) live_count[m] = rng_.range(1, count);
    live_count[rng_.range(0, members - 1)] = count;
    const int64_t factor = int64_t(desc.inv_sigma2) * desc.llr_scale;

    std::vector<hx::Record> records(count);
    for (int x = 0; x < count; ++x) {
      hx::Record& rec = records[x];
      for (int e = 0; e < hx::kMaxLevels; ++e) rec.path[e] = uint8_t(rng_.range(0, 31));
      for (int m = 0; m < members; ++m) {
        for (int column = 0; column < n; ++column) {
          const int pam = 2 << desc.mod_det[column];
          for (int axis = 0; axis < 2; ++axis) {
            rec.path[m * levels + levels - 1 - (2 * column + axis)] = uint8_t(rng_.range(0, pam - 1));
          }
        }
        const bool present = x < live_count[m];
        uint32_t ped = random_ped(desc, rec, m, factor, mode);
        if (m == members - 1) {
          rec.live = present;
          rec.ped = present ? ped : 0;
        } else {
          rec.pass_live |= uint8_t(present ? 1u << m : 0u);
          rec.pass_ped[m] = present ? ped : 0;
        }
      }
      for (int m = members; m < 8; ++m) rec.pass_ped[m] = uint32_t(rng_.next() & 0xFFFFFF);
      for (int e = 0; e < hx::kMaxLevels; ++e) rec.res[e] = 0;
    }
    return records;
  }

  uint32_t random_ped(const hx::SlotDesc& desc, const hx::Record& rec, int member, int64_t factor, PedMode mode) {
    const int n = desc.streams;
    const int levels = 2 * n;
    int64_t weight = 0;
    for (int column = 0; column < n; ++column) {
      const int pam = 2 << desc.mod_det[column];
      for (int axis = 0; axis < 2; ++axis) {
        const int64_t symbol = 2 * rec.path[member * levels + levels - 1 - (2 * column + axis)] - (pam - 1);
        weight += symbol * symbol * kEnergyRecip[desc.mod_det[column]];
      }
    }
    const int64_t bias = weight * desc.llr_scale;
    int64_t target;
    switch (mode) {
      case PedMode::kModerate: target = rng_.range(0, 3000); break;
      case PedMode::kWide: target = rng_.range(0, 40000); break;
      case PedMode::kNegative: target = -rng_.range(0, 3000); break;
      case PedMode::kSaturate: target = int64_t(rng_.range(1 << 19, 1 << 22)); break;
      default: return uint32_t(rng_.next() & 0xFFFFFF);
    }
    if (factor == 0) return uint32_t(rng_.next() & 0xFFFFFF);
    int64_t ped = (target * (int64_t(1) << 24) + bias) / factor + rng_.range(0, 3);
    return uint32_t(std::clamp<int64_t>(ped, 0, (1 << 24) - 1));
  }

  hx::BundleLa random_la(const hx::SlotDesc& desc, const hx::Bundle& bnd, const std::vector<hx::Record>& records,
                         LaMode mode) {
    int bytes = 0;
    for (int column = 0; column < desc.streams; ++column) bytes += 2 * (desc.mod_det[column] + 1);
    hx::SlotDesc posterior_desc = desc;
    posterior_desc.extrinsic = false;
    const std::vector<hx::LlrVec> posterior = hx::llr(posterior_desc, records, bnd);
    hx::BundleLa la{};
    for (int m = 0; m < bnd.members; ++m) {
      for (int k = 0; k < bytes; ++k) {
        int value = 0;
        switch (mode) {
          case LaMode::kRandom: value = prior_rng_.range(-127, 127); break;
          case LaMode::kExtreme:
            value = prior_rng_.chance(0.7) ? (prior_rng_.chance(0.5) ? 127 : -127) : prior_rng_.range(-127, 127);
            break;
          case LaMode::kContradict: {
            const int magnitude = prior_rng_.chance(0.3) ? 127 : prior_rng_.range(20, 127);
            value = posterior[m].llr[k] > 0 ? -magnitude : magnitude;
            break;
          }
          case LaMode::kZero: value = 0; break;
          default: value = prior_rng_.range(-8, 8); break;
        }
        la[m * bytes + k] = int8_t(value);
      }
    }
    // entries past the bundle's vectors are zero from rotation, but must be ignored anyway
    if (mode != LaMode::kZero && prior_rng_.chance(0.5)) {
      for (int k = bnd.members * bytes; k < hx::kMaxBits; ++k) la[k] = int8_t(prior_rng_.range(-127, 127));
    }
    return la;
  }

  void expect_bundle(std::size_t index) {
    const BundleItem& item = bundles_[index];
    const hx::SlotDesc& desc = jobs_[item.job].desc;
    const bool prior = item.bnd.prior;
    std::vector<hx::LlrVec> model =
        prior ? hx::llr(desc, item.records, item.bnd, item.la) : hx::llr(desc, item.records, item.bnd);
    std::vector<hx::LlrVec> reference = reference_llr(desc, item.records, item.bnd, prior ? item.la : hx::BundleLa{});
    prior_bundles += prior;
    extrinsic_bundles += prior && desc.extrinsic;
    if (prior && desc.extrinsic && item.zero_la) {
      // With every prior zero the extrinsic value is L_APP, also on a negative
      // difference of an odd number of half codes.
      hx::SlotDesc plain = desc;
      plain.prior = false;
      plain.extrinsic = false;
      std::vector<hx::LlrVec> posterior = hx::llr(plain, item.records, item.bnd);
      for (std::size_t m = 0; m < model.size() && m < posterior.size(); ++m) {
        for (int k = 0; k < hx::kMaxBits; ++k) {
          const int step = model[m].llr[k] - posterior[m].llr[k];
          zero_prior_ups += step != 0;
          if (step != 0) {
            fail("extrinsic LLR with zero priors " + std::to_string(step) + " codes from L_APP on bundle " +
                 std::to_string(index));
          }
        }
      }
    }
    if (!(model == reference)) {
      ++model_disagreements;
      std::string text = "model and the doc/llr.rst reference disagree on bundle " + std::to_string(index);
      for (std::size_t m = 0; m < model.size() && m < reference.size(); ++m) {
        for (int k = 0; k < hx::kMaxBits; ++k) {
          if (model[m].llr[k] != reference[m].llr[k]) {
            text += ": member " + std::to_string(m) + " position " + std::to_string(k) + " model " +
                    std::to_string(model[m].llr[k]) + " reference " + std::to_string(reference[m].llr[k]);
            m = model.size();
            break;
          }
        }
      }
      fail(text);
    }
    hx::HardDec hard = reference_hard(desc, item.records, item.bnd);
    if (!(hard == hx::hard_dec(desc, item.records, item.bnd))) {
      ++model_disagreements;
      fail("model and the doc/quality.rst reference disagree on the hard decisions of bundle " + std::to_string(index));
    }
    bundles_[index].hard = hard;
    expected_hards_.push_back(int(index));
    for (std::size_t m = 0; m < model.size(); ++m) {
      ExpectedVector expected;
      expected.vec = model[m];
      expected.bundle_head = m == 0;
      expected.bundle = int(index);
      expected_vectors_.push_back(expected);
      std::vector<hx::OutBeat> beats = hx::vector_beats(model[m]);
      for (std::size_t j = 0; j < beats.size(); ++j) {
        ExpectedBeat beat;
        beat.beat = beats[j];
        beat.packet_head = j == 0;
        beat.vector = vector_serial_;
        expected_beats_.push_back(beat);
      }
      ++vector_serial_;
    }
  }

  void expect_status(int job) {
    ExpectedBeat beat;
    beat.beat = hx::status_beat(jobs_[job].eoj);
    beat.packet_head = true;
    beat.eoj = jobs_[job].eoj;
    expected_beats_.push_back(beat);
    if (jobs_[job].eoj.report) {
      ExpectedBeat report;
      report.beat = report_beat(jobs_[job].report);
      report.packet_head = true;
      report.vector = kReportBeat;
      report.eoj = jobs_[job].eoj;
      expected_beats_.push_back(report);
    }
  }

  void drive_idle() {
    put(dut_->bcast, Words(9, 0));
    dut_->leaf_valid = 0;
    dut_->leaf_first = 0;
    dut_->leaf_last = 0;
    dut_->eoj_valid = 0;
    dut_->m_axis_tready = 0;
    dut_->qual_room = 1;
    dut_->report_valid = 0;
    dut_->la_push = 0;
  }

  void check_quiet() {
    if (dut_->m_axis_tvalid || dut_->leaf_room || dut_->eoj_ready || dut_->llr_ready || dut_->llr_valid ||
        dut_->report_ready || dut_->hard_valid || dut_->la_room) {
      fail("a port is live while rst_ni is low");
    }
  }

  // BROADCAST
  void drive_bcast() {
    hx::Bcast beat;
    // descriptors go out in job order, each into a free slot
    while (next_load_ < jobs_.size() && jobs_[next_load_].rejected) ++next_load_;
    int free_slot = -1;
    for (int s = 0; s < 8; ++s) {
      int candidate = (s + int(next_load_)) % 8;
      if (slot_busy_[candidate] < 0) {
        free_slot = candidate;
        break;
      }
    }
    if (next_load_ < jobs_.size() && free_slot >= 0 && (first_after_reset_ || rng_.chance(0.5))) {
      Job& job = jobs_[next_load_];
      job.slot = free_slot;
      job.loaded_at = int64_t(cycle_);
      slot_busy_[free_slot] = int(next_load_);
      beat.valid = true;
      beat.slot = uint8_t(free_slot);
      beat.kind = hx::kBcDesc;
      Words desc = hx::pack(job.desc);
      for (std::size_t i = 0; i < desc.size(); ++i) beat.payload[i] = desc[i];
      ++next_load_;
    } else {
      // other beats and idle cycles must leave every slot as it is
      beat.valid = rng_.chance(bcast_noise);
      beat.slot = uint8_t(rng_.range(0, 7));
      beat.kind = uint8_t(beat.valid ? rng_.range(1, 2) : 0);
      beat.index = uint8_t(rng_.range(0, 7));
      for (auto& word : beat.payload) word = uint32_t(rng_.next());
    }
    put(dut_->bcast, hx::pack(beat));
  }

  // LEAF RECORDS
  void drive_leaf() {
    dut_->leaf_valid = 0;
    dut_->leaf_first = 0;
    dut_->leaf_last = 0;
    if (!in_bundle_ && next_bundle_ < bundles_.size()) {
      const BundleItem& item = bundles_[next_bundle_];
      const Job& job = jobs_[item.job];
      bool ready = job.loaded_at >= 0 && int64_t(cycle_) >= job.loaded_at + kDescLead;
      if (ready && item.bnd.prior && (item.pushed_at < 0 || item.pushed_at >= int64_t(cycle_))) {
        ready = false;
        ++la_waits;
      }
      bool want = ready && (fixed_interval ? int64_t(cycle_) >= last_start_ + fixed_interval : rng_.chance(start_chance));
      if (want && !room_prev_) {
        if (fixed_interval && bundles_started_ > 0) ++refused_starts;
      }
      if (want && room_prev_) {
        if (!qual_room_prev_) fail("bundle started after a cycle without the quality unit's room");
        if (qual_room_chance < 1.0) ++room_starts;
        in_bundle_ = true;
        record_ = 0;
        la_started_ += item.bnd.prior;
        last_start_ = int64_t(cycle_);
        ++bundles_started_;
      }
    }
    if (in_bundle_) {
      BundleItem& item = bundles_[next_bundle_];
      hx::Bundle bnd = item.bnd;
      bnd.slot = uint8_t(jobs_[item.job].slot);
      dut_->leaf_valid = 1;
      dut_->leaf_first = record_ == 0;
      dut_->leaf_last = record_ + 1 == item.records.size();
      put(dut_->leaf_rec, hx::pack(item.records[record_]));
      put(dut_->leaf_bnd, hx::pack(bnd));
      if (dut_->leaf_last) {
        bundle_last_cycle_.push_back(int64_t(cycle_));
        if (bnd.prior) la_pops_.push_back(int64_t(cycle_) + kLaPopDelay);
        in_bundle_ = false;
        ++next_bundle_;
      } else {
        ++record_;
      }
    } else {
      // a stale record on the bus must be ignored
      hx::Record junk;
      junk.ped = uint32_t(rng_.next() & 0xFFFFFF);
      junk.live = true;
      put(dut_->leaf_rec, hx::pack(junk));
    }
  }

  // L_A FIFO
  // Pushes go in bundle order, as the tree takes prior roots, and only while
  // la_room_o is high. The bench counts the entries itself: a push frees no
  // room until the bundle's final record has been two cycles on the inputs.
  void drive_la() {
    while (!la_pops_.empty() && la_pops_.front() < int64_t(cycle_)) {
      la_pops_.pop_front();
      --la_count_;
    }
    const bool room = !first_after_reset_ && la_count_ < kLaDepth;
    if (bool(dut_->la_room) != room) {
      fail(std::string("la_room_o is ") + (dut_->la_room ? "high" : "low") + " with " + std::to_string(la_count_) +
           " entries held");
    }
    la_count_max = std::max(la_count_max, la_count_);
    dut_->la_push = 0;
    hx::BundleLa junk{};
    for (auto& value : junk) value = int8_t(prior_rng_.next());
    put(dut_->la, la_words(junk));
    while (next_push_ < bundles_.size() && !bundles_[next_push_].bnd.prior) ++next_push_;
    if (next_push_ >= bundles_.size() || la_pushed_ - la_started_ >= la_lead) return;
    if (!dut_->la_room) {
      la_full_waits += la_count_ == kLaDepth;
      return;
    }
    if (!prior_rng_.chance(push_chance)) return;
    BundleItem& item = bundles_[next_push_];
    dut_->la_push = 1;
    put(dut_->la, la_words(item.la));
    item.pushed_at = int64_t(cycle_);
    ++next_push_;
    ++la_pushed_;
    ++la_count_;
  }

  // END-OF-JOB QUEUE
  void drive_eoj() {
    if (!eoj_offered_ && next_eoj_ < jobs_.size()) {
      const Job& job = jobs_[next_eoj_];
      bool vectors_out = true;
      for (const ExpectedBeat& beat : expected_beats_) {
        if (beat.vector >= 0 && beat.beat.tuser % 256 == job.eoj.tag) {
          vectors_out = false;
          break;
        }
      }
      if (first_after_reset_ || vectors_out || rng_.chance(eoj_early)) eoj_offered_ = true;
    }
    dut_->eoj_valid = eoj_offered_;
    if (next_eoj_ < jobs_.size()) put(dut_->eoj, hx::pack(jobs_[next_eoj_].eoj));
  }

  // REPORT QUEUE
  // In order and first-word-fall-through, as the quality unit's queue. A report
  // is queued once its job's last hard decisions have been seen.
  void drive_report() {
    dut_->report_valid = 0;
    if (!report_queue_.empty() && int64_t(cycle_) >= jobs_[report_queue_.front()].report_at) {
      dut_->report_valid = 1;
      put(dut_->report, hx::pack(jobs_[report_queue_.front()].report));
    } else {
      // stale report contents on the bus must be ignored
      hx::Report junk;
      junk.tag = uint8_t(report_rng_.next());
      for (auto& code : junk.snr) code = uint8_t(report_rng_.next());
      put(dut_->report, hx::pack(junk));
    }
  }

  void queue_report(int job) {
    int delay = report_rng_.range(0, report_delay);
    if (report_rng_.chance(late_chance)) {
      delay = report_rng_.range(150, 500);
      ++late_reports;
    }
    last_report_at_ = std::max<int64_t>(last_report_at_, int64_t(cycle_) + 1 + delay);
    jobs_[job].report_at = last_report_at_;
    report_queue_.push_back(job);
  }

  void check_hard() {
    if (!expected_hards_.empty()) {
      const int index = expected_hards_.front();
      const int64_t due = index < int(bundle_last_cycle_.size()) ? bundle_last_cycle_[index] + kHardLatency : -1;
      if (due >= 0 && int64_t(cycle_) > due) {
        fail("no hard decisions for bundle " + std::to_string(index) + " at cycle " + std::to_string(due));
        expected_hards_.pop_front();
        return;
      }
    }
    if (!dut_->hard_valid) return;
    if (expected_hards_.empty()) {
      fail("hard decisions that were not expected");
      return;
    }
    const int index = expected_hards_.front();
    expected_hards_.pop_front();
    const BundleItem& item = bundles_[index];
    hx::HardDec expected = item.hard;
    expected.slot = uint8_t(jobs_[item.job].slot);
    hx::HardDec hard = hx::unpack_as<hx::HardDec>(get(dut_->hard));
    if (int64_t(cycle_) != bundle_last_cycle_[index] + kHardLatency) {
      fail("hard decisions of bundle " + std::to_string(index) + " " +
           std::to_string(int64_t(cycle_) - bundle_last_cycle_[index]) + " cycles after the final record");
    }
    if (!(hard == expected)) {
      std::string text = "hard decisions differ on bundle " + std::to_string(index);
      for (int e = 0; e < hx::kMaxLevels; ++e) {
        if (hard.path[e] != expected.path[e]) {
          text += ": position " + std::to_string(e) + " got " + std::to_string(hard.path[e]) + " expected " +
                  std::to_string(expected.path[e]);
          break;
        }
      }
      if (hard.tag != expected.tag || hard.slot != expected.slot || hard.members != expected.members ||
          hard.levels != expected.levels || hard.first_index != expected.first_index ||
          hard.job_end != expected.job_end || hard.report != expected.report) {
        text += " (sideband differs)";
      }
      fail(text);
    }
    ++hards_checked;
    if (item.bnd.job_end && jobs_[item.job].eoj.report) queue_report(item.job);
  }

  // A status beat is loaded in the first cycle that it is due: its record is
  // offered, every vector beat ahead of it is loaded, the output register is
  // free and, for a report job, the report is at the queue head.
  void check_status_due() {
    if (status_due_ && !(dut_->m_axis_tvalid && (dut_->m_axis_tuser & 0x4000) &&
                         (dut_->m_axis_tuser & 0xFF) == status_due_tag_)) {
      fail("status beat of tag " + std::to_string(status_due_tag_) + " not sent in the cycle it was due");
    }
    if (report_next_ && !(dut_->m_axis_tvalid && (dut_->m_axis_tuser & 0x8000))) {
      fail("report beat not loaded in the cycle its status beat was accepted");
    }
    status_due_ = false;
    if (first_after_reset_ || !dut_->eoj_valid) return;
    std::size_t next = 0;
    if (dut_->m_axis_tvalid) {
      if (!dut_->m_axis_tready) return;
      next = 1;
    }
    if (next >= expected_beats_.size() || expected_beats_[next].vector != kStatusBeat) return;
    const hx::Eoj& eoj = expected_beats_[next].eoj;
    if (eoj.report && !dut_->report_valid) return;
    status_due_ = true;
    status_due_tag_ = eoj.tag;
  }

  // ONE CYCLE
  void step() {
    drive_la();
    drive_bcast();
    drive_leaf();
    drive_eoj();
    drive_report();
    dut_->m_axis_tready = rng_.chance(ready_chance);
    dut_->qual_room = qual_room_chance >= 1.0 || report_rng_.chance(qual_room_chance);
    dut_->clk = 0;
    dut_->eval();

    if (first_after_reset_) {
      if (dut_->eoj_ready || dut_->llr_ready || dut_->leaf_room || dut_->report_ready || dut_->la_room) {
        fail("a port is live in the first cycle after reset");
      }
    }
    if (dut_->leaf_room && !dut_->qual_room) fail("leaf room without the quality unit's room");
    if (dut_->report_ready && !dut_->report_valid) fail("report popped while none was offered");

    check_status_due();
    first_after_reset_ = false;
    check_hard();
    check_llr_port();
    check_m_axis();
    if (dut_->eoj_valid && dut_->eoj_ready) {
      eoj_offered_ = false;
      ++next_eoj_;
    }
    if (dut_->report_valid && dut_->report_ready) report_queue_.pop_front();
    room_prev_ = dut_->leaf_room;
    qual_room_prev_ = dut_->qual_room;

    dut_->clk = 1;
    dut_->eval();
    ++cycle_;
  }

  void check_llr_port() {
    if (!dut_->llr_valid) return;
    hx::LlrVec vec = hx::unpack_as<hx::LlrVec>(get(dut_->llr));
    if (expected_vectors_.empty()) {
      fail("hx_llr offered a vector that was not expected");
      return;
    }
    ExpectedVector& head = expected_vectors_.front();
    if (head.bundle_head && !head_stamped_) {
      head_stamped_ = true;
      int64_t latency = int64_t(cycle_) - bundle_last_cycle_[head.bundle];
      llr_latency_max = std::max<int>(llr_latency_max, int(latency));
      llr_latency_min = std::min<int>(llr_latency_min, int(latency));
      if (latency < kLlrLatency) fail("vector offered " + std::to_string(latency) + " cycles after the last record");
      if (exact_timing && latency != kLlrLatency) {
        fail("vector offered " + std::to_string(latency) + " cycles after the last record, expected " + std::to_string(kLlrLatency));
      }
    }
    if (!dut_->llr_ready) return;
    if (!(vec == head.vec)) {
      std::string text = "LLR vector differs: tag " + std::to_string(vec.tag) + " index " + std::to_string(vec.index);
      for (int k = 0; k < hx::kMaxBits; ++k) {
        if (vec.llr[k] != head.vec.llr[k]) {
          text += " first at position " + std::to_string(k) + " got " + std::to_string(vec.llr[k]) + " expected " +
                  std::to_string(head.vec.llr[k]);
          break;
        }
      }
      if (vec.bytes != head.vec.bytes || vec.job_end != head.vec.job_end || vec.index != head.vec.index ||
          vec.tag != head.vec.tag) {
        text += " (header fields differ)";
      }
      fail(text);
    }
    ++vectors_checked;
    vector_take_cycle_.push_back(int64_t(cycle_));
    expected_vectors_.pop_front();
    head_stamped_ = false;
  }

  void check_m_axis() {
    hx::Done done = hx::unpack_as<hx::Done>(get(QData(dut_->done)));
    bool accepted = dut_->m_axis_tvalid && dut_->m_axis_tready;
    if (dut_->m_axis_tvalid && !expected_beats_.empty()) {
      ExpectedBeat& head = expected_beats_.front();
      if (head.packet_head && head.vector >= 0 && !beat_stamped_) {
        beat_stamped_ = true;
        if (head.vector < int(vector_take_cycle_.size())) {
          // the packet ahead may still hold the output register
          int64_t start = std::max(vector_take_cycle_[head.vector], last_accept_ + 1 - kOutLatency);
          int64_t latency = int64_t(cycle_) - start;
          out_latency_max = std::max<int>(out_latency_max, int(latency));
          if (exact_timing && latency > kOutLatency) {
            fail("first beat " + std::to_string(latency) + " cycles after its vector was taken");
          }
        }
      }
    }
    if (dut_->m_axis_tvalid && !dut_->m_axis_tready) {
      held_ = true;
      held_data_ = get(dut_->m_axis_tdata);
      held_user_ = dut_->m_axis_tuser;
    } else if (held_ && dut_->m_axis_tvalid) {
      if (get(dut_->m_axis_tdata) != held_data_ || dut_->m_axis_tuser != held_user_) fail("m_axis beat changed while held");
      held_ = false;
    } else if (held_) {
      fail("m_axis_tvalid dropped before the beat was accepted");
      held_ = false;
    }

    report_next_ = false;
    if (!accepted) {
      if (done.valid) fail("done_o without an accepted status beat");
      if (dut_->vec_evt) fail("vec_evt_o without an accepted beat");
      if (dut_->report_evt) fail("report_evt_o without an accepted beat");
      return;
    }
    held_ = false;
    last_accept_ = int64_t(cycle_);
    hx::OutBeat beat;
    Words data = get(dut_->m_axis_tdata);
    for (int i = 0; i < 4; ++i) beat.tdata[i] = data[i];
    beat.tkeep = uint16_t(dut_->m_axis_tkeep);
    beat.tuser = uint16_t(dut_->m_axis_tuser);
    beat.tlast = dut_->m_axis_tlast;
    if (expected_beats_.empty()) {
      fail("unexpected m_axis beat " + hx::describe(beat));
      return;
    }
    ExpectedBeat head = expected_beats_.front();
    expected_beats_.pop_front();
    beat_stamped_ = false;
    if (!(beat == head.beat)) {
      fail("m_axis beat " + hx::describe(beat) + " expected " + hx::describe(head.beat));
    }
    const bool status = head.vector == kStatusBeat;
    const bool report = head.vector == kReportBeat;
    if (bool(dut_->report_evt) != report) fail("report_evt_o wrong");
    if (report) {
      ++reports_checked;
      if (done.valid) fail("done_o with a report beat");
    } else if (status) {
      report_next_ = head.eoj.report;
      ++statuses_checked;
      if (!done.valid || !(done.eoj == head.eoj)) fail("done_o missing or wrong with a status beat");
      for (Job& job : jobs_) {
        if (!job.rejected && !job.done && job.eoj.tag == head.eoj.tag && job.slot >= 0) {
          job.done = true;
          slot_busy_[job.slot] = -1;
          break;
        }
      }
    } else if (done.valid) {
      fail("done_o with a vector beat");
    }
    if (bool(dut_->vec_evt) != (!status && !report && head.beat.tlast)) fail("vec_evt_o wrong");
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_llr_top> dut_;
  tb::Rng rng_;
  tb::Rng report_rng_;
  tb::Rng prior_rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;

  std::vector<Job> jobs_;
  std::vector<BundleItem> bundles_;
  std::deque<ExpectedVector> expected_vectors_;
  std::deque<ExpectedBeat> expected_beats_;
  std::deque<int> expected_hards_;  // bundles in order
  std::deque<int> report_queue_;  // report jobs in order
  int64_t last_report_at_ = 0;
  std::vector<int64_t> bundle_last_cycle_;
  std::vector<int64_t> vector_take_cycle_;
  std::vector<int> slot_busy_ = std::vector<int>(8, -1);
  uint8_t next_tag_ = 0;
  std::size_t next_bundle_ = 0;
  std::size_t next_eoj_ = 0;
  std::size_t next_load_ = 0;
  std::size_t record_ = 0;
  int vector_serial_ = 0;
  bool in_bundle_ = false;
  bool room_prev_ = false;
  bool qual_room_prev_ = false;
  bool report_next_ = false;  // a report job's status beat was accepted in the last cycle
  bool status_due_ = false;  // a status beat was due in the last cycle
  uint8_t status_due_tag_ = 0;
  bool eoj_offered_ = false;
  bool head_stamped_ = false;
  bool beat_stamped_ = false;
  bool first_after_reset_ = false;
  bool held_ = false;
  Words held_data_;
  uint32_t held_user_ = 0;
  int64_t last_start_ = -1000;
  int64_t last_accept_ = -1000;
  int bundles_started_ = 0;
  std::size_t next_push_ = 0;
  int la_pushed_ = 0;
  int la_started_ = 0;
  int la_count_ = 0;  // entries the L_A FIFO holds
  std::deque<int64_t> la_pops_;  // cycles in which held entries are freed
};

int report(const char* name, Bench& bench, int errors_before) {
  int errors = bench.errors() - errors_before;
  std::printf("%-14s %s (%d errors)\n", name, errors ? "FAIL" : "pass", errors);
  return errors;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  int before = 0;

  // every modulation and stream count, light backpressure
  before = bench.errors();
  bench.report_share = 0.3;
  bench.ready_chance = 0.8;
  bench.start_chance = 0.7;
  bench.eoj_early = 0.5;
  for (int mod = 0; mod < 5; ++mod) {
    for (int streams = 1; streams <= 8; ++streams) {
      for (int repeat = 0; repeat < 3; ++repeat) {
        bench.add_job(bench.random_desc(streams, mod), 1 + (repeat * 7 + streams) % 19, 16, PedMode::kModerate);
      }
    }
  }
  for (int i = 0; i < 60; ++i) {
    bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + i % 17, 16, i % 2 ? PedMode::kWide : PedMode::kModerate);
  }
  bench.run_until_idle();
  int failed = report("sweep", bench, before);

  // short lists without counter-hypotheses, saturation, negative metrics
  before = bench.errors();
  for (int i = 0; i < 40; ++i) {
    bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + i % 9, -1, PedMode::kModerate);
    bench.add_job(bench.random_desc(1 + (i + 3) % 8, -1), 1 + i % 5, 3, PedMode::kWide);
    bench.add_job(bench.random_desc(1 + (i + 5) % 8, -1), 1 + i % 6, 16, PedMode::kSaturate);
    bench.add_job(bench.random_desc(1 + (i + 1) % 8, -1), 1 + i % 7, 16, PedMode::kNegative);
    bench.add_job(bench.random_desc(1 + (i + 2) % 8, -1), 1 + i % 4, 16, PedMode::kRaw);
  }
  bench.run_until_idle();
  failed += report("edges", bench, before);

  // status beats for jobs with nothing delivered, between and after jobs with vectors
  before = bench.errors();
  bench.eoj_early = 0.1;
  for (int i = 0; i < 40; ++i) {
    bench.add_rejected_job();
    if (i % 3 == 0) bench.add_rejected_job();
    bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + i % 8, 12, PedMode::kModerate);
  }
  bench.run_until_idle();
  failed += report("status", bench, before);

  // heavy random backpressure on m_axis
  before = bench.errors();
  for (double chance : {0.1, 0.5, 0.9}) {
    bench.ready_chance = chance;
    bench.eoj_early = 0.7;
    bench.start_chance = 1.0;
    for (int i = 0; i < 30; ++i) {
      if (i % 5 == 0) bench.add_rejected_job();
      bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + (i * 5) % 23, 16, PedMode::kWide);
    }
    bench.run_until_idle();
  }
  failed += report("backpressure", bench, before);

  // full rate at K = 10: one bundle every ten cycles must never be refused
  before = bench.errors();
  bench.report_share = 0.0;
  bench.ready_chance = 1.0;
  bench.eoj_early = 1.0;
  bench.bcast_noise = 0.0;
  bench.fixed_interval = 10;
  bench.exact_timing = true;
  for (int streams : {8, 4, 2}) {
    for (int mod : {4, 1}) {
      bench.refused_starts = 0;
      for (int i = 0; i < 6; ++i) {
        hx::SlotDesc desc = bench.random_desc(streams, mod);
        bench.add_job(desc, 16, -10, PedMode::kModerate);
      }
      bench.run_until_idle();
      if (bench.refused_starts > 0) {
        bench.fail(std::to_string(streams) + " streams: " + std::to_string(bench.refused_starts) +
                   " bundle starts refused at one bundle per ten cycles");
      }
    }
  }
  // a bundle of eight members holds its buffer for eight cycles, so its refusals are reported only
  bench.exact_timing = false;
  for (int streams : {1}) {
    bench.refused_starts = 0;
    for (int i = 0; i < 6; ++i) bench.add_job(bench.random_desc(streams, 0), 16, -10, PedMode::kModerate);
    bench.run_until_idle();
    std::printf("rate at %d streams: %d refused starts over %d bundles\n", streams, bench.refused_starts,
                6 * 16 / hx::bundle_members(streams));
  }
  bench.fixed_interval = 0;
  bench.bcast_noise = 0.3;
  bench.report_share = 0.3;
  failed += report("rate", bench, before);

  // reset in the middle of traffic, then traffic again from the first cycle
  before = bench.errors();
  bench.ready_chance = 0.6;
  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < 10; ++i) bench.add_job(bench.random_desc(1 + (i + round) % 8, -1), 8, 16, PedMode::kModerate);
    bench.reset_in_traffic(150 + 97 * round);
    bench.add_rejected_job();
    for (int i = 0; i < 10; ++i) bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + i, 16, PedMode::kModerate);
    bench.run_until_idle();
  }
  failed += report("reset", bench, before);

  // report jobs among others under backpressure, some reports far behind their last vector
  before = bench.errors();
  bench.report_share = 0.6;
  bench.late_chance = 0.15;
  for (double chance : {0.3, 0.8}) {
    bench.ready_chance = chance;
    bench.eoj_early = 0.5;
    bench.start_chance = 0.8;
    for (int i = 0; i < 40; ++i) {
      if (i % 6 == 0) bench.add_rejected_job();
      bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + (i * 7) % 20, 12, PedMode::kWide);
    }
    bench.run_until_idle();
  }
  failed += report("reports", bench, before);

  // m_axis always ready and every job with a late report: each status beat
  // leaves one cycle after its report arrives, and the report beat right after
  before = bench.errors();
  bench.report_share = 1.0;
  bench.late_chance = 1.0;
  bench.ready_chance = 1.0;
  bench.eoj_early = 1.0;
  bench.start_chance = 1.0;
  for (int i = 0; i < 12; ++i) {
    bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + i % 9, 8, PedMode::kModerate);
    if (i % 4 == 1) bench.add_rejected_job();
  }
  bench.run_until_idle();
  bench.late_chance = 0.0;
  bench.report_delay = 0;
  for (int i = 0; i < 20; ++i) bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + i % 5, 8, PedMode::kModerate);
  bench.run_until_idle();
  bench.report_delay = 12;
  failed += report("late reports", bench, before);

  // the quality unit's room toggles at random: no bundle may start without it
  before = bench.errors();
  bench.report_share = 0.5;
  bench.late_chance = 0.05;
  bench.ready_chance = 0.7;
  bench.eoj_early = 0.7;
  bench.qual_room_chance = 0.5;
  for (int i = 0; i < 60; ++i) {
    if (i % 7 == 0) bench.add_rejected_job();
    bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + (i * 3) % 17, 10, PedMode::kModerate);
  }
  bench.run_until_idle();
  bench.qual_room_chance = 1.0;
  failed += report("room", bench, before);

  // A PRIORI LLRS
  auto prior_desc = [&bench](int streams, int mod, bool extrinsic) {
    hx::SlotDesc desc = bench.random_desc(streams, mod);
    desc.prior = true;
    desc.extrinsic = extrinsic;
    return desc;
  };
  const LaMode la_modes[] = {LaMode::kRandom, LaMode::kExtreme, LaMode::kContradict, LaMode::kSmall};

  // every modulation and stream count with both options, alternating with
  // slots without priors and with the extrinsic bit alone
  before = bench.errors();
  bench.report_share = 0.3;
  bench.late_chance = 0.0;
  bench.ready_chance = 0.8;
  bench.start_chance = 0.7;
  bench.eoj_early = 0.5;
  for (int mod = 0; mod < 5; ++mod) {
    for (int streams = 1; streams <= 8; ++streams) {
      for (int option = 0; option < 2; ++option) {
        const int serial = (mod * 8 + streams) * 2 + option;
        bench.add_job(prior_desc(streams, mod, option == 1), 1 + (streams * 3 + mod + option) % 17, 16,
                      serial % 3 ? PedMode::kModerate : PedMode::kWide, la_modes[serial % 4]);
        hx::SlotDesc plain = bench.random_desc(1 + serial % 8, -1);
        plain.extrinsic = serial % 5 == 0;
        bench.add_job(plain, 1 + serial % 9, 12, PedMode::kModerate);
      }
    }
  }
  bench.run_until_idle();
  failed += report("prior sweep", bench, before);

  // one-record and short lists, saturated and negative metrics, extreme,
  // contradicting and zero priors
  before = bench.errors();
  for (int i = 0; i < 30; ++i) {
    bench.add_job(prior_desc(1 + i % 8, -1, true), 1 + i % 9, -1, PedMode::kModerate, la_modes[i % 4]);
    bench.add_job(prior_desc(1 + (i + 3) % 8, -1, i % 2), 1 + i % 5, 3, PedMode::kWide, LaMode::kExtreme);
    bench.add_job(prior_desc(1 + (i + 5) % 8, -1, true), 1 + i % 6, 16, PedMode::kSaturate, LaMode::kContradict);
    bench.add_job(prior_desc(1 + (i + 1) % 8, -1, true), 1 + i % 7, 16, PedMode::kNegative, LaMode::kExtreme);
    bench.add_job(prior_desc(1 + (i + 2) % 8, -1, i % 3 != 0), 1 + i % 4, 16, PedMode::kRaw, LaMode::kRandom);
    bench.add_job(prior_desc(1 + (i + 4) % 8, -1, true), 1 + i % 8, 16, PedMode::kModerate, LaMode::kZero);
    bench.add_job(bench.random_desc(1 + (i + 6) % 8, -1), 1 + i % 3, 8, PedMode::kModerate);
  }
  bench.run_until_idle();
  failed += report("prior edges", bench, before);

  // pushes far ahead of slow bundle starts and a slow m_axis, so the FIFO fills
  before = bench.errors();
  bench.la_lead = 200;
  bench.push_chance = 0.9;
  bench.start_chance = 0.3;
  bench.ready_chance = 0.5;
  for (int i = 0; i < 40; ++i) {
    bench.add_job(prior_desc(1 + i % 4, -1, i % 3 != 0), 16, 10, PedMode::kModerate, la_modes[i % 4]);
    if (i % 4 == 0) bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + i % 7, 10, PedMode::kModerate);
  }
  bench.run_until_idle();
  bench.la_lead = 6;
  bench.push_chance = 0.7;
  if (bench.la_count_max != kLaDepth || bench.la_full_waits == 0) {
    bench.fail("the L_A FIFO never filled: at most " + std::to_string(bench.la_count_max) + " entries, " +
               std::to_string(bench.la_full_waits) + " pushes held back");
  }
  failed += report("prior full", bench, before);

  // heavy m_axis backpressure with priors
  before = bench.errors();
  for (double chance : {0.1, 0.5, 0.9}) {
    bench.ready_chance = chance;
    bench.eoj_early = 0.7;
    bench.start_chance = 1.0;
    for (int i = 0; i < 30; ++i) {
      if (i % 5 == 0) bench.add_rejected_job();
      if (i % 2) {
        bench.add_job(prior_desc(1 + i % 8, -1, i % 4 == 1), 1 + (i * 5) % 23, 16, PedMode::kWide, la_modes[i % 4]);
      } else {
        bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + (i * 5) % 23, 16, PedMode::kWide);
      }
    }
    bench.run_until_idle();
  }
  failed += report("prior backpr.", bench, before);

  // full rate at K = 10 with priors: the same latencies and no refused start
  before = bench.errors();
  bench.report_share = 0.0;
  bench.ready_chance = 1.0;
  bench.eoj_early = 1.0;
  bench.bcast_noise = 0.0;
  bench.fixed_interval = 10;
  bench.exact_timing = true;
  bench.push_chance = 1.0;
  bench.la_waits = 0;
  for (int streams : {8, 4, 2}) {
    for (int mod : {4, 1}) {
      bench.refused_starts = 0;
      for (int i = 0; i < 6; ++i) {
        if (i % 3 == 2) {
          bench.add_job(bench.random_desc(streams, mod), 16, -10, PedMode::kModerate);
        } else {
          bench.add_job(prior_desc(streams, mod, i % 3 == 0), 16, -10, PedMode::kModerate, la_modes[i % 4]);
        }
      }
      bench.run_until_idle();
      if (bench.refused_starts > 0) {
        bench.fail(std::to_string(streams) + " streams with priors: " + std::to_string(bench.refused_starts) +
                   " bundle starts refused at one bundle per ten cycles");
      }
    }
  }
  if (bench.la_waits > 0) bench.fail("a prior bundle waited for its push in the rate test");
  bench.exact_timing = false;
  bench.fixed_interval = 0;
  bench.bcast_noise = 0.3;
  bench.report_share = 0.3;
  bench.push_chance = 0.7;
  failed += report("prior rate", bench, before);

  // reset with entries in the FIFO, then traffic again from the first cycle
  before = bench.errors();
  bench.ready_chance = 0.6;
  bench.la_lead = 30;
  for (int round = 0; round < 3; ++round) {
    for (int i = 0; i < 10; ++i) {
      bench.add_job(prior_desc(1 + (i + round) % 8, -1, i % 2), 8, 16, PedMode::kModerate, la_modes[i % 4]);
    }
    bench.reset_in_traffic(120 + 61 * round);
    for (int i = 0; i < 10; ++i) {
      if (i % 3 == 0) {
        bench.add_job(bench.random_desc(1 + i % 8, -1), 1 + i, 16, PedMode::kModerate);
      } else {
        bench.add_job(prior_desc(1 + i % 8, -1, i % 3 == 1), 1 + i, 16, PedMode::kModerate, la_modes[i % 4]);
      }
    }
    bench.run_until_idle();
  }
  bench.la_lead = 6;
  failed += report("prior reset", bench, before);

  std::printf("vectors %d, status beats %d, LLR latency %d to %d, first-beat latency max %d, model disagreements %d\n",
              bench.vectors_checked, bench.statuses_checked, bench.llr_latency_min, bench.llr_latency_max,
              bench.out_latency_max, bench.model_disagreements);
  std::printf("metrics: %d negative, %d saturated, %d hard decisions below zero with a negative runner-up\n",
              census.negative, census.saturated, census.negative_decisions);
  std::printf("hard decisions %d, report jobs %d, report beats %d (%d late), bundle starts with toggled room %d\n",
              bench.hards_checked, bench.report_jobs, bench.reports_checked, bench.late_reports, bench.room_starts);
  if (bench.reports_checked == 0 || bench.late_reports == 0 || bench.room_starts == 0) {
    bench.fail("the stimulus reached no report beat, no late report or no start with toggled room");
  }
  if (census.negative_decisions == 0 || census.saturated == 0) {
    bench.fail("the stimulus reached no negative hard decision or no saturated metric");
  }
  std::printf("priors: %d bundles, %d extrinsic; L_A FIFO at most %d entries, %d pushes held by a full FIFO\n",
              bench.prior_bundles, bench.extrinsic_bundles, bench.la_count_max, bench.la_full_waits);
  std::printf("extrinsic: %d values, %d clipped, %d at L_A +-127, %d against the decision, %d saturated, "
              "%d below a saturated L_APP, %d zero-prior half codes (%d differing from L_APP)\n",
              prior_census.extrinsic_values, prior_census.extrinsic_single, prior_census.extreme_priors,
              prior_census.against_decision, prior_census.saturated, prior_census.posterior_saturated,
              prior_census.zero_prior_half, bench.zero_prior_ups);
  if (prior_census.extrinsic_values == 0 || prior_census.extrinsic_single == 0 || prior_census.extreme_priors == 0 ||
      prior_census.against_decision == 0 || prior_census.saturated == 0 || prior_census.posterior_saturated == 0 ||
      prior_census.zero_prior_half == 0) {
    bench.fail("the stimulus missed an extrinsic case");
  }
  bench.write_coverage();
  if (failed || bench.errors()) {
    std::printf("test-llr: FAIL (%d errors)\n", bench.errors());
    return 1;
  }
  std::printf("test-llr: pass\n");
  return 0;
}
