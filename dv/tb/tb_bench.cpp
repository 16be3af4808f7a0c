#include "tb_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "Vhx_detector.h"
#include "hx_detector_regs.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int kMaxReportedErrors = 20;
constexpr uint16_t kUserStatus = 1u << 14;
constexpr uint16_t kUserReport = 1u << 15;

std::string hex_beat(const hx::OutBeat& beat) {
  char text[96];
  std::snprintf(text, sizeof(text), "%08x_%08x_%08x_%08x keep %04x user %04x last %d",
                beat.tdata[3], beat.tdata[2], beat.tdata[1], beat.tdata[0], beat.tkeep,
                beat.tuser, beat.tlast);
  return text;
}

uint32_t field(const std::array<uint32_t, 4>& data, int lsb, int width) {
  return static_cast<uint32_t>(hx::get_bits(data.data(), lsb, width));
}

bool is_staging(uint32_t addr) { return addr >= HX_STG_SHAPE && addr <= HX_STG_LLR; }

hx::Cfg cfg_from_words(const std::array<uint32_t, 8>& words) {
  hx::Cfg cfg;
  cfg.enable = words[0] & 1u;
  cfg.streams = (words[0] >> 4) & 0xFu;
  cfg.antennas = (words[0] >> 8) & 0xFu;
  cfg.k_policy = (words[0] >> 12) & 0x3u;
  cfg.sic_en = (words[0] >> 16) & 1u;
  cfg.report = (words[0] >> 17) & 1u;
  cfg.prior = (words[0] >> 18) & 1u;
  cfg.extrinsic = (words[0] >> 19) & 1u;
  for (int stream = 0; stream < 8; ++stream) cfg.mod[stream] = (words[1] >> (3 * stream)) & 0x7u;
  cfg.k_fixed = words[2] & 0x1Fu;
  cfg.k_low = (words[2] >> 8) & 0x1Fu;
  cfg.k_high = (words[2] >> 16) & 0x1Fu;
  cfg.k_gamma_low = words[3] & 0x1Fu;
  cfg.k_gamma_mid = (words[3] >> 8) & 0x1Fu;
  cfg.k_gamma_high = (words[3] >> 16) & 0x1Fu;
  cfg.kappa_th = words[4] & 0xFFFFu;
  cfg.ltv = words[5] & 0xFFFFFFu;
  cfg.htv = words[6] & 0xFFFFFFu;
  cfg.llr_scale = words[7] & 0xFFu;
  cfg.llr_clip = (words[7] >> 8) & 0x7Fu;
  return cfg;
}

}  // namespace

Bench::Bench(uint64_t seed, int argc, char** argv)
    : context_(new VerilatedContext), rng_(seed) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(true);
  for (int index = 1; index < argc; ++index) {
    trace_ |= std::string(argv[index]) == "+trace";
    keep_going_ |= std::string(argv[index]) == "+keep_going";
    report_all_ |= std::string(argv[index]) == "+report";
    prior_all_ |= std::string(argv[index]) == "+prior";
  }
  dut_.reset(new Vhx_detector(context_.get()));
  // Verilator applies an asynchronous reset only on an edge of the reset net, so from a random
  // start the block is known only after the first clock edge in reset. Assertions and the
  // reset-output check begin after that edge.
  context_->assertOn(false);
  dut_->clk = 0;
  dut_->test_en = test_en_;
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  in_reset_ = true;
  power_on_ = true;
  tick();
  power_on_ = false;
  context_->assertOn(true);
  reset(4, true);
}

Bench::~Bench() { dut_->final(); }

void Bench::fail(const std::string& message) {
  ++errors_;
  if (errors_ <= kMaxReportedErrors || keep_going_) {
    std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle_, message.c_str());
  }
}

// STIMULUS

JobSpec Bench::job(const hx::Cfg& cfg, const JobOptions& options) {
  return make_job(rng_, cfg, options);
}

void Bench::send(JobSpec job) {
  auto spec = std::make_shared<JobSpec>(std::move(job));
  const uint64_t sequence = next_job_++;
  sent_.push_back(spec);
  int vector = -1;
  const int priors = prior_beats(spec->cfg);
  const int streams = std::clamp<int>(spec->cfg.streams, 1, 8);
  for (size_t position = 0; position < spec->beats.size(); ++position) {
    SourceBeat beat;
    beat.beat = spec->beats[position];
    beat.job = sequence;
    if (position == 0) {
      beat.kind = 0;
    } else if (position <= static_cast<size_t>(streams)) {
      beat.kind = 1;
    } else if (position == static_cast<size_t>(streams) + 1) {
      beat.kind = 2;
    } else {
      const int offset = static_cast<int>(position) - streams - 2;
      beat.kind = offset % (priors + 1) == 0 ? 3 : 4;
      if (beat.kind == 3) ++vector;
      beat.vector = vector;
      if (beat.kind == 4) beat.prior = offset % (priors + 1) - 1;
      beat.completes = beat.prior == priors - 1;
    }
    source_.push_back(beat);
  }
}

ApbOutcome Bench::apb_write(uint32_t addr, uint32_t data, uint8_t strb, bool compare) {
  return apb_access(true, addr, data, strb, compare);
}

ApbOutcome Bench::apb_read(uint32_t addr, bool compare) {
  return apb_access(false, addr, 0, 0, compare);
}

