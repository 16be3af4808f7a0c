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

#include "Vtb_qual_unit_top.h"
#include "hx_model.h"
#include "tb_rng.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

using hx::Words;

constexpr int kMaxReported = 20;
constexpr int kLoadBeats = 18;
constexpr int kRootAfterLoad = 3;  // root of a slot from the third cycle after its last beat
constexpr int kTreeLatencyMin = 20;  // root taken to first leaf record, 16 engines and the root register
constexpr int kHardLatency = 4;  // final leaf record to hard decisions
constexpr int kReportToHead = 9;  // last member issued to the report at the head
constexpr int kHighStreams = 5;  // from this stream count a bundle needs columns 4 to 7
constexpr int kFetchAfterIssue = 5;  // issue of the bundle ahead to the issue of a late-fetched member
constexpr int kReportPlaces = 4;
constexpr int kFifoDepth = 64;
constexpr int kEntries = 2;  // decision entries behind room_o
constexpr int kReloadAfterHead = 4;  // report at the head, status beat, done pulse, loader step 3
constexpr int kReloadAfterHard = 7;  // last vector packet, status beat, done pulse, loader step 3
constexpr int64_t kUnknown = INT64_MAX / 4;
constexpr int32_t kRMax = 93061;  // 0.71 * 2^17, the bound that column scaling keeps
constexpr uint64_t kWatchdog = 50000;

// PORT ACCESS
template <std::size_t N>
void put(VlWide<N>& port, const Words& words) {
  for (std::size_t i = 0; i < N; ++i) port[i] = i < words.size() ? words[i] : 0;
}
void put(IData& port, const Words& words) { port = words.empty() ? 0 : words[0]; }

template <std::size_t N>
void put_random(VlWide<N>& port, tb::Rng& rng) {
  for (std::size_t i = 0; i < N; ++i) port[i] = uint32_t(rng.next());
}
void put_random(IData& port, tb::Rng& rng) { port = uint32_t(rng.next()); }

template <std::size_t N>
Words get(const VlWide<N>& port) {
  Words words(N);
  for (std::size_t i = 0; i < N; ++i) words[i] = port[i];
  return words;
}

std::string describe(const hx::Report& report) {
  std::string text = "tag " + std::to_string(report.tag) + " snr";
  for (int k = 0; k < hx::kMaxStreams; ++k) text += " " + std::to_string(report.snr[k]);
  text += " evm";
  for (int k = 0; k < hx::kMaxStreams; ++k) text += " " + std::to_string(report.evm[k]);
  return text;
}

// STIMULUS ITEMS
struct Bundle {
  int job = 0;
  hx::Bundle bnd;
  hx::Record root;
  hx::HardDec hard;
  int records = 1;
  int streams = 1;
  bool report = false;
  int64_t root_at = -1;
  int64_t leaf_ready_at = kUnknown;
  int64_t first_at = kUnknown;
  int64_t final_at = kUnknown;
  int64_t hard_at = kUnknown;
  int64_t issue_start = kUnknown;
  int64_t issued_by = kUnknown;  // latest cycle of the last member's issue, once known
  int64_t fetch_delay = 0;  // cycles that a late fetch of columns 4 to 7 may add to the issue
  bool datapath_free = false;  // the datapath is free for member 0 in the cycle after the decisions
  bool waited = false;  // the last member may have waited for a report place
};

struct Job {
  int id = 0;
  hx::Ctx ctx;
  hx::SlotDesc desc;
  hx::RqMat rq;
  hx::QualSlot quality;
  hx::QualSums sums;
  std::vector<Bundle> bundles;
  int slot = -1;
  int64_t load_end = kUnknown;
  bool closed = false;
};

struct Expected {
  int job = 0;
  hx::Report report;
  int64_t deadline = kUnknown;  // latest cycle at the head, where the timing table applies
  int64_t head_at = kUnknown;
};

