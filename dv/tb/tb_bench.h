#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <optional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "hx_model.h"
#include "tb_jobs.h"
#include "tb_rng.h"

class Vhx_detector;
class VerilatedContext;

namespace tb {

// Port timing of one vector, in clock cycles
struct VectorTiming {
  uint64_t job = 0;          // job sequence number since the start of the test
  int index = 0;
  uint64_t in_cycle = 0;     // vector beat accepted, or for a prior job its last prior beat
  uint64_t out_first = 0;    // first LLR beat accepted
  uint64_t out_last = 0;
};

struct JobTiming {
  uint64_t header_cycle = 0;
  uint64_t status_cycle = 0;
  uint8_t set = 0;
  hx::Cfg cfg;          // set contents at header acceptance
  bool report = false;  // accepted on a set with the report option
  // cycles without a beat between the last vector packet and the status beat, with
  // m_axis_tready high throughout, or -1 where that did not hold
  int idle_before_status = -1;
};

struct ApbOutcome {
  uint32_t prdata = 0;
  bool pslverr = false;
};

// The last completed APB access and the cycles of its access phase with pready low
struct ApbTiming {
  bool write = false;
  uint32_t addr = 0;
  int waits = -1;
};

// Cover points counted over a run and printed at its end
struct Cover {
  std::map<std::string, uint64_t> hits;
  void hit(const std::string& name, uint64_t count = 1) { hits[name] += count; }
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv);
  ~Bench();

  Rng& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  bool keep_going() const { return keep_going_; }
  Cover& cover() { return cover_; }
  void fail(const std::string& message);

  // BACKGROUND TRAFFIC SETTINGS
  double in_gap = 0.0;     // chance per cycle that the source withholds tvalid
  double out_stall = 0.0;  // chance per cycle that the sink holds tready low
  uint64_t out_stall_burst = 0;  // cycles of tready low still to come
  uint64_t watchdog_limit = 20000;

  // at most this many cycles without a beat before the status beat of a report job
  static constexpr int kReportIdleLimit = 8;

  // OUTPUT STALL SCHEDULE
  // Holds m_axis_tready low for the given cycles from the first cycle in which a beat of the job
  // is offered, so that a burst armed while jobs are only being queued still meets their output.
  // Bursts start one at a time in job order, and the end of the test fails unless each started
  // and held an offered beat.
  void stall_output_at(uint64_t job, uint64_t cycles);
  uint64_t last_sent_job() const { return next_job_ - 1; }
  uint64_t sent_jobs() const { return next_job_; }
  // cycles in which a beat of a job on set `from` waited in a burst while a job on set `to`
  // already had a vector beat taken
  uint64_t held_between(uint8_t from, uint8_t to) const;

