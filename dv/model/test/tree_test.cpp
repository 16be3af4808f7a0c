#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>

#include "check.h"
#include "hx_model.h"

using namespace hx;

namespace {

struct Setup {
  Ctx ctx;
  SlotDesc desc;
  RColumns cols;
};

Setup make_setup(std::mt19937& rng, int n, int m, int mod, double sigma2, const Cfg& base) {
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  Channel chan;
  chan.job.cfg = base;
  chan.job.cfg.enable = true;
  chan.job.cfg.streams = uint8_t(n);
  chan.job.cfg.antennas = uint8_t(m);
  chan.job.cfg.mod.fill(uint8_t(mod));
  chan.job.sigma2 = clamp_sigma2(uint32_t(sigma2 * (1 << 18)), nullptr);
  for (int c = 0; c < n; ++c)
    for (int a = 0; a < m; ++a)
      chan.h[c][a] = Cplx{int32_t(std::lround(gauss(rng) * 2048)), int32_t(std::lround(gauss(rng) * 2048))};
  Setup s;
  s.ctx = cond(qr(chan));
  s.desc = slot_desc(s.ctx);
  s.cols = r_columns(s.desc, s.ctx.r);
  return s;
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

struct Run {
  std::vector<Record> records;
  std::vector<LlrVec> llrs;
  std::vector<Decision> decisions;
  TreeStats stats;
};

Run detect(const Setup& s, const std::vector<Vec>& vecs) {
  Run run;
  Bundle bundle;
  Record root = rotate(s.ctx, s.desc, vecs, 0, 0, true, bundle);
  run.records = tree(s.desc, s.cols, root, bundle, &run.stats);
  run.llrs = llr(s.desc, run.records, bundle);
  run.decisions = hard_decisions(s.desc, run.records, bundle);
  return run;
}

// LLR signs agree with the hard decision and clipped values appear only for
// bits whose other value is missing from the list
void check_signs(const Setup& s, const Run& run) {
  const int n = s.desc.streams;
  for (size_t v = 0; v < run.llrs.size(); ++v) {
    int pos = 0;
    for (int o = 0; o < n; ++o) {
      int det = 0;
      while (s.desc.perm[det] != o) ++det;
      int bits = mod_bits(s.desc.mod_det[det]);
      for (int axis = 0; axis < 2; ++axis) {
        int u = run.decisions[v].index[2 * o + axis];
        int gray = u ^ (u >> 1);
        for (int t = 0; t < bits; ++t, ++pos) {
          int bit = (gray >> (bits - 1 - t)) & 1;
          int value = run.llrs[v].llr[pos];
          CHECK(!(bit == 0 && value < 0));
          CHECK(!(bit == 1 && value > 0));
        }
      }
    }
    CHECK(pos == run.llrs[v].bytes);
  }
}

// The last member's records leave in ascending PED order
void check_order(const Run& run) {
  uint32_t previous = 0;
  for (const Record& r : run.records) {
    if (!r.live) continue;
    CHECK(r.ped >= previous);
    previous = r.ped;
  }
}

// Recomputes every candidate's PED from its symbols by the direct residual
// sum, independent of the engine records
void check_peds(const Setup& s, const Record& root, const Run& run, int members) {
  const int levels = 2 * s.desc.streams;
  for (const Record& r : run.records)
    for (int m = 0; m < members; ++m) {
      bool present = m == members - 1 ? r.live : ((r.pass_live >> m) & 1);
      if (!present) continue;
      uint64_t ped = 0;
      int64_t symbol[kMaxLevels] = {};
      for (int j = levels - 1; j >= 0; --j) {
        int e = m * levels + levels - 1 - j;
        int pam = pam_size(s.desc.mod_det[j / 2]);
        int64_t z = root.res[e];
        for (int l = j + 1; l < levels; ++l) z -= int64_t(s.cols.r[j][l]) * symbol[l];
        symbol[j] = 2 * r.path[e] - (pam - 1);
        int64_t rr = std::max<int64_t>(0, s.cols.r[j][j]);
        int64_t d = z - rr * symbol[j];
        ped = std::min<uint64_t>(ped + std::min<uint64_t>((uint64_t(d * d) + 128) >> 8, kPedMax), kPedMax);
      }
      CHECK(ped == (m == members - 1 ? r.ped : r.pass_ped[m]));
    }
}

void test_bundles_match_single_vectors(std::mt19937& rng) {
  Cfg cfg;
  cfg.k_policy = kKGamma;
  for (int n = 1; n <= 4; ++n)
    for (int mod = 0; mod <= 3; ++mod) {
      Setup s = make_setup(rng, n, n + 1 > 8 ? 8 : n + 1, mod, 0.05, cfg);
      int members = bundle_members(n);
      auto vecs = random_vectors(rng, members, n + 1, 1.0);
      Run whole = detect(s, vecs);
      CHECK(int(whole.llrs.size()) == members);
      Bundle bundle;
      check_peds(s, rotate(s.ctx, s.desc, vecs, 0, 0, true, bundle), whole, members);
      uint64_t nodes = 0, decisions = 0;
      for (int v = 0; v < members; ++v) {
        Run one = detect(s, {vecs[v]});
        CHECK(one.llrs[0].bytes == whole.llrs[v].bytes);
        CHECK(std::equal(one.llrs[0].llr.begin(), one.llrs[0].llr.end(), whole.llrs[v].llr.begin()));
        nodes += one.stats.nodes;
        decisions += one.stats.decisions;
      }
      CHECK(nodes == whole.stats.nodes);
      CHECK(decisions == whole.stats.decisions);
      CHECK(whole.stats.decisions == uint64_t(members * 2 * n));
      check_signs(s, whole);
      check_order(whole);
    }
}

void test_k_cap(std::mt19937& rng) {
  Cfg cfg;
  cfg.k_fixed = 16;
  Setup s = make_setup(rng, 1, 2, kQpsk, 0.1, cfg);
  auto vecs = random_vectors(rng, 8, 2, 1.0);
  Run run = detect(s, vecs);
  CHECK(run.records.size() == 4);
  for (const Record& r : run.records) CHECK(r.live);
  check_signs(s, run);

  cfg.k_fixed = 10;
  s = make_setup(rng, 8, 8, k16Qam, 0.1, cfg);
  run = detect(s, random_vectors(rng, 1, 8, 2.0));
  CHECK(run.records.size() == 10);
  CHECK(run.stats.k_sum == 4 + 10 * 15);
  check_order(run);
  check_signs(s, run);
}

void test_sic(std::mt19937& rng) {
  Cfg cfg;
  cfg.sic_en = true;
  cfg.k_fixed = 10;
  int longer = 0;
  for (int trial = 0; trial < 20; ++trial) {
    Setup s = make_setup(rng, 8, 8, k64Qam, 0.01, cfg);
    auto vecs = random_vectors(rng, 1, 8, 2.0);
    Run run = detect(s, vecs);
    Bundle bundle;
    check_peds(s, rotate(s.ctx, s.desc, vecs, 0, 0, true, bundle), run, 1);
    check_order(run);
    check_signs(s, run);
    longer += run.records.size() > 1;
  }
  CHECK(longer == 20);
}

void test_saturation(std::mt19937& rng) {
  Cfg cfg;
  cfg.k_fixed = 16;
  Setup s = make_setup(rng, 8, 8, k1024Qam, 0.0, cfg);
  Run run = detect(s, random_vectors(rng, 1, 8, 30.0));
  int saturated = 0;
  for (const Record& r : run.records) {
    CHECK(r.ped <= kPedMax);
    saturated += r.ped == kPedMax;
  }
  CHECK(saturated > 0);
  check_order(run);
  check_signs(s, run);
}

void test_zero_column(std::mt19937& rng) {
  Cfg cfg;
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
  Channel chan;
  chan.job.cfg = cfg;
  chan.job.cfg.enable = true;
  chan.job.cfg.streams = 4;
  chan.job.cfg.antennas = 4;
  chan.job.sigma2 = 2621;
  for (int c = 0; c < 4; ++c)
    for (int a = 0; a < 4; ++a)
      if (c != 2) chan.h[c][a] = Cplx{int32_t(std::lround(gauss(rng) * 2048)), int32_t(std::lround(gauss(rng) * 2048))};
  QrRes q = qr(chan);
  Ctx ctx = cond(q);
  CHECK(ctx.singular);
  CHECK(ctx.kappa == 0xFFFF);
  CHECK(ctx.chan_k == cfg.k_high);
  for (int k = 0; k < 4; ++k) CHECK(q.r.diag[k] > 0);
  CHECK(q.perm[0] == 2);
}

// One 16-QAM stream on one antenna of gain g, noise free: both levels see
// gamma = 0.4 g^2, so g = 1, 2 and 4 land in the low, middle and high bands
void test_gamma_bands() {
  const int gains[3] = {1, 2, 4};
  const uint64_t k_sums[3] = {4 + 10, 4 + 5, 2 + 2};
  for (int g = 0; g < 3; ++g) {
    Channel chan;
    chan.job.cfg.enable = true;
    chan.job.cfg.streams = 1;
    chan.job.cfg.antennas = 1;
    chan.job.cfg.mod.fill(k16Qam);
    chan.job.cfg.k_policy = kKGamma;
    chan.job.sigma2 = 16;
    chan.h[0][0] = Cplx{2048 * gains[g], 0};
    Setup s;
    s.ctx = cond(qr(chan));
    s.desc = slot_desc(s.ctx);
    s.cols = r_columns(s.desc, s.ctx.r);
    Vec v;
    int level = int(std::lround(2048 * gains[g] / std::sqrt(10.0)));
    v.y[0] = Cplx{level, -3 * level};
    Run run = detect(s, {v});
    CHECK(run.stats.decisions == 2);
    CHECK(run.stats.k_sum == k_sums[g]);
    CHECK(run.decisions[0].index[0] == 2 && run.decisions[0].index[1] == 0);
  }
}

// One stream with R(j,j) = 81, about a 1024-QAM diagonal after column
// scaling, so that the distances depend on the residual's low bits
void test_exact_distance() {
  SlotDesc desc;
  desc.streams = 1;
  desc.k_policy = kKFixed;
  desc.k_fixed = 16;
  RMat rmat;
  rmat.diag[0] = 81;
  RColumns cols = r_columns(desc, rmat);
  Bundle bundle;
  bundle.members = 1;
  bundle.levels = 2;
  Record root;
  root.live = true;
  root.res[0] = 1000;
  root.res[1] = -50;

  // QPSK: increments 3299 and 4565 on the first level, 4 and 67 on the second
  desc.mod_det[0] = kQpsk;
  auto records = tree(desc, cols, root, bundle);
  CHECK(records.size() == 4);
  const uint32_t peds[4] = {3303, 3366, 4569, 4632};
  const uint8_t first[4] = {1, 1, 0, 0};
  const uint8_t second[4] = {0, 1, 0, 1};
  for (int x = 0; x < 4 && x < int(records.size()); ++x) {
    CHECK(records[x].live);
    CHECK(records[x].ped == peds[x]);
    CHECK(records[x].path[0] == first[x]);
    CHECK(records[x].path[1] == second[x]);
  }

  // 16-QAM, z on the midpoint between s = 1 and s = 3: the lower symbol is
  // the first child and wins the tie on PED by rank
  desc.mod_det[0] = k16Qam;
  desc.k_fixed = 1;
  root.res[0] = 162;
  root.res[1] = 0;
  records = tree(desc, cols, root, bundle);
  CHECK(records.size() == 1);
  CHECK(records[0].ped == 52);
  CHECK(records[0].path[0] == 2);
  CHECK(records[0].path[1] == 1);
}

// Two 16-QAM candidates, both with negative z. Record 1 has the higher PED
// but the larger bias, so it holds the least z and must win the hard
// decision, which a metric floored at zero would give to record 0.
void test_signed_metric() {
  SlotDesc desc;
  desc.streams = 1;
  desc.mod_det[0] = k16Qam;
  desc.inv_sigma2 = 1u << 14;
  desc.llr_scale = 32;
  desc.llr_clip = 64;
  Bundle bundle;
  bundle.members = 1;
  bundle.levels = 2;
  std::vector<Record> records(2);
  records[0].live = true;
  records[0].ped = 0;
  records[0].path[1] = 1;  // I, s = -1
  records[0].path[0] = 1;  // Q, s = -1
  records[1].live = true;
  records[1].ped = 32;
  records[1].path[1] = 0;  // I, s = -3
  records[1].path[0] = 1;  // Q, s = -1

  // z is -7 for record 0 and -32 for record 1
  auto llrs = llr(desc, records, bundle);
  CHECK(llrs.size() == 1);
  CHECK(llrs[0].bytes == 4);
  CHECK(llrs[0].llr[0] == 64);
  CHECK(llrs[0].llr[1] == 2);
  CHECK(llrs[0].llr[2] == 64);
  CHECK(llrs[0].llr[3] == -64);
  auto decisions = hard_decisions(desc, records, bundle);
  CHECK(decisions[0].index[0] == 0 && decisions[0].index[1] == 1);
}

}  // namespace

// The model-only search width keeps every leaf of 2x2 16-QAM for every member
void test_search_width(std::mt19937& rng) {
  Cfg cfg;
  cfg.k_fixed = 16;
  Setup s = make_setup(rng, 2, 2, k16Qam, 0.05, cfg);
  const int members = bundle_members(2);
  auto vecs = random_vectors(rng, members, 2, 1.0);
  Bundle bundle;
  Record root = rotate(s.ctx, s.desc, vecs, 0, 0, true, bundle);

  Run wide;
  wide.records = tree(s.desc, s.cols, root, bundle, &wide.stats, kMaxSearchK);
  wide.llrs = llr(s.desc, wide.records, bundle);
  wide.decisions = hard_decisions(s.desc, wide.records, bundle);
  CHECK(wide.records.size() == 256);
  for (int m = 0; m < members; ++m) {
    std::vector<int> leaves;
    for (const Record& r : wide.records) {
      bool present = m == members - 1 ? r.live : ((r.pass_live >> m) & 1);
      if (!present) continue;
      int leaf = 0;
      for (int e = 0; e < 4; ++e) leaf = 4 * leaf + r.path[4 * m + e];
      leaves.push_back(leaf);
    }
    std::sort(leaves.begin(), leaves.end());
    CHECK(leaves.size() == 256 && std::unique(leaves.begin(), leaves.end()) == leaves.end());
  }
  check_peds(s, root, wide, members);
  check_order(wide);
  check_signs(s, wide);

  // zero keeps the block's K decision
  Run capped = detect(s, vecs);
  auto same = tree(s.desc, s.cols, root, bundle, nullptr, 0);
  CHECK(capped.records.size() == 16);
  CHECK(same.size() == capped.records.size());
  for (size_t x = 0; x < same.size() && x < capped.records.size(); ++x) CHECK(same[x] == capped.records[x]);

  // SIC does not prune the wide search
  Setup with_sic = s;
  with_sic.desc.sic_en = true;
  CHECK(tree(with_sic.desc, with_sic.cols, root, bundle, nullptr, kMaxSearchK).size() == 256);
}

int main() {
  std::mt19937 rng(3);
  test_bundles_match_single_vectors(rng);
  test_k_cap(rng);
  test_sic(rng);
  test_saturation(rng);
  test_zero_column(rng);
  test_gamma_bands();
  test_exact_distance();
  test_signed_metric();
  test_search_width(rng);
  std::printf("%s: tree and LLR model checks\n", hx_test::failures ? "FAIL" : "PASS");
  return hx_test::failures ? 1 : 0;
}
