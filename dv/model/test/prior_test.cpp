#include <algorithm>
#include <cstdio>
#include <random>

#include "bundle_gen.h"
#include "check.h"
#include "hx_model.h"

using namespace hx;
using hx_test::chance;
using hx_test::draw;
using hx_test::TreeCase;

namespace {

// CONVERSION

// The weight against a * 2^28 / f, exactly in integers: an unsaturated weight
// is within half a PED unit plus 2^-14 of the exact value, and a saturated one
// must have an exact value that the same bound lets reach 2^24 - 1
bool weight_within_bound(uint64_t f, int a, uint32_t w) {
  const __int128 exact = __int128(a) << 28;
  const __int128 got = __int128(w) * f;
  const __int128 slack = __int128(f) + (__int128(a) << 15);
  if (w < kPedMax) {
    const __int128 error = got > exact ? got - exact : exact - got;
    return 2 * error < slack;
  }
  return 2 * exact + slack > 2 * __int128(kPedMax) * f;
}

void check_factor(uint64_t f, const PriorFactor& factor) {
  CHECK(!factor.zero);
  CHECK((f >> factor.e) == 1);
  CHECK(factor.fn >= (1u << 15) && factor.fn < (1u << 16));
  CHECK(uint64_t(factor.fn) == (factor.e >= 15 ? f >> (factor.e - 15) : f << (15 - factor.e)));
  CHECK(uint64_t(factor.r) * factor.fn <= (uint64_t(1) << 31));
  CHECK((uint64_t(factor.r) + 1) * factor.fn > (uint64_t(1) << 31));
  CHECK(factor.r >= (1u << 15) && factor.r <= (1u << 16));
}

void check_weights(uint64_t f, const PriorFactor& factor) {
  for (int a = 0; a <= 127; ++a) {
    const uint32_t w = prior_weight(factor, a);
    CHECK(w <= kPedMax);
    CHECK(a != 0 || w == 0);
    CHECK(weight_within_bound(f, a, w));
  }
}

void test_factor_ends() {
  // f = 0 from either operand
  for (const PriorFactor& factor : {prior_factor(0, 32), prior_factor(12345, 0)}) {
    CHECK(factor.zero);
    CHECK(prior_weight(factor, 0) == 0);
    for (int a = 1; a <= 127; ++a) CHECK(prior_weight(factor, a) == kPedMax);
  }

  // f = 1: every non-zero prior saturates
  PriorFactor one = prior_factor(1, 1);
  CHECK(one.e == 0 && one.fn == 1u << 15 && one.r == 1u << 16);
  CHECK(prior_weight(one, 1) == kPedMax);
  check_weights(1, one);

  // f = 2^32 - 1: fn = 0xFFFF, r = 32768, h = 19, so w = round(a / 16).
  // r = 2^15 here, one below the lower bound that the rotation chapter gives.
  const uint64_t top = 0xFFFFFFFFull;
  PriorFactor high = prior_factor(0x01010101u, 255);
  check_factor(top, high);
  CHECK(high.e == 31 && high.fn == 0xFFFF && high.r == 32768);
  CHECK(prior_weight(high, 127) == 8);
  CHECK(prior_weight(high, 8) == 1);
  CHECK(prior_weight(high, 7) == 0);
  check_weights(top, high);

  // the largest f of a 24-bit inv_sigma2
  check_factor(uint64_t(0xFFFFFF) * 255, prior_factor(0xFFFFFF, 255));
  check_weights(uint64_t(0xFFFFFF) * 255, prior_factor(0xFFFFFF, 255));

  // f = 2^12 gives h = 0 and exact weights a * 2^16
  PriorFactor exact = prior_factor(128, 32);
  CHECK(exact.e == 12 && exact.r == 1u << 16);
  for (int a = 0; a <= 127; ++a) CHECK(prior_weight(exact, a) == uint32_t(a) << 16);

  // f = 2^24, h = 12: one LLR code is 16 PED units
  PriorFactor codes = prior_factor(1u << 19, 32);
  for (int a = 0; a <= 127; ++a) CHECK(prior_weight(codes, a) == uint32_t(16 * a));
}

// every e from 0 to 31 at both ends of its octave and at random points
void test_factor_octaves(std::mt19937& rng) {
  for (int e = 0; e <= 31; ++e) {
    const uint64_t low = uint64_t(1) << e;
    const uint64_t high = (low << 1) - 1;
    std::vector<uint64_t> values{low, high, low + (low >> 1)};
    for (int k = 0; k < 40; ++k)
      values.push_back(low + (std::uniform_int_distribution<uint64_t>(0, low - 1)(rng)));
    for (uint64_t f : values) {
      const PriorFactor factor = prior_factor(uint32_t(f), 1);
      CHECK(factor.e == e);
      check_factor(f, factor);
      check_weights(f, factor);
    }
  }

  // products of the register fields as the block forms them
  for (int k = 0; k < 3000; ++k) {
    const uint32_t inv = uint32_t(draw(rng, 1, (1 << 24) - 1)) >> draw(rng, 0, 23);
    const uint8_t scale = uint8_t(draw(rng, 1, 255));
    const uint64_t f = uint64_t(std::max<uint32_t>(inv, 1)) * scale;
    const PriorFactor factor = prior_factor(std::max<uint32_t>(inv, 1), scale);
    check_factor(f, factor);
    check_weights(f, factor);
  }
}

// Penalties of a 16-QAM level: labels 00, 01, 11, 10 for u = 0 to 3
void test_penalty() {
  PriorLevel level;
  level.weight[0] = 100;
  level.weight[1] = 7;
  level.neg = 0x1;  // bit 0 favours label 1, bit 1 favours label 0
  const uint32_t want[4] = {100, 107, 7, 0};
  for (int u = 0; u < 4; ++u) CHECK(prior_penalty(level, 2, u) == want[u]);

  // QPSK uses weight 0 only, and weights of bits at and above b are ignored
  PriorLevel qpsk;
  qpsk.weight[0] = 5;
  qpsk.weight[1] = 1000;
  CHECK(prior_penalty(qpsk, 1, 0) == 0);
  CHECK(prior_penalty(qpsk, 1, 1) == 5);

  // 1024-QAM, every bit against its prior: the sum saturates
  PriorLevel big;
  for (int t = 0; t < 5; ++t) big.weight[t] = 4000000;
  big.neg = 0x1F;
  CHECK(prior_penalty(big, 5, 0) == kPedMax);
  CHECK(prior_penalty(big, 5, 1) == 16000000);
  big.weight.fill(kPedMax);
  CHECK(prior_penalty(big, 5, 0) == kPedMax);
  // u = 31 has label 10000, which agrees on bit 0 only
  CHECK(prior_penalty(big, 5, 31) == kPedMax);
  big.weight.fill(0);
  for (int u = 0; u < 32; ++u) CHECK(prior_penalty(big, 5, u) == 0);

  // the penalty against a direct count of disagreeing label bits, every size
  std::mt19937 rng(11);
  for (int trial = 0; trial < 2000; ++trial) {
    const int bits = draw(rng, 1, 5);
    PriorLevel lvl;
    for (int t = 0; t < bits; ++t) lvl.weight[t] = uint32_t(draw(rng, 0, 1 << draw(rng, 0, 23)));
    lvl.neg = uint8_t(draw(rng, 0, (1 << bits) - 1));
    for (int u = 0; u < (1 << bits); ++u) {
      const int label = u ^ (u >> 1);
      uint64_t sum = 0;
      for (int t = 0; t < bits; ++t)
        if (((label >> (bits - 1 - t)) & 1) != ((lvl.neg >> t) & 1)) sum += lvl.weight[t];
      CHECK(prior_penalty(lvl, bits, u) == std::min<uint64_t>(sum, kPedMax));
    }
  }
}

// Two streams, detection column 0 16-QAM holding original stream 1, column 1
// QPSK holding stream 0. Output order: stream 0 I, Q (positions 0, 1), then
// stream 1 I bits 2, 3 and Q bits 4, 5. Engines per member (L = 4): column 0
// I at 3, Q at 2, column 1 I at 1, Q at 0.
void test_levels() {
  SlotDesc desc;
  desc.prior = true;
  desc.streams = 2;
  desc.mod_det[0] = k16Qam;
  desc.mod_det[1] = kQpsk;
  desc.perm[0] = 1;
  desc.perm[1] = 0;
  desc.inv_sigma2 = 128;  // f = 2^12, weights a * 2^16
  desc.llr_scale = 32;
  CHECK(llr_bytes(desc) == 6);
  const auto offset = llr_offsets(desc);
  CHECK(offset[0] == 2 && offset[1] == 0);

  std::vector<Vec> members(3);
  const int8_t la[3][6] = {{1, -2, 3, -4, 5, 6}, {-7, 8, -9, 10, 11, -12}, {0, 0, 0, 0, 0, -127}};
  for (int m = 0; m < 3; ++m)
    for (int k = 0; k < 6; ++k) members[m].la[k] = la[m][k];
  members[0].la[6] = 99;  // beyond B, ignored

  const Prior prior = prior_levels(desc, members);
  for (int m = 0; m < 3; ++m) {
    const PriorLevel* lvl = &prior.level[4 * m];
    auto weight = [](int a) { return uint32_t(std::abs(a)) << 16; };
    CHECK(lvl[3].weight[0] == weight(la[m][2]) && lvl[3].weight[1] == weight(la[m][3]));
    CHECK(lvl[2].weight[0] == weight(la[m][4]) && lvl[2].weight[1] == weight(la[m][5]));
    CHECK(lvl[1].weight[0] == weight(la[m][0]) && lvl[1].weight[1] == 0);
    CHECK(lvl[0].weight[0] == weight(la[m][1]) && lvl[0].weight[1] == 0);
    CHECK(lvl[3].neg == ((la[m][2] < 0) | (la[m][3] < 0) << 1));
    CHECK(lvl[2].neg == ((la[m][4] < 0) | (la[m][5] < 0) << 1));
    CHECK(lvl[1].neg == (la[m][0] < 0));
    CHECK(lvl[0].neg == (la[m][1] < 0));
    for (int l = 0; l < 4; ++l)
      for (int t = 2; t < kMaxLevelBits; ++t) CHECK(lvl[l].weight[t] == 0);
  }
  for (int e = 12; e < kMaxLevels; ++e) CHECK(prior.level[e].neg == 0 && prior.level[e].weight[0] == 0);

  const BundleLa raw = bundle_la(desc, members);
  for (int m = 0; m < 3; ++m)
    for (int k = 0; k < 6; ++k) CHECK(raw[6 * m + k] == la[m][k]);
  for (int k = 18; k < kMaxBits; ++k) CHECK(raw[k] == 0);

  // a slot without the option hands on nothing
  desc.prior = false;
  CHECK(prior_levels(desc, members) == Prior());
  CHECK(bundle_la(desc, members) == BundleLa{});
}

// TREE

// Every leaf candidate's PED, recomputed level by level from the root with
// the residual rule and the penalties, never falls along the path and ends
// at the PED that the record carries
void check_paths(const TreeCase& c, const std::vector<Record>& leaves) {
  const int levels = 2 * c.desc.streams;
  const int members = c.bundle.members;
  for (const Record& rec : leaves)
    for (int m = 0; m < members; ++m) {
      const bool present = m == members - 1 ? rec.live : ((rec.pass_live >> m) & 1);
      if (!present) continue;
      std::array<int64_t, kMaxLevels> res{};
      for (int e = 0; e < kMaxLevels; ++e) res[e] = c.root.res[e];
      uint64_t ped = 0;
      for (int e = m * levels; e < (m + 1) * levels; ++e) {
        const int j = levels - 1 - (e - m * levels);
        const int pam = pam_size(c.desc.mod_det[j / 2]);
        const int u = rec.path[e];
        CHECK(u < pam);
        const int64_t s = 2 * u - (pam - 1);
        const int64_t d = res[e] - std::max<int64_t>(0, c.cols.r[j][j]) * s;
        const uint64_t inc = std::min<uint64_t>((uint64_t(d * d) + 128) >> 8, kPedMax);
        const uint32_t pi = prior_penalty(c.prior.level[e], mod_bits(c.desc.mod_det[j / 2]), u);
        const uint64_t next = std::min<uint64_t>(ped + inc + pi, kPedMax);
        CHECK(next >= ped);
        ped = next;
        for (int l = 0; l < j; ++l) {
          const int pos = e + j - l;
          res[pos] = std::clamp<int64_t>(res[pos] - int64_t(c.cols.r[l][j]) * s, -(1 << 19), (1 << 19) - 1);
        }
      }
      CHECK(ped == (m == members - 1 ? rec.ped : rec.pass_ped[m]));
    }
}

// A prior bundle whose weights are all zero gives exactly the records and
// statistics of the same bundle without priors, at every shape, K, policy
// and SIC setting
void test_zero_priors(std::mt19937& rng) {
  int bundles = 0;
  for (int n = 1; n <= 8; ++n)
    for (int mod = -1; mod <= 4; ++mod)
      for (int policy = 0; policy < 4; ++policy)
        for (int sic = 0; sic < 2; ++sic)
          for (int k = 1; k <= 16; ++k) {
            TreeCase c = hx_test::random_case(rng, hx_test::random_desc(rng, n, mod, policy, k, sic), chance(rng, 0.5));
            TreeStats with_stats, without_stats;
            const auto with = tree(c.desc, c.cols, c.root, c.bundle, Prior(), &with_stats);
            Bundle plain = c.bundle;
            plain.prior = false;
            const auto without = tree(c.desc, c.cols, c.root, plain, &without_stats);
            CHECK(with == without);
            CHECK(with_stats.nodes == without_stats.nodes);
            CHECK(with_stats.decisions == without_stats.decisions);
            CHECK(with_stats.k_sum == without_stats.k_sum);

            // weights on a bundle without the option are not read
            CHECK(tree(c.desc, c.cols, c.root, plain, c.prior) == without);
            ++bundles;
          }
  std::printf("zero priors: %d bundles\n", bundles);
}

// Random weights: PEDs along every path, and priors that move the result
void test_random_priors(std::mt19937& rng) {
  int moved = 0;
  int unordered = 0;
  const int trials = 4000;
  for (int trial = 0; trial < trials; ++trial) {
    const int n = draw(rng, 1, 8);
    TreeCase c = hx_test::random_case(
        rng, hx_test::random_desc(rng, n, draw(rng, -1, 4), draw(rng, 0, 3), draw(rng, 1, 16), chance(rng, 0.5)),
        chance(rng, 0.5));
    const auto leaves = tree(c.desc, c.cols, c.root, c.bundle, c.prior);
    check_paths(c, leaves);
    Bundle plain = c.bundle;
    plain.prior = false;
    moved += leaves != tree(c.desc, c.cols, c.root, plain);
    for (size_t x = 1; x < leaves.size(); ++x)
      if (leaves[x].live && leaves[x].ped < leaves[x - 1].ped) {
        ++unordered;
        break;
      }
  }
  std::printf("random priors: %d bundles, %d changed by their priors, %d leave out of PED order\n", trials, moved,
              unordered);
  CHECK(moved > trials / 4);
  CHECK(unordered > 0);
}

struct Contender {
  int slot;
  std::vector<int> order;  // PAM indices in enumeration order
  std::vector<uint32_t> ped;
  size_t head = 0;
};

// Enumeration order of one parent: the nearest symbol, then the head of the
// side of lower full PED, down on a tie
Contender enumerate(int slot, uint32_t parent_ped, int64_t z, int64_t rr, int pam, const PriorLevel& level,
                    int bits) {
  auto full = [&](int u) {
    const int64_t d = z - rr * (2 * u - (pam - 1));
    const uint64_t inc = std::min<uint64_t>((uint64_t(d * d) + 128) >> 8, kPedMax);
    return uint32_t(std::min<uint64_t>(parent_ped + inc + prior_penalty(level, bits, u), kPedMax));
  };
  Contender c;
  c.slot = slot;
  int u0 = 0;
  for (int k = 0; k <= pam - 2; ++k) u0 += z > rr * (2 * k - pam + 2);
  c.order.push_back(u0);
  int up = u0 + 1, down = u0 - 1;
  while (up < pam || down >= 0) {
    const bool take_down = up >= pam || (down >= 0 && full(down) <= full(up));
    c.order.push_back(take_down ? down-- : up++);
  }
  for (int u : c.order) c.ped.push_back(full(u));
  return c;
}

// One stream, one member, fixed K: engine 0's survivors are the root's
// children in enumeration order, so engine 1's parents are known, and every
// leaf must be the least contender, by (PED, parent slot), at its pick
void test_least_contender(std::mt19937& rng) {
  int out_of_order = 0;
  for (int trial = 0; trial < 3000; ++trial) {
    const int mod = draw(rng, 0, 4);
    const int k = draw(rng, 1, 16);
    SlotDesc desc = hx_test::random_desc(rng, 1, mod, kKFixed, k, false);
    TreeCase c = hx_test::random_case(rng, desc, false);
    c.bundle.members = 1;
    c.prior = hx_test::random_prior(rng, desc, 1);
    const int pam = pam_size(mod);
    const int bits = mod_bits(mod);
    const int64_t rr = std::max<int64_t>(0, c.cols.r[0][0]);

    const Contender root = enumerate(0, 0, c.root.res[0], rr, pam, c.prior.level[0], bits);
    const int k0 = std::min(k, pam);
    std::vector<Contender> slots;
    for (int p = 0; p < k0; ++p) {
      const int u = root.order[p];
      const int64_t z =
          std::clamp<int64_t>(c.root.res[1] - int64_t(c.cols.r[0][1]) * (2 * u - (pam - 1)), -(1 << 19), (1 << 19) - 1);
      slots.push_back(enumerate(p, root.ped[p], z, rr, pam, c.prior.level[1], bits));
    }

    const auto leaves = tree(c.desc, c.cols, c.root, c.bundle, c.prior);
    const int k1 = std::min(k, k0 * pam);
    CHECK(int(leaves.size()) == k1);
    for (int x = 0; x < int(leaves.size()); ++x) {
      int best = -1;
      for (int p = 0; p < k0; ++p) {
        if (slots[p].head >= slots[p].order.size()) continue;
        if (best < 0 || slots[p].ped[slots[p].head] < slots[best].ped[slots[best].head]) best = p;
      }
      CHECK(best >= 0);
      if (best < 0) break;
      Contender& win = slots[best];
      CHECK(leaves[x].live);
      CHECK(leaves[x].path[0] == root.order[best]);
      CHECK(leaves[x].path[1] == win.order[win.head]);
      CHECK(leaves[x].ped == win.ped[win.head]);
      if (x > 0 && leaves[x].ped < leaves[x - 1].ped) ++out_of_order;
      ++win.head;
    }
  }
  std::printf("least contender: 3000 bundles, %d survivors below the one before\n", out_of_order);
  CHECK(out_of_order > 0);
}

// 16-QAM root level, z on s = +1 (u = 2), whose label 11 carries a penalty of
// 100000 against 65536 for the neighbours' distance: the second survivor
// (u = 1) costs less than the first, so gamma counts as zero and K_gamma is
// k_gamma_low, even with LTV = HTV = 0. Engine 1 sees gamma = 0 as well.
void test_gamma_clamp() {
  SlotDesc desc;
  desc.streams = 1;
  desc.mod_det[0] = k16Qam;
  desc.k_policy = kKGamma;
  desc.k_gamma_low = 3;
  desc.k_gamma_mid = 2;
  desc.k_gamma_high = 2;
  desc.ltv = 0;
  desc.htv = 0;
  RMat rmat;
  rmat.diag[0] = 2048;
  const RColumns cols = r_columns(desc, rmat);
  Record root;
  root.live = true;
  root.res[0] = 2048;
  root.res[1] = 0;
  Bundle bundle;
  bundle.members = 1;
  bundle.levels = 2;
  bundle.prior = true;
  Prior prior;
  prior.level[0].weight[0] = 100000;

  TreeStats stats;
  const auto leaves = tree(desc, cols, root, bundle, prior, &stats);
  CHECK(stats.decisions == 2);
  CHECK(stats.k_sum == 6);

  // engine 0 keeps u = 2 (100000), u = 1 (65536) and u = 3 (165536), and
  // engine 1 takes u = 1 and u = 2 of slot 1, then u = 1 of slot 0
  const uint32_t peds[3] = {81920, 81920, 116384};
  const uint8_t paths[3][2] = {{1, 1}, {1, 2}, {2, 1}};
  CHECK(leaves.size() == 3);
  for (int x = 0; x < 3 && x < int(leaves.size()); ++x) {
    CHECK(leaves[x].ped == peds[x]);
    CHECK(leaves[x].path[0] == paths[x][0] && leaves[x].path[1] == paths[x][1]);
  }
}

// Two streams, column 1 16-QAM and column 0 QPSK, r(0,1) = 0.5, SIC on, K = 3.
// Engine 2 has three parents, s3 = -1, +1, -3 at PEDs 16384, 16384, 147456,
// whose first children are u = 1, 0, 1 at distance 4096 each. A penalty of
// 10000 on u = 1 makes the parent in slot 1 the best by full PED, so only one
// first child agrees and SIC does not apply. On channel PEDs alone slot 0
// would win the tie and SIC would keep the three first children.
void test_sic_full_ped() {
  SlotDesc desc;
  desc.streams = 2;
  desc.mod_det[0] = kQpsk;
  desc.mod_det[1] = k16Qam;
  desc.k_policy = kKFixed;
  desc.k_fixed = 3;
  desc.sic_en = true;
  RMat rmat;
  rmat.diag[0] = 2048;
  rmat.diag[1] = 2048;
  rmat.off[off_index(0, 1)] = Cplx{1024, 0};
  const RColumns cols = r_columns(desc, rmat);
  Record root;
  root.live = true;
  root.res = {0, 2048, 0, 1024};
  Bundle bundle;
  bundle.members = 1;
  bundle.levels = 4;
  bundle.prior = true;
  Prior prior;
  prior.level[2].weight[0] = 10000;

  TreeStats stats;
  const auto leaves = tree(desc, cols, root, bundle, prior, &stats);
  const uint32_t peds[3] = {36864, 46864, 69632};
  const uint8_t paths[3][4] = {{2, 2, 0, 0}, {1, 2, 1, 0}, {1, 2, 0, 0}};
  CHECK(leaves.size() == 3);
  for (int x = 0; x < 3 && x < int(leaves.size()); ++x) {
    CHECK(leaves[x].live);
    CHECK(leaves[x].ped == peds[x]);
    for (int e = 0; e < 4; ++e) CHECK(leaves[x].path[e] == paths[x][e]);
  }
  CHECK(stats.nodes == 15);
  CHECK(stats.decisions == 4);
  CHECK(stats.k_sum == 12);
}

// LLR

SlotDesc qpsk_slot(bool prior, bool extrinsic) {
  SlotDesc desc;
  desc.prior = prior;
  desc.extrinsic = extrinsic;
  desc.streams = 1;
  desc.mod_det[0] = kQpsk;
  desc.inv_sigma2 = 1u << 19;  // f = 2^24, so z differences equal PED differences
  desc.llr_scale = 32;
  desc.llr_clip = 100;
  return desc;
}

Record candidate(uint32_t ped, int u_i, int u_q) {
  Record r;
  r.live = true;
  r.ped = ped;
  r.path[1] = uint8_t(u_i);
  r.path[0] = uint8_t(u_q);
  return r;
}

// One QPSK stream: the I bit (position 0) has both values in the list, the
// Q bit (position 1) only 0. Channel evidence of +90 codes and L_A = +100
// give M1 - M0 = 16 * 190.
void test_extrinsic() {
  Bundle bundle;
  bundle.members = 1;
  bundle.levels = 2;
  bundle.prior = true;
  const std::vector<Record> records{candidate(0, 0, 0), candidate(16 * 190, 1, 0)};
  BundleLa la{};
  la[0] = 100;
  la[1] = 50;

  const auto app = llr(qpsk_slot(true, false), records, bundle, la);
  CHECK(app[0].llr[0] == 127);
  CHECK(app[0].llr[1] == 100);
  const auto ext = llr(qpsk_slot(true, true), records, bundle, la);
  CHECK(ext[0].llr[0] == 90);
  CHECK(ext[0].llr[1] == 100);  // one value only: the clip value
  // the option has no effect without priors
  const auto plain = llr(qpsk_slot(false, true), records, bundle, la);
  CHECK(plain[0].llr[0] == 127);

  // only bit 1 on Q: minus the clip value, whatever L_A is
  const std::vector<Record> ones{candidate(0, 0, 1), candidate(40, 1, 1)};
  la[1] = -127;
  CHECK(llr(qpsk_slot(true, true), ones, bundle, la)[0].llr[1] == -100);
  la[1] = 127;
  CHECK(llr(qpsk_slot(true, true), ones, bundle, la)[0].llr[1] == -100);

  // a prior against the channel: 16 * 20 - 16 * 127 saturates once at -107,
  // and a strong prior for bit 1 gives back its channel evidence
  la[0] = 127;
  const std::vector<Record> weak{candidate(0, 0, 0), candidate(16 * 20, 1, 0)};
  CHECK(llr(qpsk_slot(true, true), weak, bundle, la)[0].llr[0] == -107);
  la[0] = -127;
  const std::vector<Record> against{candidate(0, 1, 0), candidate(16 * 60, 0, 0)};
  CHECK(llr(qpsk_slot(true, true), against, bundle, la)[0].llr[0] == 67);
  la[0] = -100;
  const std::vector<Record> far{candidate(0, 0, 0), candidate(16 * 300, 1, 0)};
  CHECK(llr(qpsk_slot(true, true), far, bundle, la)[0].llr[0] == 127);

  // rounding half away from zero, as L_APP: with L_A = 0 the extrinsic
  // value is L_APP, and -0.5 code gives -1
  la[0] = 0;
  for (int diff = -40; diff <= 40; ++diff) {
    const std::vector<Record> pair{candidate(100, 0, 0), candidate(uint32_t(100 + diff), 1, 0)};
    const int want = diff >= 0 ? (diff + 8) >> 4 : -((-diff + 8) >> 4);
    CHECK(llr(qpsk_slot(true, true), pair, bundle, la)[0].llr[0] == want);
    CHECK(llr(qpsk_slot(true, false), pair, bundle, la)[0].llr[0] == want);
  }
  // with L_A = 1, 16 * 1 - 8 from either side
  la[0] = 1;
  CHECK(llr(qpsk_slot(true, true), {candidate(100, 0, 0), candidate(108, 1, 0)}, bundle, la)[0].llr[0] == -1);
  CHECK(llr(qpsk_slot(true, true), {candidate(100, 0, 0), candidate(124, 1, 0)}, bundle, la)[0].llr[0] == 1);
}

// Extrinsic LLRs of random prior bundles equal L_APP less L_A before the
// single saturation, a zero L_A gives L_APP, and L_APP's sign agrees with the
// hard decision
void test_extrinsic_random(std::mt19937& rng) {
  for (int trial = 0; trial < 500; ++trial) {
    const int n = draw(rng, 1, 4);
    SlotDesc desc = hx_test::random_desc(rng, n, draw(rng, -1, 4), kKFixed, draw(rng, 1, 16), false);
    TreeCase c = hx_test::random_case(rng, desc, true);
    desc.prior = true;
    std::shuffle(desc.perm.begin(), desc.perm.begin() + n, rng);
    desc.inv_sigma2 = uint32_t(draw(rng, 1, (1 << 24) - 1)) >> draw(rng, 0, 16);
    desc.llr_scale = uint8_t(draw(rng, 1, 255));
    desc.llr_clip = uint8_t(draw(rng, 1, 127));
    const auto leaves = tree(desc, c.cols, c.root, c.bundle, c.prior);
    BundleLa la{};
    const int bytes = llr_bytes(desc);
    for (int k = 0; k < bytes * c.bundle.members; ++k) la[k] = int8_t(draw(rng, -127, 127));
    desc.extrinsic = false;
    const auto app = llr(desc, leaves, c.bundle, la);
    desc.extrinsic = true;
    const auto ext = llr(desc, leaves, c.bundle, la);
    const auto zero = llr(desc, leaves, c.bundle, BundleLa{});
    const auto decisions = hard_decisions(desc, leaves, c.bundle);
    const auto offset = llr_offsets(desc);
    for (int m = 0; m < c.bundle.members; ++m)
      for (int k = 0; k < bytes; ++k) {
        const int a = app[m].llr[k], x = ext[m].llr[k], l = la[m * bytes + k];

        // L_APP never opposes the label of the least-z candidate
        for (int i = 0; i < n; ++i) {
          const int bits = mod_bits(desc.mod_det[i]);
          if (k < offset[i] || k >= offset[i] + 2 * bits) continue;
          const int axis = (k - offset[i]) / bits;
          const int u = decisions[m].index[2 * desc.perm[i] + axis];
          const int label = ((u ^ (u >> 1)) >> (bits - 1 - (k - offset[i]) % bits)) & 1;
          CHECK(label == 0 ? a >= 0 : a <= 0);
        }

        CHECK(zero[m].llr[k] == a);
        if (std::abs(a) == desc.llr_clip && std::abs(a) != 127) continue;
        // away from saturation the two differ by L_A within one code of rounding
        if (std::abs(a) < 127 && std::abs(x) < 127) CHECK(std::abs(a - l - x) <= 1);
      }
  }
}

}  // namespace

int main() {
  std::mt19937 rng(5);
  test_factor_ends();
  test_factor_octaves(rng);
  test_penalty();
  test_levels();
  test_zero_priors(rng);
  test_random_priors(rng);
  test_least_contender(rng);
  test_gamma_clamp();
  test_sic_full_ped();
  test_extrinsic();
  test_extrinsic_random(rng);
  std::printf("%s: a priori conversion, prior-mode tree and extrinsic LLR checks\n",
              hx_test::failures ? "FAIL" : "PASS");
  return hx_test::failures ? 1 : 0;
}
