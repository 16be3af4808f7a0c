#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>

#include "hx_model.h"

using namespace hx;

namespace {

int failures = 0;

#define CHECK(cond)                                                \
  do {                                                             \
    if (!(cond)) {                                                 \
      std::printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #cond); \
      ++failures;                                                  \
    }                                                              \
  } while (0)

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

}  // namespace

int main() {
  std::mt19937 rng(11);
  test_r_frac(rng);
  test_broadcast(rng);
  test_hard_dec(rng);
  test_report_option();
  std::printf("%s: quality model checks\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
