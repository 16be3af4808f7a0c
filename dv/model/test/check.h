// Failure count and check macro shared by the model's test programs.
#pragma once

#include <cstdio>

namespace hx_test {

inline int failures = 0;

}  // namespace hx_test

#define CHECK(cond)                                                \
  do {                                                             \
    if (!(cond)) {                                                 \
      std::printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #cond); \
      ++hx_test::failures;                                         \
    }                                                              \
  } while (0)
