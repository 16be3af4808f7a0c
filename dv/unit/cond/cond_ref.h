#pragma once

#include <array>
#include <cstdint>

#include "hx_model.h"

namespace cond_ref {

// Intermediate values of the estimate, for reports when a job mismatches.
struct Trace {
  bool singular = false;
  int gram_shift = 0;
  __int128 ar = 0;
  __int128 cr = 0;
  int e10 = 0;
  std::array<uint64_t, hx::kMaxStreams> qx{};
  std::array<int, hx::kMaxStreams> ex{};
  std::array<uint64_t, hx::kMaxStreams> qy{};
  std::array<int, hx::kMaxStreams> ey{};
  std::array<std::array<std::array<int64_t, 2>, hx::kMaxStreams>, hx::kMaxStreams> r0{};  // [row][column]
};

// The estimator of doc/cond.rst, written from the document alone.
hx::Ctx cond(const hx::QrRes& res, Trace* trace = nullptr);

// (x * 2^e)^(-1/2) = y * 2^(-17-q)
void rsqrt(uint64_t x, int e, uint32_t* y, int* q);

}  // namespace cond_ref
