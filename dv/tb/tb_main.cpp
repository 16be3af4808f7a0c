#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"
#include "verilated.h"

namespace {

std::string plusarg(int argc, char** argv, const char* name, const char* fallback) {
  const size_t length = std::strlen(name);
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], name, length) == 0) return argv[index] + length;
  }
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  const std::string test = plusarg(argc, argv, "+test=", "smoke");
  const uint64_t seed = std::strtoull(plusarg(argc, argv, "+seed=", "1").c_str(), nullptr, 0);
  const bool full = plusarg(argc, argv, "+full", "no") != "no";

  const auto& table = tb::tests();
  const auto found = table.find(test);
  if (found == table.end()) {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 2;
  }

  tb::Bench bench(seed, argc, argv);
  found->second(bench, full);
  bench.drain();
  bench.final_checks();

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
