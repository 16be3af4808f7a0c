#pragma once

#include <map>
#include <string>

#include "tb_bench.h"

namespace tb {

// A test drives the bench; the full flag selects the long version that make perf runs
using TestFunction = void (*)(Bench&, bool full);

const std::map<std::string, TestFunction>& tests();

}  // namespace tb
