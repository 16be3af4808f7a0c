// Random tree bundles with a priori weights for the model's tree checks.
#pragma once

#include <algorithm>
#include <cstdint>
#include <random>

#include "hx_model.h"

namespace hx_test {

struct TreeCase {
  hx::SlotDesc desc;
  hx::RMat rmat;
  hx::RColumns cols;
  hx::Record root;
  hx::Bundle bundle;
  hx::Prior prior;
};

inline int draw(std::mt19937& rng, int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

inline bool chance(std::mt19937& rng, double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

// Signed Q6.11 diagonal, mostly 0.1 to 4.0, sometimes zero, negative or full scale
inline int32_t random_diag(std::mt19937& rng) {
  const int pick = draw(rng, 0, 19);
  if (pick == 0) return 0;
  if (pick == 1) return -draw(rng, 1, 4096);
  if (pick == 2) return (1 << 17) - 1;
  return draw(rng, 200, 8192);
}

// Weight of one label bit in PED units over its whole range, a quarter of them zero
inline uint32_t random_weight(std::mt19937& rng) {
  const int scale = draw(rng, 0, 7);
  if (scale < 2) return 0;
  if (scale == 7) return chance(rng, 0.5) ? hx::kPedMax : uint32_t(draw(rng, 1 << 22, int(hx::kPedMax)));
  return uint32_t(draw(rng, 0, 1 << (4 * scale - 4)));
}

// Converted priors of every level of the bundle's members
inline hx::Prior random_prior(std::mt19937& rng, const hx::SlotDesc& desc, int members) {
  hx::Prior prior;
  const int levels = 2 * desc.streams;
  for (int e = 0; e < members * levels; ++e) {
    const int j = levels - 1 - e % levels;
    const int bits = hx::mod_bits(desc.mod_det[j / 2]);
    hx::PriorLevel& level = prior.level[e];
    for (int t = 0; t < bits; ++t) {
      level.weight[t] = random_weight(rng);
      if (chance(rng, 0.5)) level.neg |= uint8_t(1u << t);
    }
  }
  return prior;
}

// Slot of n streams with the given modulation (or mixed ones for mod < 0),
// K policy and SIC, random thresholds and K fields over their whole ranges
inline hx::SlotDesc random_desc(std::mt19937& rng, int n, int mod, int policy, int k, bool sic) {
  hx::SlotDesc desc;
  desc.streams = uint8_t(n);
  for (int i = 0; i < n; ++i) desc.mod_det[i] = uint8_t(mod < 0 ? draw(rng, 0, 4) : mod);
  for (int i = 0; i < n; ++i) desc.perm[i] = uint8_t(i);
  desc.k_policy = uint8_t(policy);
  desc.k_fixed = uint8_t(k);
  desc.chan_k = uint8_t(chance(rng, 0.8) ? k : draw(rng, 0, 16));
  desc.k_gamma_low = uint8_t(draw(rng, 0, 20));
  desc.k_gamma_mid = uint8_t(draw(rng, 0, 16));
  desc.k_gamma_high = uint8_t(draw(rng, 0, 16));
  desc.ltv = uint32_t(draw(rng, 0, 1 << draw(rng, 4, 20)));
  desc.htv = desc.ltv + uint32_t(draw(rng, 0, 1 << draw(rng, 4, 20)));
  desc.sic_en = sic;
  return desc;
}

// Root of a bundle: y = R s + noise per member on every real level, with the
// noise scale drawn per bundle from noiseless to PED-saturating
inline TreeCase random_case(std::mt19937& rng, const hx::SlotDesc& desc, bool full) {
  TreeCase c;
  c.desc = desc;
  const int n = desc.streams;
  const int levels = 2 * n;
  hx::RMat& rmat = c.rmat;
  for (int b = 0; b < n; ++b) rmat.diag[b] = random_diag(rng);
  const int spread = chance(rng, 0.1) ? (1 << 17) - 1 : 4096;
  for (int b = 1; b < n; ++b)
    for (int a = 0; a < b; ++a)
      rmat.off[hx::off_index(a, b)] = hx::Cplx{draw(rng, -spread, spread - 1), draw(rng, -spread, spread - 1)};
  c.cols = hx::r_columns(desc, rmat);

  const int most = hx::bundle_members(n);
  const int members = full ? most : draw(rng, 1, most);
  const int noise_bits = draw(rng, 0, 4) == 0 ? 17 : draw(rng, 0, 12);
  c.root.live = true;
  for (int m = 0; m < members; ++m) {
    int64_t symbol[hx::kMaxLevels] = {};
    for (int j = 0; j < levels; ++j) {
      const int pam = hx::pam_size(desc.mod_det[j / 2]);
      symbol[j] = 2 * draw(rng, 0, pam - 1) - (pam - 1);
    }
    for (int j = 0; j < levels; ++j) {
      int64_t y = draw(rng, -(1 << noise_bits), 1 << noise_bits);
      for (int l = j; l < levels; ++l) y += int64_t(c.cols.r[j][l]) * symbol[l];
      c.root.res[m * levels + levels - 1 - j] = int32_t(std::clamp<int64_t>(y, -(1 << 19), (1 << 19) - 1));
    }
  }
  c.bundle.members = uint8_t(members);
  c.bundle.levels = uint8_t(levels);
  c.bundle.prior = true;
  c.bundle.job_end = true;
  c.prior = random_prior(rng, desc, members);
  return c;
}

}  // namespace hx_test
