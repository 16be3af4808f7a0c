#include <cmath>

#include "hx_arith.h"
#include "hx_model.h"

namespace hx {

// RECIPROCAL SQUARE ROOT

namespace {

struct RsqrtTables {
  std::array<int64_t, 768> seed{};
  std::array<int64_t, 768> cube{};
  RsqrtTables() {
    for (int i = 0; i < 768; ++i) {
      seed[i] = int64_t(std::floor(65536.0 / std::sqrt((i + 256.5) / 256.0) + 0.5));
      cube[i] = rnd(seed[i] * seed[i] * seed[i], 24);
    }
  }
};

const RsqrtTables& tables() {
  static const RsqrtTables t;
  return t;
}

}  // namespace

Rsqrt rsqrt(int64_t d) {
  int b = 63 - __builtin_clzll(uint64_t(d));
  int e = b - (b % 2);
  int64_t mn = e <= 22 ? d << (22 - e) : d >> (e - 22);
  int i = int(mn >> 14) - 256;
  int64_t dd = 3 * tables().seed[i] * (int64_t(1) << 30) - mn * tables().cube[i];
  return Rsqrt{rnd(dd, 27), e};
}

int64_t rsqrt_seed(int index) { return tables().seed[index]; }
int64_t rsqrt_cube(int index) { return tables().cube[index]; }

// SORTED MMSE QR

QrRes qr(const Channel& chan) {
  QrRes res;
  res.job = chan.job;
  if (rejected(chan.job.status)) return res;

  const int n = chan.job.cfg.streams;
  const int m = chan.job.cfg.antennas;
  const int64_t s2 = std::max<int64_t>(chan.job.sigma2, kSigma2Min);

  // inputs
  C64 h[kMaxStreams][kMaxAntennas];
  for (int c = 0; c < kMaxStreams; ++c)
    for (int a = 0; a < kMaxAntennas; ++a)
      h[c][a] = (c < n && a < m) ? C64{chan.h[c][a].i, chan.h[c][a].q} : C64{};

  // gram matrix, 2^-22
  C64 g[kMaxStreams][kMaxStreams];
  for (int i = 0; i < kMaxStreams; ++i)
    for (int j = i; j < kMaxStreams; ++j) {
      C64 acc;
      for (int a = 0; a < kMaxAntennas; ++a) acc = acc + cmul_conj(h[i][a], h[j][a]);
      g[i][j] = acc;
      g[j][i] = conj(acc);
    }

  // factor stage input, 2^-18; both triangles kept consistent
  C64 A[kMaxStreams][kMaxStreams];
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) {
      A[i][j] = rnd(g[i][j], 4);
      if (i == j) A[i][j] = C64{A[i][j].re + s2, 0};
      A[j][i] = conj(A[i][j]);
    }

  // pivoted cholesky
  std::array<bool, kMaxStreams> rem{};
  for (int j = 0; j < n; ++j) rem[j] = true;
  C64 rr[kMaxStreams][kMaxStreams];
  int64_t ys[kMaxStreams] = {};
  int es[kMaxStreams] = {};
  Perm perm{};
  for (int k = 0; k < n; ++k) {
    int p = -1;
    for (int j = 0; j < n; ++j)
      if (rem[j] && (p < 0 || A[j][j].re < A[p][p].re)) p = j;
    perm[k] = uint8_t(p);
    rem[p] = false;

    int64_t d = std::max(A[p][p].re, s2);
    Rsqrt r = rsqrt(d);
    int sh = 13 + r.e / 2;
    rr[k][p] = C64{sat(rnd(d * r.y, sh), 24), 0};
    for (int j = 0; j < n; ++j)
      if (rem[j]) rr[k][j] = C64{sat(rnd(A[p][j].re * r.y, sh), 24), sat(rnd(A[p][j].im * r.y, sh), 24)};

    for (int i = 0; i < n; ++i)
      for (int j = i; j < n; ++j) {
        if (!rem[i] || !rem[j]) continue;
        C64 outer = rnd(cmul_conj(rr[k][i], rr[k][j]), 14);
        if (i == j) {
          A[i][i] = C64{sat(A[i][i].re - outer.re, 32), 0};
        } else {
          A[i][j] = C64{sat(A[i][j].re - outer.re, 32), sat(A[i][j].im - outer.im, 32)};
          A[j][i] = conj(A[i][j]);
        }
      }
    ys[k] = r.y;
    es[k] = r.e;
  }

  // Q1 columns, 2^-16
  C64 q[kMaxStreams][kMaxAntennas];
  for (int k = 0; k < n; ++k)
    for (int a = 0; a < kMaxAntennas; ++a) {
      C64 acc{h[perm[k]][a].re << 21, h[perm[k]][a].im << 21};
      for (int l = 0; l < k; ++l) acc = acc - cmul(q[l][a], rr[l][perm[k]]);
      C64 v{sat(rnd(acc.re, 16), 24), sat(rnd(acc.im, 16), 24)};
      int sh = 11 + es[k] / 2;
      q[k][a] = C64{sat(rnd(v.re * ys[k], sh), 18), sat(rnd(v.im * ys[k], sh), 18)};
    }

  // 1/sigma2
  Rsqrt rs = rsqrt(s2);
  res.inv_sigma2 = uint32_t(satu(rnd(rs.y * rs.y, 12 + rs.e), 24));

  // output fields
  res.perm = perm;
  for (int k = 0; k < n; ++k) {
    res.r.diag[k] = int32_t(satu(rnd(rr[k][perm[k]].re, 5), 17));
    res.gram.diag[k] = int32_t(sat(rnd(g[perm[k]][perm[k]].re, 6), 32));
    for (int l = k + 1; l < n; ++l) {
      int o = off_index(k, l);
      C64 r = rr[k][perm[l]];
      res.r.off[o] = Cplx{int32_t(sat(rnd(r.re, 5), 18)), int32_t(sat(rnd(r.im, 5), 18))};
      C64 gg = g[perm[k]][perm[l]];
      res.gram.off[o] = Cplx{int32_t(sat(rnd(gg.re, 6), 32)), int32_t(sat(rnd(gg.im, 6), 32))};
    }
    for (int a = 0; a < m; ++a)
      res.qh[k][a] = Cplx{int32_t(sat(rnd(q[k][a].re, 2), 16)), int32_t(sat(rnd(-q[k][a].im, 2), 16))};
  }
  return res;
}

}  // namespace hx
