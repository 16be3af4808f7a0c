#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <random>

#include "check.h"
#include "hx_model.h"

using namespace hx;

namespace {

constexpr std::array<int64_t, 5> kGridScale = {46341, 20724, 10112, 5026, 2510};

Channel random_channel(std::mt19937& rng, int n, int m, const std::array<uint8_t, kMaxStreams>& mod,
                       double sigma2) {
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  Channel chan;
  Cfg& cfg = chan.job.cfg;
  cfg.enable = true;
  cfg.report = true;
  cfg.streams = uint8_t(n);
  cfg.antennas = uint8_t(m);
  cfg.mod = mod;
  chan.job.sigma2 = clamp_sigma2(uint32_t(sigma2 * (1 << 18)), &chan.job.sigma2_clamped);
  for (int c = 0; c < n; ++c)
    for (int a = 0; a < m; ++a)
      chan.h[c][a] = Cplx{int32_t(std::lround(gauss(rng) * 2048)), int32_t(std::lround(gauss(rng) * 2048))};
  return chan;
}

std::array<uint8_t, kMaxStreams> random_mods(std::mt19937& rng, int n) {
  std::array<uint8_t, kMaxStreams> mod{};
  for (int s = 0; s < n; ++s) mod[s] = uint8_t(rng() % 5);
  return mod;
}

std::vector<Vec> random_vectors(std::mt19937& rng, int count, int m, double amplitude) {
  std::normal_distribution<double> gauss(0.0, amplitude);
  std::vector<Vec> vecs(count);
  for (auto& v : vecs)
    for (int a = 0; a < m; ++a)
      v.y[a] = Cplx{int32_t(std::clamp(std::lround(gauss(rng) * 2048), -32768L, 32767L)),
                    int32_t(std::clamp(std::lround(gauss(rng) * 2048), -32768L, 32767L))};
  return vecs;
}

// EXTRA FRACTION BITS
// 16 t + x is the scaled entry at 15 fraction bits before the final shift,
// for every entry whose scaled value did not saturate
void test_r_frac(std::mt19937& rng) {
  for (int trial = 0; trial < 200; ++trial) {
    int n = 1 + int(rng() % kMaxStreams);
    int m = n + int(rng() % (kMaxAntennas - n + 1));
    Channel chan = random_channel(rng, n, m, random_mods(rng, n), 0.01 + 0.5 * (rng() % 100) / 100.0);
    QrRes res = qr(chan);
    Ctx ctx = cond(res);
    auto check_entry = [&](int32_t raw, int32_t t, uint8_t x, int mod) {
      int64_t v = int64_t(raw) * kGridScale[mod] + (1 << 15);
      CHECK(x < 16);
      CHECK(x == ((v >> 12) & 0xF));
      if (t > -(1 << 17) && t < (1 << 17) - 1) CHECK((v >> 12) == 16 * int64_t(t) + x);
    };
    for (int b = 0; b < kMaxStreams; ++b) {
      int mod = std::min<int>(chan.job.cfg.mod[res.perm[b]], k1024Qam);
      check_entry(res.r.diag[b], ctx.r.diag[b], ctx.r_frac.diag[b], mod);
      for (int a = 0; a < b; ++a) {
        int k = off_index(a, b);
        check_entry(res.r.off[k].i, ctx.r.off[k].i, ctx.r_frac.off[k].i, mod);
        check_entry(res.r.off[k].q, ctx.r.off[k].q, ctx.r_frac.off[k].q, mod);
      }
    }
  }

  // A rejected job passes through with the fraction bits zero
  Channel chan = random_channel(rng, 4, 4, random_mods(rng, 4), 0.1);
  chan.job.status = kStShape;
  Ctx ctx = cond(qr(chan));
  CHECK(ctx.r_frac == RMatFrac{});
}

// BROADCAST
void test_broadcast(std::mt19937& rng) {
  Channel chan = random_channel(rng, 8, 8, random_mods(rng, 8), 0.05);
  Ctx ctx = cond(qr(chan));
  auto beats = broadcast(ctx, 5);
  CHECK(beats.size() == 18);
  for (size_t k = 0; k < beats.size(); ++k) {
    CHECK(beats[k].valid && beats[k].slot == 5);
    CHECK(beats[k].last == (k == 17));
  }
  CHECK(beats[0].kind == kBcDesc);
  CHECK(beats[17].kind == kBcRfrac && beats[17].index == 0);

  // every nibble of beat 17 sits at a quarter of its 18-bit field's offset in the column formats
  int fields = 0;
  for (int b = 0; b < kMaxStreams; ++b) {
    const Bcast& col = beats[9 + b];
    CHECK(col.kind == kBcRcol && col.index == b);
    for (int j = 0; j < 2 * b + 1; ++j, ++fields) {
      int32_t t = int32_t(sign_extend(get_bits(col.payload.data(), 18 * j, 18), 18));
      uint8_t x = uint8_t(get_bits(beats[17].payload.data(), 4 * (b * b + j), 4));
      int32_t want_t = ctx.r.diag[b];
      uint8_t want_x = ctx.r_frac.diag[b];
      if (j > 0) {
        int k = off_index((j - 1) / 2, b);
        want_t = j % 2 ? ctx.r.off[k].i : ctx.r.off[k].q;
        want_x = j % 2 ? ctx.r_frac.off[k].i : ctx.r_frac.off[k].q;
      }
      CHECK(t == want_t);
      CHECK(x == want_x);
    }
  }
  CHECK(fields == 64);
  CHECK(get_bits(beats[17].payload.data(), 256, kBcastWidth - 256) == 0);

  SlotDesc desc = unpack_as<SlotDesc>(Words(beats[0].payload.begin(), beats[0].payload.end()));
  CHECK(desc.report);
  CHECK(desc == slot_desc(ctx));
}

// HARD DECISIONS
// hard_dec() holds the least-z record's path, which hard_decisions() gives by original stream
void test_hard_dec(std::mt19937& rng) {
  int differ = 0;
  for (int trial = 0; trial < 300; ++trial) {
    int n = 1 + int(rng() % 4);
    int m = n + int(rng() % (kMaxAntennas - n + 1));
    Channel chan = random_channel(rng, n, m, random_mods(rng, n), 0.02 + 0.3 * (rng() % 100) / 100.0);
    chan.job.cfg.report = trial % 2;
    Ctx ctx = cond(qr(chan));
    SlotDesc desc = slot_desc(ctx);
    RColumns cols = r_columns(desc, ctx.r);
    int members = bundle_members(n);
    auto vecs = random_vectors(rng, members, m, 1.0);
    Bundle bundle;
    Record root = rotate(ctx, desc, vecs, 3, 12, trial % 3 == 0, bundle);
    auto records = tree(desc, cols, root, bundle);
    HardDec hard = hard_dec(desc, records, bundle);
    auto decisions = hard_decisions(desc, records, bundle);

    CHECK(hard.slot == 3 && hard.first_index == 12 && hard.tag == bundle.tag);
    CHECK(hard.members == bundle.members && hard.levels == bundle.levels);
    CHECK(hard.job_end == bundle.job_end && hard.report == desc.report);
    const int levels = 2 * n;
    for (int e = members * levels; e < kMaxLevels; ++e) CHECK(hard.path[e] == 0);
    for (int mm = 0; mm < members; ++mm)
      for (int c = 0; c < n; ++c)
        for (int a = 0; a < 2; ++a) {
          int u = hard.path[mm * levels + levels - 1 - (2 * c + a)];
          CHECK(u == decisions[mm].index[2 * desc.perm[c] + a]);
          if (u != records[0].path[mm * levels + levels - 1 - (2 * c + a)]) ++differ;
        }
  }
  // low-SNR 16-QAM and above must give some decisions other than record 0's
  CHECK(differ > 0);
}

// REGISTERS AND END-OF-JOB RECORD
void test_report_option() {
  Cfg cfg;
  CHECK(!cfg.report);
  CHECK(cfg_to_regs(cfg)[0] == 0x880);
  cfg.report = true;
  CHECK(cfg_to_regs(cfg)[0] == 0x20880);
  auto regs = cfg_to_regs(Cfg());
  regs[0] |= 1u << 17;
  CHECK(cfg_from_regs(regs).report);

  // a report set gives the record's report bit to accepted jobs only
  Detector d;
  CHECK(!d.apb_write(0x020, 0x20001 | 1u << 4 | 1u << 8).pslverr);
  CHECK(!d.apb_write(0x024, 0x1).pslverr);
  CHECK(!d.apb_write(0x01C, 0).pslverr);
  CHECK(d.apb_read(0x100).prdata == 0x20111);
  CHECK(d.sets()[0].report);
}

// LOGARITHM
void test_log2() {
  CHECK(qual_log2_table(0) == 6);
  CHECK(qual_log2_table(64) == 603);
  CHECK(qual_log2_table(127) == 1021);
  CHECK(qual_log2(1) == 6);                        // p = 0, f = 0
  CHECK(qual_log2(2) == 1024 + 6);                 // p = 1, f = 0
  CHECK(qual_log2(3) == 1024 + 603);               // p = 1, f = 64
  CHECK(qual_log2(255) == 7 * 1024 + 1021);        // p = 7, f = 127
  CHECK(qual_log2(uint64_t(1) << 45) == 45 * 1024 + 6);
  CHECK(qual_log2((uint64_t(1) << 46) - 1) == 45 * 1024 + 1021);

  // the table against its formula, and LOG2 within 1024 log2(1 + 1/256) of log2, its error at f = 0
  for (int f = 0; f < 128; ++f)
    CHECK(qual_log2_table(f) == uint32_t(std::lround(1024.0 * std::log2(1.0 + (2 * f + 1) / 256.0))));
  std::mt19937_64 rng(5);
  for (int trial = 0; trial < 20000; ++trial) {
    uint64_t x = (rng() >> (18 + rng() % 46)) | 1;
    double exact = 1024.0 * std::log2(double(x));
    CHECK(std::fabs(double(qual_log2(x)) - exact) <= 1024.0 * std::log2(1.0 + 1.0 / 256.0) + 0.5);
  }
}

// 1x1 16-QAM, h = 1, sigma^2 = 1, y = 0.7 + 0.3j. Record 0 is (+1, +1) and the
// least z is (+3, +1), on which the error is taken. Worked by hand:
//   R = 2896 (1.41406), scaled 2896 * 20724 + 2^15 = 60049472: t = 916, x = 4
//   rq = 32 * 916 + 8 - 15 = 29305, y_hat = (1014, 434) from Q1^H = 11585
//   E = (32 * 1014 - 3 * 29305, 32 * 434 - 29305) = (-55467, -15417)
//   e = (-3467, -964), w = 12949385
//   P = 29305^2 = 858783025, S = 429484176, D = 429298849
//   LOG2(D) = LOG2(S) = 28 * 1024 + T[76], so q = 0 and SNR = 40 (0 dB)
//   O = LOG2(P) - LOG2(G2) + 24576 = 30388 - 29364 + 24576 = 25600
//   LOG2(w) = 23 * 1024 + T[69] = 24193, LOG2(1) = 6
//   Delta_e = 24193 - 6 - 25600 = -1413, q = floor(-16898002 / 2^20) = -17
//   EVM = 223 (-4.25 dB; the error of (+1, +1) would give about -15.4 dB)
void test_bias_case() {
  Channel chan;
  Cfg& cfg = chan.job.cfg;
  cfg.enable = true;
  cfg.report = true;
  cfg.streams = 1;
  cfg.antennas = 1;
  cfg.mod.fill(0);
  cfg.mod[0] = k16Qam;
  chan.job.tag = 9;
  chan.job.sigma2 = 1 << 18;
  chan.h[0][0] = Cplx{2048, 0};
  Ctx ctx = cond(qr(chan));
  CHECK(ctx.r.diag[0] == 916 && ctx.r_frac.diag[0] == 4);
  SlotDesc desc = slot_desc(ctx);
  RqMat rq = rq_matrix(ctx.r, ctx.r_frac);
  CHECK(rq.re[0][0] == 29305);

  Vec vec;
  vec.y[0] = Cplx{1434, 614};
  Bundle bundle;
  Record root = rotate(ctx, desc, {vec}, 2, 0, true, bundle);
  CHECK(root.res[1] == 1014 && root.res[0] == 434);
  auto records = tree(desc, r_columns(desc, ctx.r), root, bundle);
  CHECK(records[0].path[1] == 2 && records[0].path[0] == 2);
  HardDec hard = hard_dec(desc, records, bundle);
  CHECK(hard.path[1] == 3 && hard.path[0] == 2);

  MemberError err = member_error(desc, rq, root, hard, 0);
  CHECK(err.big_re[0] == -55467 && err.big_im[0] == -15417);
  CHECK(err.e_re[0] == -3467 && err.e_im[0] == -964);
  CHECK(err.w[0] == 12949385);

  QualSlot slot = qual_slot(desc, rq);
  CHECK(slot.power[0] == 858783025 && slot.noise[0] == 429484176);
  CHECK(slot.snr[0] == 40);
  CHECK(slot.offset[0] == 25600);

  QualSums sums;
  qual_add_bundle(desc, rq, root, hard, sums);
  Report report = qual_report(desc, slot, sums, 9);
  CHECK(report.tag == 9 && report.snr[0] == 40 && report.evm[0] == 223);
  for (int k = 1; k < kMaxStreams; ++k) CHECK(report.snr[k] == 0 && report.evm[k] == 0);

  OutBeat beat = report_beat(report, 9);
  CHECK(beat.tdata[0] == 40 && beat.tdata[1] == 0 && beat.tdata[2] == 223 && beat.tdata[3] == 0);
  CHECK(beat.tkeep == 0xFFFF && beat.tlast && beat.tuser == 0x8009);
}

// Saturated and undefined codes
void test_code_ends() {
  SlotDesc desc;
  desc.streams = 2;
  desc.perm = {1, 0, 2, 3, 4, 5, 6, 7};
  desc.mod_det[0] = k16Qam;
  desc.mod_det[1] = kQpsk;
  RqMat rq;

  // D < 0 at sigma^2 = 2: P = 858783025 against S = 858968352 (16-QAM), and
  // P = 2147488281 against S = 4294976562 (QPSK)
  desc.sigma2 = 2 << 18;
  rq.re[0][0] = 29305;
  rq.re[1][1] = 46341;
  QualSlot slot = qual_slot(desc, rq);
  CHECK(slot.noise[0] == 858968352 && slot.noise[1] == 4294976562);
  CHECK(slot.snr[1] == 0 && slot.snr[0] == 0);

  // D = 0 exactly: rq = 46341 is the QPSK grid factor, so P = G2 = S at sigma^2 = 1
  desc.sigma2 = 1 << 18;
  desc.mod_det[0] = kQpsk;
  rq.re[0][0] = 46341;
  slot = qual_slot(desc, rq);
  CHECK(slot.power[0] == 2147488281 && slot.noise[0] == 2147488281);
  CHECK(slot.snr[1] == 0);

  // D = 8193 at sigma^2 one code below 1, about -54 dB, so q + 40 is negative and clamps at 0
  desc.sigma2 = (1 << 18) - 1;
  slot = qual_slot(desc, rq);
  CHECK(slot.power[0] - slot.noise[0] == 8193 && slot.snr[1] == 0);

  // the largest R at the smallest sigma^2 clamps at 255
  desc.sigma2 = 16;
  rq.re[0][0] = (int64_t(1) << 22) - 1;
  slot = qual_slot(desc, rq);
  CHECK(slot.snr[1] == 255);
  for (int k = 2; k < kMaxStreams; ++k) CHECK(slot.snr[k] == 0);

  // an error sum of zero gives EVM 0, a huge one 255, and streams at and above n read 0
  QualSums sums;
  sums.members = 1;
  sums.sum[0] = 0;
  sums.sum[1] = (uint64_t(1) << 46) - 1;
  rq.re[1][1] = 1;
  slot = qual_slot(desc, rq);
  Report report = qual_report(desc, slot, sums, 0);
  CHECK(report.evm[1] == 0 && report.evm[0] == 255);
  for (int k = 2; k < kMaxStreams; ++k) CHECK(report.evm[k] == 0 && report.snr[k] == 0);
}

// A noiseless QPSK vector on h = 1 gives an error of exactly zero
void test_noiseless() {
  Channel chan;
  Cfg& cfg = chan.job.cfg;
  cfg.enable = true;
  cfg.report = true;
  cfg.streams = 1;
  cfg.antennas = 1;
  cfg.mod.fill(0);
  chan.job.sigma2 = kSigma2Min;
  chan.h[0][0] = Cplx{2048, 0};
  Ctx ctx = cond(qr(chan));
  SlotDesc desc = slot_desc(ctx);
  RqMat rq = rq_matrix(ctx.r, ctx.r_frac);
  std::vector<Vec> vecs(4);
  for (int v = 0; v < 4; ++v) vecs[v].y[0] = Cplx{v & 1 ? 1448 : -1448, v & 2 ? 1448 : -1448};
  QualSums sums;
  for (const Vec& vec : vecs) {
    Bundle bundle;
    Record root = rotate(ctx, desc, {vec}, 0, 0, true, bundle);
    auto records = tree(desc, r_columns(desc, ctx.r), root, bundle);
    qual_add_bundle(desc, rq, root, hard_dec(desc, records, bundle), sums);
  }
  CHECK(sums.members == 4 && sums.sum[0] == 0);
  Report report = qual_report(desc, qual_slot(desc, rq), sums, 0);
  CHECK(report.evm[0] == 0);
}

// FLOATING-POINT CROSS-CHECK
// Codes against double precision from the same integers: SNR from P and S,
// EVM from the exact E of every member, before e is rounded
int code_of(double db, int bias) {
  return int(std::clamp<long>(std::lround(4.0 * db) + bias, 0, 255));
}

void test_against_double(std::mt19937& rng) {
  const double energy[5] = {2, 10, 42, 170, 682};
  const double grid2[5] = {2147488281, 429484176, 102252544, 25260676, 6300100};
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  int worst_snr = 0, worst_evm = 0, compared = 0;
  for (int trial = 0; trial < 600; ++trial) {
    int n = 1 + int(rng() % kMaxStreams);
    int m = n + int(rng() % (kMaxAntennas - n + 1));
    double snr_db = double(rng() % 41);
    double sigma2 = std::pow(10.0, -snr_db / 10);
    auto mods = random_mods(rng, n);
    Channel chan = random_channel(rng, n, m, mods, sigma2);
    Ctx ctx = cond(qr(chan));
    SlotDesc desc = slot_desc(ctx);
    RColumns cols = r_columns(desc, ctx.r);
    RqMat rq = rq_matrix(ctx.r, ctx.r_frac);
    QualSlot slot = qual_slot(desc, rq);

    int count = 1 + int(rng() % 16);
    std::vector<Vec> vecs(count);
    for (auto& v : vecs) {
      std::array<std::complex<double>, kMaxStreams> x{};
      for (int s = 0; s < n; ++s) {
        int pam = pam_size(mods[s]);
        x[s] = std::complex<double>(2.0 * (rng() % pam) - (pam - 1), 2.0 * (rng() % pam) - (pam - 1)) /
               std::sqrt(energy[mods[s]]);
      }
      for (int a = 0; a < m; ++a) {
        std::complex<double> y(gauss(rng) * std::sqrt(sigma2), gauss(rng) * std::sqrt(sigma2));
        for (int s = 0; s < n; ++s) y += std::complex<double>(chan.h[s][a].i, chan.h[s][a].q) / 2048.0 * x[s];
        v.y[a] = Cplx{int32_t(std::clamp(std::lround(y.real() * 2048), -32768L, 32767L)),
                      int32_t(std::clamp(std::lround(y.imag() * 2048), -32768L, 32767L))};
      }
    }

    QualSums sums;
    std::array<double, kMaxStreams> exact{};
    int members = bundle_members(n);
    for (int first = 0; first < count; first += members) {
      int last = std::min(count, first + members);
      std::vector<Vec> group(vecs.begin() + first, vecs.begin() + last);
      Bundle bundle;
      Record root = rotate(ctx, desc, group, 0, uint8_t(first), last == count, bundle);
      auto records = tree(desc, cols, root, bundle);
      HardDec hard = hard_dec(desc, records, bundle);
      for (int mm = 0; mm < bundle.members; ++mm) {
        MemberError err = member_error(desc, rq, root, hard, mm);
        sums.add(err);
        for (int r = 0; r < n; ++r)
          exact[r] += std::pow(err.big_re[r] / 65536.0, 2) + std::pow(err.big_im[r] / 65536.0, 2);
      }
    }
    Report report = qual_report(desc, slot, sums, 0);

    for (int d = 0; d < n; ++d) {
      int k = desc.perm[d];
      double p = double(slot.power[d]), s = double(slot.noise[d]);
      int snr = p > s ? code_of(10 * std::log10(p / s - 1), 40) : 0;
      double g2 = grid2[desc.mod_det[d]];
      int evm = exact[d] > 0 ? code_of(10 * std::log10(exact[d] / count / (p / g2)), 240) : 0;
      worst_snr = std::max(worst_snr, std::abs(snr - report.snr[k]));
      worst_evm = std::max(worst_evm, std::abs(evm - report.evm[k]));
      ++compared;
    }
    for (int k = n; k < kMaxStreams; ++k) CHECK(report.snr[k] == 0 && report.evm[k] == 0);
  }
  std::printf("double precision: %d streams, SNR within %d codes, EVM within %d codes\n", compared, worst_snr,
              worst_evm);
  CHECK(worst_snr <= 2);
  CHECK(worst_evm <= 2);
}

// DETECTOR
struct Beat {
  uint32_t w[8] = {};
};

Beat iq_beat(const std::vector<Cplx>& iq) {
  Beat b;
  for (size_t a = 0; a < iq.size(); ++a) b.w[a] = uint32_t(uint16_t(iq[a].i)) | uint32_t(uint16_t(iq[a].q)) << 16;
  return b;
}

void commit_report_set(Detector& d, int set, int n, int m, uint32_t mod_word, bool report) {
  CHECK(!d.apb_write(0x020, 1u | uint32_t(n) << 4 | uint32_t(m) << 8 | uint32_t(report) << 17).pslverr);
  CHECK(!d.apb_write(0x024, mod_word).pslverr);
  CHECK(!d.apb_write(0x01C, uint32_t(set)).pslverr);
}

// Sends a job; sent vectors beyond the declared count are dropped as overlong
void send_job(Detector& d, int set, int declared, const Channel& chan, const std::vector<Vec>& vecs,
              uint32_t header_extra = 0) {
  Beat head;
  head.w[0] = uint32_t(set) | uint32_t(declared) << 8 | 0x55u << 16 | header_extra;
  d.in_beat(head.w, false);
  const int n = chan.job.cfg.streams, m = chan.job.cfg.antennas;
  for (int c = 0; c < n; ++c) d.in_beat(iq_beat(std::vector<Cplx>(chan.h[c].begin(), chan.h[c].begin() + m)).w, false);
  Beat noise;
  noise.w[0] = chan.job.sigma2;
  d.in_beat(noise.w, false);
  for (size_t v = 0; v < vecs.size(); ++v)
    d.in_beat(iq_beat(std::vector<Cplx>(vecs[v].y.begin(), vecs[v].y.begin() + m)).w, v + 1 == vecs.size());
}

// The report of a context over the given vectors, from the unit functions
Report expected_report(const Ctx& ctx, const std::vector<Vec>& vecs) {
  SlotDesc desc = slot_desc(ctx);
  RColumns cols = r_columns(desc, ctx.r);
  RqMat rq = rq_matrix(ctx.r, ctx.r_frac);
  QualSums sums;
  int members = bundle_members(desc.streams);
  for (int first = 0; first < int(vecs.size()); first += members) {
    int last = std::min(int(vecs.size()), first + members);
    std::vector<Vec> group(vecs.begin() + first, vecs.begin() + last);
    Bundle bundle;
    Record root = rotate(ctx, desc, group, 0, uint8_t(first), last == int(vecs.size()), bundle);
    qual_add_bundle(desc, rq, root, hard_dec(desc, tree(desc, cols, root, bundle), bundle), sums);
  }
  return qual_report(desc, qual_slot(desc, rq), sums, desc.tag);
}

bool is_report(const OutBeat& b) { return (b.tuser >> 15) & 1; }
bool is_status(const OutBeat& b) { return (b.tuser >> 14) & 1; }

void test_detector(std::mt19937& rng) {
  Detector d;
  CHECK(d.apb_read(0x000).prdata == 0x48580102);
  commit_report_set(d, 0, 2, 3, 0x1 | 0x3 << 3, true);
  commit_report_set(d, 1, 2, 3, 0x1 | 0x3 << 3, false);
  std::array<uint8_t, kMaxStreams> mods{1, 3};
  Channel chan = random_channel(rng, 2, 3, mods, 0.02);
  auto vecs = random_vectors(rng, 5, 3, 0.8);

  // accepted job: vectors, status beat, then the report beat
  send_job(d, 0, 5, chan, vecs);
  std::vector<OutBeat> beats;
  while (d.out_count() > 1) beats.push_back(d.pop_out());
  CHECK(beats.size() == 6);  // five one-beat vectors of 12 LLRs and the status beat
  CHECK(is_status(beats.back()) && !is_report(beats.back()));
  CHECK(d.out_pending() && is_report(d.out_head()));
  CHECK(d.apb_read(0x008).prdata == 0x101);  // still in flight until the report beat leaves
  CHECK(d.apb_read(0x014).prdata == 0);      // the set is released at the status beat
  CHECK(d.apb_read(0x040).prdata == 1 && d.apb_read(0x044).prdata == 5);
  OutBeat report = d.pop_out();
  CHECK(d.apb_read(0x008).prdata == 0);
  CHECK(d.apb_read(0x040).prdata == 1 && d.apb_read(0x044).prdata == 5);
  CHECK(report.tuser == 0x8000 && report.tlast && report.tkeep == 0xFFFF);
  CHECK(report == report_beat(expected_report(d.contexts()[0], vecs), 0));
  CHECK(report.tdata[0] != 0 && (report.tdata[1] | report.tdata[3]) == 0 && (report.tdata[2] & 0xFFFF0000u) == 0);

  // the same job without the option gives the same beats less the report
  send_job(d, 1, 5, chan, vecs);
  std::vector<OutBeat> plain;
  while (d.out_pending()) plain.push_back(d.pop_out());
  CHECK(plain.size() == beats.size());
  for (size_t k = 0; k < plain.size() && k < beats.size(); ++k) {
    OutBeat want = beats[k];
    want.tuser = uint16_t((want.tuser & 0xFF00) | 1);
    if (is_status(want)) {
      want.tdata[0] = (want.tdata[0] & ~0xFFu) | 1;
      want.tdata[1] = (want.tdata[1] & 0xFFFF) | 1u << 16;
    }
    CHECK(plain[k] == want);
  }

  // truncated: the report covers the delivered vectors
  std::vector<Vec> two(vecs.begin(), vecs.begin() + 2);
  send_job(d, 0, 5, chan, two);
  while (d.out_pending() && !is_report(d.out_head())) d.pop_out();
  CHECK(d.out_count() == 1);
  CHECK(d.pop_out() == report_beat(expected_report(d.contexts()[2], two), 2));

  // overlong: the report covers the declared vectors
  send_job(d, 0, 3, chan, vecs);
  std::vector<Vec> three(vecs.begin(), vecs.begin() + 3);
  while (d.out_pending() && !is_report(d.out_head())) d.pop_out();
  CHECK(d.out_count() == 1);
  CHECK(d.pop_out() == report_beat(expected_report(d.contexts()[3], three), 3));

  // rejected: a reserved header bit gives a status beat and no report
  send_job(d, 0, 5, chan, vecs, 1u << 15);
  CHECK(d.out_count() == 1 && is_status(d.out_head()));
  d.pop_out();
  CHECK(d.apb_read(0x008).prdata == 0);
  CHECK(d.apb_read(0x040).prdata == 5 && d.apb_read(0x044).prdata == 15);
}

}  // namespace

int main() {
  std::mt19937 rng(11);
  test_r_frac(rng);
  test_broadcast(rng);
  test_hard_dec(rng);
  test_report_option();
  test_log2();
  test_bias_case();
  test_code_ends();
  test_noiseless();
  test_against_double(rng);
  test_detector(rng);
  std::printf("%s: quality model checks\n", hx_test::failures ? "FAIL" : "PASS");
  return hx_test::failures ? 1 : 0;
}