// one access, with the traffic on both streams going on meanwhile
ApbOutcome Bench::apb_access(bool write, uint32_t addr, uint32_t data, uint8_t strb, bool compare) {
  apb_phase_ = ApbPhase::kSetup;
  apb_write_ = write;
  apb_addr_ = addr;
  apb_data_ = data;
  apb_strb_ = strb;
  apb_compare_ = compare;
  apb_done_ = false;
  apb_start_ = cycle_;
  const uint64_t start = cycle_;
  while (!apb_done_) {
    tick();
    if (cycle_ - start > 64) {
      fail("APB access to " + std::to_string(addr) + " never completed");
      apb_phase_ = ApbPhase::kIdle;
      break;
    }
  }
  return apb_seen_;
}

bool Bench::program_set(uint8_t set, const hx::Cfg& cfg) {
  hx::Cfg written = cfg;
  if (report_all_) written.report = true;
  if (prior_all_) written.prior = true;
  const auto words = cfg_words(written);
  for (int word = 0; word < 8; ++word) apb_write(HX_STG_SHAPE + 4u * word, words[word]);
  const ApbOutcome commit = apb_write(HX_COMMIT, set);
  return !commit.pslverr;
}

void Bench::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles && (errors_ == 0 || keep_going_); ++count) tick();
}

bool Bench::busy() const {
  return !source_.empty() || header_taken_.has_value() || model_.out_pending() || !jobs_.empty() ||
         report_pending_.has_value();
}

void Bench::drain(uint64_t limit) {
  const uint64_t start = cycle_;
  while (busy() && (errors_ == 0 || keep_going_)) {
    tick();
    if (cycle_ - start > limit) {
      fail("drain: traffic still pending after " + std::to_string(limit) + " cycles");
      return;
    }
  }

  // nothing may follow the last expected beat
  for (int count = 0; count < 64 && (errors_ == 0 || keep_going_); ++count) tick();
}

// RESET

void Bench::send_at_release(JobSpec job) { release_traffic_.push_back(std::move(job)); }

void Bench::reset(int low_cycles, bool access_after, bool write_after,
                  std::optional<bool> test_en_in_reset) {
  dut_->rst_ni = 0;
  dut_->eval();
  in_reset_ = true;

  // drop everything in flight, as the block does
  for (const ExpectedJob& job : jobs_) {
    if (job.cfg.prior && !hx::rejected(job.status)) {
      cover_.hit("reset_prior_in_flight");
      break;
    }
  }
  if (test_en_ && !jobs_.empty()) cover_.hit("reset_in_flight_test_en");
  source_.clear();
  jobs_.clear();
  report_pending_.reset();
  previous_report_ = -1;
  previous_mode_ = -1;
  model_.reset();
  next_tag_ = 0;
  for (auto& set : shadow_) set = hx::Cfg{};
  staging_ = hx::Cfg{};
  out_hold_ = false;
  apb_phase_ = ApbPhase::kIdle;
  header_taken_.reset();
  last_close_prior_ = false;
  tree_counters_unknown_ = false;
  stalls_dropped_ += static_cast<int>(stall_schedule_.size());
  stall_schedule_.clear();

  for (int count = 0; count < low_cycles; ++count) {
    if (test_en_in_reset && count == low_cycles / 2) {
      if (*test_en_in_reset != test_en_) cover_.hit("test_en_changed_in_reset");
      set_test_en(*test_en_in_reset);
    }
    tick();
  }

  // the source offers these from the first cycle after the release
  for (JobSpec& job : release_traffic_) send(std::move(job));
  release_traffic_.clear();

  // Release between edges. The internal reset ends on the second edge after this, or here with
  // test_en high, where the synchronizer is bypassed.
  dut_->rst_ni = 1;
  dut_->eval();
  in_reset_ = false;
  reset_edges_ = test_en_ ? 2 : 0;
  cover_.hit("reset");
  if (access_after) {
    cover_.hit("apb_first_cycle_after_reset");
    if (test_en_) cover_.hit("apb_first_cycle_after_reset_test_en");
    if (!write_after || rng_.chance(0.5)) {
      const ApbOutcome id = apb_read(HX_ID);
      if (id.prdata != HX_ID_VALUE) fail("ID read in the first cycle after reset is wrong");
    } else {
      apb_write(HX_IRQ_ENABLE, static_cast<uint32_t>(rng_.range(0, 15)));
    }
  }
  last_progress_ = cycle_;
}

// TEST MODE

// Whether the block is idle is judged from the testbench's side: every packet has left and every
// beat was checked. Tests read STATUS before the change as well.
void Bench::set_test_en(bool high) {
  const bool idle = !busy() && early_.empty() && apb_phase_ == ApbPhase::kIdle;
  if (high != test_en_ && !in_reset_ && !idle) {
    fail(std::string("test error: test_en ") + (high ? "raised" : "lowered") +
         " while traffic is in flight");
  }
  if (trace_ && high != test_en_) {
    std::printf("trace %" PRIu64 ": test_en %d\n", cycle_, high);
  }
  test_en_ = high;
  if (high && !in_reset_) reset_edges_ = 2;
}

// ONE CLOCK CYCLE

