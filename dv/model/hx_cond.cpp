#include <cmath>

#include "hx_arith.h"
#include "hx_model.h"

namespace hx {

namespace {

using i128 = __int128;

int lead(int64_t a) { return a > 0 ? 63 - __builtin_clzll(uint64_t(a)) : 0; }
int64_t mag(int64_t a) { return a >= 0 ? a : -a - 1; }

// sh() followed by a clamp to w signed bits, safe for any shift
int64_t sh_sat(int64_t a, int s, int w) {
  if (a == 0) return 0;
  if (s < 0) return sat(s <= -63 ? (a < 0 ? -1 : 0) : a >> -s, w);
  if (s >= w) return sat(a < 0 ? INT64_MIN : INT64_MAX, w);
  i128 v = i128(a) << s;
  i128 hi = (i128(1) << (w - 1)) - 1;
  if (v > hi) return int64_t(hi);
  if (v < -hi - 1) return int64_t(-hi - 1);
  return int64_t(v);
}

int64_t sh(int64_t a, int s) { return sh_sat(a, s, 64); }

C64 sh_sat(C64 a, int s, int w) { return {sh_sat(a.re, s, w), sh_sat(a.im, s, w)}; }

struct Normed {
  std::vector<C64> mant;
  int e = 0;
};

Normed norm(const std::vector<C64>& values) {
  int64_t m = 0;
  for (const C64& c : values) m |= mag(c.re) | mag(c.im);
  Normed out;
  out.e = lead(m) - 16;
  for (const C64& c : values) out.mant.push_back({sh(c.re, -out.e), sh(c.im, -out.e)});
  return out;
}

Normed norm_real(int64_t x) { return norm({C64{x, 0}}); }

struct SeedTable {
  std::array<int64_t, 64> seed{};
  SeedTable() {
    for (int i = 16; i < 64; ++i) seed[i] = int64_t(std::round(131072.0 / std::sqrt((i + 0.5) / 64.0)));
  }
};

struct Rs {
  int64_t y;
  int q;
};

Rs cond_rsqrt(int64_t x, int ex) {
  static const SeedTable table;
  int l = lead(x);
  int s = ((l - 17 + ex) % 2 == 0) ? l - 17 : l - 16;
  int64_t xn = sh(x, -s);
  int q = (18 + s + ex) / 2;
  int64_t y0 = table.seed[xn >> 12];
  int64_t t1 = (y0 * y0) >> 17;
  int64_t t2 = (xn * t1) >> 18;
  int64_t t3 = 3 * (int64_t(1) << 17) - t2;
  return Rs{std::min((y0 * t3) >> 18, (int64_t(1) << 18) - 1), q};
}

C64 scale(C64 c, int64_t p, int s) { return {(c.re * p) >> s, (c.im * p) >> s}; }

constexpr uint16_t kKappaMax = 0xFFFF;

// Returns kappa, with singular set when a pivot fails
uint16_t estimate(const Gram& gram, int n, bool& singular) {
  singular = false;

  // gram normalisation
  C64 g[kMaxStreams][kMaxStreams];
  for (int i = 0; i < n; ++i) {
    g[i][i] = C64{gram.diag[i], 0};
    for (int j = i + 1; j < n; ++j) g[i][j] = C64{gram.off[off_index(i, j)].i, gram.off[off_index(i, j)].q};
  }
  int64_t dmax = 0;
  for (int i = 0; i < n; ++i) dmax = std::max(dmax, g[i][i].re);
  if (dmax == 0) {
    singular = true;
    return kKappaMax;
  }
  int gs = lead(dmax) - 16;
  C64 A[kMaxStreams][kMaxStreams];
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) {
      A[i][j] = sh_sat(g[i][j], -gs, 18);
      if (i == j) A[i][j].im = 0;
      A[j][i] = conj(A[i][j]);
    }

  // power method
  std::vector<C64> v(n, C64{int64_t(1) << 16, 0});
  std::vector<C64> v9;
  int e10 = 0;
  for (int t = 1; t <= 10; ++t) {
    std::vector<C64> z(n);
    for (int i = 0; i < n; ++i)
      for (int j = 0; j < n; ++j) z[i] = z[i] + cmul(A[i][j], v[j]);
    if (t == 10) v9 = v;
    Normed nz = norm(z);
    v = nz.mant;
    if (t == 10) e10 = nz.e;
  }
  int64_t ar = 0, cr = 0;
  for (int i = 0; i < n; ++i) {
    ar += v9[i].re * v[i].re + v9[i].im * v[i].im;
    cr += v9[i].re * v9[i].re + v9[i].im * v9[i].im;
  }

