#include <cstdio>
#include <random>

#include "Vhx_pack_probe.h"
#include "hx_model.h"

using namespace hx;

namespace {

int failures = 0;

struct Cat {
  uint64_t value = 0;
  Cat& operator()(int64_t field, int width) {
    value = (value << width) | (uint64_t(field) & ((uint64_t(1) << width) - 1));
    return *this;
  }
};

template <std::size_t N>
void drive(VlWide<N>& port, const Words& words) {
  for (std::size_t i = 0; i < N; ++i) port.m_storage[i] = words[i];
}
void drive(QData& port, const Words& words) { port = to_u64(words); }
void drive(IData& port, const Words& words) { port = words[0]; }

template <class T>
T random_struct(std::mt19937& rng) {
  Words words(words_for(packed_bits<T>()) + 1);
  for (auto& w : words) w = rng();
  return unpack_as<T>(words);
}

void expect(const char* what, uint64_t got, uint64_t want) {
  if (got != want) {
    std::printf("FAIL %s: rtl 0x%llx model 0x%llx\n", what, (unsigned long long)got,
                (unsigned long long)want);
    ++failures;
  }
}

}  // namespace

int main() {
  Vhx_pack_probe probe;
  std::mt19937 rng(7);
  const int widths[24] = {kCfgBits,  kJobBits,      kEojBits,   kChanBits, kRMatBits,     kGramBits,    kQrResBits,
                          kCtxBits,  kSlotDescBits, kBcastBits, kDoneBits, kDispatchBits, kVecBits,     kRecBits,
                          kBndBits,  kLlrVecBits,   kStatBits,  kErrBits,  kCfgReqBits,   kCfgRspBits,  kRMatFracBits,
                          kHardBits, kReportBits, kPriorBits};

  for (int trial = 0; trial < 200; ++trial) {
    auto cfg = random_struct<Cfg>(rng);
    auto job = random_struct<Job>(rng);
    auto eoj = random_struct<Eoj>(rng);
    auto chan = random_struct<Channel>(rng);
    auto qrr = random_struct<QrRes>(rng);
    auto ctx = random_struct<Ctx>(rng);
    auto sd = random_struct<SlotDesc>(rng);
    auto bc = random_struct<Bcast>(rng);
    auto done = random_struct<Done>(rng);
    auto disp = random_struct<Dispatch>(rng);
    auto vec = random_struct<Vec>(rng);
    auto rec = random_struct<Record>(rng);
    auto bnd = random_struct<Bundle>(rng);
    auto lv = random_struct<LlrVec>(rng);
    auto st = random_struct<Stat>(rng);
    auto err = random_struct<Err>(rng);
    auto req = random_struct<CfgReq>(rng);
    auto rsp = random_struct<CfgRsp>(rng);
    auto hard = random_struct<HardDec>(rng);
    auto rep = random_struct<Report>(rng);
    auto pri = random_struct<Prior>(rng);

    drive(probe.cfg_i, pack(cfg));
    drive(probe.job_i, pack(job));
    drive(probe.eoj_i, pack(eoj));
    drive(probe.chan_i, pack(chan));
    drive(probe.qr_res_i, pack(qrr));
    drive(probe.ctx_i, pack(ctx));
    drive(probe.slot_desc_i, pack(sd));
    drive(probe.bcast_i, pack(bc));
    drive(probe.done_i, pack(done));
    drive(probe.dispatch_i, pack(disp));
    drive(probe.vec_i, pack(vec));
    drive(probe.rec_i, pack(rec));
    drive(probe.bnd_i, pack(bnd));
    drive(probe.llr_vec_i, pack(lv));
    drive(probe.stat_i, pack(st));
    drive(probe.err_i, pack(err));
    drive(probe.cfg_req_i, pack(req));
    drive(probe.cfg_rsp_i, pack(rsp));
    drive(probe.hard_i, pack(hard));
    drive(probe.report_i, pack(rep));
    drive(probe.prior_i, pack(pri));
    probe.eval();

    if (trial == 0)
      for (int i = 0; i < 24; ++i) expect("width", probe.bits_o[i], widths[i]);

    uint64_t want[34] = {
        Cat()(cfg.mod[5], 3)(cfg.kappa_th, 16)(cfg.llr_clip, 7).value,
        Cat()(cfg.enable, 1)(cfg.k_gamma_mid, 5)(cfg.ltv, 24).value,
        Cat()(job.tag, 8)(job.sigma2, 24)(job.cfg.htv, 24).value,
        Cat()(eoj.delivered, 7)(eoj.group, 16)(eoj.sigma2_clamped, 1).value,
        Cat()(chan.h[6][1].q, 16)(chan.h[2][7].i, 16)(chan.job.status, 4).value,
        Cat()(qrr.perm[3], 3)(qrr.r.diag[6], 18)(qrr.r.off[17].q, 18).value,
        Cat()(qrr.gram.off[9].i, 32)(qrr.gram.diag[2], 32).value,
        Cat()(qrr.qh[4][5].q, 16)(qrr.inv_sigma2, 24).value,
        Cat()(ctx.kappa, 16)(ctx.chan_k, 5)(ctx.singular, 1)(ctx.r.off[27].i, 18).value,
        Cat()(ctx.qh[7][0].i, 16)(ctx.job.cfg.mod[7], 3)(ctx.perm[0], 3).value,
        Cat()(sd.mod_det[2], 3)(sd.perm[7], 3)(sd.sigma2, 24).value,
        Cat()(sd.chan_k, 5)(sd.htv, 24)(sd.llr_scale, 8).value,
        Cat()(bc.slot, 3)(bc.kind, 2)(bc.index, 3)(get_bits(bc.payload.data(), 250, 20), 20).value,
        Cat()(get_bits(bc.payload.data(), 0, 64), 64).value,
        Cat()(done.valid, 1)(done.eoj.tag, 8)(disp.ctx, 6)(disp.slot, 3).value,
        Cat()(vec.y[3].q, 16)(vec.y[0].i, 16)(vec.tag, 8).value,
        Cat()(rec.live, 1)(rec.path[15], 5)(rec.path[0], 5)(rec.ped, 24).value,
        Cat()(rec.pass_live, 8)(rec.pass_ped[5], 24)(rec.res[15], 20).value,
        Cat()(rec.res[0], 20)(rec.res[9], 20)(rec.pass_ped[0], 24).value,
        Cat()(bnd.tag, 8)(bnd.first_index, 6)(bnd.members, 4)(bnd.levels, 5).value,
        Cat()(lv.index, 6)(lv.bytes, 7)(lv.llr[79], 8)(lv.llr[0], 8).value,
        Cat()(lv.llr[41], 8)(st.nodes, 10)(st.k_sum, 9).value,
        Cat()(err.status, 4)(err.tag, 8)(err.set, 3)(err.group, 16).value,
        Cat()(job.cfg.mod[0], 3)(job.holds_ref, 1)(job.declared, 7).value,
        Cat()(req.commit, 1)(req.wdata, 32)(req.rd_word, 3).value,
        Cat()(req.stg_write, 1)(req.word, 3)(req.rd_set, 1)(req.rd_index, 3).value,
        Cat()(rsp.rdata, 32)(rsp.refused, 1)(rsp.locked, 8).value,
        Cat()(cfg.report, 1)(eoj.report, 1)(sd.report, 1)(job.cfg.report, 1)(sd.tag, 8).value,
        Cat()(ctx.r_frac.diag[7], 4)(ctx.r_frac.diag[0], 4)(ctx.r_frac.off[27].q, 4)(ctx.r_frac.off[0].i, 4)(
            ctx.r_frac.off[13].q, 4)(ctx.r_frac.off[13].i, 4)(ctx.r.diag[0], 18)(ctx.qh[0][0].q, 16)
            .value,
        Cat()(hard.slot, 3)(hard.tag, 8)(hard.first_index, 6)(hard.members, 4)(hard.levels, 5)(hard.job_end, 1)(
            hard.report, 1)(hard.path[15], 5)(hard.path[0], 5)
            .value,
        Cat()(hard.path[7], 5)(rep.tag, 8)(rep.evm[7], 8)(rep.evm[0], 8).value,
        Cat()(rep.snr[7], 8)(rep.snr[3], 8)(rep.snr[0], 8)(rep.evm[4], 8).value,
        Cat()(cfg.extrinsic, 1)(cfg.prior, 1)(eoj.prior_cut, 1)(sd.extrinsic, 1)(sd.prior, 1)(bnd.prior, 1)(
            vec.prior, 1)(vec.la[79], 8)(vec.la[0], 8)(vec.la[33], 8)
            .value,
        Cat()(pri.level[15].neg, 5)(pri.level[15].weight[4], 24)(pri.level[0].weight[0], 24)(pri.level[7].neg, 5)
            .value,
    };
    for (int i = 0; i < 34; ++i) {
      char name[32];
      std::snprintf(name, sizeof name, "probe %d", i);
      expect(name, probe.probe_o[i], want[i]);
    }
    if (failures > 20) break;
  }
  probe.final();
  std::printf("%s: struct layout probes\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