void Bench::drive_inputs() {
  // source
  if (!source_.empty() && source_.front().beat.gap_before > 0 && !source_valid_) {
    --source_.front().beat.gap_before;
    source_valid_ = false;
  } else if (!source_.empty() && !in_reset_ && (source_valid_ || !rng_.chance(in_gap))) {
    source_valid_ = true;
  } else if (source_.empty() || in_reset_) {
    source_valid_ = false;
  }
  dut_->s_axis_tvalid = source_valid_;
  if (source_valid_) {
    const SourceBeat& head = source_.front();
    for (int word = 0; word < 8; ++word) dut_->s_axis_tdata[word] = head.beat.data[word];
    dut_->s_axis_tlast = head.beat.last;
  } else {
    // idle data is random so that nothing can depend on it
    for (int word = 0; word < 8; ++word) dut_->s_axis_tdata[word] = static_cast<uint32_t>(rng_.next());
    dut_->s_axis_tlast = rng_.chance(0.5);
  }

  // sink
  if (out_stall_burst == 0) burst_scheduled_ = false;
  if (out_stall_burst == 0 && !stall_schedule_.empty() && !in_reset_ && dut_->m_axis_tvalid &&
      !jobs_.empty() && stall_schedule_.begin()->first <= jobs_.front().sequence) {
    start_scheduled_stall();
  }
  in_stall_burst_ = out_stall_burst > 0;
  if (out_stall_burst > 0) {
    --out_stall_burst;
    sink_ready_ = false;
  } else {
    sink_ready_ = !rng_.chance(out_stall);
  }
  dut_->m_axis_tready = sink_ready_;

  dut_->test_en = test_en_;

  // apb
  dut_->psel = apb_phase_ != ApbPhase::kIdle;
  dut_->penable = apb_phase_ == ApbPhase::kAccess;
  dut_->pwrite = apb_write_;
  dut_->paddr = apb_addr_ & 0xFFFu;
  dut_->pwdata = apb_data_;
  dut_->pstrb = apb_strb_;
  dut_->pprot = static_cast<uint8_t>(rng_.range(0, 7));
}

void Bench::sample_and_check_reset_outputs() {
  if (dut_->s_axis_tready || dut_->m_axis_tvalid || dut_->pready || dut_->irq) {
    fail(std::string("in reset:") + (dut_->s_axis_tready ? " s_axis_tready" : "") +
         (dut_->m_axis_tvalid ? " m_axis_tvalid" : "") + (dut_->pready ? " pready" : "") +
         (dut_->irq ? " irq" : "") + " high");
  }
  if (dut_->m_axis_tlast || dut_->m_axis_tkeep || dut_->m_axis_tuser) {
    char text[120];
    std::snprintf(text, sizeof(text), "in reset: m_axis_tlast %d, m_axis_tkeep %04x, m_axis_tuser "
                  "%04x, all zero in reset", dut_->m_axis_tlast, dut_->m_axis_tkeep,
                  dut_->m_axis_tuser);
    fail(text);
  }
}

void Bench::tick() {
  drive_inputs();
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);

  const bool in_internal_reset = in_reset_ || reset_edges_ < 2;
  if (in_internal_reset && !power_on_) sample_and_check_reset_outputs();

  // handshakes as seen just before the edge
  const bool in_fire = !power_on_ && source_valid_ && dut_->s_axis_tready;
  const bool vector_offered = !power_on_ && !in_reset_ && source_valid_ && !source_.empty() &&
                              source_.front().kind >= 3;
  if (vector_offered && !dut_->s_axis_tready) {
    longest_input_hold_ = std::max(longest_input_hold_, ++input_hold_);
  } else {
    input_hold_ = 0;
  }
  const bool out_fire = !power_on_ && dut_->m_axis_tvalid && sink_ready_;
  const bool apb_fire = !power_on_ && apb_phase_ == ApbPhase::kAccess && dut_->pready;

  hx::OutBeat out_beat;
  if (dut_->m_axis_tvalid && !power_on_) {
    for (int word = 0; word < 4; ++word) out_beat.tdata[word] = dut_->m_axis_tdata[word];
    out_beat.tkeep = dut_->m_axis_tkeep;
    out_beat.tuser = dut_->m_axis_tuser;
    out_beat.tlast = dut_->m_axis_tlast;

    // AXI4-Stream: a beat offered stays unchanged until it is taken
    if (out_hold_ && !(out_beat == out_held_)) {
      fail("m_axis beat changed while tvalid was high and tready low: " + hex_beat(out_held_) +
           " became " + hex_beat(out_beat));
    }
  } else if (out_hold_) {
    fail("m_axis_tvalid fell before the beat was taken");
  }
  out_hold_ = !power_on_ && dut_->m_axis_tvalid && !sink_ready_;
  if (out_hold_ && in_stall_burst_) note_burst_hold();
  if (out_hold_ && (out_beat.tuser & kUserReport)) {
    ++report_held_cycles_;
    cover_.hit("report_held");
  }
  out_held_ = out_beat;
  if (!sink_ready_ && !jobs_.empty()) jobs_.front().ready_after_last_vector = false;

  ApbOutcome apb_seen{dut_->prdata, static_cast<bool>(dut_->pslverr)};
  if (!in_internal_reset && !model_.out_pending() && jobs_.empty() && dut_->m_axis_tvalid) {
    fail("m_axis_tvalid with no beat expected: " + hex_beat(out_beat));
  }
  if (!in_internal_reset && static_cast<bool>(dut_->irq) != model_.irq()) {
    fail(std::string("irq is ") + (dut_->irq ? "high" : "low") + ", the model has it " +
         (model_.irq() ? "high" : "low"));
  }

  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  ++cycle_;
  if (!in_reset_ && reset_edges_ < 2) ++reset_edges_;
  if (context_->gotFinish()) fail("the design finished the simulation");

  // model events in the order the interface gives for one cycle
  if (trace_ && (in_fire || apb_fire || out_fire)) {
    std::printf("trace %" PRIu64 ":%s%s%s\n", cycle_, in_fire ? " in" : "",
                apb_fire ? (" apb " + std::to_string(apb_addr_)).c_str() : "",
                out_fire ? (" out " + hex_beat(out_beat)).c_str() : "");
  }
  model_.next_cycle();

  // The header taken in the previous cycle is accepted now, ahead of this cycle's APB access. A
  // STATUS or SET_LOCK read in this cycle may show the registers before or after it, so the value
  // before it is kept as another acceptable answer.
  apb_alternatives_.clear();
  const uint32_t apb_word = apb_addr_ & 0xFFCu;
  const bool apb_reads_status = apb_fire && !apb_write_ && apb_word == HX_STATUS;
  if (header_taken_) {
    if (apb_fire && !apb_write_ && (apb_word == HX_STATUS || apb_word == HX_SET_LOCK)) {
      hx::Detector before = model_;
      const hx::ApbResult result = before.apb_read(apb_addr_);
      apb_alternatives_.push_back({{result.prdata, result.pslverr}, "apb_read_meets_input"});
      // a status or report beat taken in the same cycle may come first as well
      if (apb_reads_status && out_fire && early_.empty() && before.out_pending()) {
        before.pop_out();
        const hx::ApbResult after_beat = before.apb_read(apb_addr_);
        apb_alternatives_.push_back(
            {{after_beat.prdata, after_beat.pslverr}, "apb_read_meets_input"});
      }
    }
    const SourceBeat header = *header_taken_;
    header_taken_.reset();
    on_input(header);
  }
  if (in_fire) {
    const SourceBeat beat = source_.front();
    source_.pop_front();
    source_valid_ = false;
    if (beat.kind == 0) {
      if (!model_.in_ready()) fail("s_axis took a header that the model holds back");
      header_taken_ = beat;
    } else {
      on_input(beat);
    }
  }
  // STATUS read and a beat taken in one cycle: the value before or after the beat
  if (apb_reads_status && out_fire && early_.empty() && model_.out_pending() &&
      (out_beat.tuser & (kUserStatus | kUserReport))) {
    hx::Detector after = model_;
    after.pop_out();
    const hx::ApbResult result = after.apb_read(apb_addr_);
    apb_alternatives_.push_back({{result.prdata, result.pslverr}, "apb_read_meets_output"});
  }
  if (apb_fire) on_apb_complete(apb_seen);
  if (apb_phase_ == ApbPhase::kSetup && !in_reset_) apb_phase_ = ApbPhase::kAccess;
  if (out_fire) on_output(out_beat);

  // with m_axis_tready high, a report beat follows its status beat in the next cycle
  if (report_pending_ && cycle_ == report_status_cycle_ + 1 && sink_ready_ && !out_fire) {
    char text[120];
    std::snprintf(text, sizeof(text),
                  "job tag %u: no report beat in the cycle after its status beat with tready high",
                  report_pending_->tag);
    fail(text);
  }

  // watchdog
  if (in_fire || out_fire || !busy()) last_progress_ = cycle_;
  if (cycle_ - last_progress_ > watchdog_limit) {
    fail("watchdog: no beat moved for " + std::to_string(watchdog_limit) + " cycles");
    last_progress_ = cycle_;
  }
}

