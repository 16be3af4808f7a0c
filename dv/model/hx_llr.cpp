#include <algorithm>
#include <cstdlib>

#include "hx_model.h"

namespace hx {

namespace {

constexpr std::array<int64_t, 5> kInvEnergy = {8388608, 1677722, 399458, 98690, 24600};
constexpr int64_t kMetricMax = (int64_t(1) << 20) - 1;

// Floor of x / 2^s for either sign
int64_t floor_shift(int64_t x, int s) {
  int64_t unit = int64_t(1) << s;
  return x >= 0 ? x / unit : -((-x + unit - 1) / unit);
}

struct Layout {
  int bytes = 0;
  std::array<int, kMaxStreams> offset{};  // first LLR of detection column i
};

Layout layout_of(const SlotDesc& desc) {
  Layout lay;
  const int n = desc.streams;
  for (int i = 0; i < n; ++i) {
    lay.bytes += 2 * mod_bits(desc.mod_det[i]);
    for (int k = 0; k < n; ++k)
      if (desc.perm[k] < desc.perm[i]) lay.offset[i] += 2 * mod_bits(desc.mod_det[k]);
  }
  return lay;
}

struct Candidate {
  int record = 0;
  int64_t z = 0;
  std::array<uint8_t, kMaxBits> label{};
  std::array<uint8_t, 2 * kMaxStreams> index{};  // original stream, I then Q
};

// Candidates of member m in record order
std::vector<Candidate> candidates(const SlotDesc& desc, const std::vector<Record>& records, const Bundle& bundle,
                                  int m) {
  const int n = desc.streams;
  const int levels = 2 * n;
  const int members = bundle.members;
  const Layout lay = layout_of(desc);
  const int64_t f = int64_t(desc.inv_sigma2) * desc.llr_scale;

  std::vector<Candidate> list;
  for (int x = 0; x < int(records.size()); ++x) {
    const Record& rec = records[x];
    bool present = m == members - 1 ? rec.live : ((rec.pass_live >> m) & 1);
    if (!present) continue;
    int64_t p = m == members - 1 ? rec.ped : rec.pass_ped[m];

    Candidate cand;
    cand.record = x;
    int64_t w_sum = 0;
    for (int i = 0; i < n; ++i) {
      int mod = std::min<int>(desc.mod_det[i], k1024Qam);
      int bits = mod_bits(mod);
      int pam = pam_size(mod);
      for (int axis = 0; axis < 2; ++axis) {
        int u = rec.path[m * levels + levels - 1 - (2 * i + axis)] & (pam - 1);
        int64_t s = 2 * u - (pam - 1);
        w_sum += s * s * kInvEnergy[mod];
        int gray = u ^ (u >> 1);
        for (int t = 0; t < bits; ++t)
          cand.label[lay.offset[i] + axis * bits + t] = uint8_t((gray >> (bits - 1 - t)) & 1);
        cand.index[2 * desc.perm[i] + axis] = uint8_t(u);
      }
    }
    cand.z = std::min(kMetricMax, floor_shift(p * f - w_sum * desc.llr_scale, 24));
    list.push_back(cand);
  }
  return list;
}

uint32_t candidate_ped(const Record& rec, const Bundle& bundle, int m) {
  return m == bundle.members - 1 ? rec.ped : rec.pass_ped[m];
}

int best_of(const std::vector<Candidate>& list) {
  int best = 0;
  for (int x = 1; x < int(list.size()); ++x)
    if (list[x].z < list[best].z) best = x;
  return best;
}

}  // namespace

std::vector<LlrVec> llr(const SlotDesc& desc, const std::vector<Record>& records, const Bundle& bundle) {
  return llr(desc, records, bundle, BundleLa{});
}

void LlrStats::add(const LlrStats& other) {
  members += other.members;
  members_saturated += other.members_saturated;
  positions += other.positions;
  one_saturated += other.one_saturated;
  both_saturated += other.both_saturated;
  both_saturated_largest = std::max(both_saturated_largest, other.both_saturated_largest);
}

std::vector<LlrVec> llr(const SlotDesc& desc, const std::vector<Record>& records, const Bundle& bundle,
                        const BundleLa& la, LlrStats* stats) {
  const Layout lay = layout_of(desc);
  const bool extrinsic = desc.prior && desc.extrinsic;
  std::vector<LlrVec> out;
  for (int m = 0; m < bundle.members; ++m) {
    auto list = candidates(desc, records, bundle, m);
    LlrVec vec;
    vec.tag = bundle.tag;
    vec.index = uint8_t((bundle.first_index + m) % 64);
    vec.job_end = bundle.job_end && m == bundle.members - 1;
    vec.bytes = uint8_t(lay.bytes);
    if (stats) {
      stats->members += 1;
      bool any = false;
      for (const Candidate& c : list) any |= candidate_ped(records[c.record], bundle, m) == kPedMax;
      stats->members_saturated += any;
    }
    for (int k = 0; k < lay.bytes; ++k) {
      std::array<int64_t, 2> least{};
      std::array<bool, 2> seen{};
      std::array<bool, 2> saturated{};
      for (const Candidate& c : list) {
        int bit = c.label[k];
        if (!seen[bit] || c.z < least[bit]) {
          least[bit] = c.z;
          saturated[bit] = candidate_ped(records[c.record], bundle, m) == kPedMax;
        }
        seen[bit] = true;
      }
      // The extrinsic difference is rounded as L_APP is, half away from zero,
      // so that a zero L_A returns L_APP bit for bit.
      int64_t diff = least[1] - least[0];
      if (extrinsic) diff -= 16 * int64_t(la[m * lay.bytes + k]);
      int value;
      if (seen[0] && seen[1]) {
        value = diff >= 0 ? int(std::min<int64_t>(127, (diff + 8) >> 4))
                          : -int(std::min<int64_t>(127, (-diff + 8) >> 4));
      } else if (seen[0]) {
        value = desc.llr_clip;
      } else if (seen[1]) {
        value = -desc.llr_clip;
      } else {
        value = 0;
      }
      vec.llr[k] = int8_t(value);

      if (stats && seen[0] && seen[1]) {
        stats->positions += 1;
        stats->one_saturated += saturated[0] != saturated[1];
        if (saturated[0] && saturated[1]) {
          stats->both_saturated += 1;
          const int shift = std::abs(value + (extrinsic ? la[m * lay.bytes + k] : 0));
          stats->both_saturated_largest = std::max<uint64_t>(stats->both_saturated_largest, shift);
        }
      }
    }
    out.push_back(vec);
  }
  return out;
}

std::vector<Decision> hard_decisions(const SlotDesc& desc, const std::vector<Record>& records, const Bundle& bundle) {
  std::vector<Decision> out;
  for (int m = 0; m < bundle.members; ++m) {
    auto list = candidates(desc, records, bundle, m);
    Decision d;
    if (!list.empty()) d.index = list[best_of(list)].index;
    out.push_back(d);
  }
  return out;
}

HardDec hard_dec(const SlotDesc& desc, const std::vector<Record>& records, const Bundle& bundle) {
  HardDec hard;
  hard.slot = bundle.slot;
  hard.tag = bundle.tag;
  hard.first_index = bundle.first_index;
  hard.members = bundle.members;
  hard.levels = bundle.levels;
  hard.job_end = bundle.job_end;
  hard.report = desc.report;
  const int levels = bundle.levels;
  for (int m = 0; m < bundle.members; ++m) {
    auto list = candidates(desc, records, bundle, m);
    if (list.empty()) continue;
    const Record& best = records[list[best_of(list)].record];
    for (int e = m * levels; e < (m + 1) * levels && e < kMaxLevels; ++e) hard.path[e] = best.path[e];
  }
  return hard;
}

}  // namespace hx
