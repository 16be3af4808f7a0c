// Field probes that tie the model's packing to the hx_pkg struct layout.
// verilator lint_off UNUSEDSIGNAL
// Only the probed fields of each input are read.
module hx_pack_probe
  import hx_pkg::*;
(
    input  hx_cfg_t              cfg_i,
    input  hx_job_t              job_i,
    input  hx_eoj_t              eoj_i,
    input  hx_chan_t             chan_i,
    input  hx_qr_res_t           qr_res_i,
    input  hx_ctx_t              ctx_i,
    input  hx_slot_desc_t        slot_desc_i,
    input  hx_bcast_t            bcast_i,
    input  hx_done_t             done_i,
    input  hx_dispatch_t         dispatch_i,
    input  hx_vec_t              vec_i,
    input  hx_rec_t              rec_i,
    input  hx_bnd_t              bnd_i,
    input  hx_llr_vec_t          llr_vec_i,
    input  hx_stat_t             stat_i,
    input  hx_err_t              err_i,
    input  hx_cfg_req_t          cfg_req_i,
    input  hx_cfg_rsp_t          cfg_rsp_i,
    input  hx_hard_t             hard_i,
    input  hx_report_t           report_i,
    input  hx_prior_t            prior_i,
    output logic          [31:0] bits_o     [24],
    output logic          [63:0] probe_o    [34]
);

  // WIDTHS
  assign bits_o[0] = $bits(hx_cfg_t);
  assign bits_o[1] = $bits(hx_job_t);
  assign bits_o[2] = $bits(hx_eoj_t);
  assign bits_o[3] = $bits(hx_chan_t);
  assign bits_o[4] = $bits(hx_rmat_t);
  assign bits_o[5] = $bits(hx_gram_t);
  assign bits_o[6] = $bits(hx_qr_res_t);
  assign bits_o[7] = $bits(hx_ctx_t);
  assign bits_o[8] = $bits(hx_slot_desc_t);
  assign bits_o[9] = $bits(hx_bcast_t);
  assign bits_o[10] = $bits(hx_done_t);
  assign bits_o[11] = $bits(hx_dispatch_t);
  assign bits_o[12] = $bits(hx_vec_t);
  assign bits_o[13] = $bits(hx_rec_t);
  assign bits_o[14] = $bits(hx_bnd_t);
  assign bits_o[15] = $bits(hx_llr_vec_t);
  assign bits_o[16] = $bits(hx_stat_t);
  assign bits_o[17] = $bits(hx_err_t);
  assign bits_o[18] = $bits(hx_cfg_req_t);
  assign bits_o[19] = $bits(hx_cfg_rsp_t);
  assign bits_o[20] = $bits(hx_rmat_frac_t);
  assign bits_o[21] = $bits(hx_hard_t);
  assign bits_o[22] = $bits(hx_report_t);
  assign bits_o[23] = $bits(hx_prior_t);

  // NAMED FIELDS
  assign probe_o[0] = 64'({cfg_i.mod[5], cfg_i.kappa_th, cfg_i.llr_clip});
  assign probe_o[1] = 64'({cfg_i.enable, cfg_i.k_gamma_mid, cfg_i.ltv});
  assign probe_o[2] = 64'({job_i.tag, job_i.sigma2, job_i.cfg.htv});
  assign probe_o[3] = 64'({eoj_i.delivered, eoj_i.group, eoj_i.sigma2_clamped});
  assign probe_o[4] = 64'({chan_i.h[6][1].q, chan_i.h[2][7].i, chan_i.job.status});
  assign probe_o[5] = 64'({qr_res_i.perm[3], qr_res_i.r.diag[6], qr_res_i.r.off[17].q});
  assign probe_o[6] = 64'({qr_res_i.gram.off[9].i, qr_res_i.gram.diag[2]});
  assign probe_o[7] = 64'({qr_res_i.qh[4][5].q, qr_res_i.inv_sigma2});
  assign probe_o[8] = 64'({ctx_i.kappa, ctx_i.chan_k, ctx_i.singular, ctx_i.r.off[27].i});
  assign probe_o[9] = 64'({ctx_i.qh[7][0].i, ctx_i.job.cfg.mod[7], ctx_i.perm[0]});
  assign probe_o[10] = 64'({slot_desc_i.mod_det[2], slot_desc_i.perm[7], slot_desc_i.sigma2});
  assign probe_o[11] = 64'({slot_desc_i.chan_k, slot_desc_i.htv, slot_desc_i.llr_scale});
  assign probe_o[12] = 64'({bcast_i.slot, bcast_i.kind, bcast_i.index, bcast_i.payload[269:250]});
  assign probe_o[13] = 64'(bcast_i.payload[63:0]);
  assign probe_o[14] = 64'({done_i.valid, done_i.eoj.tag, dispatch_i.ctx, dispatch_i.slot});
  assign probe_o[15] = 64'({vec_i.y[3].q, vec_i.y[0].i, vec_i.tag});
  assign probe_o[16] = 64'({rec_i.live, rec_i.path[15], rec_i.path[0], rec_i.ped});
  assign probe_o[17] = 64'({rec_i.pass_live, rec_i.pass_ped[5], rec_i.res[15]});
  assign probe_o[18] = 64'({rec_i.res[0], rec_i.res[9], rec_i.pass_ped[0]});
  assign probe_o[19] = 64'({bnd_i.tag, bnd_i.first_index, bnd_i.members, bnd_i.levels});
  assign probe_o[20] = 64'({llr_vec_i.index, llr_vec_i.bytes, llr_vec_i.llr[79], llr_vec_i.llr[0]});
  assign probe_o[21] = 64'({llr_vec_i.llr[41], stat_i.nodes, stat_i.k_sum});
  assign probe_o[22] = 64'({err_i.status, err_i.tag, err_i.set, err_i.group});
  assign probe_o[23] = 64'({job_i.cfg.mod[0], job_i.holds_ref, job_i.declared});
  assign probe_o[24] = 64'({cfg_req_i.commit, cfg_req_i.wdata, cfg_req_i.rd_word});
  assign probe_o[25] = 64'({
    cfg_req_i.stg_write, cfg_req_i.word, cfg_req_i.rd_set, cfg_req_i.rd_index
  });
  assign probe_o[26] = 64'({cfg_rsp_i.rdata, cfg_rsp_i.refused, cfg_rsp_i.locked});
  assign probe_o[27] = 64'({
    cfg_i.report, eoj_i.report, slot_desc_i.report, job_i.cfg.report, slot_desc_i.tag
  });
  assign probe_o[28] = 64'({
    ctx_i.r_frac.diag[7], ctx_i.r_frac.diag[0], ctx_i.r_frac.off[27].q, ctx_i.r_frac.off[0].i,
    ctx_i.r_frac.off[13].q, ctx_i.r_frac.off[13].i, ctx_i.r.diag[0], ctx_i.qh[0][0].q
  });
  assign probe_o[29] = 64'({
    hard_i.slot, hard_i.tag, hard_i.first_index, hard_i.members, hard_i.levels, hard_i.job_end,
    hard_i.report, hard_i.path[15], hard_i.path[0]
  });
  assign probe_o[30] = 64'({hard_i.path[7], report_i.tag, report_i.evm[7], report_i.evm[0]});
  assign probe_o[31] = 64'({report_i.snr[7], report_i.snr[3], report_i.snr[0], report_i.evm[4]});
  assign probe_o[32] = 64'({cfg_i.extrinsic, cfg_i.prior, eoj_i.prior_cut, slot_desc_i.extrinsic,
                           slot_desc_i.prior, bnd_i.prior, vec_i.prior, vec_i.la[79], vec_i.la[0],
                           vec_i.la[33]});
  assign probe_o[33] = 64'({prior_i[15].neg, prior_i[15].weight[4], prior_i[0].weight[0],
                           prior_i[7].neg});

endmodule
// verilator lint_on UNUSEDSIGNAL