// OUTPUT STALL SCHEDULE

void Bench::stall_output_at(uint64_t job, uint64_t cycles) {
  if (cycles == 0) return;
  stall_schedule_.emplace(job, cycles);
  ++stalls_scheduled_;
}

// m_axis_tvalid still shows the beat offered since the last edge, so the burst holds it from
// this cycle on
void Bench::start_scheduled_stall() {
  const auto next = stall_schedule_.begin();
  out_stall_burst = next->second;
  if (trace_) {
    std::printf("trace %" PRIu64 ": scheduled burst of %" PRIu64 " cycles at job %" PRIu64 "\n",
                cycle_, next->second, jobs_.front().sequence);
  }
  stall_schedule_.erase(next);
  ++stalls_started_;
  burst_scheduled_ = true;
  burst_held_ = false;
}

uint64_t Bench::held_between(uint8_t from, uint8_t to) const {
  const auto found = held_between_.find({from, to});
  return found == held_between_.end() ? 0 : found->second;
}

void Bench::note_burst_hold() {
  cover_.hit("m_axis_held_in_burst");
  if (burst_scheduled_) {
    ++scheduled_hold_cycles_;
    if (!burst_held_) ++stalls_holding_;
    burst_held_ = true;
  }

  // a later job of another set or set version with a vector already inside the block
  if (jobs_.empty()) return;
  const ExpectedJob& front = jobs_.front();
  for (size_t index = 1; index < jobs_.size(); ++index) {
    const ExpectedJob& later = jobs_[index];
    if (later.in_cycles.empty() || hx::rejected(later.status)) continue;
    if (later.set == front.set && later.cfg == front.cfg) continue;
    cover_.hit("m_axis_held_across_switch");
    ++held_between_[{front.set, later.set}];
    return;
  }
}

void Bench::check_stall_schedule() {
  if (stalls_scheduled_ == 0) return;
  std::printf("stall schedule: %d bursts, %d started, %d held an offered beat, %" PRIu64
              " cycles held, %d dropped at a reset\n",
              stalls_scheduled_, stalls_started_, stalls_holding_, scheduled_hold_cycles_,
              stalls_dropped_);
  if (!stall_schedule_.empty()) {
    fail("test error: " + std::to_string(stall_schedule_.size()) +
         " scheduled output bursts never started, the first at job " +
         std::to_string(stall_schedule_.begin()->first));
  }
  if (stalls_holding_ < stalls_started_) {
    fail("test error: " + std::to_string(stalls_started_ - stalls_holding_) +
         " scheduled output bursts held no offered beat");
  }
}

// INPUT SIDE

