#include "qr_ref.h"

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <limits>

namespace qr_ref {

namespace {

using hx::kMaxAntennas;
using hx::kMaxStreams;

// GIVENS ARRAY SHAPE
constexpr int kSlots = 16;
constexpr int kColumns = 16;  // eight H columns, then eight identity columns
constexpr int kLeaves = 8;
constexpr int kNodes = 15;
constexpr int kRoot = kNodes - 1;

struct C {
  int64_t re = 0;
  int64_t im = 0;
};

int64_t rnd(int64_t value, int shift) {
  if (shift == 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

int64_t sat(int64_t value, int width) {
  const int64_t high = (int64_t{1} << (width - 1)) - 1;
  const int64_t low = -(int64_t{1} << (width - 1));
  return std::clamp(value, low, high);
}

int64_t satu(int64_t value, int width) {
  return std::clamp(value, int64_t{0}, (int64_t{1} << width) - 1);
}

C conj(C value) { return {value.re, -value.im}; }

C add(C a, C b) { return {a.re + b.re, a.im + b.im}; }

C sub(C a, C b) { return {a.re - b.re, a.im - b.im}; }

// conj(a) * b
C conj_mul(C a, C b) { return {a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re}; }

C mul(C a, C b) { return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re}; }

int64_t seed(int index) {
  return static_cast<int64_t>(std::floor(65536.0 / std::sqrt((index + 256.5) / 256.0) + 0.5));
}

struct Rsqrt {
  int64_t y = 0;           // U1.20
  int e = 0;               // even
  int64_t normalised = 0;  // mn, U2.22
};

Rsqrt rsqrt(int64_t d) {
  int msb = 62;
  while (((d >> msb) & 1) == 0) --msb;
  Rsqrt out;
  out.e = msb - (msb % 2);
  const int64_t mn = (out.e <= 22) ? (d << (22 - out.e)) : (d >> (out.e - 22));
  out.normalised = mn;
  const int index = static_cast<int>((mn >> 14) - 256);
  const int64_t s = seed(index);
  const int64_t cube = rnd(s * s * s, 24);
  const int64_t dd = 3 * s * (int64_t{1} << 30) - mn * cube;
  out.y = rnd(dd, 27);
  return out;
}

// Tree nodes: leaves 0 to 7, level 2 nodes 8 to 11, level 3 nodes 12 and 13, root 14.
int node_size(int node) {
  if (node < kLeaves) return 2;
  if (node < 12) return 4;
  if (node < kRoot) return 8;
  return kSlots;
}

int node_first(int node) {
  if (node < kLeaves) return 2 * node;
  if (node < 12) return 4 * (node - 8);
  if (node < kRoot) return 8 * (node - 12);
  return 0;
}

int lower_child(int node) { return 2 * (node - kLeaves); }

int upper_child(int node) { return 2 * (node - kLeaves) + 1; }

// Parameters of one step, all from the pivot column
struct Step {
  int64_t norm2[kNodes] = {};  // 2^-32
  Rsqrt inv[kNodes];
  int64_t pn[kNodes] = {};     // 2^-16
  int64_t pm[kNodes] = {};     // norm mantissa, 2^(e/2 - 18)
  int64_t cs[kNodes] = {};     // U1.16, nodes above the leaves
  int64_t sn[kNodes] = {};
};

// x / pn[v] for an exact 2^-32 quantity x, one part
int64_t scale(int64_t value, const Rsqrt& inv) {
  return sat(rnd(sat(rnd(value, inv.e / 2), 26) * inv.y, 20), 24);
}

C scale(C value, const Rsqrt& inv) { return {scale(value.re, inv), scale(value.im, inv)}; }

Step parameters(const C (&pivot)[kSlots]) {
  Step step;
  for (int v = 0; v < kNodes; ++v) {
    for (int s = node_first(v); s < node_first(v) + node_size(v); ++s) {
      step.norm2[v] += pivot[s].re * pivot[s].re + pivot[s].im * pivot[s].im;
    }
    if (step.norm2[v] > 0) {
      step.inv[v] = rsqrt(step.norm2[v]);
      step.pn[v] = scale(step.norm2[v], step.inv[v]);
      step.pm[v] = rnd(step.inv[v].normalised * step.inv[v].y, 24);
    }
  }
  for (int v = kLeaves; v < kNodes; ++v) {
    if (step.norm2[v] > 0) {
      const int lower = lower_child(v);
      const int upper = upper_child(v);
      const int lower_shift = 22 + (step.inv[v].e - step.inv[lower].e) / 2;
      const int upper_shift = 22 + (step.inv[v].e - step.inv[upper].e) / 2;
      step.cs[v] = satu(rnd(step.pm[lower] * step.inv[v].y, lower_shift), 17);
      step.sn[v] = satu(rnd(step.pm[upper] * step.inv[v].y, upper_shift), 17);
    } else {
      step.cs[v] = int64_t{1} << 16;
      step.sn[v] = 0;
    }
  }
  return step;
}

// Rotates one column by the step's tree and returns out[0 .. 15]
void rotate(const Step& step, const C (&pivot)[kSlots], const C (&column)[kSlots], C (&out)[kSlots]) {
  C acc[kNodes];
  C z[kNodes];
  for (int v = 0; v < kNodes; ++v) {
    const int first = node_first(v);
    if (step.norm2[v] > 0) {
      C inner;
      for (int s = first; s < first + node_size(v); ++s) inner = add(inner, conj_mul(pivot[s], column[s]));
      acc[v] = scale(inner, step.inv[v]);
    } else {
      acc[v] = column[first];
    }
  }

  // leaves
  for (int j = 0; j < kLeaves; ++j) {
    if (step.norm2[j] > 0) {
      const C cross = sub(mul(pivot[2 * j], column[2 * j + 1]), mul(pivot[2 * j + 1], column[2 * j]));
      z[j] = scale(cross, step.inv[j]);
    } else {
      z[j] = column[2 * j + 1];
    }
  }

  // nodes above the leaves
  for (int v = kLeaves; v < kNodes; ++v) {
    const C upper = acc[upper_child(v)];
    const C lower = acc[lower_child(v)];
    z[v] = {sat(rnd(step.cs[v] * upper.re - step.sn[v] * lower.re, 16), 24),
            sat(rnd(step.cs[v] * upper.im - step.sn[v] * lower.im, 16), 24)};
  }

  out[0] = acc[kRoot];
  for (int v = 0; v < kNodes; ++v) {
    const int upper_first = v < kLeaves ? 2 * v + 1 : node_first(upper_child(v));
    out[upper_first] = z[v];
  }
}

}  // namespace

hx::QrRes fixed(const hx::Channel& channel) {
  hx::QrRes result;
  result.job = channel.job;
  if (hx::rejected(channel.job.status)) return result;

  const int n = channel.job.cfg.streams;
  const int m = channel.job.cfg.antennas;
  const int64_t s2 = std::max<int64_t>(channel.job.sigma2, hx::kSigma2Min);

  // INPUTS
  C h[kMaxStreams][kMaxAntennas];
  for (int c = 0; c < kMaxStreams; ++c) {
    for (int a = 0; a < kMaxAntennas; ++a) {
      const bool used = c < n && a < m;
      h[c][a] = used ? C{channel.h[c][a].i, channel.h[c][a].q} : C{};
    }
  }

  // GRAM MATRIX, upper triangle
  C g[kMaxStreams][kMaxStreams];
  for (int i = 0; i < kMaxStreams; ++i) {
    for (int j = i; j < kMaxStreams; ++j) {
      C sum;
      for (int a = 0; a < kMaxAntennas; ++a) sum = add(sum, conj_mul(h[i][a], h[j][a]));
      g[i][j] = sum;
    }
  }

  // 1/SIGMA2 AND SIGMA
  const Rsqrt noise = rsqrt(s2);
  result.inv_sigma2 = static_cast<uint32_t>(satu(rnd(noise.y * noise.y, 12 + noise.e), 24));
  const int64_t sig = sat(rnd(s2 * noise.y, 13 + noise.e / 2), 24);

  // PIVOTED CHOLESKY, for the order only
  C A[kMaxStreams][kMaxStreams];
  for (int i = 0; i < n; ++i) {
    for (int j = i; j < n; ++j) {
      A[i][j] = {rnd(g[i][j].re, 4) + (i == j ? s2 : 0), rnd(g[i][j].im, 4)};
    }
  }
  auto read_a = [&](int i, int j) { return i <= j ? A[i][j] : conj(A[j][i]); };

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
    const Rsqrt inv = rsqrt(d);
    const int shift = 13 + inv.e / 2;
    C row[kMaxStreams];
    for (int j = 0; j < n; ++j) {
      if (!remaining[j]) continue;
      const C a = read_a(p, j);
      row[j] = {sat(rnd(a.re * inv.y, shift), 24), sat(rnd(a.im * inv.y, shift), 24)};
    }
    for (int i = 0; i < n; ++i) {
      for (int j = i; j < n; ++j) {
        if (!remaining[i] || !remaining[j]) continue;
        const C t = conj_mul(row[i], row[j]);
        A[i][j].re = sat(A[i][j].re - rnd(t.re, 14), 32);
        A[i][j].im = sat(A[i][j].im - rnd(t.im, 14), 32);
      }
    }
  }

