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
  return Rsqrt{rnd(dd, 27), e, mn};
}

int64_t rsqrt_seed(int index) { return tables().seed[index]; }
int64_t rsqrt_cube(int index) { return tables().cube[index]; }

// GIVENS ARRAY

namespace {

constexpr int kSlots = 16;
constexpr int kLeaves = 8;
constexpr int kNodes = 15;
constexpr int kRoot = kNodes - 1;
constexpr int kColumns = 16;  // H columns by stream, then identity columns by antenna
constexpr int kIdentity = 8;
constexpr int kWordWidth = 24;
constexpr int kCoefWidth = 17;
constexpr int kNormWidth = 26;
constexpr int64_t kOne = int64_t(1) << 16;

// Leaves are nodes 0 to 7, and node v >= 8 has children 2 (v - 8) and 2 (v - 8) + 1.
int lower_child(int v) { return 2 * (v - kLeaves); }
int upper_child(int v) { return 2 * (v - kLeaves) + 1; }
int first_slot(int v) { return v < kLeaves ? 2 * v : first_slot(lower_child(v)); }

struct Node {
  int64_t norm2 = 0;  // N[v], 2^-32
  int64_t y = 0;
  int e = 0;
  int64_t pn = 0;  // 2^-16
  int64_t pm = 0;  // norm mantissa, sqrt(N) = pm * 2^(e/2 - 18)
  int64_t cs = 0;  // U1.16, nodes above the leaves only
  int64_t sn = 0;
};

using Column = std::array<C64, kSlots>;
using Tree = std::array<Node, kNodes>;

// An exact sum in 2^-32 units over the square root of N[v], in 2^-16 units
int64_t over_norm(int64_t x, const Node& node) {
  return sat(rnd(sat(rnd(x, node.e / 2), kNormWidth) * node.y, 20), kWordWidth);
}

C64 over_norm(C64 x, const Node& node) { return {over_norm(x.re, node), over_norm(x.im, node)}; }

Tree node_params(const Column& a) {
  Tree nodes{};
  for (int j = 0; j < kLeaves; ++j)
    for (int s = 2 * j; s <= 2 * j + 1; ++s) nodes[j].norm2 += a[s].re * a[s].re + a[s].im * a[s].im;
  for (int v = kLeaves; v < kNodes; ++v) nodes[v].norm2 = nodes[lower_child(v)].norm2 + nodes[upper_child(v)].norm2;

  for (Node& node : nodes) {
    if (node.norm2 <= 0) continue;
    Rsqrt r = rsqrt(node.norm2);
    node.y = r.y;
    node.e = r.e;
    node.pn = over_norm(node.norm2, node);
    node.pm = rnd(r.mn * r.y, 24);
  }

  for (int v = kLeaves; v < kNodes; ++v) {
    Node& node = nodes[v];
    if (node.norm2 > 0) {
      const Node& lower = nodes[lower_child(v)];
      const Node& upper = nodes[upper_child(v)];
      node.cs = satu(rnd(lower.pm * node.y, 22 + (node.e - lower.e) / 2), kCoefWidth);
      node.sn = satu(rnd(upper.pm * node.y, 22 + (node.e - upper.e) / 2), kCoefWidth);
    } else {
      node.cs = kOne;
      node.sn = 0;
    }
  }
  return nodes;
}

// Column b through the rotations of pivot column a. out[0] is the new row of
// the result and out[1] to out[15] are the rows left for the next step.
Column rotate_column(const Column& a, const Column& b, const Tree& nodes) {
  std::array<C64, kNodes> inner{};  // P[v], exact
  std::array<C64, kNodes> acc{};
  std::array<C64, kNodes> z{};

  // leaves
  for (int j = 0; j < kLeaves; ++j) {
    const Node& node = nodes[j];
    const int lo = 2 * j;
    const int hi = 2 * j + 1;
    inner[j] = cmul_conj(a[lo], b[lo]) + cmul_conj(a[hi], b[hi]);
    if (node.norm2 > 0) {
      acc[j] = over_norm(inner[j], node);
      z[j] = over_norm(cmul(a[lo], b[hi]) - cmul(a[hi], b[lo]), node);
    } else {
      acc[j] = b[lo];
      z[j] = b[hi];
    }
  }

  // nodes above the leaves
  for (int v = kLeaves; v < kNodes; ++v) {
    const Node& node = nodes[v];
    inner[v] = inner[lower_child(v)] + inner[upper_child(v)];
    acc[v] = node.norm2 > 0 ? over_norm(inner[v], node) : b[first_slot(v)];
    const C64& lower = acc[lower_child(v)];
    const C64& upper = acc[upper_child(v)];
    z[v] = C64{sat(rnd(node.cs * upper.re - node.sn * lower.re, 16), kWordWidth),
               sat(rnd(node.cs * upper.im - node.sn * lower.im, 16), kWordWidth)};
  }

  // slot 2j + 1 from leaf j, first(R) from every node above
  Column out{};
  out[0] = acc[kRoot];
  for (int v = 0; v < kNodes; ++v) out[v < kLeaves ? 2 * v + 1 : first_slot(upper_child(v))] = z[v];
  return out;
}

}  // namespace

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

  // 1/sigma2 and sigma
  Rsqrt rs = rsqrt(s2);
  res.inv_sigma2 = uint32_t(satu(rnd(rs.y * rs.y, 12 + rs.e), 24));
  const int64_t sig = sat(rnd(s2 * rs.y, 13 + rs.e / 2), kWordWidth);

  // ordering engine input, 2^-18; both triangles kept consistent
  C64 A[kMaxStreams][kMaxStreams];
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) {
      A[i][j] = rnd(g[i][j], 4);
      if (i == j) A[i][j] = C64{A[i][j].re + s2, 0};
      A[j][i] = conj(A[i][j]);
    }

  // pivoted cholesky, order only
  std::array<bool, kMaxStreams> rem{};
  for (int j = 0; j < n; ++j) rem[j] = true;
  C64 chol[kMaxStreams];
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
    for (int j = 0; j < n; ++j)
      if (rem[j]) chol[j] = C64{sat(rnd(A[p][j].re * r.y, sh), 24), sat(rnd(A[p][j].im * r.y, sh), 24)};

    for (int i = 0; i < n; ++i)
      for (int j = i; j < n; ++j) {
        if (!rem[i] || !rem[j]) continue;
        C64 outer = rnd(cmul_conj(chol[i], chol[j]), 14);
        if (i == j) {
          A[i][i] = C64{sat(A[i][i].re - outer.re, 32), 0};
        } else {
          A[i][j] = C64{sat(A[i][j].re - outer.re, 32), sat(A[i][j].im - outer.im, 32)};
          A[j][i] = conj(A[i][j]);
        }
      }
  }

  // givens array on [H; sigma I], identity columns on the H rows, 2^-16
  std::array<Column, kColumns> w{};
  for (int c = 0; c < n; ++c) {
    for (int a = 0; a < m; ++a) w[c][a] = C64{h[c][a].re << 5, h[c][a].im << 5};
    w[c][m + c] = C64{sig, 0};
  }
  for (int a = 0; a < m; ++a) w[kIdentity + a][a] = C64{kOne, 0};

  std::array<bool, kColumns> done{};
  C64 rr[kMaxStreams][kMaxStreams];
  C64 qq[kMaxStreams][kMaxAntennas];
  for (int k = 0; k < n; ++k) {
    const int p = perm[k];
    const Column pivot = w[p];
    const Tree nodes = node_params(pivot);
    done[p] = true;
    rr[k][p] = C64{nodes[kRoot].pn, 0};
    for (int c = 0; c < kColumns; ++c) {
      if (done[c]) continue;
      Column out = rotate_column(pivot, w[c], nodes);
      if (c < kIdentity)
        rr[k][c] = out[0];
      else
        qq[k][c - kIdentity] = out[0];
      for (int s = 0; s + 1 < kSlots; ++s) w[c][s] = out[s + 1];
      w[c][kSlots - 1] = C64{};
    }
  }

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
      res.qh[k][a] = Cplx{int32_t(sat(rnd(qq[k][a].re, 2), 16)), int32_t(sat(rnd(qq[k][a].im, 2), 16))};
  }
  return res;
}

}  // namespace hx