  // STIMULUS
  void send(JobSpec job);
  ApbOutcome apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, bool compare = true);
  ApbOutcome apb_read(uint32_t addr, bool compare = true);
  const ApbTiming& last_apb() const { return apb_timing_; }
  bool program_set(uint8_t set, const hx::Cfg& cfg);  // true when the commit was taken
  JobSpec job(const hx::Cfg& cfg, const JobOptions& options);
  void run(uint64_t cycles);
  void drain(uint64_t limit = 400000);  // until every packet has left and every beat was checked
  // access_after starts an APB access in the first cycle after rst_ni rises; test_en_in_reset
  // changes test_en while rst_ni is low. Jobs handed to send_at_release are offered on s_axis
  // from the first cycle after rst_ni rises. The internal reset ends on the second rising edge
  // after rst_ni rises, or with rst_ni itself where test_en is high.
  void send_at_release(JobSpec job);
  void reset(int low_cycles, bool access_after, bool write_after = false,
             std::optional<bool> test_en_in_reset = std::nullopt);
  // test_en may change only while the block is idle or in reset
  void set_test_en(bool high);
  void final_checks();

  // STATE SEEN BY TESTS
  const hx::Cfg& shadow(uint8_t set) const { return shadow_[set]; }
  bool test_en() const { return test_en_; }
  bool source_idle() const { return source_.empty(); }
  bool report_all() const { return report_all_; }  // +report: every set takes the report option
  bool prior_all() const { return prior_all_; }    // +prior: every set takes the prior option
  // a report job's status beat has been taken and its report beat not yet
  bool report_waiting() const { return report_pending_.has_value(); }
  uint64_t report_held_cycles() const { return report_held_cycles_; }
  // jobs whose header was accepted and whose last beat (status or report) has not left
  size_t jobs_in_flight() const { return jobs_.size() + (report_pending_ ? 1 : 0); }
  size_t expected_jobs() const { return jobs_.size(); }
  const std::vector<VectorTiming>& vector_timing() const { return vector_timing_; }
  const std::vector<JobTiming>& job_timing() const { return job_timing_; }
  uint64_t out_beats() const { return out_beats_; }
  const std::vector<hx::OutBeat>& out_log() const { return out_log_; }
  // longest run of cycles in which s_axis offered a vector or prior beat and tready was low
  uint64_t longest_input_hold() const { return longest_input_hold_; }
  void clear_input_hold() { longest_input_hold_ = 0; }
  hx::Detector& model() { return model_; }

 private:
  struct SourceBeat {
    InBeat beat;
    uint64_t job = 0;
    int kind = 0;  // 0 header, 1 channel, 2 noise, 3 vector, 4 prior
    int vector = -1;
    int prior = -1;        // index of a prior beat after its vector beat
    bool completes = false;  // the vector's beat without priors, or its last prior beat
  };

  struct ExpectedJob {
    uint64_t sequence = 0;
    uint8_t tag = 0;
    std::shared_ptr<JobSpec> spec;
    hx::Cfg cfg;  // set contents at header acceptance
    uint8_t status = 0;
    bool prior_cut = false;
    int delivered = 0;
    int next_vector = 0;
    int next_beat = 0;
    bool closed = false;  // its TLAST was accepted
    uint8_t set = 0;
    bool report = false;  // accepted, and its set has the report option
    std::vector<uint64_t> in_cycles;
    uint64_t last_vector_cycle = 0;
    bool ready_after_last_vector = false;  // m_axis_tready high in every cycle since
    bool closed_at_last_vector = false;    // TLAST was in when the last vector left
  };

  ApbOutcome apb_access(bool write, uint32_t addr, uint32_t data, uint8_t strb, bool compare);
  void tick();
  void drive_inputs();
  void sample_and_check_reset_outputs();
  void on_input(const SourceBeat& beat);
  void on_output(const hx::OutBeat& beat);
  void compare_with_model(const hx::OutBeat& beat);
  void match_early_beats();
  void check_vector_beat(ExpectedJob& job, const hx::OutBeat& beat);
  void check_status_beat(ExpectedJob& job, const hx::OutBeat& beat);
  void check_report_beat(const ExpectedJob& job, const hx::OutBeat& beat);
  void note_status_timing(ExpectedJob& job);
  void on_apb_complete(ApbOutcome seen);
  void on_counter_clear();
  void start_scheduled_stall();
  void note_burst_hold();
  void check_stall_schedule();
  bool busy() const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhx_detector> dut_;
  hx::Detector model_;
  Rng rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  Cover cover_;

  // source
  std::deque<SourceBeat> source_;
  std::vector<std::shared_ptr<JobSpec>> sent_;
  bool source_valid_ = false;
  uint64_t next_job_ = 0;

  // sink
  bool sink_ready_ = true;
  bool in_stall_burst_ = false;  // tready held low by out_stall_burst this cycle
  bool out_hold_ = false;
  hx::OutBeat out_held_;
  uint64_t out_beats_ = 0;
  std::vector<hx::OutBeat> out_log_;

  // output stall schedule
  std::multimap<uint64_t, uint64_t> stall_schedule_;  // job to burst length
  bool burst_scheduled_ = false;  // the burst running now came from the schedule
  bool burst_held_ = false;       // and has held an offered beat
  int stalls_scheduled_ = 0;
  int stalls_started_ = 0;
  int stalls_holding_ = 0;
  int stalls_dropped_ = 0;  // still pending at a reset
  uint64_t scheduled_hold_cycles_ = 0;
  std::map<std::pair<uint8_t, uint8_t>, uint64_t> held_between_;

  // apb
  enum class ApbPhase { kIdle, kSetup, kAccess };
  ApbPhase apb_phase_ = ApbPhase::kIdle;
  uint32_t apb_addr_ = 0;
  uint32_t apb_data_ = 0;
  uint8_t apb_strb_ = 0xF;
  bool apb_write_ = false;
  bool apb_compare_ = true;
  bool apb_done_ = false;
  uint64_t apb_start_ = 0;
  ApbTiming apb_timing_;
  ApbOutcome apb_seen_;
  // other answers that a read may give in free order (interface.rst, Requests that meet)
  std::vector<std::pair<ApbOutcome, const char*>> apb_alternatives_;  // with its cover point

  // A header beat is accepted in the cycle after s_axis takes it
  std::optional<SourceBeat> header_taken_;

  // CNT_NODES, CNT_KSUM and CNT_KDEC after a CNT_CLR that met jobs in flight
  bool tree_counters_unknown_ = false;

  // Vector beats that left before their job's TLAST, which the model has not produced yet
  struct EarlyBeat {
    hx::OutBeat beat;
    bool cleared_after = false;  // CNT_CLR came after it left
  };
  std::deque<EarlyBeat> early_;
  uint32_t vector_skew_ = 0;  // packets the model counts late that CNT_CLR had cleared

  // scoreboard
  std::deque<ExpectedJob> jobs_;
  std::optional<ExpectedJob> report_pending_;  // status beat taken, report beat still to come
  uint64_t report_status_cycle_ = 0;
  uint64_t report_held_cycles_ = 0;
  int previous_report_ = -1;  // report option of the last accepted job at the output
  int previous_mode_ = -1;    // and its output mode: 0 no priors, 1 a posteriori, 2 extrinsic
  bool report_all_ = false;
  bool prior_all_ = false;
  uint64_t last_close_cycle_ = 0;  // TLAST of the last job taken
  bool last_close_prior_ = false;  // and that job was an accepted prior job
  uint64_t input_hold_ = 0;
  uint64_t longest_input_hold_ = 0;
  std::vector<JobSpec> release_traffic_;
  std::map<uint64_t, size_t> job_index_;  // sequence number to position in job_timing_
  uint8_t next_tag_ = 0;
  std::array<hx::Cfg, 8> shadow_;
  hx::Cfg staging_;
  uint64_t last_progress_ = 0;
  uint64_t idle_since_ = 0;
  std::vector<VectorTiming> vector_timing_;
  std::vector<JobTiming> job_timing_;
  bool in_reset_ = false;
  bool test_en_ = false;  // low in functional operation
  bool trace_ = false;
  bool keep_going_ = false;  // +keep_going: report every error and run to the end
  bool power_on_ = false;
  int reset_edges_ = 0;
};

}  // namespace tb
