rtl/hx_pkg.sv
rtl/hx_cond_pkg.sv
rtl/hx_lvl_pkg.sv
rtl/hx_qr_pkg.sv
rtl/hx_qual_tables_pkg.sv
rtl/hx_lib/hx_clkgate.sv
rtl/hx_lib/hx_fifo.sv
rtl/hx_lib/hx_rf_1r1w.sv
rtl/hx_lib/hx_rst_sync.sv
rtl/hx_lib/hx_sram_sp.sv
rtl/hx_cfg.sv
rtl/hx_cond.sv
rtl/hx_cond_chol.sv
rtl/hx_cond_kappa.sv
rtl/hx_cond_power.sv
rtl/hx_cond_rsqrt.sv
rtl/hx_cond_seed.sv
rtl/hx_ctx.sv
rtl/hx_front.sv
rtl/hx_front_rawbuf.sv
rtl/hx_kctl.sv
rtl/hx_llr.sv
rtl/hx_llr_emit.sv
rtl/hx_llr_extrinsic.sv
rtl/hx_llr_hard.sv
rtl/hx_llr_prior.sv
rtl/hx_llr_slot.sv
rtl/hx_lvl.sv
rtl/hx_lvl_bank.sv
rtl/hx_lvl_fc.sv
rtl/hx_lvl_free.sv
rtl/hx_lvl_out.sv
rtl/hx_lvl_param.sv
rtl/hx_lvl_prior.sv
rtl/hx_out.sv
rtl/hx_qr.sv
rtl/hx_qr_factor.sv
rtl/hx_qr_givens.sv
rtl/hx_qr_gparam.sv
rtl/hx_qr_gparam_coef.sv
rtl/hx_qr_gparam_mul.sv
rtl/hx_qr_gparam_node.sv
rtl/hx_qr_gparam_norm.sv
rtl/hx_qr_gram.sv
rtl/hx_qr_grot.sv
rtl/hx_qr_grot_scale.sv
rtl/hx_qr_mul.sv
rtl/hx_qr_out.sv
rtl/hx_qr_rsqrt.sv
rtl/hx_qr_schur.sv
rtl/hx_qr_tables.sv
rtl/hx_qual.sv
rtl/hx_qual_code.sv
rtl/hx_qual_err.sv
rtl/hx_qual_log2.sv
rtl/hx_qual_report.sv
rtl/hx_regs.sv
rtl/hx_rot.sv
rtl/hx_rot_prior.sv
rtl/hx_rot_recip.sv
rtl/hx_rot_row.sv
rtl/hx_rot_seed.sv
rtl/hx_tree.sv
rtl/hx_detector.sv
