#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

std::string plusarg(int argc, char** argv, const char* name, const char* fallback) {
  const size_t length = std::strlen(name);
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], name, length) == 0) return argv[index] + length;
  }
  return fallback;
}

}  // namespace

namespace tb {
// extra tests of the coverage suite, in dv/tb/tb_cov_*.cpp
const std::map<std::string, TestFunction>& coverage_tests();
}  // namespace tb

int main(int argc, char** argv) {
  const std::string test = plusarg(argc, argv, "+test=", "smoke");
  const uint64_t seed = std::strtoull(plusarg(argc, argv, "+seed=", "1").c_str(), nullptr, 0);
  const bool full = plusarg(argc, argv, "+full", "no") != "no";

  tb::TestFunction function = nullptr;
  for (const auto* table : {&tb::tests(), &tb::coverage_tests()}) {
    const auto found = table->find(test);
    if (found != table->end()) function = found->second;
  }
  if (function == nullptr) {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 2;
  }

  tb::Bench bench(seed, argc, argv);
  function(bench, full);
  bench.drain();
  bench.final_checks();

#if VM_COVERAGE
  // one data file per run, so that runs in parallel never share one
  const std::string coverage_dir = plusarg(argc, argv, "+coverage_dir=", ".");
  Verilated::threadContextp()->coveragep()->write(
      (coverage_dir + "/" + test + "." + std::to_string(seed) + ".dat").c_str());
#endif

  if (bench.errors() != 0) {
    std::printf("FAIL %s seed %llu: %d errors at cycle %llu\n", test.c_str(),
                static_cast<unsigned long long>(seed), bench.errors(),
                static_cast<unsigned long long>(bench.cycle()));
    return 1;
  }
  std::printf("PASS %s seed %llu, %llu cycles, %llu output beats\n", test.c_str(),
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(bench.cycle()),
              static_cast<unsigned long long>(bench.out_beats()));
  return 0;
}