  // GIVENS ARRAY on [H; sigma I] with identity columns appended
  C w[kSlots][kColumns];
  for (int c = 0; c < n; ++c) {
    for (int a = 0; a < m; ++a) w[a][c] = {h[c][a].re * 32, h[c][a].im * 32};
    w[m + c][c] = {sig, 0};
  }
  for (int a = 0; a < m; ++a) w[a][kMaxStreams + a] = {int64_t{1} << 16, 0};

  C rr[kMaxStreams][kMaxStreams];
  C qq[kMaxStreams][kMaxAntennas];
  bool done[kColumns] = {};
  for (int k = 0; k < n; ++k) {
    const int p = perm[k];
    done[p] = true;
    C pivot[kSlots];
    for (int s = 0; s < kSlots; ++s) pivot[s] = w[s][p];
    const Step step = parameters(pivot);
    rr[k][p] = {step.pn[kRoot], 0};

    for (int c = 0; c < kColumns; ++c) {
      if (done[c]) continue;
      C column[kSlots];
      for (int s = 0; s < kSlots; ++s) column[s] = w[s][c];
      C out[kSlots];
      rotate(step, pivot, column, out);
      if (c < kMaxStreams) {
        rr[k][c] = out[0];
      } else {
        qq[k][c - kMaxStreams] = out[0];
      }
      for (int s = 0; s + 1 < kSlots; ++s) w[s][c] = out[s + 1];
      w[kSlots - 1][c] = C{};
    }
  }

  // OUTPUT FIELDS
  auto gram_entry = [&](int i, int j) { return i <= j ? g[i][j] : conj(g[j][i]); };
  for (int k = 0; k < n; ++k) {
    const int p = perm[k];
    result.perm[k] = static_cast<uint8_t>(p);
    result.r.diag[k] = static_cast<int32_t>(satu(rnd(rr[k][p].re, 5), 17));
    result.gram.diag[k] = static_cast<int32_t>(sat(rnd(g[p][p].re, 6), 32));
    for (int a = 0; a < m; ++a) {
      result.qh[k][a].i = static_cast<int32_t>(sat(rnd(qq[k][a].re, 2), 16));
      result.qh[k][a].q = static_cast<int32_t>(sat(rnd(qq[k][a].im, 2), 16));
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