void Bench::on_input(const SourceBeat& beat) {
  model_.in_beat(beat.beat.data.data(), beat.beat.last);
  match_early_beats();
  last_progress_ = cycle_;

  if (beat.kind == 0) {
    ExpectedJob job;
    job.sequence = beat.job;
    job.tag = next_tag_++;
    job.spec = sent_[beat.job];
    const uint8_t set = beat.beat.data[0] & 0x7u;
    job.cfg = shadow_[set];
    job.set = set;
    job.status = expected_status(job.cfg, job.spec->options);
    job.prior_cut = expected_prior_cut(job.cfg, job.spec->options);
    job.report = job.cfg.report && !hx::rejected(job.status);
    if (job.cfg.report && hx::rejected(job.status)) cover_.hit("report_set_rejected");
    if (hx::rejected(job.status)) {
      job.delivered = 0;
    } else if (job.status == hx::kStTruncated) {
      job.delivered = job.spec->sent_vectors;
    } else {
      job.delivered = job.spec->options.vectors;
    }
    // the set the packet was built for must be the one it meets
    if (!hx::rejected(job.status) && !(job.cfg == job.spec->cfg)) {
      fail("test error: job built for another version of set " + std::to_string(set));
    }
    job_index_[beat.job] = job_timing_.size();
    JobTiming timing;
    timing.header_cycle = cycle_;
    timing.set = set;
    timing.cfg = job.cfg;
    timing.report = job.report;
    job_timing_.push_back(timing);
    if (trace_) {
      std::printf("trace %" PRIu64 ": header job %" PRIu64 " tag %u set %u status %u word0 %08x\n",
                  cycle_, beat.job, job.tag, set, job.status, beat.beat.data[0]);
    }
    // a prior job whose header follows the TLAST of another in the next cycle
    const bool prior = job.cfg.prior && !hx::rejected(job.status);
    if (test_en_ && prior && last_close_prior_ && cycle_ == last_close_cycle_ + 2) {
      cover_.hit("prior_back_to_back_test_en");
    }
    jobs_.push_back(job);
    cover_.hit("status_" + std::to_string(job.status));
    cover_.hit("streams_" + std::to_string(job.cfg.streams));
    if (job.cfg.prior && !hx::rejected(job.status)) {
      cover_.hit("prior_shape_" + std::to_string(job.cfg.streams) + "x" +
                 std::to_string(job.cfg.antennas));
      cover_.hit(std::string("prior_extrinsic_") + (job.cfg.extrinsic ? "1" : "0"));
      if (job.spec->options.prior == PriorKind::kStrong) cover_.hit("prior_strong");
    }
  }

  if (jobs_.empty() || jobs_.back().sequence != beat.job) {
    fail("input beat of a job whose header was never taken");
    return;
  }
  ExpectedJob& job = jobs_.back();
  const bool vector_done = beat.completes || beat.beat.last;
  if ((beat.kind == 3 || beat.kind == 4) && vector_done &&
      job.in_cycles.size() == static_cast<size_t>(beat.vector)) {
    job.in_cycles.push_back(cycle_);
  }
  if (beat.beat.last) {
    job.closed = true;
    last_close_cycle_ = cycle_;
    last_close_prior_ = job.cfg.prior && !hx::rejected(job.status);
  }

  // where TLAST fell in a prior job
  if (beat.beat.last && job.cfg.prior && !hx::rejected(job.status)) {
    if (beat.kind == 3) cover_.hit("prior_tlast_vector_beat");
    if (beat.kind == 4) cover_.hit("prior_tlast_beat_" + std::to_string(beat.prior));
  }
}

// APB SIDE

void Bench::on_apb_complete(ApbOutcome seen) {
  apb_phase_ = ApbPhase::kIdle;
  apb_done_ = true;
  apb_seen_ = seen;
  apb_timing_ = {apb_write_, apb_addr_, static_cast<int>(cycle_ - apb_start_) - 2};
  hx::ApbResult expected = apb_write_ ? model_.apb_write(apb_addr_, apb_data_, apb_strb_)
                                      : model_.apb_read(apb_addr_);

  // vector packets that left before their job ended count at once in the block, late in the model
  if (!apb_write_ && (apb_addr_ & 0xFFCu) == HX_CNT_VECTORS) {
    uint32_t early_packets = 0;
    for (const EarlyBeat& early : early_) early_packets += early.beat.tlast && !early.cleared_after;
    expected.prdata = expected.prdata - vector_skew_ + early_packets;
    for (auto& other : apb_alternatives_) {
      other.first.prdata = other.first.prdata - vector_skew_ + early_packets;
    }
  }
  if (apb_write_ && (apb_addr_ & 0xFFCu) == HX_CTRL && apb_strb_ == 0xF && !seen.pslverr &&
      (apb_data_ & HX_CTRL_CNT_CLR)) {
    vector_skew_ = 0;
    for (EarlyBeat& early : early_) early.cleared_after = true;
    on_counter_clear();
  }
  const uint32_t word = apb_addr_ & 0xFFCu;
  const bool tree_counter = word == HX_CNT_NODES_LO || word == HX_CNT_NODES_HI ||
                            word == HX_CNT_KSUM_LO || word == HX_CNT_KSUM_HI || word == HX_CNT_KDEC;
  if (!apb_write_ && tree_counter && tree_counters_unknown_) {
    apb_compare_ = false;
    cover_.hit("tree_counter_unknown_read");
  }
  char text[160];
  if (seen.pslverr != expected.pslverr) {
    std::snprintf(text, sizeof(text), "APB %s 0x%03x: pslverr %d, the model gives %d",
                  apb_write_ ? "write" : "read", apb_addr_, seen.pslverr, expected.pslverr);
    fail(text);
  }
  bool alternative = false;
  for (const auto& [other, point] : apb_alternatives_) {
    if (seen.prdata != other.prdata || seen.pslverr != other.pslverr) continue;
    if (!alternative && seen.prdata != expected.prdata) cover_.hit(point);
    alternative = true;
  }
  if (!apb_write_ && apb_compare_ && seen.prdata != expected.prdata && !alternative) {
    std::snprintf(text, sizeof(text), "APB read 0x%03x: 0x%08x, the model gives 0x%08x", apb_addr_,
                  seen.prdata, expected.prdata);
    fail(text);
  }
  if (seen.pslverr) cover_.hit("apb_pslverr");

  // the testbench's own view of the staging registers and sets
  if (apb_write_ && !seen.pslverr && apb_strb_ == 0xF && is_staging(apb_addr_)) {
    auto words = cfg_words(staging_);
    words[(apb_addr_ - HX_STG_SHAPE) / 4] = apb_data_;
    staging_ = cfg_from_words(words);
  }
  if (apb_write_ && apb_addr_ == HX_COMMIT) {
    if (seen.pslverr) {
      cover_.hit("commit_refused");
    } else {
      shadow_[apb_data_ & 0x7u] = staging_;
      cover_.hit("commit_taken");
    }
  }
}

