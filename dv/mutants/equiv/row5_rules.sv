  // unit: hx_cond 1 rtl/hx_pkg.sv rtl/hx_cond_pkg.sv rtl/hx_cond_seed.sv rtl/hx_cond_rsqrt.sv rtl/hx_cond_power.sv rtl/hx_cond_chol.sv rtl/hx_cond_kappa.sv rtl/hx_cond.sv

  // SLOT AND UNIT CONTROL
  // The Cholesky unit runs only for the job in the slot, so its outputs at the handoff belong to
  // that job and its stream count.
  wire [2:0] norm_stage = gold_norm_stage_q;
  wire [3:0] slot_streams = gold_slot_q_5439_5436_;
  wire [1:0] chol_state = gold_u_chol_state_q;
  wire chol_idle = chol_state == 2'd0;
  wire chol_run = chol_state == 2'd1;
  wire chol_back = chol_state == 2'd2;
  wire [2:0] phase = gold_u_chol_phase_q;
  wire [2:0] step = gold_u_chol_step_q;
  wire [3:0] streams = gold_u_chol_streams_q;
  wire last_step = {1'b0, step} == streams - 4'd1;
  wire live = gold_started_q && (streams != 4'd0) && (streams <= 4'd8);

  always @* begin
    assert ((norm_stage & (norm_stage - 3'd1)) == 3'd0);
    if (norm_stage != 3'd0) assert (gold_slot_full_q && !gold_slot_skip_q && !gold_started_q);
    if (!chol_idle) assert (gold_started_q && gold_slot_full_q && !gold_slot_skip_q);
    if (gold_chol_done) assert (chol_idle);
    if (gold_started_q) assert (streams == slot_streams);
    assert (chol_state != 2'd3);
    if (chol_back) assert (phase <= 3'd3);
    if (live && !chol_idle) assert ({1'b0, step} < streams);
  end

  // PIVOT RECIPROCAL SQUARE ROOT
  // The pivot lies in 3 to 2^17 - 1, so q lies in -7 to 1. Every seed is at least 2^17, and
  // (index + 1) * square stays below 2^24 over the table, so t2 < 2^18, t3 > 2^17 and y >= 2^16.
  wire [3:0] root_valid = gold_u_chol_u_rsqrt_valid_q;
  wire signed [9:0] half1 = gold_u_chol_u_rsqrt_half1_q;
  wire signed [9:0] half2 = gold_u_chol_u_rsqrt_half2_q;
  wire signed [9:0] half3 = gold_u_chol_u_rsqrt_half3_q;
  wire signed [9:0] root_half = gold_u_chol_rsqrt_q;
  wire [17:0] norm1 = gold_u_chol_u_rsqrt_norm1_q;
  wire [31:0] table_bound = ({26'd0, norm1[17:12]} + 32'd1) * {13'd0, gold_u_chol_u_rsqrt_square1_q};

  always @* begin
    assert (root_valid[0] == (chol_run && (phase == 3'd1)));
    assert (root_valid[1] == (chol_run && (phase == 3'd2)));
    assert (root_valid[2] == (chol_run && (phase == 3'd3)));
    assert (root_valid[3] == (chol_run && (phase == 3'd4)));
    if (root_valid[0]) begin
      assert ((half1 >= -10'sd7) && (half1 <= 10'sd1));
      assert (norm1[17:16] != 2'b00);
      assert (gold_u_chol_u_rsqrt_seed1_q >= 18'd131072);
      assert (table_bound < 32'd16777216);
    end
    if (root_valid[1]) begin
      assert ((half2 >= -10'sd7) && (half2 <= 10'sd1));
      assert (gold_u_chol_u_rsqrt_seed2_q >= 18'd131072);
      assert (gold_u_chol_u_rsqrt_t2_q < 21'd262144);
    end
    if (root_valid[2]) begin
      assert ((half3 >= -10'sd7) && (half3 <= 10'sd1));
      assert (gold_u_chol_u_rsqrt_seed3_q >= 18'd131072);
      assert (gold_u_chol_u_rsqrt_t3_q > 19'd131072);
    end
    if (root_valid[3]) begin
      assert ((root_half >= -10'sd7) && (root_half <= 10'sd1));
      assert (gold_u_chol_rsqrt_y >= 18'd65536);
    end
  end

  // FORWARD SOLVE OF THE CURRENT PIVOT
  // abs(w) >= 2^24 because b takes the sign opposite to s, so ex >= 8 and abs(x) >= 2^14 * 2^ex.
  wire signed [47:0] w_re = gold_u_chol_w_q[47:0];
  wire signed [17:0] mw_re = gold_u_chol_mw_q[17:0];
  wire signed [17:0] mw_im = gold_u_chol_mw_q[35:18];
  wire signed [9:0] ew = gold_u_chol_ew_q;
  wire [17:0] p_step = gold_u_chol_p_q[step*18+:18];
  wire signed [9:0] q_step = gold_u_chol_q_q[step*10+:10];
  wire signed [17:0] mx_re = gold_u_chol_mx_q[step*36+:18];
  wire signed [17:0] mx_im = gold_u_chol_mx_q[step*36+18+:18];
  wire signed [9:0] ex_step = gold_u_chol_ex_q[step*10+:10];
  wire signed [47:0] t_re = gold_u_chol_acc_q[step*96+:48];
  wire signed [47:0] t_im = gold_u_chol_acc_q[step*96+48+:48];
  wire signed [9:0] et = gold_u_chol_et_q;
  wire signed [9:0] q_last = gold_u_chol_q_q[(streams-4'd1)*10+:10];

  always @* begin
    if (chol_run && (phase != 3'd0)) assert ((w_re >= 48'sd16777216) || (w_re < -48'sd16777216));
    if (chol_run && (phase >= 3'd2)) begin
      assert ((ew >= 10'sd8) && (ew <= 10'sd31));
      assert ((mw_re >= 18'sd65536) || (mw_re < -18'sd65536) || (mw_im >= 18'sd65536) || (mw_im < -18'sd65536));
    end
    if (chol_run && (phase >= 3'd5)) begin
      assert (p_step >= 18'd65536);
      assert ((q_step >= -10'sd7) && (q_step <= 10'sd1));
      assert (gold_u_chol_pivot_p_q == p_step);
      assert (gold_u_chol_pivot_q_q == q_step);
    end
    if (chol_run && (phase >= 3'd6)) begin
      assert ((ex_step >= 10'sd8) && (ex_step <= 10'sd39));
      assert ((mx_re >= 18'sd16384) || (mx_re < -18'sd16384) || (mx_im >= 18'sd16384) || (mx_im < -18'sd16384));
    end
    if (gold_u_chol_sol_valid_q) begin
      assert ((chol_run && (phase == 3'd7) && gold_u_chol_sol_forward_q && !gold_u_chol_sol_mask_q[step])
              || (chol_back && (phase == 3'd3)));
    end
    assert (gold_u_chol_square_valid_q == gold_u_chol_sol_valid_q);
    if (gold_u_chol_square_valid_q) assert (gold_u_chol_square_index_q == step);
  end

  // LAST ROW OF THE BACKWARD SOLVE
  // t of the last row is x of the last pivot, so its exponent, and the last used ey, are not
  // negative.
  always @* begin
    if (live && ((chol_run && (phase == 3'd7)) || (chol_back && (phase == 3'd0))) && last_step)
      assert ((t_re >= 48'sd65536) || (t_re < -48'sd65536) || (t_im >= 48'sd65536) || (t_im < -48'sd65536));
    if (live && chol_back && (phase == 3'd1) && last_step) assert ((et >= 10'sd0) && (et <= 10'sd31));
    if (live && chol_back) assert ((q_last >= -10'sd7) && (q_last <= 10'sd1));
  end

  // EXPONENTS AT THE HANDOFF
  // Lane 0 of ex and the last used lane of ey are not negative, and every lane at or past the
  // stream count is zero, so that lane never raises the largest exponent.
  integer lane;
  always @* begin
    if (live) begin
      assert ($signed(gold_u_chol_ex_q[9:0]) >= 10'sd0);
      assert ($signed(gold_chol_ex[9:0]) >= 10'sd0);
      assert ($signed(gold_chol_ey[(streams-4'd1)*10+:10]) >= 10'sd0);
    end
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (live && (lane >= streams)) begin
        assert ((gold_chol_ex[lane*10+:10] == 10'd0) && (gold_chol_ey[lane*10+:10] == 10'd0));
      end
    end
  end

  // INPUT RULE OF THE FINISHING PIPELINE
  // row5.sv assumes this rule on the inputs of hx_cond_kappa. Its start is bit 0 of the next
  // valid_q, and it takes skip_i from slot_skip_q, streams_i from the slot and ex_i and ey_i from
  // the Cholesky unit.
  wire kappa_start = gold_u_kappa_valid_q_next[0];
  wire signed [9:0] ex_first = gold_chol_ex[9:0];
  wire signed [9:0] ey_last = gold_chol_ey[(slot_streams-4'd1)*10+:10];
  wire [9:0] ex_past = gold_chol_ex[slot_streams*10+:10];
  wire [9:0] ey_past = gold_chol_ey[slot_streams*10+:10];

  always @* begin
    if (kappa_start && !gold_slot_skip_q && (slot_streams != 4'd0) && (slot_streams < 4'd8)) begin
      assert ((ex_past == 10'd0) && (ey_past == 10'd0) && (ex_first >= 10'sd0) && (ey_last >= 10'sd0));
    end
  end
