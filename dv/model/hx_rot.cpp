#include "hx_arith.h"
#include "hx_model.h"

namespace hx {

Record rotate(const Ctx& ctx, const SlotDesc& desc, const std::vector<Vec>& members, uint8_t slot,
              uint8_t first_index, bool job_end, Bundle& bundle) {
  const int n = desc.streams;
  const int levels = 2 * n;
  const int antennas = desc.antennas;

  Record root;
  root.live = true;
  for (int m = 0; m < int(members.size()); ++m)
    for (int row = 0; row < n; ++row) {
      int64_t sum_re = 0;
      int64_t sum_im = 0;
      for (int a = 0; a < antennas; ++a) {
        const Cplx& q = ctx.qh[row][a];
        const Cplx& y = members[m].y[a];
        sum_re += int64_t(q.i) * y.i - int64_t(q.q) * y.q;
        sum_im += int64_t(q.i) * y.q + int64_t(q.q) * y.i;
      }
      root.res[m * levels + levels - 1 - 2 * row] = int32_t(sat(rnd(sum_re, 14), kResWidth));
      root.res[m * levels + levels - 2 - 2 * row] = int32_t(sat(rnd(sum_im, 14), kResWidth));
    }

  bundle.prior = desc.prior;
  bundle.slot = slot;
  bundle.tag = desc.tag;
  bundle.first_index = first_index;
  bundle.members = uint8_t(members.size());
  bundle.levels = uint8_t(levels);
  bundle.job_end = job_end;
  return root;
}

}  // namespace hx