// stimulus cases reached
struct Census {
  std::array<int, hx::kMaxStreams + 1> streams{};
  std::array<int, 5> mods{};
  int part_filled = 0, full_bundles = 0, jobs_of_one = 0, jobs_of_64 = 0, single_records = 0;
  int back_to_back_loads = 0, slots_live_max = 0, plain_jobs = 0, reload_before_pop = 0;
  int root_held_by_fifo = 0, queue_full = 0, bundle_held_by_room = 0, report_held = 0;
  int resets = 0, reset_met_report = 0, reset_met_bundles = 0, first_cycle_loads = 0;
  int deadlines_checked = 0, members_waited = 0, late_fetches = 0, room_low_late = 0, y_room_low_late = 0;
  int room_must_low = 0, room_must_high = 0, y_room_must_low = 0, y_room_must_high = 0;
  int64_t head_latency_max = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), rng_(seed), idle_rng_(seed ^ 0x5151) {
    dut_.reset(new Vtb_qual_unit_top(context_));
    dut_->clk = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    reset(3);
  }
  ~Bench() { dut_->final(); }

  tb::Rng& rng() { return rng_; }
  int errors() const { return errors_; }
  uint64_t now() const { return now_; }
  const Census& census() const { return census_; }
  int jobs_run = 0;
  int reports_checked = 0;
  bool trace = false;

  void fail(const std::string& message) {
    if (++errors_ <= kMaxReported) std::printf("cycle %" PRIu64 ": %s\n", now_, message.c_str());
  }

  void write_coverage() {
#if VM_COVERAGE
    context_->coveragep()->write("coverage.dat");
#endif
  }

  // TRAFFIC SETTINGS
  double load_gap_zero = 0.3;  // chance of a load right after the previous one
  int load_gap_max = 30;
  double root_chance = 0.7;
  double leaf_chance = 0.7;
  int tree_extra_max = 60;  // random tree latency above the minimum
  double ready_chance = 0.6;
  double ready_hold_chance = 0.002;  // chance per cycle that report_ready falls for a stretch
  int ready_hold_min = 50, ready_hold_max = 600;
  double tree_stall_chance = 0.0;
  int tree_stall_min = 0, tree_stall_max = 0;
  int64_t reset_at = -1;  // cycle of a reset, then traffic from the first cycle after it

  // JOBS
  // streams 1 to 8, mod -1 for one modulation per stream, vectors 1 to 64
  void add_job(int streams, int mod, bool report, int vectors, double trickle = 0.2) {
    Job job;
    job.id = int(jobs_.size());
    make_context(job, streams, mod, report);
    make_bundles(job, vectors, trickle);
    jobs_.push_back(std::move(job));
    load_queue_.push_back(jobs_.back().id);
  }

  bool idle() const {
    return load_queue_.empty() && loading_ < 0 && roots_.empty() && tree_.empty() && emitting_ < 0 &&
           hard_due_.empty() && expected_.empty();
  }

  void run() {
    uint64_t last_progress = now_;
    while (!idle()) {
      const uint64_t progress = progress_;
      cycle();
      if (progress_ != progress) last_progress = now_;
      if (now_ - last_progress > kWatchdog) {
        fail("watchdog: nothing moved for " + std::to_string(kWatchdog) + " cycles");
        dump_state();
        return;
      }
    }
    for (int i = 0; i < 20; ++i) cycle();
  }

 private:
  // CONTEXT OF A JOB
  void make_context(Job& job, int n, int mod, bool report) {
    hx::Ctx& ctx = job.ctx;
    ctx.job.tag = next_tag_++;
    ctx.job.set = uint8_t(rng_.range(0, 7));
    ctx.job.cfg.report = report;
    ctx.job.cfg.enable = true;
    ctx.job.cfg.streams = uint8_t(n);
    ctx.job.cfg.antennas = uint8_t(rng_.range(n, hx::kMaxAntennas));
    for (int k = 0; k < hx::kMaxStreams; ++k) ctx.job.cfg.mod[k] = uint8_t(mod >= 0 ? mod : rng_.range(0, 4));

    // detection order, anything in the unused columns
    std::array<uint8_t, hx::kMaxStreams> order{};
    std::iota(order.begin(), order.end(), 0);
    for (int i = n - 1; i > 0; --i) std::swap(order[i], order[rng_.range(0, i)]);
    for (int d = 0; d < hx::kMaxStreams; ++d) ctx.perm[d] = d < n ? order[d] : uint8_t(rng_.range(0, 7));

    // scaled R, entries below the column-scaling bound, a zero column now and then
    int pam_max = 2;
    for (int d = 0; d < n; ++d) pam_max = std::max(pam_max, hx::pam_size(ctx.job.cfg.mod[ctx.perm[d]]));
    const double top = std::min(double(kRMax), std::exp2(18.5) / (pam_max * n));
    for (int c = 0; c < hx::kMaxStreams; ++c) {
      double diag = top * std::exp2(-8.0 * rng_.uniform());
      if (rng_.chance(0.03)) diag = 0.0;
      if (c >= n) diag = rng_.uniform() * kRMax;
      ctx.r.diag[c] = int32_t(diag);
      ctx.r_frac.diag[c] = uint8_t(rng_.range(0, 15));
      for (int row = 0; row < c; ++row) {
        hx::Cplx& entry = ctx.r.off[hx::off_index(row, c)];
        const double spread = c < n ? 0.4 * std::max(diag, 64.0) : double(kRMax);
        entry.i = int32_t(std::clamp(rng_.normal() * spread, -double(kRMax), double(kRMax)));
        entry.q = int32_t(std::clamp(rng_.normal() * spread, -double(kRMax), double(kRMax)));
        ctx.r_frac.off[hx::off_index(row, c)] = {uint8_t(rng_.range(0, 15)), uint8_t(rng_.range(0, 15))};
      }
    }
    for (auto& row : ctx.qh) {
      for (hx::Cplx& q : row) q = {rng_.range(-32768, 32767), rng_.range(-32768, 32767)};
    }
    ctx.inv_sigma2 = uint32_t(rng_.next() & 0xFFFFFF);
    ctx.kappa = uint16_t(rng_.next());
    ctx.chan_k = uint8_t(rng_.range(1, 16));

    // noise aimed at an SNR of column 0 from below -10 dB to above +53 dB
    job.desc = hx::slot_desc(ctx);
    job.rq = hx::rq_matrix(ctx.r, ctx.r_frac);
    const double power = double(job.rq.re[0][0]) * double(job.rq.re[0][0]);
    const double ratio = std::pow(10.0, (rng_.uniform() * 68.0 - 12.0) / 10.0);
    static const double kGrid2[5] = {2147488281.0, 429484176.0, 102252544.0, 25260676.0, 6300100.0};
    double sigma2 = power * 262144.0 / (kGrid2[job.desc.mod_det[0]] * (1.0 + ratio));
    if (rng_.chance(0.05)) sigma2 = hx::kSigma2Min;
    if (rng_.chance(0.03)) sigma2 = double((1u << 24) - 1);
    ctx.job.sigma2 = uint32_t(std::clamp(sigma2, double(hx::kSigma2Min), double((1u << 24) - 1)));
    job.desc = hx::slot_desc(ctx);
    job.quality = hx::qual_slot(job.desc, job.rq);

    census_.streams[n]++;
    for (int d = 0; d < n; ++d) census_.mods[job.desc.mod_det[d]]++;
    if (!report) census_.plain_jobs++;
  }

  // BUNDLES, ROOTS AND DECISIONS
  void make_bundles(Job& job, int vectors, double trickle) {
    const int n = job.desc.streams;
    const int levels = 2 * n;
    const int size = hx::bundle_members(n);
    const double noise = rng_.chance(0.1) ? 0.0 : std::exp2(rng_.uniform() * 14.0 - 3.0);
    const double error_chance = rng_.chance(0.5) ? 0.0 : rng_.uniform() * 0.3;
    census_.jobs_of_one += vectors == 1;
    census_.jobs_of_64 += vectors == 64;

    for (int first = 0; first < vectors;) {
      int members = std::min(size, vectors - first);
      if (rng_.chance(trickle)) members = rng_.range(1, members);
      Bundle bundle;
      bundle.job = job.id;
      bundle.report = job.desc.report;
      bundle.streams = n;
      bundle.bnd.tag = job.desc.tag;
      bundle.bnd.first_index = uint8_t(first);
      bundle.bnd.members = uint8_t(members);
      bundle.bnd.levels = uint8_t(levels);
      bundle.bnd.job_end = first + members == vectors;
      bundle.records = rng_.chance(0.1) ? 1 : rng_.range(1, hx::kMaxK);
      census_.single_records += bundle.records == 1;
      (members < size ? census_.part_filled : census_.full_bundles)++;

      bundle.root.live = true;
      hx::HardDec& hard = bundle.hard;
      hard.tag = bundle.bnd.tag;
      hard.first_index = bundle.bnd.first_index;
      hard.members = bundle.bnd.members;
      hard.levels = bundle.bnd.levels;
      hard.job_end = bundle.bnd.job_end;
      hard.report = job.desc.report;
      for (int m = 0; m < members; ++m) {
        const int base = m * levels;
        std::array<int64_t, hx::kMaxStreams> s_i{}, s_q{};
        for (int c = 0; c < n; ++c) {
          const int pam = hx::pam_size(job.desc.mod_det[c]);
          for (int axis = 0; axis < 2; ++axis) {
            const int sent = rng_.range(0, pam - 1);
            int decided = sent;
            if (rng_.chance(error_chance)) decided = std::clamp(sent + (rng_.chance(0.5) ? 1 : -1), 0, pam - 1);
            hard.path[base + levels - 1 - (2 * c + axis)] = uint8_t(decided);
            (axis ? s_q : s_i)[c] = 2 * sent - (pam - 1);
          }
        }
        for (int r = 0; r < n; ++r) {
          double re = 0.0, im = 0.0;
          for (int c = r; c < n; ++c) {
            re += double(job.rq.re[r][c]) * s_i[c] - double(job.rq.im[r][c]) * s_q[c];
            im += double(job.rq.re[r][c]) * s_q[c] + double(job.rq.im[r][c]) * s_i[c];
          }
          const double limit = double(1 << 19);
          re = std::clamp(std::round(re / 32.0 + noise * rng_.normal()), -limit, limit - 1);
          im = std::clamp(std::round(im / 32.0 + noise * rng_.normal()), -limit, limit - 1);
          bundle.root.res[base + levels - 1 - 2 * r] = int32_t(re);
          bundle.root.res[base + levels - 2 - 2 * r] = int32_t(im);
        }
      }
      job.bundles.push_back(bundle);
      first += members;
    }
  }

  // LOADER
  // One load is 18 beats on consecutive cycles. A slot is loaded again only after the done pulse
  // of its previous job, which the bench places at the earliest the ports allow.
  void drive_broadcast(bool fresh) {
    if (loading_ < 0 && !load_queue_.empty() && int64_t(now_) >= next_load_at_) {
      Job& job = jobs_[load_queue_.front()];
      const int slot = job.id % hx::kNumSlots;
      if (slot_job_[slot] < 0 && int64_t(now_) >= slot_free_at_[slot]) {
        load_queue_.pop_front();
        loading_ = job.id;
        if (trace) std::printf("%" PRIu64 ": load job %d slot %d streams %d report %d\n", now_, job.id, slot,
                               job.desc.streams, job.desc.report);
        load_beat_ = 0;
        job.slot = slot;
        for (Bundle& bundle : job.bundles) {
          bundle.bnd.slot = uint8_t(slot);
          bundle.hard.slot = uint8_t(slot);
        }
        slot_job_[slot] = job.id;
        for (const Expected& expected : expected_) census_.reload_before_pop += jobs_[expected.job].slot == slot;
        load_beats_ = hx::broadcast(job.ctx, uint8_t(slot));
        census_.back_to_back_loads += int64_t(now_) == last_load_end_ + 1;
        census_.first_cycle_loads += fresh;
        int live = 0;
        for (int held : slot_job_) live += held >= 0;
        census_.slots_live_max = std::max(census_.slots_live_max, live);
      }
    }
    if (loading_ < 0) {
      put_random(dut_->bcast, idle_rng_);
      hx::set_bits(&dut_->bcast[0], hx::kBcastBits - 1, 1, 0);
      return;
    }
    put(dut_->bcast, hx::pack(load_beats_[load_beat_]));
    if (++load_beat_ == kLoadBeats) {
      Job& job = jobs_[loading_];
      job.load_end = int64_t(now_);
      last_load_end_ = int64_t(now_);
      for (Bundle& bundle : job.bundles) roots_.push_back(&bundle);
      loading_ = -1;
      next_load_at_ = int64_t(now_) + 1 + (rng_.chance(load_gap_zero) ? 0 : rng_.range(1, load_gap_max));
    }
  }

  // ROOT
  bool root_offered() {
    if (roots_.empty()) return false;
    const Job& job = jobs_[roots_.front()->job];
    return int64_t(now_) >= job.load_end + kRootAfterLoad && rng_.chance(root_chance);
  }

  void take_root() {
    Bundle* bundle = roots_.front();
    roots_.pop_front();
    bundle->root_at = int64_t(now_);
    if (trace) std::printf("%" PRIu64 ": root job %d slot %d first %d\n", now_, bundle->job, bundle->bnd.slot,
                           bundle->bnd.first_index);
    bundle->leaf_ready_at = int64_t(now_) + kTreeLatencyMin + rng_.range(0, tree_extra_max);
    dut_->root_take = 1;
    put(dut_->root_rec, hx::pack(bundle->root));
    put(dut_->root_bnd, hx::pack(bundle->bnd));
    tree_.push_back(bundle);
    if (bundle->report) fifo_.push_back(bundle);
    progress_++;
  }

  // LEAF
  // A bundle starts only after a cycle with room_o high, and its records follow on consecutive cycles.
  void drive_leaf() {
    dut_->leaf_valid = 0;
    dut_->leaf_first = 0;
    put_random(dut_->leaf_bnd, idle_rng_);
    if (stall_until_ <= int64_t(now_) && tree_stall_chance > 0 && rng_.chance(tree_stall_chance)) {
      stall_until_ = int64_t(now_) + rng_.range(tree_stall_min, tree_stall_max);
    }
    if (emitting_ < 0 && stall_until_ <= int64_t(now_) && !tree_.empty() &&
        tree_.front()->leaf_ready_at <= int64_t(now_) && rng_.chance(leaf_chance)) {
      if (!room_before_) {
        census_.bundle_held_by_room++;
      } else {
        Bundle* bundle = tree_.front();
        tree_.pop_front();
        emitting_bundle_ = bundle;
        emitting_ = bundle->records;
        bundle->first_at = int64_t(now_);
        if (trace) std::printf("%" PRIu64 ": leaf job %d slot %d first %d records %d\n", now_, bundle->job,
                               bundle->bnd.slot, bundle->bnd.first_index, bundle->records);
        dut_->leaf_first = 1;
        if (bundle->report) held_.push_back(bundle);
      }
    }
    if (emitting_ > 0) {
      Bundle* bundle = emitting_bundle_;
      dut_->leaf_valid = 1;
      put(dut_->leaf_bnd, hx::pack(bundle->bnd));
      if (--emitting_ == 0) {
        bundle->final_at = int64_t(now_);
        bundle->hard_at = int64_t(now_) + kHardLatency;
        hard_due_.push_back(bundle);
        emitting_ = -1;
        emitting_bundle_ = nullptr;
      }
    }
  }

  // HARD DECISIONS
  void drive_hard() {
    dut_->hard_valid = 0;
    put_random(dut_->hard, idle_rng_);
    if (hard_due_.empty() || hard_due_.front()->hard_at != int64_t(now_)) return;
    Bundle* bundle = hard_due_.front();
    hard_due_.pop_front();
    dut_->hard_valid = 1;
    if (trace) std::printf("%" PRIu64 ": hard job %d slot %d first %d members %d end %d report %d\n", now_,
                           bundle->job, bundle->bnd.slot, bundle->bnd.first_index, bundle->bnd.members,
                           bundle->bnd.job_end, bundle->report);
    put(dut_->hard, hx::pack(bundle->hard));
    progress_++;

    Job& job = jobs_[bundle->job];
    if (bundle->report) {
      hx::qual_add_bundle(job.desc, job.rq, bundle->root, bundle->hard, job.sums);
      issuing_.push_back(bundle);
    }
    if (!bundle->bnd.job_end) return;
    job.closed = true;
    jobs_run++;
    if (job.desc.report) {
      Expected expected;
      expected.job = job.id;
      expected.report = hx::qual_report(job.desc, job.quality, job.sums, job.desc.tag);
      expected_.push_back(expected);
    } else {
      slot_job_[job.slot] = -1;
      slot_free_at_[job.slot] = int64_t(now_) + kReloadAfterHard;
    }
  }

  // ISSUE TIMES
  // The latest cycle in which each member enters the error datapath. Members issue one a cycle in
  // order, member 0 in the cycle after its decisions if the datapath is free. A job's last member
  // waits while four reports hold a place, and is given until the cycle after a place comes free.
  // A bundle of five or more streams behind another such bundle on a different slot fetches its
  // columns 4 to 7 only after that bundle has issued, so it is given until five cycles after it.
  int reports_ahead(int job) const {
    int count = 0;
    for (const Expected& expected : expected_) count += expected.job < job;
    return count;
  }

  static bool needs_fetch_after(const Bundle& bundle, int previous_streams, int previous_slot) {
    return bundle.streams >= kHighStreams && previous_streams >= kHighStreams && previous_slot != bundle.bnd.slot;
  }

  void update_issue_times() {
    int64_t previous = last_issued_by_;
    int previous_streams = last_streams_;
    int previous_slot = last_slot_;
    for (Bundle* bundle : issuing_) {
      if (bundle->issued_by == kUnknown) {
        if (previous == kUnknown) break;
        if (bundle->issue_start == kUnknown) {
          bundle->issue_start = std::max(bundle->hard_at + 1, previous + 1);
          bundle->datapath_free = bundle->issue_start == bundle->hard_at + 1;
          if (needs_fetch_after(*bundle, previous_streams, previous_slot)) {
            const int64_t fetched = std::max(bundle->hard_at + 1, previous + kFetchAfterIssue);
            bundle->fetch_delay = fetched - bundle->issue_start;
            bundle->issue_start = fetched;
            census_.late_fetches += bundle->fetch_delay > 0;
          }
        }
        const int64_t last = bundle->issue_start + bundle->bnd.members - 1;
        if (!bundle->bnd.job_end) {
          bundle->issued_by = last;
        } else if (int64_t(now_) < last) {
          break;
        } else if (reports_ahead(bundle->job) < kReportPlaces) {
          bundle->issued_by = bundle->waited ? int64_t(now_) + 1 : last;
          if (!bundle->waited && bundle->datapath_free && reports_ahead(bundle->job) == 0) {
            expected_for(bundle->job)->deadline = last + kReportToHead;
          }
        } else {
          census_.members_waited += !bundle->waited;
          bundle->waited = true;
          break;
        }
      }
      previous = bundle->issued_by;
      previous_streams = bundle->streams;
      previous_slot = bundle->bnd.slot;
    }
    while (!issuing_.empty() && issuing_.front()->issued_by != kUnknown &&
           issuing_.front()->issued_by < int64_t(now_)) {
      last_issued_by_ = issuing_.front()->issued_by;
      last_streams_ = issuing_.front()->streams;
      last_slot_ = issuing_.front()->bnd.slot;
      issuing_.pop_front();
    }
  }

  Expected* expected_for(int job) {
    for (Expected& expected : expected_) {
      if (expected.job == job) return &expected;
    }
    return nullptr;
  }

  // ROOM CHECKS
  // A report bundle surely holds its decision entry from its first record until its decisions are
  // three cycles old, and may hold it until the cycle before its last member is issued. Its FIFO
  // entry surely holds from the cycle after the root until its first record, and at most until the
  // last member is issued. Both bounds include the time that a late fetch may add.
  void check_room() {
    const int64_t t = int64_t(now_);
    int entries_sure = 0, entries_maybe = 0, fifo_sure = 0, fifo_maybe = 0;
    bool entry_fetching = false, fifo_fetching = false;
    auto fetching = [t](const Bundle* bundle) {
      return bundle->fetch_delay > 0 && bundle->issued_by != kUnknown && t >= bundle->issued_by - bundle->fetch_delay;
    };
    for (const Bundle* bundle : held_) {
      const bool started = bundle->first_at <= t;
      entries_sure += started && (bundle->hard_at == kUnknown || t <= bundle->hard_at + bundle->bnd.members - 1);
      const bool maybe = started && (bundle->issued_by == kUnknown || t < bundle->issued_by);
      entries_maybe += maybe;
      entry_fetching = entry_fetching || (maybe && fetching(bundle));
    }
    for (const Bundle* bundle : fifo_) {
      const bool pushed = bundle->root_at < t;
      fifo_sure += pushed && t < bundle->first_at;
      const bool maybe = pushed && (bundle->issued_by == kUnknown || t <= bundle->issued_by);
      fifo_maybe += maybe;
      fifo_fetching = fifo_fetching || (maybe && fetching(bundle));
    }
    census_.room_low_late += !dut_->room && entry_fetching;
    census_.y_room_low_late += !dut_->y_room && fifo_fetching;
    if (entries_sure >= kEntries && dut_->room) {
      fail("room_o high with " + std::to_string(entries_sure) + " report bundles holding decision entries");
    }
    if (entries_maybe < kEntries && !dut_->room) {
      fail("room_o low with at most " + std::to_string(entries_maybe) + " report bundles that can hold an entry");
    }
    if (fifo_sure >= kFifoDepth && dut_->y_room) fail("y_room_o high with the FIFO full");
    if (fifo_maybe < kFifoDepth && !dut_->y_room) {
      fail("y_room_o low with at most " + std::to_string(fifo_maybe) + " bundles in the FIFO");
    }
    census_.room_must_low += entries_sure >= kEntries;
    census_.room_must_high += entries_maybe < kEntries;
    census_.y_room_must_low += fifo_sure >= kFifoDepth;
    census_.y_room_must_high += fifo_maybe < kFifoDepth;

    // drop bundles that hold nothing any more
    auto gone = [t](const Bundle* bundle) { return bundle->issued_by != kUnknown && bundle->issued_by < t; };
    held_.erase(std::remove_if(held_.begin(), held_.end(), gone), held_.end());
    fifo_.erase(std::remove_if(fifo_.begin(), fifo_.end(), gone), fifo_.end());
  }

  // REPORTS
  void check_report() {
    const int64_t t = int64_t(now_);
    if (offered_ && (!dut_->report_valid || get(dut_->report) != offered_words_)) {
      fail("report withdrawn or changed while offered");
    }
    offered_ = false;
    census_.queue_full += !issuing_.empty() && issuing_.front()->waited && issuing_.front()->issued_by == kUnknown;

    if (!expected_.empty()) {
      Expected& head = expected_.front();
      if (head.deadline != kUnknown && head.head_at == kUnknown && t > head.deadline) {
        fail("report of tag " + std::to_string(head.report.tag) + " not at the head by cycle " +
             std::to_string(head.deadline));
        head.deadline = kUnknown;
      }
    }
    if (!dut_->report_valid) return;
    const hx::Report got = hx::unpack_as<hx::Report>(get(dut_->report));
    if (expected_.empty()) {
      fail("report offered with none due: " + describe(got));
      return;
    }
    Expected& head = expected_.front();
    if (head.head_at == kUnknown) {
      head.head_at = t;
      if (head.deadline != kUnknown) {
        census_.deadlines_checked++;
        census_.head_latency_max = std::max(census_.head_latency_max, t - (head.deadline - kReportToHead));
      }
      Job& job = jobs_[head.job];
      slot_job_[job.slot] = -1;
      slot_free_at_[job.slot] = t + kReloadAfterHead;
    }
    if (!dut_->report_ready) {
      census_.report_held++;
      offered_ = true;
      offered_words_ = get(dut_->report);
      return;
    }
    if (got != head.report) fail("report " + describe(got) + ", expected " + describe(head.report));
    reports_checked++;
    progress_++;
    expected_.pop_front();
  }

  void drive_ready() {
    if (ready_low_until_ > int64_t(now_)) {
      dut_->report_ready = 0;
      return;
    }
    if (rng_.chance(ready_hold_chance)) {
      ready_low_until_ = int64_t(now_) + rng_.range(ready_hold_min, ready_hold_max);
      dut_->report_ready = 0;
      return;
    }
    dut_->report_ready = rng_.chance(ready_chance);
  }

  // RESET
  void clear_traffic() {
    loading_ = -1;
    roots_.clear();
    tree_.clear();
    emitting_ = -1;
    emitting_bundle_ = nullptr;
    hard_due_.clear();
    expected_.clear();
    issuing_.clear();
    held_.clear();
    fifo_.clear();
    last_issued_by_ = -1;
    last_streams_ = 0;
    last_slot_ = -1;
    offered_ = false;
    slot_job_.fill(-1);
    slot_free_at_.fill(0);
    ready_low_until_ = 0;
    stall_until_ = 0;
    next_load_at_ = 0;
  }

  void reset(int cycles) {
    dut_->rst_ni = 0;
    dut_->root_take = 0;
    dut_->leaf_valid = 0;
    dut_->leaf_first = 0;
    dut_->hard_valid = 0;
    put_random(dut_->bcast, idle_rng_);
    hx::set_bits(&dut_->bcast[0], hx::kBcastBits - 1, 1, 0);
    dut_->eval();
    for (int i = 0; i < cycles; ++i) {
      dut_->report_ready = rng_.chance(0.5);
      dut_->clk = 0;
      dut_->eval();
      if (dut_->y_room || dut_->room || dut_->report_valid) fail("room or report valid high in reset");
      dut_->clk = 1;
      context_->timeInc(1);
      dut_->eval();
      context_->timeInc(1);
      now_++;
    }
    clear_traffic();
    dut_->rst_ni = 1;
    first_after_reset_ = true;
    room_before_ = false;
  }

 public:
  // a reset in the middle of traffic, with the jobs in flight dropped
  void reset_now(int cycles) {
    census_.resets++;
    census_.reset_met_report += dut_->report_valid && !dut_->report_ready;
    census_.reset_met_bundles += !tree_.empty() || !hard_due_.empty() || !issuing_.empty();
    reset(cycles);
  }

  void dump_state() {
    std::printf("state: %zu loads queued, loading %d, %zu roots, %zu in the tree, %zu due, %zu reports due,"
                " room %d, y_room %d, report_valid %d\n",
                load_queue_.size(), loading_, roots_.size(), tree_.size(), hard_due_.size(), expected_.size(),
                int(dut_->room), int(dut_->y_room), int(dut_->report_valid));
  }

 private:
  // CYCLE
  void cycle() {
    if (reset_at >= 0 && int64_t(now_) == reset_at) {
      reset_at = -1;
      reset_now(rng_.range(1, 4));
    }
    const bool fresh = first_after_reset_;
    first_after_reset_ = false;

    drive_broadcast(fresh);
    drive_leaf();
    drive_hard();
    drive_ready();
    if (fresh) dut_->report_ready = 1;
    dut_->root_take = 0;
    put_random(dut_->root_rec, idle_rng_);
    put_random(dut_->root_bnd, idle_rng_);
    dut_->clk = 0;
    dut_->eval();

    // the root is offered only while the FIFO has room
    if (root_offered()) {
      if (dut_->y_room) {
        take_root();
        dut_->eval();
        if (!dut_->y_room) fail("y_room_o fell with the root take in its own cycle");
      } else {
        census_.root_held_by_fifo++;
      }
    }

    if (fresh && (dut_->y_room || dut_->room || dut_->report_valid)) {
      fail("room or report valid high in the first cycle after reset");
    }
    update_issue_times();
    if (!fresh) check_room();
    check_report();
    room_before_ = dut_->room;

    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    context_->timeInc(1);
    now_++;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vtb_qual_unit_top> dut_;
  tb::Rng rng_;
  tb::Rng idle_rng_;
  uint64_t now_ = 0;
  uint64_t progress_ = 0;
  int errors_ = 0;
  Census census_;
  uint8_t next_tag_ = 0;
  bool first_after_reset_ = false;

  std::deque<Job> jobs_;
  std::deque<int> load_queue_;
  int loading_ = -1;
  int load_beat_ = 0;
  std::vector<hx::Bcast> load_beats_;
  int64_t next_load_at_ = 0;
  int64_t last_load_end_ = -10;
  std::array<int, hx::kNumSlots> slot_job_{-1, -1, -1, -1, -1, -1, -1, -1};
  std::array<int64_t, hx::kNumSlots> slot_free_at_{};

  std::deque<Bundle*> roots_;
  std::deque<Bundle*> tree_;
  int emitting_ = -1;
  Bundle* emitting_bundle_ = nullptr;
  int64_t stall_until_ = 0;
  bool room_before_ = false;
  std::deque<Bundle*> hard_due_;
  std::deque<Bundle*> issuing_;
  int64_t last_issued_by_ = -1;
  int last_streams_ = 0;  // the last bundle issued, for the fetch of the next
  int last_slot_ = -1;
  std::vector<Bundle*> held_;
  std::vector<Bundle*> fifo_;

  std::deque<Expected> expected_;
  bool offered_ = false;
  Words offered_words_;
  int64_t ready_low_until_ = 0;
};