  // cholesky and forward solve, upper triangle of a in place
  C64 a[kMaxStreams][kMaxStreams];
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) a[i][j] = A[i][j];
  C64 r[kMaxStreams][kMaxStreams];
  std::array<int64_t, kMaxStreams> p{};
  std::array<int, kMaxStreams> q{};
  std::vector<C64> s(n), mx(n);
  std::vector<int> ex(n);
  std::vector<int64_t> qx(n);
  for (int k = 0; k < n; ++k) {
    int64_t d = a[k][k].re;
    if (d <= 2) {
      singular = true;
      return kKappaMax;
    }
    Rs rs = cond_rsqrt(d, -16);
    p[k] = rs.y;
    q[k] = rs.q;
    r[k][k] = C64{(d * p[k]) >> (17 + q[k]), 0};
    for (int j = k + 1; j < n; ++j) {
      C64 x = scale(a[k][j], p[k], 17 + q[k]);
      r[k][j] = C64{sat(x.re, 18), sat(x.im, 18)};
    }
    for (int i = k + 1; i < n; ++i)
      for (int j = i; j < n; ++j) {
        C64 prod = cmul_conj(r[k][i], r[k][j]);
        a[i][j] = C64{sat(a[i][j].re - (prod.re >> 16), 18), sat(a[i][j].im - (prod.im >> 16), 18)};
        if (i == j) a[i][j].im = 0;
      }

    int64_t b = s[k].re <= 0 ? 1 : -1;
    C64 w{sat(b * (int64_t(1) << 24) - s[k].re, 48), sat(-s[k].im, 48)};
    Normed nw = norm({w});
    mx[k] = scale(nw.mant[0], p[k], 18);
    ex[k] = nw.e + 1 - q[k];
    for (int j = k + 1; j < n; ++j) {
      C64 term = sh_sat(cmul_conj(r[k][j], mx[k]), ex[k] - 16, 48);
      s[j] = C64{sat(s[j].re + term.re, 48), sat(s[j].im + term.im, 48)};
    }
    qx[k] = mx[k].re * mx[k].re + mx[k].im * mx[k].im;
  }

  // backward solve
  std::vector<C64> t(n);
  std::vector<int> ey(n);
  std::vector<int64_t> qy(n);
  for (int i = 0; i < n; ++i) t[i] = sh_sat(mx[i], ex[i], 48);
  for (int i = n - 1; i >= 0; --i) {
    Normed nt = norm({t[i]});
    C64 my = scale(nt.mant[0], p[i], 18);
    ey[i] = nt.e + 1 - q[i];
    for (int j = 0; j < i; ++j) {
      C64 term = sh_sat(cmul(r[j][i], my), ey[i] - 16, 48);
      t[j] = C64{sat(t[j].re - term.re, 48), sat(t[j].im - term.im, 48)};
    }
    qy[i] = my.re * my.re + my.im * my.im;
  }

  // kappa
  int ex_max = *std::max_element(ex.begin(), ex.end());
  int ey_max = *std::max_element(ey.begin(), ey.end());
  int64_t nx = 0, ny = 0;
  for (int k = 0; k < n; ++k) {
    nx += sh(qx[k], -2 * (ex_max - ex[k]));
    ny += sh(qy[k], -2 * (ey_max - ey[k]));
  }
  if (ar <= 0 || cr == 0 || nx == 0 || ny == 0) return kKappaMax;
  Normed na = norm_real(ar), nc = norm_real(cr), nxn = norm_real(nx), nyn = norm_real(ny);
  int64_t pp = (na.mant[0].re * nyn.mant[0].re) >> 16;
  int64_t qq = (nc.mant[0].re * nxn.mant[0].re) >> 16;
  int e0 = na.e + nyn.e - nc.e - nxn.e + e10 - 16 + 2 * (ey_max - ex_max);
  Rs rs = cond_rsqrt(pp * qq, -e0);
  int64_t kappa = sh(pp * rs.y, -9 - rs.q);
  return uint16_t(std::min<int64_t>(kKappaMax, std::max<int64_t>(kappa, 0)));
}

constexpr std::array<int64_t, 8> kGridScale = {46341, 20724, 10112, 5026, 2510, 2510, 2510, 2510};

}  // namespace

Ctx cond(const QrRes& res) {
  Ctx ctx;
  ctx.job = res.job;
  ctx.perm = res.perm;
  ctx.qh = res.qh;
  ctx.inv_sigma2 = res.inv_sigma2;
  ctx.r = res.r;
  if (rejected(res.job.status)) return ctx;

  const Cfg& cfg = res.job.cfg;
  bool singular = false;
  ctx.kappa = estimate(res.gram, cfg.streams, singular);
  ctx.singular = singular;
  ctx.chan_k = ctx.kappa > cfg.kappa_th ? cfg.k_high : cfg.k_low;

  // column scaling, with the four bits below the kept ones whether or not the entry saturated
  for (int b = 0; b < kMaxStreams; ++b) {
    int64_t c = kGridScale[cfg.mod[res.perm[b]] & 7];
    auto scaled = [c](int32_t x) { return int32_t(sat((int64_t(x) * c + (1 << 15)) >> 16, 18)); };
    auto extra = [c](int32_t x) { return uint8_t(((int64_t(x) * c + (1 << 15)) >> 12) & 0xF); };
    ctx.r.diag[b] = scaled(res.r.diag[b]);
    ctx.r_frac.diag[b] = extra(res.r.diag[b]);
    for (int a = 0; a < b; ++a) {
      int k = off_index(a, b);
      const Cplx e = ctx.r.off[k];
      ctx.r.off[k] = Cplx{scaled(e.i), scaled(e.q)};
      ctx.r_frac.off[k] = CplxFrac{extra(e.i), extra(e.q)};
    }
  }
  return ctx;
}

}  // namespace hx
