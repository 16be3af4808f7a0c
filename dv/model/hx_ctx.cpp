#include "hx_model.h"

namespace hx {

SlotDesc slot_desc(const Ctx& ctx) {
  const Job& job = ctx.job;
  const Cfg& cfg = job.cfg;
  SlotDesc desc;
  desc.extrinsic = cfg.extrinsic;
  desc.prior = cfg.prior;
  desc.report = cfg.report;
  desc.tag = job.tag;
  desc.set = job.set;
  desc.streams = cfg.streams;
  desc.antennas = cfg.antennas;
  for (int i = 0; i < cfg.streams && i < kMaxStreams; ++i) desc.mod_det[i] = cfg.mod[ctx.perm[i]];
  desc.perm = ctx.perm;
  desc.k_policy = cfg.k_policy;
  desc.k_fixed = cfg.k_fixed;
  desc.chan_k = ctx.chan_k;
  desc.k_gamma_low = cfg.k_gamma_low;
  desc.k_gamma_mid = cfg.k_gamma_mid;
  desc.k_gamma_high = cfg.k_gamma_high;
  desc.sic_en = cfg.sic_en;
  desc.ltv = cfg.ltv;
  desc.htv = cfg.htv;
  desc.sigma2 = job.sigma2;
  desc.inv_sigma2 = ctx.inv_sigma2;
  desc.llr_scale = cfg.llr_scale;
  desc.llr_clip = cfg.llr_clip;
  return desc;
}

std::vector<Bcast> broadcast(const Ctx& ctx, uint8_t slot) {
  std::vector<Bcast> beats;
  auto beat = [&](uint8_t kind, uint8_t index) {
    Bcast b;
    b.valid = true;
    b.slot = slot;
    b.kind = kind;
    b.index = index;
    return b;
  };

  Bcast desc = beat(kBcDesc, 0);
  Words words = pack(slot_desc(ctx));
  for (size_t w = 0; w < words.size(); ++w) desc.payload[w] = words[w];
  beats.push_back(desc);

  for (int row = 0; row < kMaxStreams; ++row) {
    Bcast b = beat(kBcQh, uint8_t(row));
    for (int a = 0; a < kMaxAntennas; ++a) {
      set_bits(b.payload.data(), 32 * a, 16, uint64_t(ctx.qh[row][a].i));
      set_bits(b.payload.data(), 32 * a + 16, 16, uint64_t(ctx.qh[row][a].q));
    }
    beats.push_back(b);
  }

  for (int col = 0; col < kMaxStreams; ++col) {
    Bcast b = beat(kBcRcol, uint8_t(col));
    set_bits(b.payload.data(), 0, kRWidth, uint64_t(ctx.r.diag[col]));
    for (int a = 0; a < col; ++a) {
      const Cplx& x = ctx.r.off[off_index(a, col)];
      set_bits(b.payload.data(), 36 * a + 18, kRWidth, uint64_t(x.i));
      set_bits(b.payload.data(), 36 * a + 36, kRWidth, uint64_t(x.q));
    }
    beats.push_back(b);
  }

  // field j of column b at nibble b * b + j, as the column formats pack 18-bit fields
  Bcast frac = beat(kBcRfrac, 0);
  for (int col = 0; col < kMaxStreams; ++col) {
    int base = 4 * col * col;
    set_bits(frac.payload.data(), base, kRFracExtra, ctx.r_frac.diag[col]);
    for (int a = 0; a < col; ++a) {
      const CplxFrac& x = ctx.r_frac.off[off_index(a, col)];
      set_bits(frac.payload.data(), base + 4 * (2 * a + 1), kRFracExtra, x.i);
      set_bits(frac.payload.data(), base + 4 * (2 * a + 2), kRFracExtra, x.q);
    }
  }
  frac.last = true;
  beats.push_back(frac);
  return beats;
}

}  // namespace hx
