// Condition-number estimator: kappa and channel K from the Gram matrix, and R scaled to the integer grid.
module hx_cond
  import hx_pkg::*;
  import hx_cond_pkg::*;
(
    input  logic         clk,
    input  logic         rst_ni,
    input  logic         order_valid_i,
    output logic         order_ready_o,
    input  hx_qr_order_t order_i,
    input  logic         res_valid_i,
    output logic         res_ready_o,
    input  hx_qr_res_t   res_i,
    output logic         ctx_valid_o,
    input  logic         ctx_ready_i,
    output hx_ctx_t      ctx_o
);

  localparam int unsigned ScaleWidth = 16;
  localparam int unsigned ScaleProdWidth = RWidth + ScaleWidth + 1;
  localparam int unsigned ColWidth = 4;

  typedef logic [ScaleWidth-1:0] scale_t;
  typedef logic signed [ScaleProdWidth-1:0] scale_prod_t;

  // 1/sqrt(Es) in U0.16 for QPSK to 1024-QAM; unused codes take the 1024-QAM value
  function automatic scale_t grid_scale(input hx_mod_e mod);
    case (mod)
      ModQpsk: return 16'd46341;
      Mod16:   return 16'd20724;
      Mod64:   return 16'd10112;
      Mod256:  return 16'd5026;
      default: return 16'd2510;
    endcase
  endfunction

  // INPUT SLOT
  // The order of a channel opens the slot and starts the estimate. Its result is taken into the
  // same slot in that cycle or later, and the next order waits until the slot has been handed off.
  // A result offered while the slot is empty belongs to the order offered with it, because QR
  // offers every result after its order and the previous job's result was taken.
  logic live_q;
  logic slot_full_q;
  logic slot_skip_q;
  logic slot_late_q;  // result of the slot's channel taken
  hx_qr_res_t slot_q;
  logic accept;
  logic late_accept;
  logic [3:0] streams;
  logic skip;

  assign order_ready_o = live_q && !slot_full_q;
  assign res_ready_o = live_q && (slot_full_q ? !slot_late_q : order_valid_i);
  assign accept = order_valid_i && order_ready_o;
  assign late_accept = res_valid_i && res_ready_o;
  assign streams = slot_q.job.cfg.streams;
  assign skip = accept ? hx_rejected(order_i.job.status) : slot_skip_q;

  // The order fields of the result repeat those of the order, which are kept instead.
  logic unused_res;
  assign unused_res = ^{res_i.job, res_i.perm, res_i.gram};

  // GRAM NORMALISATION
  logic [2:0] norm_stage_q;
  logic signed [GramWidth-1:0] diag_max_q[2];
  exp_t gram_shift_q;
  mant_t [MaxStreams-1:0] norm_diag;
  cmant_t [OffDiag-1:0] norm_off;
  logic units_start;

  function automatic hx_gram_real_t larger(input hx_gram_real_t first, input hx_gram_real_t second);
    return (second > first) ? second : first;
  endfunction

  function automatic hx_gram_real_t largest4(input hx_gram_real_t [3:0] values);
    return larger(larger(values[0], values[1]), larger(values[2], values[3]));
  endfunction

  // two levels of a comparison tree per stage; unused streams and negative entries count as zero
  hx_gram_real_t [MaxStreams-1:0] diag_used;

  always_comb begin
    for (int unsigned i = 0; i < MaxStreams; i++) begin
      diag_used[i] = ((4'(i) < streams) && !slot_q.gram.diag[i][GramWidth-1]) ? slot_q.gram.diag[i]
                                                                              : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_stage_q[0]) begin
      for (int unsigned half = 0; half < 2; half++) begin
        diag_max_q[half] <= largest4(diag_used[4*half+:4]);
      end
    end
    if (norm_stage_q[1]) begin
      gram_shift_q <=
          norm_exp(WideWidth'((diag_max_q[0] > diag_max_q[1]) ? diag_max_q[0] : diag_max_q[1]));
    end
  end

  // gs lies in -16 to 14, so one right shift of the entry moved up by 16 places covers it
  function automatic mant_t gram_entry(input hx_gram_real_t value, input exp_t gs);
    return sat_mant_word((wide_t'(value) <<< 16) >>> (int'(gs) + 16));
  endfunction

  always_comb begin
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      norm_diag[row] = (4'(row) < streams) ? gram_entry(slot_q.gram.diag[row], gram_shift_q) : '0;
      for (int unsigned col = row + 1; col < MaxStreams; col++) begin
        if (4'(col) < streams) begin
          norm_off[hx_off_index(row, col)].re =
              gram_entry(slot_q.gram.off[hx_off_index(row, col)].i, gram_shift_q);
          norm_off[hx_off_index(row, col)].im =
              gram_entry(slot_q.gram.off[hx_off_index(row, col)].q, gram_shift_q);
        end else begin
          norm_off[hx_off_index(row, col)] = '0;
        end
      end
    end
  end

  assign units_start = norm_stage_q[2];

  // ESTIMATE UNITS
  logic power_done;
  logic signed [PowWidth-1:0] power_ar;
  logic [PowWidth-1:0] power_cr;
  exp_t power_e;

  hx_cond_power u_power (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .start_i  (units_start),
      .streams_i(streams),
      .diag_i   (norm_diag),
      .off_i    (norm_off),
      .done_o   (power_done),
      .ar_o     (power_ar),
      .cr_o     (power_cr),
      .e_o      (power_e)
  );

  logic chol_done;
  logic chol_singular;
  square_t [MaxStreams-1:0] chol_qx, chol_qy;
  exp_t [MaxStreams-1:0] chol_ex, chol_ey;

  hx_cond_chol u_chol (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .start_i   (units_start),
      .streams_i (streams),
      .diag_i    (norm_diag),
      .off_i     (norm_off),
      .done_o    (chol_done),
      .singular_o(chol_singular),
      .qx_o      (chol_qx),
      .ex_o      (chol_ex),
      .qy_o      (chol_qy),
      .ey_o      (chol_ey)
  );

  // COLUMN SCALING
  // One column a cycle in three stages: the read stage copies column b out of the slot, the
  // multiply stage scales it and the round stage writes it back.
  logic scale_active_q;
  logic [ColWidth-1:0] scale_col_q;
  logic scale_multiply_q;
  logic [2:0] scale_multiply_col_q;
  logic scale_write_q;
  logic [2:0] scale_write_col_q;
  hx_r_t [MaxStreams-1:0] scale_entry_re_q;  // column b, row a in entry a
  hx_r_t [MaxStreams-1:0] scale_entry_im_q;
  scale_t [MaxStreams-1:0] col_scale_q;  // grid constant of each column, the current one first
  scale_prod_t [MaxStreams-1:0] scale_re_q;
  scale_prod_t [MaxStreams-1:0] scale_im_q;

  // Column factors
  // The constants are looked up through the permutation when the order is taken, and move down
  // one place a column, so the multiply stage reads its factor straight from a register.
  always_ff @(posedge clk) begin
    if (accept) begin
      for (int unsigned col = 0; col < MaxStreams; col++) begin
        col_scale_q[col] <= grid_scale(order_i.job.cfg.mod[order_i.perm[col]]);
      end
    end else if (scale_multiply_q) begin
      col_scale_q <= {ScaleWidth'(0), col_scale_q[MaxStreams-1:1]};
    end
  end

  function automatic wide_t grid_sum(input scale_prod_t value);
    return wide_t'(value) + wide_t'(1 << 15);
  endfunction

  function automatic hx_r_t grid_round(input scale_prod_t value);
    return hx_r_t'(sat_mant_word(grid_sum(value) >>> 16));
  endfunction

  // the four bits below the kept ones, taken whether or not the entry saturates
  function automatic hx_rfrac_t grid_frac(input scale_prod_t value);
    return hx_rfrac_t'(grid_sum(value) >>> (16 - RFracExtra));
  endfunction

  // read stage
  always_ff @(posedge clk) begin
    if (scale_active_q) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        scale_entry_re_q[row] <= '0;
        scale_entry_im_q[row] <= '0;
        if (3'(row) == scale_col_q[2:0]) begin
          scale_entry_re_q[row] <= slot_q.r.diag[row];
        end
        for (int unsigned col = row + 1; col < MaxStreams; col++) begin
          if (3'(col) == scale_col_q[2:0]) begin
            scale_entry_re_q[row] <= slot_q.r.off[hx_off_index(row, col)].i;
            scale_entry_im_q[row] <= slot_q.r.off[hx_off_index(row, col)].q;
          end
        end
      end
      scale_multiply_col_q <= scale_col_q[2:0];
    end
  end

  // multiply stage
  always_ff @(posedge clk) begin
    if (scale_multiply_q) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        hx_r_t re, im;
        scale_t factor;
        re = scale_entry_re_q[row];
        im = scale_entry_im_q[row];
        factor = col_scale_q[0];
        scale_re_q[row] <= re * $signed({1'b0, factor});
        scale_im_q[row] <= im * $signed({1'b0, factor});
      end
      scale_write_col_q <= scale_multiply_col_q;
    end
  end

  // SLOT REGISTER
  // r_frac is cleared with every result, so a rejected job, which is not scaled, hands on zero.
  hx_rmat_frac_t slot_frac_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_q.job  <= order_i.job;
      slot_q.perm <= order_i.perm;
      slot_q.gram <= order_i.gram;
    end
    if (late_accept) begin
      slot_q.r          <= res_i.r;
      slot_q.qh         <= res_i.qh;
      slot_q.inv_sigma2 <= res_i.inv_sigma2;
    end else if (scale_write_q) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        if (3'(row) == scale_write_col_q) begin
          slot_q.r.diag[row] <= grid_round(scale_re_q[row]);
        end
        for (int unsigned col = row + 1; col < MaxStreams; col++) begin
          if (3'(col) == scale_write_col_q) begin
            slot_q.r.off[hx_off_index(row, col)] <=
                '{q: grid_round(scale_im_q[row]), i: grid_round(scale_re_q[row])};
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_accept) begin
      slot_frac_q <= '0;
    end else if (scale_write_q) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        if (3'(row) == scale_write_col_q) begin
          slot_frac_q.diag[row] <= grid_frac(scale_re_q[row]);
        end
        for (int unsigned col = row + 1; col < MaxStreams; col++) begin
          if (3'(col) == scale_write_col_q) begin
            slot_frac_q.off[hx_off_index(row, col)] <=
                '{q: grid_frac(scale_im_q[row]), i: grid_frac(scale_re_q[row])};
          end
        end
      end
    end
  end

  // HANDOFF
  logic started_q;
  logic estimate_ready;
  logic handoff;
  logic out_busy_q;

  assign estimate_ready = slot_late_q && (slot_skip_q || (started_q && power_done && chol_done &&
                                                           !scale_active_q && !scale_multiply_q &&
                                                           !scale_write_q));
  assign handoff = slot_full_q && estimate_ready && !out_busy_q;

  // FINISHING PIPELINE
  logic kappa_valid;
  hx_kappa_t kappa;
  hx_k_t chan_k;
  logic singular;

  hx_cond_kappa u_kappa (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .start_i   (handoff),
      .skip_i    (slot_skip_q),
      .singular_i(chol_singular),
      .streams_i (streams),
      .ar_i      (power_ar),
      .cr_i      (power_cr),
      .e10_i     (power_e),
      .qx_i      (chol_qx),
      .ex_i      (chol_ex),
      .qy_i      (chol_qy),
      .ey_i      (chol_ey),
      .kappa_th_i(slot_q.job.cfg.kappa_th),
      .k_low_i   (slot_q.job.cfg.k_low),
      .k_high_i  (slot_q.job.cfg.k_high),
      .valid_o   (kappa_valid),
      .kappa_o   (kappa),
      .chan_k_o  (chan_k),
      .singular_o(singular)
  );

  // OUTPUT REGISTER
  logic out_valid_q;
  hx_ctx_t out_q;

  always_ff @(posedge clk) begin
    if (handoff) begin
      out_q.job        <= slot_q.job;
      out_q.perm       <= slot_q.perm;
      out_q.r          <= slot_q.r;
      out_q.r_frac     <= slot_frac_q;
      out_q.qh         <= slot_q.qh;
      out_q.inv_sigma2 <= slot_q.inv_sigma2;
    end
    if (kappa_valid) begin
      out_q.kappa    <= kappa;
      out_q.chan_k   <= chan_k;
      out_q.singular <= singular;
    end
  end

  assign ctx_valid_o = out_valid_q;
  assign ctx_o = out_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q           <= 1'b0;
      slot_full_q      <= 1'b0;
      slot_skip_q      <= 1'b0;
      slot_late_q      <= 1'b0;
      norm_stage_q     <= '0;
      started_q        <= 1'b0;
      scale_active_q   <= 1'b0;
      scale_col_q      <= '0;
      scale_multiply_q <= 1'b0;
      scale_write_q    <= 1'b0;
      out_busy_q       <= 1'b0;
      out_valid_q      <= 1'b0;
    end else begin
      live_q           <= 1'b1;
      norm_stage_q     <= {norm_stage_q[1:0], accept && !hx_rejected(order_i.job.status)};
      scale_multiply_q <= scale_active_q;
      scale_write_q    <= scale_multiply_q;

      if (accept) begin
        slot_full_q <= 1'b1;
        slot_skip_q <= hx_rejected(order_i.job.status);
        slot_late_q <= late_accept;
        started_q   <= 1'b0;
      end else if (handoff) begin
        slot_full_q <= 1'b0;
        slot_late_q <= 1'b0;
      end else if (late_accept) begin
        slot_late_q <= 1'b1;
      end
      if (units_start) begin
        started_q <= 1'b1;
      end

      if (late_accept && !skip) begin
        scale_active_q <= 1'b1;
        scale_col_q    <= '0;
      end else if (scale_active_q) begin
        if (scale_col_q == ColWidth'(MaxStreams - 1)) begin
          scale_active_q <= 1'b0;
        end
        scale_col_q <= scale_col_q + 1'b1;
      end

      if (handoff) begin
        out_busy_q <= 1'b1;
      end else if (ctx_valid_o && ctx_ready_i) begin
        out_busy_q <= 1'b0;
      end
      if (kappa_valid) begin
        out_valid_q <= 1'b1;
      end else if (ctx_valid_o && ctx_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  logic ctx_held;
  logic estimate_taken;
  logic streams_taken_ok;
  logic [1:0] in_flight_q;

  assign ctx_held = ctx_valid_o && !ctx_ready_i;
  assign estimate_taken = accept && !hx_rejected(order_i.job.status);
  assign streams_taken_ok = (order_i.job.cfg.streams != '0) && (order_i.job.cfg.streams <= 4'd8);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(accept) - 2'(ctx_valid_o && ctx_ready_i);
    end
  end

  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) ctx_held |=> ctx_valid_o && $stable(ctx_o))
  else $error("hx_cond: context changed while offered");

  a_streams_range :
  assert property (@(posedge clk) disable iff (!rst_ni) estimate_taken |-> streams_taken_ok)
  else $error("hx_cond: accepted job with a stream count out of range");

  a_kappa_into_free_register :
  assert property (@(posedge clk) disable iff (!rst_ni) kappa_valid |-> out_busy_q && !out_valid_q)
  else $error("hx_cond: result without a waiting output register");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !live_q |-> !res_ready_o)
  else $error("hx_cond: ready before reset ended");

  a_two_in_flight :
  assert property (@(posedge clk) disable iff (!rst_ni) in_flight_q <= 2'd2)
  else $error("hx_cond: more than two jobs held");

  a_output_has_job :
  assert property (@(posedge clk) disable iff (!rst_ni) ctx_valid_o |-> in_flight_q != '0)
  else $error("hx_cond: context offered with no job inside");

  // Order and result ports
  logic order_held;
  logic res_held;

  assign order_held = order_valid_i && !order_ready_o;
  assign res_held   = res_valid_i && !res_ready_o;

  a_order_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) order_held |=> order_valid_i && $stable(
      order_i
  ))
  else $error("hx_cond: order withdrawn or changed while offered");

  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) res_held |=> res_valid_i && $stable(res_i))
  else $error("hx_cond: result withdrawn or changed while offered");

  a_late_after_order :
  assert property (@(posedge clk) disable iff (!rst_ni) late_accept |-> slot_full_q || accept)
  else $error("hx_cond: result taken without its order");

  a_late_tag :
  assert property (@(posedge clk) disable iff (!rst_ni)
      late_accept |-> res_i.job.tag == (accept ? order_i.job.tag : slot_q.job.tag))
  else $error("hx_cond: result of another channel than the order in the slot");

  a_order_after_late :
  assert property (@(posedge clk) disable iff (!rst_ni) accept |-> !slot_full_q)
  else $error("hx_cond: order taken before the slot was handed off");

  a_scale_after_order :
  assert property (@(posedge clk) disable iff (!rst_ni) accept |-> !scale_active_q && !scale_multiply_q)
  else $error("hx_cond: order taken while a column scaling runs");

  a_handoff_complete :
  assert property (@(posedge clk) disable iff (!rst_ni) handoff |-> slot_late_q)
  else $error("hx_cond: slot handed off without its result");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
