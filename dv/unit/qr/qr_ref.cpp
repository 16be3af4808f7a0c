#include "qr_ref.h"

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <limits>

namespace qr_ref {

namespace {

using hx::kMaxAntennas;
using hx::kMaxStreams;

struct C {
  int64_t re = 0;
  int64_t im = 0;
};

int64_t rnd(int64_t value, int shift) { return (value + (int64_t{1} << (shift - 1))) >> shift; }

int64_t sat(int64_t value, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  return std::clamp(value, low, high);
}

int64_t satu(int64_t value, int width) {
  return std::clamp(value, int64_t{0}, (int64_t{1} << width) - 1);
}

C conj(C value) { return {value.re, -value.im}; }

// conj(a) * b
C conj_mul(C a, C b) { return {a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re}; }

C mul(C a, C b) { return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re}; }

int64_t seed(int index) {
  return static_cast<int64_t>(std::floor(65536.0 / std::sqrt((index + 256.5) / 256.0) + 0.5));
}

void rsqrt(int64_t d, int64_t& y, int& e) {
  int msb = 63;
  while (((d >> msb) & 1) == 0) --msb;
  e = msb - (msb % 2);
  const int64_t mn = (e <= 22) ? (d << (22 - e)) : (d >> (e - 22));
  const int index = static_cast<int>((mn >> 14) - 256);
  const int64_t s = seed(index);
  const int64_t cube = rnd(s * s * s, 24);
  const int64_t dd = 3 * s * (int64_t{1} << 30) - mn * cube;
  y = rnd(dd, 27);
}

}  // namespace

hx::QrRes fixed(const hx::Channel& channel) {
  hx::QrRes result;
  result.job = channel.job;
  if (hx::rejected(channel.job.status)) return result;

  const int n = channel.job.cfg.streams;
  const int m = channel.job.cfg.antennas;
  const int64_t s2 = std::max<int64_t>(channel.job.sigma2, hx::kSigma2Min);

  // inputs
  C h[kMaxStreams][kMaxAntennas];
  for (int c = 0; c < kMaxStreams; ++c) {
    for (int a = 0; a < kMaxAntennas; ++a) {
      const bool used = c < n && a < m;
      h[c][a] = used ? C{channel.h[c][a].i, channel.h[c][a].q} : C{};
    }
  }

  // Gram matrix, upper triangle
  C g[kMaxStreams][kMaxStreams];
  for (int i = 0; i < kMaxStreams; ++i) {
    for (int j = i; j < kMaxStreams; ++j) {
      C sum;
      for (int a = 0; a < kMaxAntennas; ++a) {
        const C term = conj_mul(h[i][a], h[j][a]);
        sum.re += term.re;
        sum.im += term.im;
      }
      g[i][j] = sum;
    }
  }

  C A[kMaxStreams][kMaxStreams];
  for (int i = 0; i < n; ++i) {
    for (int j = i; j < n; ++j) {
      A[i][j] = {rnd(g[i][j].re, 4) + (i == j ? s2 : 0), rnd(g[i][j].im, 4)};
    }
  }
  auto read_a = [&](int i, int j) { return i <= j ? A[i][j] : conj(A[j][i]); };

  // pivoted Cholesky
  C rr[kMaxStreams][kMaxStreams];
  int64_t ys[kMaxStreams] = {};
  int es[kMaxStreams] = {};
  int perm[kMaxStreams] = {};
  bool remaining[kMaxStreams] = {};
  for (int j = 0; j < n; ++j) remaining[j] = true;

  for (int k = 0; k < n; ++k) {
    int p = -1;
    for (int j = 0; j < n; ++j) {
      if (remaining[j] && (p < 0 || A[j][j].re < A[p][p].re)) p = j;
    }
    perm[k] = p;
    remaining[p] = false;
    const int64_t d = std::max(A[p][p].re, s2);
    int64_t y = 0;
    int e = 0;
    rsqrt(d, y, e);
    const int shift = 13 + e / 2;
    rr[k][p] = {sat(rnd(d * y, shift), 24), 0};
    for (int j = 0; j < n; ++j) {
      if (!remaining[j]) continue;
      const C a = read_a(p, j);
      rr[k][j] = {sat(rnd(a.re * y, shift), 24), sat(rnd(a.im * y, shift), 24)};
    }
    for (int i = 0; i < n; ++i) {
      for (int j = i; j < n; ++j) {
        if (!remaining[i] || !remaining[j]) continue;
        const C t = conj_mul(rr[k][i], rr[k][j]);
        A[i][j].re = sat(A[i][j].re - rnd(t.re, 14), 32);
        A[i][j].im = sat(A[i][j].im - rnd(t.im, 14), 32);
      }
    }
    ys[k] = y;
    es[k] = e;
  }

  // Q1 columns
  C q[kMaxStreams][kMaxAntennas];
  for (int k = 0; k < n; ++k) {
    const int p = perm[k];
    for (int a = 0; a < kMaxAntennas; ++a) {
      C acc{h[p][a].re * (int64_t{1} << 21), h[p][a].im * (int64_t{1} << 21)};
      for (int l = 0; l < k; ++l) {
        const C t = mul(q[l][a], rr[l][p]);
        acc.re -= t.re;
        acc.im -= t.im;
      }
      const C v{sat(rnd(acc.re, 16), 24), sat(rnd(acc.im, 16), 24)};
      const int shift = 11 + es[k] / 2;
      q[k][a] = {sat(rnd(v.re * ys[k], shift), 18), sat(rnd(v.im * ys[k], shift), 18)};
    }
  }

  // 1/sigma2
  {
    int64_t y = 0;
    int e = 0;
    rsqrt(s2, y, e);
    result.inv_sigma2 = static_cast<uint32_t>(satu(rnd(y * y, 12 + e), 24));
  }

  // output fields
  auto gram_entry = [&](int i, int j) { return i <= j ? g[i][j] : conj(g[j][i]); };
  for (int k = 0; k < n; ++k) {
    const int p = perm[k];
    result.perm[k] = static_cast<uint8_t>(p);
    result.r.diag[k] = static_cast<int32_t>(satu(rnd(rr[k][p].re, 5), 17));
    result.gram.diag[k] = static_cast<int32_t>(sat(rnd(g[p][p].re, 6), 32));
    for (int a = 0; a < kMaxAntennas; ++a) {
      result.qh[k][a].i = static_cast<int32_t>(sat(rnd(q[k][a].re, 2), 16));
      result.qh[k][a].q = static_cast<int32_t>(sat(rnd(-q[k][a].im, 2), 16));
    }
    for (int l = k + 1; l < n; ++l) {
      const int index = hx::off_index(k, l);
      const C r = rr[k][perm[l]];
      result.r.off[index] = {static_cast<int32_t>(sat(rnd(r.re, 5), 18)),
                             static_cast<int32_t>(sat(rnd(r.im, 5), 18))};
      const C gv = gram_entry(p, perm[l]);
      result.gram.off[index] = {static_cast<int32_t>(sat(rnd(gv.re, 6), 32)),
                                static_cast<int32_t>(sat(rnd(gv.im, 6), 32))};
    }
  }
  return result;
}