// The level engines count as they decide, so a clear that meets jobs in flight keeps only the
// part of their counts that follows it, which the model cannot place.
void Bench::on_counter_clear() {
  if (!jobs_.empty()) {
    if (!tree_counters_unknown_) {
      std::printf("regs: CNT_CLR at cycle %" PRIu64
                  " with %zu jobs in flight; CNT_NODES, CNT_KSUM and CNT_KDEC are not compared "
                  "until a CNT_CLR with the block idle\n",
                  cycle_, jobs_.size());
    }
    tree_counters_unknown_ = true;
    cover_.hit("cnt_clr_in_flight");
  } else if (tree_counters_unknown_) {
    std::printf("regs: CNT_CLR at cycle %" PRIu64
                " with the block idle; CNT_NODES, CNT_KSUM and CNT_KDEC are compared again\n",
                cycle_);
    tree_counters_unknown_ = false;
  }
}

// OUTPUT SIDE

void Bench::on_output(const hx::OutBeat& beat) {
  ++out_beats_;
  out_log_.push_back(beat);
  last_progress_ = cycle_;

  // The model decides the whole beat. It detects a job when the job's TLAST arrives, so vectors
  // that leave earlier wait until it has produced them.
  const bool status_beat = beat.tuser & kUserStatus;
  const bool report_beat = beat.tuser & kUserReport;
  if (early_.empty() && model_.out_pending()) {
    compare_with_model(beat);
  } else if (!status_beat && !report_beat && !jobs_.empty() && !jobs_.front().closed) {
    early_.push_back({beat, false});
    cover_.hit("vector_before_job_end");
  } else {
    fail("m_axis beat the model does not expect: " + hex_beat(beat));
  }

  // the testbench's own reading of the packet rules: a report beat comes right after the status
  // beat of every accepted job on a report set, and nowhere else
  if (report_pending_) {
    const ExpectedJob reported = *report_pending_;
    report_pending_.reset();
    if (report_beat) {
      check_report_beat(reported, beat);
      return;
    }
    char text[200];
    std::snprintf(text, sizeof(text), "job tag %u: %s after its status beat, where its report beat "
                  "belongs", reported.tag, hex_beat(beat).c_str());
    fail(text);
  }
  if (report_beat) {
    fail("report beat with no status beat of a report job before it: " + hex_beat(beat));
    return;
  }
  if (jobs_.empty()) {
    fail("m_axis beat with no job in flight");
    return;
  }
  ExpectedJob& job = jobs_.front();
  if (status_beat) {
    check_status_beat(job, beat);
    note_status_timing(job);
    if (job.report) {
      report_pending_ = job;
      report_status_cycle_ = cycle_;
    }
    jobs_.pop_front();
  } else {
    check_vector_beat(job, beat);
  }
}

void Bench::note_status_timing(ExpectedJob& job) {
  JobTiming& timing = job_timing_[job_index_[job.sequence]];
  timing.status_cycle = cycle_;
  if (hx::rejected(job.status)) return;

  // report and plain jobs side by side
  if (previous_report_ >= 0 && previous_report_ != static_cast<int>(job.report)) {
    cover_.hit(job.report ? "plain_then_report" : "report_then_plain");
  }
  previous_report_ = job.report;

  // output options side by side: plain, a posteriori and extrinsic
  static const char* const kModes[] = {"plain", "app", "ext"};
  const int mode = job.cfg.prior ? (job.cfg.extrinsic ? 2 : 1) : 0;
  if (previous_mode_ >= 0 && previous_mode_ != mode) {
    cover_.hit(std::string("prior_mode_") + kModes[previous_mode_] + "_to_" + kModes[mode]);
  }
  previous_mode_ = mode;

  // Cycles without a beat from the last vector packet to the status beat, taken only where
  // m_axis_tready stayed high and the job's TLAST was already in, so that only the block can
  // have held the status beat back
  if (job.delivered == 0 || !job.ready_after_last_vector || !job.closed_at_last_vector) return;
  const int idle = static_cast<int>(cycle_ - job.last_vector_cycle - 1);
  timing.idle_before_status = idle;
  if (!job.report) return;
  const bool qpsk = std::all_of(job.cfg.mod.begin(), job.cfg.mod.begin() + job.cfg.streams,
                                [](uint8_t mod) { return mod == hx::kQpsk; });
  if (job.cfg.streams == 8 && job.cfg.antennas == 8 && qpsk) cover_.hit("idle_gap_8x8_qpsk");
  if (idle > kReportIdleLimit) {
    char text[160];
    std::snprintf(text, sizeof(text),
                  "job tag %u (%s): %d cycles without a beat before its status beat, limit %d",
                  job.tag, cfg_name(job.cfg).c_str(), idle, kReportIdleLimit);
    fail(text);
  }
}

