#pragma once

#include <map>
#include <string>

#include "tb_bench.h"

namespace tb {

// A test drives the bench; the full flag selects the long version that make perf runs
using TestFunction = void (*)(Bench&, bool full);

const std::map<std::string, TestFunction>& tests();

// replays of the case files in dv/tests/cases
void test_case_bias(Bench& bench, bool full);
void test_case_pass_through(Bench& bench, bool full);
void test_case_zero_column(Bench& bench, bool full);
void test_case_backlog(Bench& bench, bool full);

}  // namespace tb
