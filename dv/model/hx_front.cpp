#include <algorithm>

#include "hx_model.h"

namespace hx {

// CONFIGURATION REGISTER LAYOUT

std::array<uint32_t, 8> cfg_to_regs(const Cfg& c) {
  std::array<uint32_t, 8> r{};
  r[0] = uint32_t(c.enable) | uint32_t(c.streams & 0xF) << 4 | uint32_t(c.antennas & 0xF) << 8 |
         uint32_t(c.k_policy & 0x3) << 12 | uint32_t(c.sic_en) << 16 | uint32_t(c.report) << 17 |
         uint32_t(c.prior) << 18 | uint32_t(c.extrinsic) << 19;
  for (int i = 0; i < kMaxStreams; ++i) r[1] |= uint32_t(c.mod[i] & 0x7) << (3 * i);
  r[2] = uint32_t(c.k_fixed & 0x1F) | uint32_t(c.k_low & 0x1F) << 8 | uint32_t(c.k_high & 0x1F) << 16;
  r[3] = uint32_t(c.k_gamma_low & 0x1F) | uint32_t(c.k_gamma_mid & 0x1F) << 8 |
         uint32_t(c.k_gamma_high & 0x1F) << 16;
  r[4] = c.kappa_th;
  r[5] = c.ltv & kPedMax;
  r[6] = c.htv & kPedMax;
  r[7] = uint32_t(c.llr_scale) | uint32_t(c.llr_clip & 0x7F) << 8;
  return r;
}

Cfg cfg_from_regs(const std::array<uint32_t, 8>& r) {
  Cfg c;
  c.enable = r[0] & 1;
  c.streams = (r[0] >> 4) & 0xF;
  c.antennas = (r[0] >> 8) & 0xF;
  c.k_policy = (r[0] >> 12) & 0x3;
  c.sic_en = (r[0] >> 16) & 1;
  c.report = (r[0] >> 17) & 1;
  c.prior = (r[0] >> 18) & 1;
  c.extrinsic = (r[0] >> 19) & 1;
  for (int i = 0; i < kMaxStreams; ++i) c.mod[i] = (r[1] >> (3 * i)) & 0x7;
  c.k_fixed = r[2] & 0x1F;
  c.k_low = (r[2] >> 8) & 0x1F;
  c.k_high = (r[2] >> 16) & 0x1F;
  c.k_gamma_low = r[3] & 0x1F;
  c.k_gamma_mid = (r[3] >> 8) & 0x1F;
  c.k_gamma_high = (r[3] >> 16) & 0x1F;
  c.kappa_th = r[4] & 0xFFFF;
  c.ltv = r[5] & kPedMax;
  c.htv = r[6] & kPedMax;
  c.llr_scale = r[7] & 0xFF;
  c.llr_clip = (r[7] >> 8) & 0x7F;
  return c;
}

bool cfg_shape_ok(const Cfg& c) {
  if (c.streams == 0 || c.streams > kMaxStreams) return false;
  if (c.antennas < c.streams || c.antennas > kMaxAntennas) return false;
  for (int i = 0; i < c.streams; ++i)
    if (c.mod[i] > k1024Qam) return false;
  for (uint8_t k : {c.k_fixed, c.k_low, c.k_high, c.k_gamma_low, c.k_gamma_mid, c.k_gamma_high})
    if (k == 0 || k > kMaxK) return false;
  return true;
}

// HEADER

Job parse_header(const uint32_t* w, const std::array<Cfg, kNumSets>& sets, uint8_t tag) {
  Job job;
  job.tag = tag;
  job.set = w[0] & 0x7;
  job.declared = (w[0] >> 8) & 0x7F;
  job.group = (w[0] >> 16) & 0xFFFF;

  bool reserved = (w[0] & 0x000080F8u) != 0;
  for (int i = 1; i < 8; ++i) reserved |= w[i] != 0;
  const Cfg& cfg = sets[job.set];
  job.cfg = cfg;

  if (!cfg.enable) {
    job.status = kStDisabled;
  } else if (job.declared == 0 || job.declared > kMaxVectors) {
    job.status = kStCount;
  } else if (reserved) {
    job.status = kStReserved;
  } else if (!cfg_shape_ok(cfg)) {
    job.status = kStShape;
  } else {
    job.status = kStOk;
    job.holds_ref = true;
  }
  return job;
}

uint32_t clamp_sigma2(uint32_t code, bool* clamped) {
  code &= (1u << kSigma2Width) - 1;
  bool low = code < kSigma2Min;
  if (clamped) *clamped = low;
  return low ? kSigma2Min : code;
}

}  // namespace hx
