#pragma once

#include <map>
#include <string>

#include "tb_bench.h"

namespace tb {

// A test drives the bench; the full flag selects the long version that make perf runs
using TestFunction = void (*)(Bench&, bool full);

const std::map<std::string, TestFunction>& tests();

// An enabled set with one modulation on every stream and fixed K
hx::Cfg make_cfg(int streams, int antennas, int mod, int k);

// Commits a set, waiting for its jobs to leave when the set is still referenced
void setup(Bench& bench, uint8_t set, const hx::Cfg& cfg);

// Member decisions of a job as the model detects it, beside the first record of each member
struct DecisionCount {
  int vectors = 0;
  int differ = 0;            // least-z candidate other than the first record
  int sign_mismatches = 0;   // an LLR whose sign disagrees with the hard decision
  int extrinsic_differ = 0;  // the same for extrinsic LLRs, which may differ
};
DecisionCount model_decisions(const JobSpec& spec);

// replays of the case files in dv/tests/cases
void test_case_bias(Bench& bench, bool full);
void test_case_pass_through(Bench& bench, bool full);
void test_case_zero_column(Bench& bench, bool full);
void test_case_backlog(Bench& bench, bool full);
void test_case_backlog_full(Bench& bench, bool full);

// detection slot changes between adjacent bundles, in tb_slot_tests.cpp
void test_slot_switch_dense(Bench& bench, bool full);
void test_slot_reuse(Bench& bench, bool full);
void test_reset_then_switch(Bench& bench, bool full);

// quality reports, in tb_qual_tests.cpp
void test_qual_shapes(Bench& bench, bool full);
void test_qual_alternate(Bench& bench, bool full);
void test_qual_stall(Bench& bench, bool full);
void test_qual_least_z(Bench& bench, bool full);
void test_qual_busy(Bench& bench, bool full);
void test_qual_reset(Bench& bench, bool full);
void test_qual_idle(Bench& bench, bool full);

// a priori LLRs, in tb_prior_tests.cpp
void test_prior_shapes(Bench& bench, bool full);
void test_prior_alternate(Bench& bench, bool full);
void test_prior_zero(Bench& bench, bool full);
void test_prior_tlast(Bench& bench, bool full);
void test_prior_full_buffer(Bench& bench, bool full);
void test_prior_reset(Bench& bench, bool full);
void test_prior_report(Bench& bench, bool full);
void test_prior_regs(Bench& bench, bool full);
void test_prior_saturate(Bench& bench, bool full);
void test_prior_test_mode(Bench& bench, bool full);

// commits that meet headers, in tb_commit_tests.cpp
void test_commit_header(Bench& bench, bool full);

}  // namespace tb