void Bench::compare_with_model(const hx::OutBeat& beat) {
  const hx::OutBeat& expected = model_.out_head();
  if (!(expected == beat)) {
    fail("m_axis beat " + hex_beat(beat) + ", the model gives " + hex_beat(expected));
  }
  model_.pop_out();
}

void Bench::match_early_beats() {
  while (!early_.empty() && model_.out_pending()) {
    const EarlyBeat early = early_.front();
    early_.pop_front();
    compare_with_model(early.beat);
    if (early.beat.tlast && early.cleared_after) ++vector_skew_;
  }
}

void Bench::check_vector_beat(ExpectedJob& job, const hx::OutBeat& beat) {
  const int per_vector = beats_per_vector(job.cfg);
  const int llrs = llr_count(job.cfg);
  char text[200];

  if (job.next_vector >= job.delivered) {
    std::snprintf(text, sizeof(text), "job tag %u: vector beat after its %d vectors", job.tag,
                  job.delivered);
    fail(text);
    return;
  }
  const uint32_t tag = beat.tuser & 0xFFu;
  const uint32_t index = (beat.tuser >> 8) & 0x3Fu;
  if (tag != job.tag || index != static_cast<uint32_t>(job.next_vector) || (beat.tuser & 0x8000u)) {
    std::snprintf(text, sizeof(text), "vector beat tuser 0x%04x, expected tag %u index %d",
                  beat.tuser, job.tag, job.next_vector);
    fail(text);
  }
  const bool last = job.next_beat == per_vector - 1;
  const int remaining = llrs - 16 * job.next_beat;
  const uint16_t keep = last ? static_cast<uint16_t>((1u << remaining) - 1u) : 0xFFFFu;
  if (beat.tlast != last || beat.tkeep != (remaining >= 16 ? 0xFFFFu : keep)) {
    std::snprintf(text, sizeof(text),
                  "job tag %u vector %d beat %d: tlast %d tkeep %04x, the packet rules give %d %04x",
                  job.tag, job.next_vector, job.next_beat, beat.tlast, beat.tkeep, last,
                  remaining >= 16 ? 0xFFFFu : keep);
    fail(text);
  }

  // noise-free vectors must carry exactly the bits sent, unless priors may outweigh the channel
  const JobOptions& options = job.spec->options;
  const bool priors_neutral =
      !job.cfg.prior || (options.prior == PriorKind::kZero && !job.cfg.extrinsic);
  if (options.noise_free && priors_neutral &&
      job.next_vector < static_cast<int>(job.spec->pam.size())) {
    const auto& indexes = job.spec->pam[job.next_vector];
    int position = 0;
    for (int stream = 0; stream < job.cfg.streams; ++stream) {
      for (int axis = 0; axis < 2; ++axis) {
        for (int bit : pam_bits(indexes[2 * stream + axis], job.cfg.mod[stream])) {
          const int beat_of = position / 16;
          if (beat_of == job.next_beat) {
            const int8_t llr = static_cast<int8_t>(field(beat.tdata, 8 * (position % 16), 8));
            if ((bit == 0 && llr <= 0) || (bit == 1 && llr >= 0)) {
              std::snprintf(text, sizeof(text),
                            "noise-free job tag %u vector %d LLR %d is %d, bit sent %d",
                            job.tag, job.next_vector, position, llr, bit);
              fail(text);
            }
          }
          ++position;
        }
      }
    }
    cover_.hit("noise_free_beat");
  }

  if (job.next_beat == 0) {
    VectorTiming timing;
    timing.job = job.sequence;
    timing.index = job.next_vector;
    timing.in_cycle = job.next_vector < static_cast<int>(job.in_cycles.size())
                          ? job.in_cycles[job.next_vector]
                          : 0;
    timing.out_first = cycle_;
    vector_timing_.push_back(timing);
  }
  if (last) {
    vector_timing_.back().out_last = cycle_;
    job.next_beat = 0;
    ++job.next_vector;
    if (job.next_vector == job.delivered) {
      job.last_vector_cycle = cycle_;
      job.ready_after_last_vector = true;
      job.closed_at_last_vector = job.closed;
    }
    cover_.hit("vector_out");
    if (test_en_) cover_.hit("vector_out_test_en");
    if (test_en_ && job.cfg.prior) {
      cover_.hit("prior_vector_out_test_en");
      cover_.hit(job.cfg.extrinsic ? "prior_ext_out_test_en" : "prior_app_out_test_en");
    }
  } else {
    ++job.next_beat;
  }
}

