#pragma once

#include <array>
#include <complex>

#include "hx_model.h"

namespace qr_ref {

// Fixed-point sorted MMSE QR as written in doc/qr.rst
hx::QrRes fixed(const hx::Channel& channel);

// Double-precision sorted MMSE QR of [H; sigma I] on the same inputs
struct FloatQr {
  int n = 0;
  int m = 0;
  std::array<int, hx::kMaxStreams> perm{};
  std::array<std::array<std::complex<double>, hx::kMaxStreams>, hx::kMaxStreams> r{};
  std::array<std::array<std::complex<double>, hx::kMaxAntennas>, hx::kMaxStreams> qh{};
  double min_gap = 0.0;  // smallest relative gap between the two least residual norms of a step
};

FloatQr reference(const hx::Channel& channel);

}  // namespace qr_ref
