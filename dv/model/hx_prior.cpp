#include <algorithm>

#include "hx_model.h"

namespace hx {

// CONVERSION INTO PED UNITS

PriorFactor prior_factor(uint32_t inv_sigma2, uint8_t llr_scale) {
  PriorFactor factor;
  const uint64_t f = uint64_t(inv_sigma2) * llr_scale;
  if (f == 0) return factor;
  factor.zero = false;
  int e = 0;
  while ((f >> (e + 1)) != 0) ++e;
  factor.e = e;
  factor.fn = uint32_t(e >= 15 ? f >> (e - 15) : f << (15 - e));
  factor.r = uint32_t((uint64_t(1) << 31) / factor.fn);
  return factor;
}

uint32_t prior_weight(const PriorFactor& factor, int magnitude) {
  if (magnitude == 0) return 0;
  if (factor.zero) return kPedMax;
  const uint64_t x = uint64_t(magnitude) * factor.r;
  const int h = factor.e - 12;
  uint64_t w;
  if (h <= 0) {
    w = x << -h;
  } else {
    w = (x + (uint64_t(1) << (h - 1))) >> h;
  }
  return uint32_t(std::min<uint64_t>(w, kPedMax));
}

// OUTPUT LAYOUT

int llr_bytes(const SlotDesc& desc) {
  int bytes = 0;
  for (int i = 0; i < desc.streams; ++i) bytes += 2 * mod_bits(desc.mod_det[i]);
  return bytes;
}

std::array<int, kMaxStreams> llr_offsets(const SlotDesc& desc) {
  std::array<int, kMaxStreams> offset{};
  for (int i = 0; i < desc.streams; ++i)
    for (int k = 0; k < desc.streams; ++k)
      if (desc.perm[k] < desc.perm[i]) offset[i] += 2 * mod_bits(desc.mod_det[k]);
  return offset;
}

// BUNDLE PRIORS

Prior prior_levels(const SlotDesc& desc, const std::vector<Vec>& members) {
  Prior prior;
  if (!desc.prior) return prior;
  const PriorFactor factor = prior_factor(desc.inv_sigma2, desc.llr_scale);
  const int n = desc.streams;
  const int levels = 2 * n;
  const auto offset = llr_offsets(desc);
  for (int m = 0; m < int(members.size()); ++m)
    for (int i = 0; i < n; ++i) {
      const int bits = mod_bits(desc.mod_det[i]);
      for (int axis = 0; axis < 2; ++axis) {
        PriorLevel& level = prior.level[m * levels + levels - 1 - (2 * i + axis)];
        for (int t = 0; t < bits; ++t) {
          const int la = members[m].la[offset[i] + axis * bits + t];
          level.weight[t] = prior_weight(factor, std::abs(la));
          if (la < 0) level.neg |= uint8_t(1u << t);
        }
      }
    }
  return prior;
}

BundleLa bundle_la(const SlotDesc& desc, const std::vector<Vec>& members) {
  BundleLa la{};
  if (!desc.prior) return la;
  const int bytes = llr_bytes(desc);
  for (int m = 0; m < int(members.size()); ++m)
    for (int k = 0; k < bytes; ++k) la[m * bytes + k] = members[m].la[k];
  return la;
}

uint32_t prior_penalty(const PriorLevel& level, int bits, int u) {
  const int gray = u ^ (u >> 1);
  uint64_t sum = 0;
  for (int t = 0; t < bits; ++t) {
    const int label = (gray >> (bits - 1 - t)) & 1;
    const int neg = (level.neg >> t) & 1;
    if (label != neg) sum += level.weight[t];
  }
  return uint32_t(std::min<uint64_t>(sum, kPedMax));
}

}  // namespace hx
