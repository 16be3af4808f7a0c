#include <algorithm>
#include <cstdio>
#include <random>

#include "bundle_gen.h"
#include "check.h"
#include "hx_model.h"
#include "tree_ref.h"

using namespace hx;
using hx_test::chance;
using hx_test::draw;
using hx_test::TreeCase;

namespace {

bool present(const Record& rec, int member, int last) {
  return member == last ? rec.live : ((rec.pass_live >> member) & 1);
}

// Engine by engine through the second reference: every live record's PED is
// at least its parent's, the parent being the incoming live record with the
// same path from the member's first engine
void check_rising(const TreeCase& c) {
  const int levels = 2 * c.desc.streams;
  std::vector<Record> list{c.root};
  for (int e = 0; e < kMaxLevels; ++e) {
    auto out = lvlref::engine(e, c.desc, c.cols, c.bundle, c.prior, list, nullptr);
    const int member = e / levels;
    if (member < c.bundle.members && e % levels != 0)
      for (const Record& rec : out) {
        if (!rec.live) continue;
        const Record* parent = nullptr;
        const int base = member * levels;
        for (const Record& p : list)
          if (p.live && std::equal(p.path.begin() + base, p.path.begin() + e, rec.path.begin() + base)) parent = &p;
        CHECK(parent != nullptr);
        if (parent != nullptr) CHECK(rec.ped >= parent->ped);
      }
    list = std::move(out);
  }
}

struct Tally {
  int bundles = 0;
  uint64_t saturated = 0;  // leaf candidates at PED 2^24 - 1
  lvlref::Stats stats;
};

void compare(const TreeCase& c, Tally& tally) {
  const lvlref::Geometry g = lvlref::geometry(0, c.desc.streams);
  CHECK(g.levels == 2 * c.desc.streams);
  const RColumns ref_cols = lvlref::real_columns(c.desc.streams, c.rmat);
  CHECK(ref_cols.levels == c.cols.levels && ref_cols.r == c.cols.r);

  TreeStats model_stats;
  lvlref::Stats ref_stats;
  const auto model = tree(c.desc, c.cols, c.root, c.bundle, c.prior, &model_stats);
  const auto ref = lvlref::tree(c.desc, ref_cols, c.root, c.bundle, c.prior, &ref_stats);
  CHECK(model.size() == ref.size());
  const bool same = model == ref;
  CHECK(same);
  if (!same && hx_test::failures < 5)
    std::printf("  n %d mods %d%d%d%d policy %d K %d SIC %d members %d\n", c.desc.streams, c.desc.mod_det[0],
                c.desc.mod_det[1], c.desc.mod_det[2], c.desc.mod_det[3], c.desc.k_policy, c.desc.k_fixed,
                c.desc.sic_en, c.bundle.members);
  CHECK(model_stats.nodes == ref_stats.nodes);
  CHECK(model_stats.decisions == ref_stats.decisions);
  CHECK(model_stats.k_sum == ref_stats.k_sum);

  const int last = c.bundle.members - 1;
  for (const Record& rec : ref)
    for (int m = 0; m <= last; ++m)
      if (present(rec, m, last) && (m == last ? rec.ped : rec.pass_ped[m]) == kPedMax) ++tally.saturated;

  lvlref::Stats& s = tally.stats;
  s.sic_levels += ref_stats.sic_levels;
  s.gamma_levels += ref_stats.gamma_levels;
  s.capped_levels += ref_stats.capped_levels;
  s.tied_survivors += ref_stats.tied_survivors;
  s.passenger_only += ref_stats.passenger_only;
  s.zero_diag_levels += ref_stats.zero_diag_levels;
  s.weighted_levels += ref_stats.weighted_levels;
  s.falling_survivors += ref_stats.falling_survivors;
  ++tally.bundles;
}

}  // namespace

// The model's prior-mode tree against the second reference on random prior
// bundles at every stream count, modulation, K policy, K and SIC setting,
// with random, zero and absent priors
int main() {
  std::mt19937 rng(23);
  Tally tally;
  for (int n = 1; n <= 8; ++n)
    for (int mod = -1; mod <= 4; ++mod)
      for (int policy = 0; policy < 4; ++policy)
        for (int sic = 0; sic < 2; ++sic)
          for (int k = 1; k <= 16; ++k) {
            TreeCase c = hx_test::random_case(rng, hx_test::random_desc(rng, n, mod, policy, k, sic), chance(rng, 0.5));
            compare(c, tally);
            if (draw(rng, 0, 7) == 0) check_rising(c);
            if (draw(rng, 0, 3) == 0) {
              c.prior = Prior();
              compare(c, tally);
            }
            if (draw(rng, 0, 3) == 0) {
              c.prior = hx_test::random_prior(rng, c.desc, c.bundle.members);
              c.bundle.prior = false;
              compare(c, tally);
            }
          }

  const lvlref::Stats& s = tally.stats;
  std::printf(
      "tree reference: %d bundles, %llu SIC levels, %llu gamma levels, %llu capped levels, %llu tied and %llu "
      "falling survivors, %llu levels with penalties, %llu rr = 0 levels, %llu saturated candidates\n",
      tally.bundles, static_cast<unsigned long long>(s.sic_levels), static_cast<unsigned long long>(s.gamma_levels),
      static_cast<unsigned long long>(s.capped_levels), static_cast<unsigned long long>(s.tied_survivors),
      static_cast<unsigned long long>(s.falling_survivors), static_cast<unsigned long long>(s.weighted_levels),
      static_cast<unsigned long long>(s.zero_diag_levels), static_cast<unsigned long long>(tally.saturated));
  CHECK(s.sic_levels > 0 && s.gamma_levels > 0 && s.capped_levels > 0 && s.tied_survivors > 0);
  CHECK(s.falling_survivors > 0 && s.weighted_levels > 0 && s.zero_diag_levels > 0 && tally.saturated > 0);
  std::printf("%s: prior-mode tree against the second reference\n", hx_test::failures ? "FAIL" : "PASS");
  return hx_test::failures ? 1 : 0;
}
