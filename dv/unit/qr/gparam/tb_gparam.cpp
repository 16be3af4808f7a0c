// Testbench of hx_qr_gparam against its own implementation of the Givens array parameters.
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>

#include "Vhx_qr_gparam.h"
#include "tb_rng.h"
#include "verilated.h"

#ifndef NODE_LATENCY
#error "NODE_LATENCY must be defined from rtl/hx_qr_pkg.sv"
#endif
#ifndef COEF_LATENCY
#error "COEF_LATENCY must be defined from rtl/hx_qr_pkg.sv"
#endif

namespace {

constexpr int kSlots = 16;
constexpr int kNodes = 15;
constexpr int kLeaves = 8;
constexpr int kUpper = kNodes - kLeaves;
constexpr int kWordWidth = 24;
constexpr int kYWidth = 21;
constexpr int kExpWidth = 6;
constexpr int kCoefWidth = 17;
constexpr int kNodeBits = 1 + kYWidth + kExpWidth;
constexpr int kCoefBits = 2 * kCoefWidth;
constexpr int64_t kWordMax = (int64_t{1} << (kWordWidth - 1)) - 1;
constexpr int64_t kWordMin = -(int64_t{1} << (kWordWidth - 1));

// ARITHMETIC OF THE SPECIFICATION

int64_t rnd(int64_t x, int s) { return s == 0 ? x : (x + (int64_t{1} << (s - 1))) >> s; }

int64_t sat(int64_t x, int w) {
  const int64_t high = (int64_t{1} << (w - 1)) - 1;
  const int64_t low = -(int64_t{1} << (w - 1));
  return x > high ? high : (x < low ? low : x);
}

int64_t satu(int64_t x, int w) {
  const int64_t high = (int64_t{1} << w) - 1;
  return x > high ? high : (x < 0 ? 0 : x);
}

struct Tables {
  std::array<int64_t, 768> seed{};
  std::array<int64_t, 768> cube{};
  Tables() {
    for (int i = 0; i < 768; ++i) {
      seed[i] = static_cast<int64_t>(std::floor(65536.0 / std::sqrt((i + 256.5) / 256.0) + 0.5));
      cube[i] = rnd(seed[i] * seed[i] * seed[i], 24);
    }
  }
};

const Tables& tables() {
  static const Tables instance;
  return instance;
}

struct Rsqrt {
  int64_t y = 0;
  int e = 0;
  int64_t mn = 0;
};

Rsqrt rsqrt(int64_t d) {
  if (d < 1 || d >= (int64_t{1} << 62)) {
    std::fprintf(stderr, "rsqrt argument %lld out of range\n", static_cast<long long>(d));
    std::exit(1);
  }
  const int b = 63 - __builtin_clzll(static_cast<uint64_t>(d));
  const int e = b - (b % 2);
  const int64_t mn = e <= 22 ? d << (22 - e) : d >> (e - 22);
  const int i = static_cast<int>((mn >> 14) - 256);
  const int64_t dd = 3 * tables().seed[i] * (int64_t{1} << 30) - mn * tables().cube[i];
  return Rsqrt{rnd(dd, 27), e, mn};
}

struct Part {
  int64_t re = 0;
  int64_t im = 0;
};

using Column = std::array<Part, kSlots>;

struct Node {
  bool nonzero = false;
  int64_t y = 0;
  int e = 0;
};

struct Coef {
  int64_t cs = 0;
  int64_t sn = 0;
};

struct Expected {
  std::array<Node, kNodes> node;
  std::array<Coef, kUpper> coef;
  int64_t pivot_norm = 0;
  std::array<int64_t, kNodes> pn{};
  std::array<int64_t, kNodes> pm{};
  std::array<int64_t, kNodes> norm{};
};

// Node v covers slots first_slot(v) .. first_slot(v) + width(v) - 1.
int node_width(int v) { return v < 8 ? 2 : (v < 12 ? 4 : (v < 14 ? 8 : 16)); }
int node_first(int v) { return v < 8 ? 2 * v : (v < 12 ? 4 * (v - 8) : (v < 14 ? 8 * (v - 12) : 0)); }

Expected reference(const Column& a) {
  Expected out;
  for (int v = 0; v < kNodes; ++v) {
    int64_t n = 0;
    for (int s = node_first(v); s < node_first(v) + node_width(v); ++s) {
      n += a[s].re * a[s].re + a[s].im * a[s].im;
    }
    out.norm[v] = n;
    if (n > 0) {
      const Rsqrt r = rsqrt(n);
      out.node[v] = Node{true, r.y, r.e};
      out.pn[v] = sat(rnd(sat(rnd(n, r.e / 2), 26) * r.y, 20), 24);
      out.pm[v] = rnd(r.mn * r.y, 24);
    } else {
      out.node[v] = Node{};
      out.pn[v] = 0;
      out.pm[v] = 0;
    }
  }
  for (int u = 0; u < kUpper; ++u) {
    const int v = kLeaves + u;
    const int lower = 2 * u;
    const int upper = 2 * u + 1;
    if (out.norm[v] > 0) {
      const int cs_shift = 22 + (out.node[v].e - out.node[lower].e) / 2;
      const int sn_shift = 22 + (out.node[v].e - out.node[upper].e) / 2;
      out.coef[u].cs = satu(rnd(out.pm[lower] * out.node[v].y, cs_shift), kCoefWidth);
      out.coef[u].sn = satu(rnd(out.pm[upper] * out.node[v].y, sn_shift), kCoefWidth);
    } else {
      out.coef[u] = Coef{int64_t{1} << 16, 0};
    }
  }
  out.pivot_norm = out.pn[kNodes - 1];
  return out;
}

// PORT ACCESS

template <size_t Words>
void set_bits(VlWide<Words>& wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = uint32_t{1} << (bit % 32);
    if ((value >> b) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <size_t Words>
uint64_t get_bits(const VlWide<Words>& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= static_cast<uint64_t>((wide[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

void drive_column(Vhx_qr_gparam& dut, const Column& a) {
  for (int s = 0; s < kSlots; ++s) {
    const uint64_t mask = (uint64_t{1} << kWordWidth) - 1;
    set_bits(dut.a_i, 2 * kWordWidth * s, kWordWidth, static_cast<uint64_t>(a[s].re) & mask);
    set_bits(dut.a_i, 2 * kWordWidth * s + kWordWidth, kWordWidth,
             static_cast<uint64_t>(a[s].im) & mask);
  }
}

// STIMULUS

enum class Kind { kUniform, kScaled, kSparse, kHalfZero, kAllZero, kFullScale, kTiny, kChannel };
constexpr int kKinds = 8;
const char* const kKindNames[kKinds] = {"uniform", "scaled", "sparse", "half zero",
                                        "all zero", "full scale", "tiny", "channel"};

int64_t random_signed(tb::Rng& rng, int bits) {
  if (bits <= 0) return 0;
  const uint64_t span = uint64_t{1} << bits;
  return static_cast<int64_t>(rng.next() % span) - static_cast<int64_t>(span / 2);
}

int64_t full_scale(tb::Rng& rng) {
  switch (rng.range(0, 3)) {
    case 0:
      return kWordMin;
    case 1:
      return kWordMax;
    case 2:
      return -kWordMax;
    default:
      return random_signed(rng, kWordWidth);
  }
}

Column make_column(tb::Rng& rng, Kind kind) {
  Column a{};
  switch (kind) {
    case Kind::kUniform:
      for (auto& p : a) p = Part{random_signed(rng, kWordWidth), random_signed(rng, kWordWidth)};
      break;
    case Kind::kScaled:
      for (auto& p : a) {
        const int bits = rng.range(1, kWordWidth);
        p = Part{random_signed(rng, bits), random_signed(rng, bits)};
      }
      break;
    case Kind::kSparse:
      for (auto& p : a) {
        if (rng.range(0, 2) == 0) {
          const int bits = rng.range(1, kWordWidth);
          p = Part{random_signed(rng, bits), random_signed(rng, bits)};
        }
      }
      break;
    case Kind::kHalfZero: {
      const int bits = rng.range(1, kWordWidth);
      const int keep = rng.range(0, 3);  // lower half, upper half, one quarter, one leaf
      for (int s = 0; s < kSlots; ++s) {
        const bool live = keep == 0   ? s < 8
                          : keep == 1 ? s >= 8
                          : keep == 2 ? (s >= 4 && s < 8)
                                      : (s == 13);
        if (live) a[s] = Part{random_signed(rng, bits), random_signed(rng, bits)};
      }
      break;
    }
    case Kind::kAllZero:
      break;
    case Kind::kFullScale:
      for (auto& p : a) {
        p = Part{full_scale(rng), full_scale(rng)};
        if (rng.range(0, 7) == 0) p.im = 0;
      }
      break;
    case Kind::kTiny:
      for (auto& p : a) p = Part{rng.range(-2, 2), rng.range(-2, 2)};
      break;
    case Kind::kChannel:
      // H entries of 16 bits scaled by 2^5, and sigma in one slot, as the array starts
      for (int s = 0; s < kSlots; ++s) {
        if (s < 8) {
          a[s] = Part{random_signed(rng, 16) * 32, random_signed(rng, 16) * 32};
        } else if (s == 8 + rng.range(0, 7)) {
          a[s] = Part{rng.range(1 << 10, 1 << 20), 0};
        }
      }
      break;
  }
  return a;
}

struct Sample {
  bool valid = false;
  Column column{};
  Kind kind = Kind::kUniform;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vhx_qr_gparam>(context.get());

  uint64_t seed = 1;
  long cycles = 200000;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = std::strtoull(std::string(arg).substr(6).c_str(), nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) {
    if (*arg) cycles = std::strtol(std::string(arg).substr(8).c_str(), nullptr, 10);
  }
  tb::Rng rng(seed);

  constexpr int kHistory = COEF_LATENCY + 1;
  std::deque<Sample> history(kHistory);
  long errors = 0;
  long node_checks = 0;
  long coef_checks = 0;
  std::array<long, kKinds> kind_checks{};
  std::array<long, 4> zero_nodes{};  // by level
  long clamp_hits = 0;
  long pn_saturated = 0;
  long wide_shifts = 0;  // coefficient shifts of 42 or more from a nonzero child
  long coef_saturated = 0;
  long resets = 0;
  long after_reset_checks = 0;

  auto report = [&](const char* what, long cycle, int index, long long got, long long want) {
    if (errors < 20) {
      std::fprintf(stderr, "cycle %ld: %s[%d] is %lld, expected %lld\n", cycle, what, index, got,
                   want);
    }
    ++errors;
  };

  dut->clk = 0;
  dut->rst_ni = 0;
  dut->valid_i = 0;
  dut->eval();

  int reset_left = 5;
  bool first_after_reset = false;
  long next_reset = 20000 + rng.range(0, 20000);
  int burst = 0;

  for (long cycle = 0; cycle < cycles; ++cycle) {
    // reset in mid-traffic, released at a falling edge
    if (cycle == next_reset) {
      reset_left = rng.range(1, 4);
      next_reset = cycle + 20000 + rng.range(0, 20000);
      ++resets;
    }
    dut->rst_ni = reset_left > 0 ? 0 : 1;

    Sample sample;
    if (reset_left == 0) {
      if (burst == 0) burst = rng.range(0, 9) == 0 ? -rng.range(1, 4) : rng.range(1, 60);
      sample.valid = burst > 0 || first_after_reset;
      burst += burst > 0 ? -1 : 1;
    } else {
      sample.valid = rng.range(0, 1) == 1;  // ignored in reset
    }
    sample.kind = static_cast<Kind>(rng.range(0, kKinds - 1));
    sample.column = make_column(rng, sample.kind);
    dut->valid_i = sample.valid;
    drive_column(*dut, sample.column);

    dut->clk = 1;
    dut->eval();

    if (reset_left > 0) {
      // the reset clears the valid pipeline, so nothing sampled before it may appear
      for (auto& entry : history) entry.valid = false;
      sample.valid = false;
    }
    const bool checked_after_reset = first_after_reset;
    history.push_front(sample);
    history.pop_back();

    // node outputs
    const Sample& node_sample = history[NODE_LATENCY - 1];
    if (dut->node_valid_o != node_sample.valid) {
      report("node_valid_o", cycle, 0, dut->node_valid_o, node_sample.valid);
    }
    if (node_sample.valid && dut->node_valid_o) {
      const Expected want = reference(node_sample.column);
      for (int v = 0; v < kNodes; ++v) {
        const int lsb = kNodeBits * v;
        const uint64_t e = get_bits(dut->node_o, lsb, kExpWidth);
        const uint64_t y = get_bits(dut->node_o, lsb + kExpWidth, kYWidth);
        const uint64_t nonzero = get_bits(dut->node_o, lsb + kExpWidth + kYWidth, 1);
        if (nonzero != static_cast<uint64_t>(want.node[v].nonzero)) {
          report("node nonzero", cycle, v, nonzero, want.node[v].nonzero);
        }
        if (y != static_cast<uint64_t>(want.node[v].y)) report("node y", cycle, v, y, want.node[v].y);
        if (e != static_cast<uint64_t>(want.node[v].e)) report("node e", cycle, v, e, want.node[v].e);
        if (!want.node[v].nonzero) {
          ++zero_nodes[v < 8 ? 0 : (v < 12 ? 1 : (v < 14 ? 2 : 3))];
        } else if (v == kNodes - 1 &&
                   rnd(want.norm[v], want.node[v].e / 2) > (int64_t{1} << 25) - 1) {
          ++clamp_hits;
        }
      }
      if (want.pn[kNodes - 1] == kWordMax) ++pn_saturated;
      for (int u = 0; u < kUpper; ++u) {
        const int v = kLeaves + u;
        for (int child = 2 * u; child <= 2 * u + 1; ++child) {
          if (want.pm[child] > 0 && want.node[v].e - want.node[child].e >= 2 * (42 - 22)) {
            ++wide_shifts;
          }
        }
      }
      ++node_checks;
      ++kind_checks[static_cast<int>(node_sample.kind)];
    }

    // coefficient outputs
    const Sample& coef_sample = history[COEF_LATENCY - 1];
    if (dut->coef_valid_o != coef_sample.valid) {
      report("coef_valid_o", cycle, 0, dut->coef_valid_o, coef_sample.valid);
    }
    if (coef_sample.valid && dut->coef_valid_o) {
      const Expected want = reference(coef_sample.column);
      for (int u = 0; u < kUpper; ++u) {
        const int lsb = kCoefBits * u;
        const uint64_t sn = get_bits(dut->coef_o, lsb, kCoefWidth);
        const uint64_t cs = get_bits(dut->coef_o, lsb + kCoefWidth, kCoefWidth);
        if (cs != static_cast<uint64_t>(want.coef[u].cs)) report("cs", cycle, u, cs, want.coef[u].cs);
        if (sn != static_cast<uint64_t>(want.coef[u].sn)) report("sn", cycle, u, sn, want.coef[u].sn);
        const int64_t coef_max = (int64_t{1} << kCoefWidth) - 1;
        if (want.coef[u].cs == coef_max || want.coef[u].sn == coef_max) ++coef_saturated;
      }
      const int64_t pivot = static_cast<int32_t>(dut->pivot_norm_o << 8) >> 8;
      if (pivot != want.pivot_norm) report("pivot_norm_o", cycle, 0, pivot, want.pivot_norm);
      ++coef_checks;
    }

    dut->clk = 0;
    dut->eval();

    if (checked_after_reset && sample.valid) ++after_reset_checks;
    first_after_reset = false;
    if (reset_left > 0) {
      --reset_left;
      first_after_reset = reset_left == 0;
    }
  }

  dut->final();

  std::printf("hx_qr_gparam: seed %llu, %ld cycles, %ld resets, %ld node and %ld coefficient checks\n",
              static_cast<unsigned long long>(seed), cycles, resets, node_checks, coef_checks);
  for (int k = 0; k < kKinds; ++k) std::printf("  %-10s %ld\n", kKindNames[k], kind_checks[k]);
  std::printf("  zero nodes by level %ld %ld %ld %ld, clamped norms %ld, saturated pn %ld, "
              "saturated coefficients %ld, shifts of 42 or more %ld, "
              "columns in the first cycle after reset %ld\n",
              zero_nodes[0], zero_nodes[1], zero_nodes[2], zero_nodes[3], clamp_hits, pn_saturated,
              coef_saturated, wide_shifts, after_reset_checks);

  bool covered = node_checks > 1000 && coef_checks > 1000 && resets > 0 && after_reset_checks > 0;
  for (long count : kind_checks) covered = covered && count > 0;
  for (long count : zero_nodes) covered = covered && count > 0;
  covered = covered && clamp_hits > 0 && pn_saturated > 0 && wide_shifts > 0;
  if (!covered) {
    std::fprintf(stderr, "hx_qr_gparam: stimulus did not reach every case\n");
    return 1;
  }
  if (errors != 0) {
    std::fprintf(stderr, "hx_qr_gparam: %ld mismatches\n", errors);
    return 1;
  }
  std::printf("hx_qr_gparam: PASS\n");
  return 0;
}
