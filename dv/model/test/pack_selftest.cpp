#include <cstdio>
#include <random>

#include "hx_model.h"

using namespace hx;

namespace {

int failures = 0;

template <class T>
void round_trip(const char* name, int width, std::mt19937& rng) {
  if (packed_bits<T>() != width) {
    std::printf("FAIL %s: width %d, expected %d\n", name, packed_bits<T>(), width);
    ++failures;
    return;
  }
  for (int trial = 0; trial < 500; ++trial) {
    Words words(words_for(width));
    for (auto& w : words) w = rng();
    int spare = 32 * int(words.size()) - width;
    if (spare) words.back() &= 0xFFFFFFFFu >> spare;
    T value = unpack_as<T>(words);
    Words again = pack(value);
    T value_again = unpack_as<T>(again);
    if (again != words || !(value_again == value)) {
      std::printf("FAIL %s: round trip differs\n", name);
      ++failures;
      return;
    }
  }
}

}  // namespace

int main() {
  std::mt19937 rng(1);
  round_trip<Cfg>("hx_cfg_t", kCfgBits, rng);
  round_trip<Job>("hx_job_t", kJobBits, rng);
  round_trip<Eoj>("hx_eoj_t", kEojBits, rng);
  round_trip<Channel>("hx_chan_t", kChanBits, rng);
  round_trip<RMat>("hx_rmat_t", kRMatBits, rng);
  round_trip<Gram>("hx_gram_t", kGramBits, rng);
  round_trip<QrRes>("hx_qr_res_t", kQrResBits, rng);
  round_trip<Ctx>("hx_ctx_t", kCtxBits, rng);
  round_trip<SlotDesc>("hx_slot_desc_t", kSlotDescBits, rng);
  round_trip<Bcast>("hx_bcast_t", kBcastBits, rng);
  round_trip<Done>("hx_done_t", kDoneBits, rng);
  round_trip<Dispatch>("hx_dispatch_t", kDispatchBits, rng);
  round_trip<Vec>("hx_vec_t", kVecBits, rng);
  round_trip<Prior>("hx_prior_t", kPriorBits, rng);
  round_trip<Record>("hx_rec_t", kRecBits, rng);
  round_trip<Bundle>("hx_bnd_t", kBndBits, rng);
  round_trip<LlrVec>("hx_llr_vec_t", kLlrVecBits, rng);
  round_trip<RMatFrac>("hx_rmat_frac_t", kRMatFracBits, rng);
  round_trip<HardDec>("hx_hard_t", kHardBits, rng);
  round_trip<Report>("hx_report_t", kReportBits, rng);
  round_trip<Stat>("hx_stat_t", kStatBits, rng);
  round_trip<Err>("hx_err_t", kErrBits, rng);
  round_trip<CfgReq>("hx_cfg_req_t", kCfgReqBits, rng);
  round_trip<CfgRsp>("hx_cfg_rsp_t", kCfgRspBits, rng);

  Cfg reset;
  Words w = pack(reset);
  Cfg back = unpack_as<Cfg>(w);
  if (!(back == reset)) {
    std::printf("FAIL reset configuration round trip\n");
    ++failures;
  }

  std::printf("%s: pack and unpack round trips\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
