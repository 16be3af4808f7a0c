#include "cond_ref.h"

#include <cmath>
#include <complex>
#include <stdexcept>

namespace cond_ref {

namespace {

using i128 = __int128;
constexpr int kIterations = 10;
constexpr int kPivotMin = 2;
constexpr int kAccFrac = 24;

struct C {
  i128 re = 0;
  i128 im = 0;
};

int lead(unsigned __int128 value) {
  int position = 0;
  for (int b = 0; b < 128; ++b) {
    if ((value >> b) & 1) position = b;
  }
  return position;
}

unsigned __int128 mag(i128 value) { return value >= 0 ? value : -value - 1; }

// a << s for s >= 0, floor(a / 2^-s) otherwise; left shifts are held where they
// already exceed every saturation bound
i128 sh(i128 value, int amount) {
  if (amount >= 0) {
    if (value == 0) return 0;
    if (amount > 64) amount = 64;
    return value * (i128(1) << amount);
  }
  if (amount < -127) amount = -127;
  return value >> (-amount);
}

i128 sat(i128 value, int width) {
  i128 max = (i128(1) << (width - 1)) - 1;
  i128 min = -(i128(1) << (width - 1));
  return value > max ? max : (value < min ? min : value);
}

struct Norm {
  std::array<C, hx::kMaxStreams> m{};
  int e = 0;
};

// norm() over count complex values
Norm norm(const C* values, int count) {
  unsigned __int128 bits = 0;
  for (int i = 0; i < count; ++i) bits |= mag(values[i].re) | mag(values[i].im);
  Norm result;
  result.e = lead(bits) - 16;
  for (int i = 0; i < count; ++i) {
    result.m[i].re = sh(values[i].re, -result.e);
    result.m[i].im = sh(values[i].im, -result.e);
  }
  return result;
}

void norm_real(i128 value, i128* m, int* e) {
  *e = lead(mag(value)) - 16;
  *m = sh(value, -*e);
}

uint32_t seed(int index) {
  return uint32_t(std::floor(131072.0 / std::sqrt((index + 0.5) / 64.0) + 0.5));
}

constexpr uint16_t kGridScale[8] = {46341, 20724, 10112, 5026, 2510, 2510, 2510, 2510};

}  // namespace

void rsqrt(uint64_t x, int e, uint32_t* y, int* q) {
  if (x == 0) throw std::runtime_error("rsqrt of zero");
  int L = lead(x);
  int s = ((L - 17 + e) % 2 == 0) ? L - 17 : L - 16;
  i128 xn = sh(i128(x), -s);
  *q = (18 + s + e) / 2;
  int index = int(xn >> 12);
  if (index < 16 || index > 63) throw std::runtime_error("rsqrt index out of range");
  i128 y0 = seed(index);
  i128 t1 = (y0 * y0) >> 17;
  i128 t2 = (xn * t1) >> 18;
  i128 t3 = 3 * (i128(1) << 17) - t2;
  i128 result = (y0 * t3) >> 18;
  if (result > (1 << 18) - 1) result = (1 << 18) - 1;
  *y = uint32_t(result);
}

hx::Ctx cond(const hx::QrRes& res, Trace* trace) {
  Trace local;
  Trace& tr = trace ? *trace : local;
  tr = Trace{};

  hx::Ctx ctx;
  ctx.job = res.job;
  ctx.perm = res.perm;
  ctx.r = res.r;
  ctx.qh = res.qh;
  ctx.inv_sigma2 = res.inv_sigma2;
  if (hx::rejected(res.job.status)) {
    ctx.kappa = 0;
    ctx.chan_k = 0;
    ctx.singular = false;
    return ctx;
  }

  // column scaling, and the four bits below the kept ones of the same sum
  for (int b = 0; b < hx::kMaxStreams; ++b) {
    int mod = res.job.cfg.mod[res.perm[b] & 7] & 7;
    i128 c = kGridScale[mod];
    auto scale = [&](int32_t value) {
      return int32_t(sat((i128(value) * c + (1 << 15)) >> 16, 18));
    };
    auto fraction = [&](int32_t value) {
      return uint8_t(uint64_t(i128(value) * c + (1 << 15)) >> 12 & 0xF);
    };
    ctx.r.diag[b] = scale(res.r.diag[b]);
    ctx.r_frac.diag[b] = fraction(res.r.diag[b]);
    for (int a = 0; a < b; ++a) {
      hx::Cplx& entry = ctx.r.off[hx::off_index(a, b)];
      const hx::Cplx& source = res.r.off[hx::off_index(a, b)];
      entry.i = scale(source.i);
      entry.q = scale(source.q);
      ctx.r_frac.off[hx::off_index(a, b)] = {fraction(source.i), fraction(source.q)};
    }
  }

  const int n = res.job.cfg.streams;
  if (n < 1 || n > 8) throw std::runtime_error("stream count out of range");

  // gram normalisation
  i128 dmax = 0;
  for (int i = 0; i < n; ++i) dmax = std::max<i128>(dmax, res.gram.diag[i]);
  int gs = lead(dmax) - 16;
  tr.gram_shift = gs;
  C A[8][8];  // full Hermitian
  for (int i = 0; i < n; ++i) {
    A[i][i].re = sat(sh(res.gram.diag[i], -gs), 18);
    for (int j = i + 1; j < n; ++j) {
      const hx::Cplx& g = res.gram.off[hx::off_index(i, j)];
      A[i][j].re = sat(sh(g.i, -gs), 18);
      A[i][j].im = sat(sh(g.q, -gs), 18);
      A[j][i].re = A[i][j].re;
      A[j][i].im = -A[i][j].im;
    }
  }

  // power method
  C v[8], prev[8];
  for (int i = 0; i < n; ++i) v[i] = C{i128(1) << 16, 0};
  int e10 = 0;
  for (int t = 1; t <= kIterations; ++t) {
    C z[8];
    for (int i = 0; i < n; ++i) {
      for (int j = 0; j < n; ++j) {
        z[i].re += A[i][j].re * v[j].re - A[i][j].im * v[j].im;
        z[i].im += A[i][j].re * v[j].im + A[i][j].im * v[j].re;
      }
    }
    Norm nz = norm(z, n);
    for (int i = 0; i < n; ++i) {
      prev[i] = v[i];
      v[i] = nz.m[i];
    }
    e10 = nz.e;
  }
  i128 ar = 0, cr = 0;
  for (int i = 0; i < n; ++i) {
    ar += prev[i].re * v[i].re + prev[i].im * v[i].im;
    cr += prev[i].re * prev[i].re + prev[i].im * prev[i].im;
  }
  tr.ar = ar;
  tr.cr = cr;
  tr.e10 = e10;

  // Cholesky and forward solve; R0 in place in the upper triangle of a
  C a[8][8];
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) a[i][j] = A[i][j];
  C s[8];
  uint32_t p[8] = {};
  int q[8] = {};
  C mx[8];
  int ex[8] = {};
  bool singular = (dmax == 0);
  for (int k = 0; k < n && !singular; ++k) {
    i128 D = a[k][k].re;
    if (D <= kPivotMin) {
      singular = true;
      break;
    }
    rsqrt(uint64_t(D), -16, &p[k], &q[k]);
    int shift = 17 + q[k];
    a[k][k].re = (D * p[k]) >> shift;
    a[k][k].im = 0;
    for (int j = k + 1; j < n; ++j) {
      a[k][j].re = sat((a[k][j].re * p[k]) >> shift, 18);
      a[k][j].im = sat((a[k][j].im * p[k]) >> shift, 18);
    }
    for (int i = k + 1; i < n; ++i) {
      for (int j = i; j < n; ++j) {
        const C& rki = a[k][i];
        const C& rkj = a[k][j];
        i128 re = rki.re * rkj.re + rki.im * rkj.im;
        i128 im = rki.re * rkj.im - rki.im * rkj.re;
        a[i][j].re = sat(a[i][j].re - (re >> 16), 18);
        a[i][j].im = (i == j) ? 0 : sat(a[i][j].im - (im >> 16), 18);
      }
    }
    i128 b = (s[k].re <= 0) ? 1 : -1;
    C w{sat(b * (i128(1) << kAccFrac) - s[k].re, 48), sat(-s[k].im, 48)};
    Norm nw = norm(&w, 1);
    mx[k].re = (nw.m[0].re * p[k]) >> 18;
    mx[k].im = (nw.m[0].im * p[k]) >> 18;
    ex[k] = nw.e + 1 - q[k];
    for (int j = k + 1; j < n; ++j) {
      const C& r = a[k][j];
      i128 re = r.re * mx[k].re + r.im * mx[k].im;  // conj(r) * mx
      i128 im = r.re * mx[k].im - r.im * mx[k].re;
      s[j].re = sat(s[j].re + sat(sh(re, ex[k] - 16), 48), 48);
      s[j].im = sat(s[j].im + sat(sh(im, ex[k] - 16), 48), 48);
    }
    tr.qx[k] = uint64_t(mx[k].re * mx[k].re + mx[k].im * mx[k].im);
    tr.ex[k] = ex[k];
  }
  tr.singular = singular;
  for (int i = 0; i < n; ++i)
    for (int j = i; j < n; ++j) tr.r0[i][j] = {int64_t(a[i][j].re), int64_t(a[i][j].im)};

