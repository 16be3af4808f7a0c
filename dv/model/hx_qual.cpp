#include <algorithm>

#include "hx_model.h"

namespace hx {

namespace {

// T[f] = round(1024 log2(1 + (2f + 1) / 256)), evaluated in double precision
// and rounded to the nearest integer. No entry lies within 0.001 of a
// rounding boundary, so the table does not depend on the platform's log2.
constexpr std::array<uint16_t, 128> kLog2Table = {
    6,   17,  29,  40,  51,  62,  73,  84,  95,  106, 116, 127, 138, 148, 159, 169,  //
    179, 189, 199, 209, 219, 229, 239, 249, 259, 268, 278, 288, 297, 306, 316, 325,  //
    334, 343, 353, 362, 371, 380, 388, 397, 406, 415, 424, 432, 441, 449, 458, 466,  //
    475, 483, 491, 500, 508, 516, 524, 532, 540, 548, 556, 564, 572, 580, 587, 595,  //
    603, 610, 618, 626, 633, 641, 648, 656, 663, 670, 678, 685, 692, 699, 707, 714,  //
    721, 728, 735, 742, 749, 756, 763, 770, 776, 783, 790, 797, 803, 810, 817, 823,  //
    830, 837, 843, 850, 856, 863, 869, 875, 882, 888, 894, 901, 907, 913, 919, 926,  //
    932, 938, 944, 950, 956, 962, 968, 974, 980, 986, 992, 998, 1004, 1010, 1015, 1021};

// Square of the column scale C / 2^16 at 32 fraction bits, QPSK to 1024-QAM
constexpr std::array<int64_t, 5> kGrid2 = {2147488281, 429484176, 102252544, 25260676, 6300100};

constexpr int64_t kDbPerLog2 = 12330;  // 4 * 10 log10(2) at 10 fraction bits of log2
constexpr int kSnrBias = 40;           // code of 0 dB
constexpr int kEvmBias = 240;

int64_t floor_shift(int64_t x, int s) {
  int64_t unit = int64_t(1) << s;
  return x >= 0 ? x / unit : -((-x + unit - 1) / unit);
}

// Quarter-dB code of a log2 difference at 10 fraction bits
uint8_t db_code(int64_t delta, int bias) {
  int64_t q = floor_shift(delta * kDbPerLog2 + (int64_t(1) << 19), 20);
  return uint8_t(std::clamp<int64_t>(q + bias, 0, 255));
}

int64_t grid2(uint8_t mod) { return kGrid2[std::min<int>(mod, k1024Qam)]; }

}  // namespace

// R AT 16 FRACTION BITS

int64_t rq_entry(int32_t t, uint8_t x) { return 32 * int64_t(t) + 2 * int64_t(x & 0xF) - 15; }

RqMat rq_matrix(const RMat& r, const RMatFrac& r_frac) {
  RqMat rq;
  for (int c = 0; c < kMaxStreams; ++c) {
    rq.re[c][c] = rq_entry(r.diag[c], r_frac.diag[c]);
    for (int row = 0; row < c; ++row) {
      int k = off_index(row, c);
      rq.re[row][c] = rq_entry(r.off[k].i, r_frac.off[k].i);
      rq.im[row][c] = rq_entry(r.off[k].q, r_frac.off[k].q);
    }
  }
  return rq;
}

// LOGARITHM

uint32_t qual_log2_table(int f) { return kLog2Table[f & 127]; }

uint32_t qual_log2(uint64_t x) {
  int p = 63;
  while (p > 0 && !((x >> p) & 1)) --p;
  uint64_t top = p >= 7 ? x >> (p - 7) : x << (7 - p);
  int f = int(top) - 128;
  return uint32_t(1024 * p) + kLog2Table[f];
}

// SNR AND EVM OFFSET AT SLOT LOAD

QualSlot qual_slot(const SlotDesc& desc, const RqMat& rq) {
  QualSlot slot;
  const int n = std::min<int>(desc.streams, kMaxStreams);
  for (int d = 0; d < n; ++d) {
    const int64_t g2 = grid2(desc.mod_det[d]);
    const int64_t power = rq.re[d][d] * rq.re[d][d];
    const int64_t noise = (int64_t(desc.sigma2) * g2) >> 18;
    const int64_t excess = power - noise;
    slot.power[d] = power;
    slot.noise[d] = noise;
    uint8_t snr = 0;
    if (excess > 0) snr = db_code(int64_t(qual_log2(uint64_t(excess))) - qual_log2(uint64_t(noise)), kSnrBias);
    slot.snr[desc.perm[d] & 7] = snr;
    slot.offset[d] = int32_t(qual_log2(uint64_t(power))) - int32_t(qual_log2(uint64_t(g2))) + 24 * 1024;
  }
  return slot;
}

// ERROR OF ONE MEMBER

MemberError member_error(const SlotDesc& desc, const RqMat& rq, const Record& root, const HardDec& hard,
                         int member) {
  MemberError err;
  const int n = std::min<int>(desc.streams, kMaxStreams);
  const int levels = 2 * n;
  const int base = member * levels;

  std::array<int64_t, kMaxStreams> s_i{}, s_q{};
  for (int c = 0; c < n; ++c) {
    const int pam = pam_size(std::min<int>(desc.mod_det[c], k1024Qam));
    s_i[c] = 2 * (hard.path[base + levels - 1 - 2 * c] % pam) - (pam - 1);
    s_q[c] = 2 * (hard.path[base + levels - 2 - 2 * c] % pam) - (pam - 1);
  }

  for (int r = 0; r < n; ++r) {
    int64_t big_re = 32 * int64_t(root.res[base + levels - 1 - 2 * r]);
    int64_t big_im = 32 * int64_t(root.res[base + levels - 2 - 2 * r]);
    for (int c = r; c < n; ++c) {
      big_re -= rq.re[r][c] * s_i[c] - rq.im[r][c] * s_q[c];
      big_im -= rq.re[r][c] * s_q[c] + rq.im[r][c] * s_i[c];
    }
    err.big_re[r] = big_re;
    err.big_im[r] = big_im;
    err.e_re[r] = int32_t(std::clamp<int64_t>(floor_shift(big_re + 8, 4), -(1 << 19), (1 << 19) - 1));
    err.e_im[r] = int32_t(std::clamp<int64_t>(floor_shift(big_im + 8, 4), -(1 << 19), (1 << 19) - 1));
    err.w[r] = uint64_t(int64_t(err.e_re[r]) * err.e_re[r] + int64_t(err.e_im[r]) * err.e_im[r]);
  }
  return err;
}

// JOB SUMS

void QualSums::add(const MemberError& err) {
  for (int r = 0; r < kMaxStreams; ++r) sum[r] += err.w[r];
  ++members;
}

void qual_add_bundle(const SlotDesc& desc, const RqMat& rq, const Record& root, const HardDec& hard,
                     QualSums& sums) {
  for (int m = 0; m < hard.members; ++m) sums.add(member_error(desc, rq, root, hard, m));
}

// EVM AND THE REPORT

Report qual_report(const SlotDesc& desc, const QualSlot& slot, const QualSums& sums, uint8_t tag) {
  Report report;
  report.tag = tag;
  report.snr = slot.snr;
  const int n = std::min<int>(desc.streams, kMaxStreams);
  const int32_t log_count = int32_t(qual_log2(uint64_t(std::max(sums.members, 1))));
  for (int d = 0; d < n; ++d) {
    uint8_t evm = 0;
    if (sums.sum[d] > 0)
      evm = db_code(int64_t(qual_log2(sums.sum[d])) - log_count - slot.offset[d], kEvmBias);
    report.evm[desc.perm[d] & 7] = evm;
  }
  return report;
}

}  // namespace hx
