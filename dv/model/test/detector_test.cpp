#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>

#include "check.h"
#include "hx_model.h"

using namespace hx;

namespace {

constexpr uint32_t kCtrl = 0x004, kStatus = 0x008, kIrqStatus = 0x00C, kIrqEnable = 0x010, kSetLock = 0x014,
                   kRefused = 0x018, kCommit = 0x01C, kStgShape = 0x020, kStgMod = 0x024, kStgK = 0x028,
                   kCntJobs = 0x040, kCntVectors = 0x044, kCntErrors = 0x048, kCntNodesLo = 0x04C,
                   kCntNodesHi = 0x050, kCntKdec = 0x05C, kErrlogStatus = 0x060, kErrlogPop = 0x064;

uint32_t rd(Detector& d, uint32_t addr) { return d.apb_read(addr).prdata; }

void commit_set(Detector& d, int set, int streams, int antennas, uint32_t mod_word) {
  CHECK(!d.apb_write(kStgShape, 1u | uint32_t(streams) << 4 | uint32_t(antennas) << 8).pslverr);
  CHECK(!d.apb_write(kStgMod, mod_word).pslverr);
  CHECK(!d.apb_write(kCommit, uint32_t(set)).pslverr);
}

struct Beat {
  uint32_t w[8] = {};
};

Beat header(int set, int count, int group, uint32_t extra = 0) {
  Beat b;
  b.w[0] = uint32_t(set) | uint32_t(count) << 8 | uint32_t(group) << 16 | extra;
  return b;
}

Beat samples(const std::vector<std::pair<int, int>>& iq) {
  Beat b;
  for (size_t a = 0; a < iq.size(); ++a) b.w[a] = uint32_t(uint16_t(iq[a].first)) | uint32_t(uint16_t(iq[a].second)) << 16;
  return b;
}

Beat noise(uint32_t code) {
  Beat b;
  b.w[0] = code;
  return b;
}

// Sends a job on an identity channel of n streams and returns its beats
void send_identity_job(Detector& d, int set, int n, int count, int vectors, bool last_on_final, uint32_t sigma2) {
  d.in_beat(header(set, count, 0x1234).w, false);
  for (int c = 0; c < n; ++c) {
    std::vector<std::pair<int, int>> col(n, {0, 0});
    col[c] = {2048, 0};
    d.in_beat(samples(col).w, false);
  }
  d.in_beat(noise(sigma2).w, false);
  for (int v = 0; v < vectors; ++v) {
    std::vector<std::pair<int, int>> y(n, {1448, -1448});
    d.in_beat(samples(y).w, last_on_final && v == vectors - 1);
  }
}

std::vector<OutBeat> drain(Detector& d) {
  std::vector<OutBeat> beats;
  while (d.out_pending()) beats.push_back(d.pop_out());
  return beats;
}

int status_code(const OutBeat& b) { return (b.tdata[0] >> 8) & 0xF; }
int delivered(const OutBeat& b) { return (b.tdata[0] >> 16) & 0x7F; }
bool is_status(const OutBeat& b) { return (b.tuser >> 14) & 1; }

void test_reset_values() {
  Detector d;
  CHECK(rd(d, 0x000) == 0x48580102);
  CHECK(rd(d, kCtrl) == 1);
  CHECK(rd(d, kStgShape) == 0x880);
  CHECK(rd(d, kStgMod) == 0x00249249);
  CHECK(rd(d, kStgK) == 0x000C020A);
  CHECK(rd(d, 0x02C) == 0x0002050A);
  CHECK(rd(d, 0x030) == 0x00000A00);
  CHECK(rd(d, 0x034) == 0x00003000);
  CHECK(rd(d, 0x038) == 0x0000C000);
  CHECK(rd(d, 0x03C) == 0x00004020);
  for (int s = 0; s < kNumSets; ++s) {
    CHECK(rd(d, 0x100 + 0x20 * s) == 0x880);
    CHECK(rd(d, 0x11C + 0x20 * s) == 0x4020);
  }
  CHECK(!d.irq());
}

void test_register_access() {
  Detector d;
  CHECK(d.apb_read(0x068).pslverr);
  CHECK(d.apb_read(0x068).prdata == 0);
  CHECK(d.apb_read(0x0FC).pslverr);
  CHECK(d.apb_write(0x000, 1).pslverr);
  CHECK(d.apb_write(kStatus, 1).pslverr);
  CHECK(d.apb_write(0x100, 1).pslverr);
  CHECK(d.apb_write(kStgShape, 0x881, 0x7).pslverr);
  CHECK(rd(d, kStgShape) == 0x880);
  CHECK(!d.apb_write(kStgShape, 0xFFFFFFFF).pslverr);
  CHECK(rd(d, kStgShape) == 0xF3FF1);
  CHECK(!d.apb_write(kCtrl, 3).pslverr);
  CHECK(rd(d, kCtrl) == 1);
  CHECK(!d.apb_read(kCommit).pslverr);
  CHECK(rd(d, kCommit) == 0);
  CHECK(!d.apb_write(kIrqEnable, 0xFF).pslverr);
  CHECK(rd(d, kIrqEnable) == 0xF);
}

void test_commit_and_refusal() {
  Detector d;
  commit_set(d, 3, 2, 2, 0);
  CHECK(rd(d, 0x100 + 0x20 * 3) == (1u | 2u << 4 | 2u << 8));

  d.in_beat(header(3, 2, 7).w, false);
  CHECK(rd(d, kSetLock) == 0x08);
  CHECK(d.apb_write(kCommit, 3).pslverr);
  CHECK(rd(d, kRefused) == 0x08);
  CHECK((rd(d, kIrqStatus) & 0x2) != 0);
  CHECK(!d.apb_write(kCommit, 4).pslverr);

  for (int c = 0; c < 2; ++c) d.in_beat(samples({{2048, 0}, {0, 0}}).w, false);
  d.in_beat(noise(1000).w, false);
  d.in_beat(samples({{1448, 1448}, {1448, 1448}}).w, false);
  d.in_beat(samples({{1448, 1448}, {1448, 1448}}).w, true);
  auto beats = drain(d);
  CHECK(beats.size() == 3);
  CHECK(rd(d, kSetLock) == 0);
  CHECK(!d.apb_write(kCommit, 3).pslverr);
  CHECK(!d.apb_write(kRefused, 0x08).pslverr);
  CHECK(rd(d, kRefused) == 0);
}

void test_header_errors() {
  Detector d;
  commit_set(d, 1, 2, 2, 0);
  d.apb_write(kStgShape, 1u | 9u << 4 | 9u << 8);
  d.apb_write(kCommit, 2);

  struct Case {
    Beat beat;
    int code;
  } cases[] = {
      {header(0, 4, 1), kStDisabled},           {header(1, 0, 1), kStCount},
      {header(1, 65, 1), kStCount},             {header(1, 4, 1, 0x8), kStReserved},
      {header(1, 4, 1, 0x8000), kStReserved},   {header(2, 4, 1), kStShape},
      {header(0, 0, 1, 0x8), kStDisabled},      {header(1, 0, 1, 0x8), kStCount},
  };
  int tag = 0;
  for (auto& c : cases) {
    d.in_beat(c.beat.w, false);
    d.in_beat(noise(0).w, true);
    auto beats = drain(d);
    CHECK(beats.size() == 1);
    CHECK(is_status(beats[0]));
    CHECK(status_code(beats[0]) == c.code);
    CHECK((beats[0].tdata[0] & 0xFF) == uint32_t(tag));
    CHECK(delivered(beats[0]) == 0);
    ++tag;
  }
  Beat reserved_high = header(1, 4, 1);
  reserved_high.w[5] = 1;
  d.in_beat(reserved_high.w, true);
  auto beats = drain(d);
  CHECK(beats.size() == 1 && status_code(beats[0]) == kStReserved);

  // TLAST on the header and on a channel beat
  d.in_beat(header(1, 4, 1).w, true);
  beats = drain(d);
  CHECK(beats.size() == 1 && status_code(beats[0]) == kStShort);
  d.in_beat(header(1, 4, 1).w, false);
  CHECK(rd(d, kSetLock) == 0x02);
  d.in_beat(samples({{0, 0}}).w, true);
  beats = drain(d);
  CHECK(beats.size() == 1 && status_code(beats[0]) == kStShort);
  CHECK(rd(d, kSetLock) == 0);

  CHECK(rd(d, kCntJobs) == 11);
  CHECK(rd(d, kCntErrors) == 11);
  CHECK(rd(d, kErrlogStatus) == 8);
  CHECK((rd(d, kIrqStatus) & 0xD) == 0xD);
  uint32_t first = rd(d, kErrlogPop);
  CHECK((first & 1) == 1);
  CHECK(((first >> 1) & 0xF) == kStDisabled);
  CHECK(((first >> 5) & 0xFF) == 0);
  CHECK((first >> 16) == 1);
  CHECK(rd(d, kErrlogStatus) == 7);
  for (int i = 0; i < 7; ++i) rd(d, kErrlogPop);
  CHECK(rd(d, kErrlogPop) == 0);
  CHECK(!d.irq());
  d.apb_write(kIrqEnable, 0x4);
  CHECK(d.irq());
  d.apb_write(kIrqStatus, 0x4);
  CHECK(!d.irq());
}

void test_lengths() {
  Detector d;
  commit_set(d, 0, 2, 2, 0);

  send_identity_job(d, 0, 2, 5, 3, true, 1000);
  auto beats = drain(d);
  CHECK(beats.size() == 4);
  CHECK(status_code(beats.back()) == kStTruncated);
  CHECK(delivered(beats.back()) == 3);
  CHECK(((beats.back().tdata[0] >> 24) & 0x7F) == 5);

  send_identity_job(d, 0, 2, 2, 2, false, 1000);
  d.in_beat(samples({{0, 0}}).w, false);
  CHECK(d.out_count() == 0);
  d.in_beat(samples({{0, 0}}).w, true);
  beats = drain(d);
  CHECK(beats.size() == 3);
  CHECK(status_code(beats.back()) == kStOverlong);
  CHECK(delivered(beats.back()) == 2);

  send_identity_job(d, 0, 2, 2, 2, true, 3);
  beats = drain(d);
  CHECK(status_code(beats.back()) == kStOk);
  CHECK(((beats.back().tdata[0] >> 12) & 1) == 1);
  CHECK(((beats.back().tdata[1] >> 16) & 7) == 0);
  CHECK((beats.back().tdata[1] & 0xFFFF) == 0x1234);

  CHECK(rd(d, kCntVectors) == 7);
  CHECK(rd(d, kCntJobs) == 3);
  CHECK(rd(d, kCntErrors) == 2);
  CHECK(rd(d, kCntKdec) == 7 * 4);
  uint32_t nodes = rd(d, kCntNodesLo);
  CHECK(nodes > 0 && rd(d, kCntNodesHi) == 0);
  d.apb_write(kCtrl, 3);
  CHECK(rd(d, kCntVectors) == 0 && rd(d, kCntNodesLo) == 0 && rd(d, kCntKdec) == 0);

  // CNT_CLR and a status beat in one cycle, then a status beat in a later one
  d.next_cycle();
  send_identity_job(d, 0, 2, 1, 1, true, 1000);
  while (d.out_count() > 1) d.pop_out();
  d.next_cycle();
  d.apb_write(kCtrl, 3);
  d.pop_out();
  d.next_cycle();
  CHECK(rd(d, kCntJobs) == 0);
  send_identity_job(d, 0, 2, 1, 1, true, 1000);
  d.next_cycle();
  d.apb_write(kCtrl, 3);
  d.next_cycle();
  drain(d);
  CHECK(rd(d, kCntJobs) == 1);
}

void test_in_enable() {
  Detector d;
  commit_set(d, 0, 1, 1, 0);
  d.in_beat(header(0, 1, 0).w, false);
  d.apb_write(kCtrl, 0);
  CHECK(d.in_ready());
  d.in_beat(samples({{2048, 0}}).w, false);
  d.in_beat(noise(1000).w, false);
  d.in_beat(samples({{1448, 1448}}).w, true);
  CHECK(!d.in_ready());
  CHECK((rd(d, kStatus) & 0xFF01) == 0x0101);
  drain(d);
  CHECK(rd(d, kStatus) == 0);
}

void test_output_packing() {
  LlrVec v;
  v.tag = 0x5A;
  v.index = 37;
  v.bytes = 20;
  for (int k = 0; k < 20; ++k) v.llr[k] = int8_t(k - 10);
  auto beats = vector_beats(v);
  CHECK(beats.size() == 2);
  CHECK(beats[0].tkeep == 0xFFFF && !beats[0].tlast);
  CHECK(beats[1].tkeep == 0x000F && beats[1].tlast);
  CHECK(beats[0].tdata[0] == 0xF9F8F7F6u);
  CHECK(beats[1].tdata[0] == 0x09080706u);
  CHECK(beats[1].tdata[1] == 0);
  CHECK(beats[0].tuser == (0x5A | 37 << 8));

  Eoj e;
  e.tag = 3;
  e.status = kStTruncated;
  e.sigma2_clamped = true;
  e.delivered = 5;
  e.declared = 64;
  e.group = 0xBEEF;
  e.set = 6;
  OutBeat s = status_beat(e);
  CHECK(s.tdata[0] == (3u | 1u << 8 | 1u << 12 | 5u << 16 | 64u << 24));
  CHECK(s.tdata[1] == (0xBEEFu | 6u << 16));
  CHECK(s.tdata[2] == 0 && s.tdata[3] == 0);
  CHECK(s.tuser == (3 | 1 << 14) && s.tlast && s.tkeep == 0xFFFF);
  e.prior_cut = true;
  CHECK(status_beat(e).tdata[0] == (3u | 1u << 8 | 1u << 12 | 1u << 13 | 5u << 16 | 64u << 24));
}

// Noise-free vectors at every modulation and stream count give the sent symbols
void test_noise_free() {
  std::mt19937 rng(11);
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  const double energy[5] = {2, 10, 42, 170, 682};
  int checked = 0, wrong = 0;
  for (int n = 1; n <= 8; ++n)
    for (int mod = 0; mod <= 4; ++mod)
      for (int trial = 0; trial < 3; ++trial) {
        int m = n + int(rng() % (9 - n));
        Channel chan;
        chan.job.cfg.enable = true;
        chan.job.cfg.streams = uint8_t(n);
        chan.job.cfg.antennas = uint8_t(m);
        chan.job.cfg.mod.fill(uint8_t(mod));
        chan.job.cfg.k_fixed = 4;
        chan.job.sigma2 = 16;
        double h[8][8][2];
        for (int c = 0; c < n; ++c)
          for (int a = 0; a < m; ++a) {
            h[c][a][0] = gauss(rng);
            h[c][a][1] = gauss(rng);
            chan.h[c][a] = Cplx{int32_t(std::lround(h[c][a][0] * 2048)), int32_t(std::lround(h[c][a][1] * 2048))};
          }
        Ctx ctx = cond(qr(chan));
        SlotDesc desc = slot_desc(ctx);
        RColumns cols = r_columns(desc, ctx.r);
        int pam = 2 << mod;
        std::vector<Vec> vecs(bundle_members(n));
        std::vector<std::array<int, 16>> sent(vecs.size());
        for (size_t v = 0; v < vecs.size(); ++v) {
          double s[8][2];
          for (int k = 0; k < n; ++k)
            for (int p = 0; p < 2; ++p) {
              sent[v][2 * k + p] = int(rng() % pam);
              s[k][p] = (2 * sent[v][2 * k + p] - (pam - 1)) / std::sqrt(energy[mod]);
            }
          for (int a = 0; a < m; ++a) {
            double re = 0, im = 0;
            for (int k = 0; k < n; ++k) {
              re += chan.h[k][a].i / 2048.0 * s[k][0] - chan.h[k][a].q / 2048.0 * s[k][1];
              im += chan.h[k][a].i / 2048.0 * s[k][1] + chan.h[k][a].q / 2048.0 * s[k][0];
            }
            vecs[v].y[a] = Cplx{int32_t(std::clamp(std::lround(re * 2048), -32768L, 32767L)),
                                int32_t(std::clamp(std::lround(im * 2048), -32768L, 32767L))};
          }
        }
        Bundle bundle;
        Record root = rotate(ctx, desc, vecs, 0, 0, true, bundle);
        auto records = tree(desc, cols, root, bundle);
        auto decisions = hard_decisions(desc, records, bundle);
        for (size_t v = 0; v < vecs.size(); ++v) {
          ++checked;
          bool same = true;
          for (int k = 0; k < 2 * n; ++k) same &= decisions[v].index[k] == sent[v][k];
          if (!same) {
            ++wrong;
            std::printf("  wrong: n %d m %d mod %d kappa %d diag0 %d\n", n, m, mod, ctx.kappa, ctx.r.diag[0]);
          }
        }
      }
  std::printf("noise-free vectors: %d of %d detected wrongly\n", wrong, checked);
  CHECK(wrong == 0);
}

// Random jobs on mixed sets with faults: every delivered vector leaves once,
// in order, before its job's status beat
void test_random_order() {
  std::mt19937 rng(21);
  Detector d;
  const int shapes[4][2] = {{8, 8}, {4, 5}, {1, 2}, {3, 3}};
  for (int s = 0; s < 4; ++s) commit_set(d, s, shapes[s][0], shapes[s][1], uint32_t(rng() % 5) * 0x249249u);

  struct Expect {
    int tag, delivered, status;
  };
  std::vector<Expect> expected;
  for (int job = 0; job < 60; ++job) {
    int set = int(rng() % 5);  // set 4 is disabled
    int n = set < 4 ? shapes[set][0] : 1;
    int count = 1 + int(rng() % 20);
    int fault = int(rng() % 6);
    int sent = fault == 1 ? 1 + int(rng() % count) : count;
    d.in_beat(header(set, count, job).w, fault == 3);
    if (fault == 3) {
      expected.push_back({job & 0xFF, 0, set == 4 ? kStDisabled : kStShort});
      continue;
    }
    if (set == 4) {
      d.in_beat(noise(0).w, true);
      expected.push_back({job & 0xFF, 0, kStDisabled});
      continue;
    }
    for (int c = 0; c < n; ++c) {
      Beat col;
      for (int a = 0; a < 8; ++a) col.w[a] = rng();
      d.in_beat(col.w, fault == 4 && c == n - 1);
    }
    if (fault == 4) {
      expected.push_back({job & 0xFF, 0, kStShort});
      continue;
    }
    d.in_beat(noise(rng() % 5000).w, false);
    for (int v = 0; v < sent; ++v) {
      Beat y;
      for (int a = 0; a < 8; ++a) y.w[a] = rng();
      d.in_beat(y.w, v == sent - 1 && fault != 2);
    }
    if (fault == 2) d.in_beat(noise(0).w, true);
    int status = sent < count ? kStTruncated : (fault == 2 ? kStOverlong : kStOk);
    expected.push_back({job & 0xFF, sent, status});
  }

  auto beats = drain(d);
  size_t pos = 0;
  for (const Expect& e : expected) {
    for (int v = 0; v < e.delivered; ++v) {
      bool last = false;
      while (pos < beats.size() && !last) {
        const OutBeat& b = beats[pos++];
        CHECK(!is_status(b));
        CHECK((b.tuser & 0xFF) == e.tag);
        CHECK(((b.tuser >> 8) & 0x3F) == v);
        last = b.tlast;
      }
    }
    CHECK(pos < beats.size());
    if (pos >= beats.size()) return;
    const OutBeat& st = beats[pos++];
    CHECK(is_status(st));
    CHECK((st.tdata[0] & 0xFF) == uint32_t(e.tag));
    CHECK(status_code(st) == e.status);
    CHECK(delivered(st) == e.delivered);
  }
  CHECK(pos == beats.size());
  CHECK(rd(d, kSetLock) == 0);
  CHECK((rd(d, kStatus) & 1) == 0);
}

// A PRIORI LLRS

constexpr uint32_t kShapePrior = 1u << 18, kShapeExtrinsic = 1u << 19;

struct PriorShape {
  int streams;
  int antennas;
  uint32_t mod_word;  // modulation of original stream i in bits [3i+2:3i]
  uint32_t options;   // STG_SHAPE bits beyond enable, streams and antennas
};

int shape_bytes(const PriorShape& shape) {
  int bytes = 0;
  for (int o = 0; o < shape.streams; ++o) bytes += 2 * (int((shape.mod_word >> (3 * o)) & 7) + 1);
  return bytes;
}

void commit_shape(Detector& d, int set, const PriorShape& shape) {
  CHECK(!d.apb_write(kStgShape, 1u | uint32_t(shape.streams) << 4 | uint32_t(shape.antennas) << 8 | shape.options)
             .pslverr);
  CHECK(!d.apb_write(kStgMod, shape.mod_word).pslverr);
  CHECK(!d.apb_write(kCommit, uint32_t(set)).pslverr);
}

// One job as the beats of its packet: header, channel, noise, and every
// vector's beat followed by its prior beats (none for prior-less jobs)
struct PriorJob {
  std::vector<Beat> beats;
  std::vector<int> vector_beat;  // index of each vector's beat
  std::vector<std::vector<int8_t>> la;
};

Beat random_samples(std::mt19937& rng, int antennas) {
  std::normal_distribution<double> gauss(0.0, 0.7);
  Beat b;
  for (int a = 0; a < antennas; ++a) {
    const int i = int(std::clamp(std::lround(gauss(rng) * 2048), -32768L, 32767L));
    const int q = int(std::clamp(std::lround(gauss(rng) * 2048), -32768L, 32767L));
    b.w[a] = uint32_t(uint16_t(i)) | uint32_t(uint16_t(q)) << 16;
  }
  return b;
}

std::vector<int8_t> random_la(std::mt19937& rng, int bytes) {
  std::vector<int8_t> la(bytes);
  for (int8_t& v : la) v = int8_t(std::uniform_int_distribution<int>(-128, 127)(rng));
  return la;
}

Beat prior_beat(const std::vector<int8_t>& la, int j) {
  Beat b;
  for (int k = 0; k < 32 && 32 * j + k < int(la.size()); ++k)
    b.w[k / 4] |= uint32_t(uint8_t(la[32 * j + k])) << (8 * (k % 4));
  return b;
}

PriorJob build_job(std::mt19937& rng, int set, const PriorShape& shape, int declared, int vectors, bool with_priors,
                   const std::vector<std::vector<int8_t>>& la) {
  PriorJob job;
  job.beats.push_back(header(set, declared, 0x4321));
  for (int c = 0; c < shape.streams; ++c) job.beats.push_back(random_samples(rng, shape.antennas));
  job.beats.push_back(noise(uint32_t(std::uniform_int_distribution<int>(200, 20000)(rng))));
  const int bytes = shape_bytes(shape);
  for (int v = 0; v < vectors; ++v) {
    job.vector_beat.push_back(int(job.beats.size()));
    job.beats.push_back(random_samples(rng, shape.antennas));
    if (!with_priors) continue;
    for (int j = 0; j < (bytes + 31) / 32; ++j) job.beats.push_back(prior_beat(la[v], j));
  }
  job.la = la;
  return job;
}

// Sends the beats up to and including index last, with TLAST there
void send_beats(Detector& d, const std::vector<Beat>& beats, int last) {
  for (int b = 0; b <= last; ++b) d.in_beat(beats[b].w, b == last);
}

struct JobOut {
  std::vector<std::vector<OutBeat>> vectors;
  OutBeat status;
  bool complete = false;
};

JobOut collect(Detector& d) {
  JobOut out;
  std::vector<OutBeat> packet;
  for (const OutBeat& b : drain(d)) {
    if (is_status(b)) {
      out.status = b;
      out.complete = packet.empty();
      continue;
    }
    packet.push_back(b);
    if (b.tlast) {
      out.vectors.push_back(packet);
      packet.clear();
    }
  }
  return out;
}

bool prior_cut(const OutBeat& b) { return (b.tdata[0] >> 13) & 1; }

// Runs one job through a fresh detector, with TLAST on beat last (the final
// beat when negative)
JobOut run_job(const PriorShape& shape, const PriorJob& job, int last = -1) {
  Detector d;
  commit_shape(d, 2, shape);
  send_beats(d, job.beats, last < 0 ? int(job.beats.size()) - 1 : last);
  return collect(d);
}

// With every prior zero, a job of a set with the prior option, with or
// without the extrinsic option, leaves the same beats as the same job
// without the option, at every stream count and modulation and every K
// policy, with and without SIC
void test_prior_zero(std::mt19937& rng) {
  int jobs = 0;
  for (int n = 1; n <= 8; ++n)
    for (int trial = 0; trial < 12; ++trial) {
      PriorShape plain{n, std::uniform_int_distribution<int>(n, 8)(rng), 0, 0};
      for (int o = 0; o < n; ++o) plain.mod_word |= uint32_t(std::uniform_int_distribution<int>(0, 4)(rng)) << (3 * o);
      plain.options = uint32_t(trial % 4) << 12 | uint32_t(trial / 4 % 2) << 16;
      const int count = std::uniform_int_distribution<int>(1, 12)(rng);
      std::vector<std::vector<int8_t>> zero(count, std::vector<int8_t>(shape_bytes(plain), 0));
      std::mt19937 same = rng;
      const PriorJob without = build_job(rng, 2, plain, count, count, false, zero);
      const PriorJob with = build_job(same, 2, plain, count, count, true, zero);
      const JobOut want = run_job(plain, without);
      CHECK(int(want.vectors.size()) == count && status_code(want.status) == kStOk);
      for (uint32_t options : {kShapePrior, kShapePrior | kShapeExtrinsic, kShapeExtrinsic}) {
        PriorShape shape = plain;
        shape.options |= options;
        const JobOut got = run_job(shape, options == kShapeExtrinsic ? without : with);
        CHECK(got.vectors == want.vectors);
        CHECK(got.status == want.status);
        ++jobs;
      }
    }
  std::printf("zero priors: %d jobs leave the beats of the job without priors\n", jobs);
}

// TLAST on every beat of a prior job's vectors: on a vector beat or a prior
// beat but the last, the vector is detected with the missing priors read as
// zero, the job is TRUNCATED with the prior-cut flag, also on the declared
// last vector; on a vector's last prior beat before the declared count the
// job is TRUNCATED without the flag; after the last vector's priors, OVERLONG
void test_prior_tlast(std::mt19937& rng) {
  const PriorShape shapes[] = {
      {8, 8, 0x00924924, kShapePrior},                    // 8 x 1024-QAM, B = 80, three prior beats
      {2, 3, 0x00000000, kShapePrior | kShapeExtrinsic},  // 2 x QPSK, B = 4, one prior beat
      {4, 4, 0x00000324, kShapePrior | kShapeExtrinsic},  // three 1024-QAM and a 16-QAM, B = 34
  };
  for (const PriorShape& shape : shapes) {
    const int bytes = shape_bytes(shape);
    const int prior_beats = (bytes + 31) / 32;
    const int declared = 3;
    std::vector<std::vector<int8_t>> la;
    for (int v = 0; v < declared; ++v) la.push_back(random_la(rng, bytes));
    std::mt19937 same = rng;
    const PriorJob job = build_job(rng, 2, shape, declared, declared, true, la);
    const JobOut full = run_job(shape, job);
    CHECK(status_code(full.status) == kStOk && !prior_cut(full.status));
    CHECK(delivered(full.status) == declared && int(full.vectors.size()) == declared);

    // the priors move the result: the same job with zero priors differs
    std::mt19937 again = same;
    std::vector<std::vector<int8_t>> zero(declared, std::vector<int8_t>(bytes, 0));
    CHECK(run_job(shape, build_job(again, 2, shape, declared, declared, true, zero)).vectors != full.vectors);

    for (int v = 0; v < declared; ++v)
      for (int j = -1; j < prior_beats; ++j) {
        const int last = job.vector_beat[v] + 1 + j;
        const JobOut got = run_job(shape, job, last);
        CHECK(delivered(got.status) == v + 1 && int(got.vectors.size()) == v + 1 && got.complete);
        for (int w = 0; w < v && w < int(got.vectors.size()); ++w) CHECK(got.vectors[w] == full.vectors[w]);
        if (j == prior_beats - 1) {
          CHECK(status_code(got.status) == (v + 1 < declared ? kStTruncated : kStOk));
          CHECK(!prior_cut(got.status));
          if (int(got.vectors.size()) == v + 1) CHECK(got.vectors[v] == full.vectors[v]);
          continue;
        }
        CHECK(status_code(got.status) == kStTruncated);
        CHECK(prior_cut(got.status));

        // the vector as if its priors beyond the ones received were zero
        std::vector<std::vector<int8_t>> kept = la;
        for (int k = 32 * (j + 1); k < bytes; ++k) kept[v][k] = 0;
        std::mt19937 replay = same;
        const JobOut want = run_job(shape, build_job(replay, 2, shape, declared, declared, true, kept));
        if (int(got.vectors.size()) == v + 1) CHECK(got.vectors[v] == want.vectors[v]);
      }

    // one and three beats after the last vector's priors
    for (int extra : {1, 3}) {
      PriorJob longer = job;
      for (int k = 0; k < extra; ++k) longer.beats.push_back(random_samples(rng, 8));
      const JobOut got = run_job(shape, longer);
      CHECK(status_code(got.status) == kStOverlong && !prior_cut(got.status));
      CHECK(delivered(got.status) == declared && got.vectors == full.vectors);
    }
  }
}

// -128 is read as -127, and bytes at and beyond B are ignored
void test_prior_bytes(std::mt19937& rng) {
  const PriorShape shapes[] = {
      {8, 8, 0x00924924, kShapePrior | kShapeExtrinsic},
      {2, 2, 0x00000000, kShapePrior},
      {1, 2, 0x00000004, kShapePrior | kShapeExtrinsic},
  };
  for (const PriorShape& shape : shapes) {
    const int bytes = shape_bytes(shape);
    const int count = 4;
    std::vector<std::vector<int8_t>> la;
    for (int v = 0; v < count; ++v) {
      la.push_back(random_la(rng, bytes));
      for (int k = 0; k < bytes; k += 3) la[v][k] = -127;
    }
    std::mt19937 same = rng;
    const PriorJob base = build_job(rng, 2, shape, count, count, true, la);
    const JobOut want = run_job(shape, base);

    std::vector<std::vector<int8_t>> low = la;
    for (auto& v : low)
      for (int k = 0; k < bytes; k += 3) v[k] = -128;
    std::mt19937 replay = same;
    CHECK(run_job(shape, build_job(replay, 2, shape, count, count, true, low)).vectors == want.vectors);

    PriorJob padded = base;
    const int prior_beats = (bytes + 31) / 32;
    for (int v = 0; v < count; ++v) {
      Beat& last = padded.beats[padded.vector_beat[v] + prior_beats];
      for (int k = bytes - 32 * (prior_beats - 1); k < 32; ++k)
        last.w[k / 4] |= uint32_t(std::uniform_int_distribution<int>(1, 255)(rng)) << (8 * (k % 4));
    }
    const JobOut got = run_job(shape, padded);
    CHECK(got.vectors == want.vectors && got.status == want.status);
  }
}

}  // namespace

int main() {
  test_reset_values();
  test_register_access();
  test_commit_and_refusal();
  test_header_errors();
  test_lengths();
  test_in_enable();
  test_output_packing();
  test_random_order();
  test_noise_free();
  std::mt19937 rng(17);
  test_prior_zero(rng);
  test_prior_tlast(rng);
  test_prior_bytes(rng);
  std::printf("%s: detector model checks\n", hx_test::failures ? "FAIL" : "PASS");
  return hx_test::failures ? 1 : 0;
}