  uint16_t kappa = 0xFFFF;
  if (!singular) {
    // backward solve
    C t[8];
    for (int i = 0; i < n; ++i) {
      t[i].re = sat(sh(mx[i].re, ex[i]), 48);
      t[i].im = sat(sh(mx[i].im, ex[i]), 48);
    }
    for (int i = n - 1; i >= 0; --i) {
      Norm nt = norm(&t[i], 1);
      C my{(nt.m[0].re * p[i]) >> 18, (nt.m[0].im * p[i]) >> 18};
      int ey = nt.e + 1 - q[i];
      for (int j = 0; j < i; ++j) {
        const C& r = a[j][i];
        i128 re = r.re * my.re - r.im * my.im;
        i128 im = r.re * my.im + r.im * my.re;
        t[j].re = sat(t[j].re - sat(sh(re, ey - 16), 48), 48);
        t[j].im = sat(t[j].im - sat(sh(im, ey - 16), 48), 48);
      }
      tr.qy[i] = uint64_t(my.re * my.re + my.im * my.im);
      tr.ey[i] = ey;
    }

    // kappa
    int top_x = tr.ex[0], top_y = tr.ey[0];
    for (int k = 1; k < n; ++k) {
      top_x = std::max(top_x, tr.ex[k]);
      top_y = std::max(top_y, tr.ey[k]);
    }
    i128 nx = 0, ny = 0;
    for (int k = 0; k < n; ++k) {
      int dx = 2 * (top_x - tr.ex[k]);
      int dy = 2 * (top_y - tr.ey[k]);
      nx += dx >= 64 ? 0 : i128(tr.qx[k] >> dx);
      ny += dy >= 64 ? 0 : i128(tr.qy[k] >> dy);
    }
    if (ar > 0 && cr != 0 && nx != 0 && ny != 0) {
      i128 ma, mc, mnx, mny;
      int ea, ec, enx, eny;
      norm_real(ar, &ma, &ea);
      norm_real(cr, &mc, &ec);
      norm_real(nx, &mnx, &enx);
      norm_real(ny, &mny, &eny);
      i128 P = (ma * mny) >> 16;
      i128 Q = (mc * mnx) >> 16;
      int e0 = ea + eny - ec - enx + e10 - 16 + 2 * (top_y - top_x);
      uint32_t y;
      int qq;
      rsqrt(uint64_t(P * Q), -e0, &y, &qq);
      i128 value = sh(P * y, -9 - qq);
      kappa = value > 0xFFFF ? 0xFFFF : uint16_t(value);
    }
  }
  ctx.kappa = kappa;
  ctx.singular = singular;
  ctx.chan_k = kappa > res.job.cfg.kappa_th ? res.job.cfg.k_high : res.job.cfg.k_low;
  return ctx;
}

}  // namespace cond_ref
