#pragma once

#include <algorithm>
#include <cstdint>

namespace hx {

// Round half up by s bits with an arithmetic shift; s = 0 returns x
inline int64_t rnd(int64_t x, int s) { return s > 0 ? (x + (int64_t(1) << (s - 1))) >> s : x; }

inline int64_t sat(int64_t x, int w) {
  int64_t hi = (int64_t(1) << (w - 1)) - 1;
  return std::clamp(x, -hi - 1, hi);
}

inline int64_t satu(int64_t x, int w) { return std::clamp<int64_t>(x, 0, (int64_t(1) << w) - 1); }

struct C64 {
  int64_t re = 0;
  int64_t im = 0;
};

inline C64 operator+(C64 a, C64 b) { return {a.re + b.re, a.im + b.im}; }
inline C64 operator-(C64 a, C64 b) { return {a.re - b.re, a.im - b.im}; }
inline C64 conj(C64 a) { return {a.re, -a.im}; }
inline C64 cmul(C64 a, C64 b) { return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re}; }
inline C64 cmul_conj(C64 a, C64 b) { return {a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re}; }
inline C64 rnd(C64 x, int s) { return {rnd(x.re, s), rnd(x.im, s)}; }

struct Rsqrt {
  int64_t y;       // U1.20 mantissa
  int e;           // even shift, 1/sqrt(d) = y * 2^-20 * 2^(-e/2)
  int64_t mn = 0;  // U2.22 normalised argument, d * 2^(22 - e) truncated
};

Rsqrt rsqrt(int64_t d);  // 1 <= d < 2^62
int64_t rsqrt_seed(int index);
int64_t rsqrt_cube(int index);

}  // namespace hx