FloatQr reference(const hx::Channel& channel) {
  using cd = std::complex<double>;
  FloatQr out;
  const int n = channel.job.cfg.streams;
  const int m = channel.job.cfg.antennas;
  out.n = n;
  out.m = m;
  const double sigma2 =
      std::max<double>(channel.job.sigma2, hx::kSigma2Min) / static_cast<double>(1 << 18);
  const double sigma = std::sqrt(sigma2);
  const int rows = m + n;

  // columns of [H; sigma I], modified Gram-Schmidt with least-norm pivoting
  std::array<std::array<cd, kMaxAntennas + kMaxStreams>, kMaxStreams> col{};
  for (int c = 0; c < n; ++c) {
    for (int a = 0; a < m; ++a) {
      col[c][a] = cd(channel.h[c][a].i, channel.h[c][a].q) / 2048.0;
    }
    col[c][m + c] = sigma;
  }
  std::array<bool, kMaxStreams> remaining{};
  for (int c = 0; c < n; ++c) remaining[c] = true;
  out.min_gap = std::numeric_limits<double>::infinity();

  for (int k = 0; k < n; ++k) {
    std::array<double, kMaxStreams> norm2{};
    int best = -1;
    for (int c = 0; c < n; ++c) {
      if (!remaining[c]) continue;
      for (int row = 0; row < rows; ++row) norm2[c] += std::norm(col[c][row]);
      if (best < 0 || norm2[c] < norm2[best]) best = c;
    }
    for (int c = 0; c < n; ++c) {
      if (remaining[c] && c != best) {
        out.min_gap = std::min(out.min_gap, (norm2[c] - norm2[best]) / norm2[best]);
      }
    }
    out.perm[k] = best;
    remaining[best] = false;
    const double rkk = std::sqrt(norm2[best]);
    std::array<cd, kMaxAntennas + kMaxStreams> qcol{};
    for (int row = 0; row < rows; ++row) qcol[row] = col[best][row] / rkk;
    out.r[k][best] = rkk;
    for (int c = 0; c < n; ++c) {
      if (!remaining[c]) continue;
      cd dot = 0.0;
      for (int row = 0; row < rows; ++row) dot += std::conj(qcol[row]) * col[c][row];
      out.r[k][c] = dot;
      for (int row = 0; row < rows; ++row) col[c][row] -= qcol[row] * dot;
    }
    for (int a = 0; a < m; ++a) out.qh[k][a] = std::conj(qcol[a]);
  }
  return out;
}

}  // namespace qr_ref