int vector_count(tb::Rng& rng, int streams) {
  const int size = hx::bundle_members(streams);
  switch (rng.range(0, 5)) {
    case 0: return 1;
    case 1: return 64;
    case 2: return std::min(64, size + 1);
    default: return rng.range(1, 64);
  }
}

int phase_result(const char* phase, const Bench& bench, int before) {
  const int failed = bench.errors() - before;
  std::printf("%-12s %s (%d errors) at cycle %" PRIu64 "\n", phase, failed ? "FAIL" : "pass", failed, bench.now());
  return failed ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->fatalOnError(true);
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  Bench bench(context.get(), seed);
  bench.trace = context->commandArgsPlusMatch("trace")[0] != 0;
  tb::Rng& rng = bench.rng();
  int failed = 0;
  int before = 0;

  // every stream count with each modulation on every stream and one per stream
  before = bench.errors();
  for (int n = 1; n <= hx::kMaxStreams; ++n) {
    for (int mod = -1; mod < 5; ++mod) {
      bench.add_job(n, mod, true, vector_count(rng, n));
      bench.add_job(n, mod, rng.chance(0.8), vector_count(rng, n));
    }
  }
  bench.run();
  failed += phase_result("shapes", bench, before);

  // report and plain jobs mixed, short and long, bursts of report backpressure
  before = bench.errors();
  bench.ready_hold_chance = 0.004;
  for (int i = 0; i < 300; ++i) {
    const int n = rng.range(1, hx::kMaxStreams);
    bench.add_job(n, -1, rng.chance(0.6), rng.chance(0.4) ? rng.range(1, 3) : vector_count(rng, n), 0.3);
  }
  bench.run();
  failed += phase_result("mixed", bench, before);

  // report queue full: short report jobs under long stretches of report_ready low
  before = bench.errors();
  bench.ready_chance = 0.3;
  bench.ready_hold_chance = 0.01;
  bench.ready_hold_min = 300;
  bench.ready_hold_max = 1500;
  bench.leaf_chance = 1.0;
  bench.root_chance = 1.0;
  bench.tree_extra_max = 10;
  for (int i = 0; i < 200; ++i) {
    const int n = i % 3 == 0 ? 8 : rng.range(1, hx::kMaxStreams);
    bench.add_job(n, -1, i % 7 != 0, rng.range(1, 3));
  }
  bench.run();
  failed += phase_result("queue_full", bench, before);

  // FIFO full: long 8x8 report jobs while the tree holds its bundles for long stretches
  before = bench.errors();
  bench.ready_chance = 0.8;
  bench.ready_hold_chance = 0.001;
  bench.ready_hold_min = 50;
  bench.ready_hold_max = 400;
  bench.tree_stall_chance = 0.004;
  bench.tree_stall_min = 400;
  bench.tree_stall_max = 2000;
  bench.load_gap_zero = 0.8;
  for (int i = 0; i < 24; ++i) {
    const int n = i % 4 == 3 ? rng.range(1, 4) : rng.range(5, 8);
    bench.add_job(n, -1, i % 5 != 4, i % 4 == 3 ? vector_count(rng, n) : 64, 0.0);
  }
  bench.run();
  bench.tree_stall_chance = 0.0;
  failed += phase_result("fifo_full", bench, before);

  // resets in mid-traffic, each followed by a load in the first cycle after it
  before = bench.errors();
  bench.ready_chance = 0.5;
  bench.ready_hold_chance = 0.005;
  bench.ready_hold_min = 20;
  bench.ready_hold_max = 300;
  bench.root_chance = 0.7;
  bench.leaf_chance = 0.7;
  bench.tree_extra_max = 60;
  bench.load_gap_zero = 0.3;
  for (int round = 0; round < 16; ++round) {
    for (int i = 0; i < 20; ++i) {
      const int n = rng.range(1, hx::kMaxStreams);
      bench.add_job(n, -1, rng.chance(0.8), rng.chance(0.5) ? rng.range(1, 4) : vector_count(rng, n));
    }
    bench.reset_at = int64_t(bench.now()) + rng.range(150, 1500);
    bench.run();
    bench.reset_at = -1;
  }
  failed += phase_result("reset", bench, before);

  // random traffic
  before = bench.errors();
  bench.ready_hold_chance = 0.003;
  bench.tree_stall_chance = 0.0005;
  bench.tree_stall_min = 20;
  bench.tree_stall_max = 500;
  for (int i = 0; i < 400; ++i) {
    const int n = rng.range(1, hx::kMaxStreams);
    bench.add_job(n, rng.chance(0.3) ? rng.range(0, 4) : -1, rng.chance(0.7), vector_count(rng, n), 0.3);
  }
  bench.run();
  failed += phase_result("random", bench, before);

  const Census& census = bench.census();
  std::printf("streams:");
  for (int n = 1; n <= hx::kMaxStreams; ++n) std::printf(" %d", census.streams[n]);
  std::printf(", columns per modulation:");
  for (int count : census.mods) std::printf(" %d", count);
  std::printf("\nbundles: %d full, %d part-filled, %d of one record; jobs of 1 vector %d, of 64 %d, plain %d\n",
              census.full_bundles, census.part_filled, census.single_records, census.jobs_of_one,
              census.jobs_of_64, census.plain_jobs);
  std::printf("loads: %d back to back, %d in the first cycle after reset, %d while the slot's last report"
              " waited, at most %d slots live\n",
              census.back_to_back_loads, census.first_cycle_loads, census.reload_before_pop, census.slots_live_max);
  std::printf("FIFO full %d cycles, roots held by y_room_o %d, report queue full %d cycles, bundles held by"
              " room_o %d, reports held %d cycles\n",
              census.y_room_must_low, census.root_held_by_fifo, census.queue_full, census.bundle_held_by_room,
              census.report_held);
  std::printf("cycles with room_o due low %d, due high %d, y_room_o due low %d, due high %d\n",
              census.room_must_low, census.room_must_high, census.y_room_must_low, census.y_room_must_high);
  std::printf("bundles that may wait for a late fetch %d; cycles during one with room_o low %d, y_room_o low %d\n",
              census.late_fetches, census.room_low_late, census.y_room_low_late);
  std::printf("last members that waited for a report place %d; resets %d (%d met a waiting report, %d met"
              " bundles); report deadlines checked %d, latest head %" PRId64 " cycles after the last member\n",
              census.members_waited, census.resets, census.reset_met_report, census.reset_met_bundles,
              census.deadlines_checked, census.head_latency_max);
  bool reached = census.part_filled && census.full_bundles && census.single_records && census.jobs_of_one &&
                 census.jobs_of_64 && census.plain_jobs && census.back_to_back_loads && census.first_cycle_loads && census.reload_before_pop &&
                 census.slots_live_max >= 4 && census.y_room_must_low && census.root_held_by_fifo && census.queue_full &&
                 census.bundle_held_by_room && census.members_waited && census.report_held && census.reset_met_report &&
                 census.reset_met_bundles && census.deadlines_checked && census.late_fetches;
  for (int n = 1; n <= hx::kMaxStreams; ++n) reached = reached && census.streams[n] > 0;
  for (int count : census.mods) reached = reached && count > 0;
  if (!reached) bench.fail("the stimulus missed a case listed above");

  bench.write_coverage();
  const bool pass = failed == 0 && bench.errors() == 0;
  std::printf("tb_qual_unit: %d jobs, %d reports, %s\n", bench.jobs_run, bench.reports_checked,
              pass ? "pass" : "FAIL");
  return pass ? 0 : 1;
}