void Bench::check_status_beat(ExpectedJob& job, const hx::OutBeat& beat) {
  char text[240];
  if (job.next_vector != job.delivered || job.next_beat != 0) {
    std::snprintf(text, sizeof(text), "job tag %u: status beat after %d of %d vectors", job.tag,
                  job.next_vector, job.delivered);
    fail(text);
  }
  const JobSpec& spec = *job.spec;
  const uint32_t header = spec.beats[0].data[0];
  const uint32_t expected_user = job.tag | (1u << 14);
  const uint32_t tag = field(beat.tdata, 0, 8);
  const uint32_t code = field(beat.tdata, 8, 4);
  const uint32_t delivered = field(beat.tdata, 16, 7);
  const uint32_t declared = field(beat.tdata, 24, 7);
  const uint32_t group = field(beat.tdata, 32, 16);
  const uint32_t set = field(beat.tdata, 48, 3);
  const bool prior_cut = field(beat.tdata, 13, 1);
  bool reserved_clear = field(beat.tdata, 14, 2) == 0 && field(beat.tdata, 23, 1) == 0 &&
                        field(beat.tdata, 31, 1) == 0 && field(beat.tdata, 51, 13) == 0 &&
                        beat.tdata[2] == 0 && beat.tdata[3] == 0;
  if (beat.tuser != expected_user || !beat.tlast || beat.tkeep != 0xFFFF || tag != job.tag ||
      code != job.status || delivered != static_cast<uint32_t>(job.delivered) ||
      declared != ((header >> 8) & 0x7Fu) || group != (header >> 16) || set != (header & 7u) ||
      prior_cut != job.prior_cut || !reserved_clear) {
    std::snprintf(text, sizeof(text),
                  "status beat %s; expected tag %u code %u prior cut %d delivered %d declared %u "
                  "group %u set %u",
                  hex_beat(beat).c_str(), job.tag, job.status, job.prior_cut, job.delivered,
                  (header >> 8) & 0x7Fu, header >> 16, header & 7u);
    fail(text);
  }
  if (prior_cut) cover_.hit("prior_cut");
  if (job.cfg.prior && job.status == hx::kStTruncated && !prior_cut) {
    cover_.hit("prior_truncated_whole");
  }
  if (job.cfg.prior && job.status == hx::kStOverlong) cover_.hit("prior_overlong");

  // the clamp flag, where the noise beat was read
  const bool noise_read = !hx::rejected(job.status);
  if (noise_read && spec.beats.size() > static_cast<size_t>(job.cfg.streams) + 1) {
    const uint32_t sigma2 = spec.beats[job.cfg.streams + 1].data[0] & 0xFFFFFFu;
    const bool clamped = field(beat.tdata, 12, 1);
    if (clamped != (sigma2 < hx::kSigma2Min)) {
      std::snprintf(text, sizeof(text), "job tag %u: clamp flag %d for a noise code of %u",
                    job.tag, clamped, sigma2);
      fail(text);
    }
    if (clamped) cover_.hit("sigma2_clamped");
  }
  cover_.hit("status_out");
}

void Bench::check_report_beat(const ExpectedJob& job, const hx::OutBeat& beat) {
  char text[240];
  const int streams = job.cfg.streams;
  const uint32_t expected_user = job.tag | kUserReport;
  bool unused_clear = true;
  for (int stream = streams; stream < 8; ++stream) {
    unused_clear &= field(beat.tdata, 8 * stream, 8) == 0;
    unused_clear &= field(beat.tdata, 64 + 8 * stream, 8) == 0;
  }
  if (beat.tuser != expected_user || !beat.tlast || beat.tkeep != 0xFFFF || !unused_clear) {
    std::snprintf(text, sizeof(text),
                  "report beat %s; expected tuser %04x, tlast, all of tkeep and zero bytes for "
                  "streams %d to 7",
                  hex_beat(beat).c_str(), expected_user, streams);
    fail(text);
  }

  // a zero column gives r_dd no more than σ, so its stream's SNR saturates low
  const JobSpec& spec = *job.spec;
  if (spec.zero_column >= 0 && spec.zero_column < streams) {
    const uint32_t snr = field(beat.tdata, 8 * spec.zero_column, 8);
    if (snr != 0) {
      std::snprintf(text, sizeof(text), "job tag %u: SNR code %u for the zero column of stream %d",
                    job.tag, snr, spec.zero_column);
      fail(text);
    }
  }

  cover_.hit("report_out");
  if (job.cfg.prior) cover_.hit("report_prior");
  cover_.hit("report_after_status_" + std::to_string(job.status));
  cover_.hit("report_streams_" + std::to_string(streams));
  for (int stream = 0; stream < streams; ++stream) {
    const uint32_t snr = field(beat.tdata, 8 * stream, 8);
    const uint32_t evm = field(beat.tdata, 64 + 8 * stream, 8);
    if (snr == 0) cover_.hit("snr_code_0");
    if (snr == 255) cover_.hit("snr_code_255");
    if (evm == 0) cover_.hit("evm_code_0");
    if (evm == 255) cover_.hit("evm_code_255");
  }
}

// END OF TEST

void Bench::final_checks() {
  if (model_.out_pending()) {
    fail("the model still expects " + std::to_string(model_.out_count()) + " beats");
  }
  if (!early_.empty()) fail(std::to_string(early_.size()) + " beats the model never produced");
  if (!jobs_.empty()) fail(std::to_string(jobs_.size()) + " jobs never sent a status beat");
  if (report_pending_) fail("a report job never sent its report beat");
  if (errors_ == 0) check_stall_schedule();

  // with traffic drained, the timing-dependent registers must agree as well
  if (errors_ == 0) {
    for (uint32_t addr : {HX_STATUS, HX_SET_LOCK, HX_CNT_JOBS, HX_CNT_VECTORS, HX_CNT_ERRORS,
                          HX_CNT_NODES_LO, HX_CNT_NODES_HI, HX_CNT_KSUM_LO, HX_CNT_KSUM_HI,
                          HX_CNT_KDEC, HX_ERRLOG_STATUS, HX_IRQ_STATUS}) {
      apb_read(addr);
    }
  }

  std::printf("cover:");
  for (const auto& [name, count] : cover_.hits) std::printf(" %s=%" PRIu64, name.c_str(), count);
  std::printf("\n");
}

}  // namespace tb
