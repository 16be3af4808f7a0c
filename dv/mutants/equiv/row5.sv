  // relax: (top_x1_q|top_y1_q|e_base[2-5]_q|nx4_q|ny4_q|mx5_q|my5_q|enx5_q|eny5_q)
  // relax: (tx2_q|ty2_q|nx3_q|ny3_q)\[\d+:\d+\]
  // relax: (degenerate[5-7]_q|p6_q|q6_q|e6_q|t7_q|p7_q|e7_q|root_y|root_q)
  // relax: u_rsqrt\.(norm1_q|seed1_q|square1_q|half1_q|t2_q|seed2_q|half2_q|t3_q|seed3_q|half3_q)
  // relax: (p_delay_q|degenerate_delay_q)\[0\]\[\d+:\d+\]
  // relax: (kappa12_q|shift12_q|degenerate12_q)
  // split: side_q\[0\] 1
  // split: valid_q 1
  // split: p_delay_q\[0\] 18
  // split: degenerate_delay_q\[0\] 1

  // INPUT RULE
  // hx_cond keeps this rule, and row5_rules.sv proves it there. At the start of a job that is not
  // rejected, with 1 to 7 streams, the lane at the stream count is zero while lane 0 of ex and the
  // last used lane of ey are not negative, so both copies take the same largest exponents.
  wire [3:0] count = streams_i;
  wire signed [9:0] ex_first = ex_i[9:0];
  wire signed [9:0] ey_last = ey_i[(count-4'd1)*10+:10];
  wire [9:0] ex_past = ex_i[count*10+:10];
  wire [9:0] ey_past = ey_i[count*10+:10];

  always @* begin
    if (start_i && !skip_i && (count != 4'd0) && (count < 4'd8)) begin
      assume ((ex_past == 10'd0) && (ey_past == 10'd0) && (ex_first >= 10'sd0) && (ey_last >= 10'sd0));
    end
  end

  // STAGES
  // A register kept apart differs only while the job of its stage is rejected, and such a job
  // leaves with kappa, chan_k and singular cleared. The root stages load every cycle, so they are
  // compared only while their stage holds a job.
  wire [447:0] side = gold_side_q_0_;
  wire [13:0] valid = gold_valid_q;
  wire [13:0] skip;
  genvar slot;
  for (slot = 0; slot < 14; slot = slot + 1) begin : g_skip
    assign skip[slot] = side[28*slot+27];
  end

  // The induction is split by whether the stages ahead of the five multipliers hold a job that is
  // not rejected, so that each task has the operands of both copies equal as a fixed fact. Those
  // bits are registers of their own because the solver substitutes only whole registers.
  // induction-case: case_key 32
  wire [4:0] case_key = {
    gold_side_q_0__139_139_,
    gold_side_q_0__167_167_,
    gold_valid_q_7_7_ && !gold_side_q_0__223_223_,
    gold_valid_q_9_9_ && !gold_side_q_0__279_279_,
    gold_valid_q_10_10_ && !gold_side_q_0__307_307_
  };

  integer delay;
  always @* begin
    if ((gold_top_x1_q != gate_top_x1_q) || (gold_top_y1_q != gate_top_y1_q)) assert (skip[0]);
    if ((gold_tx2_q != gate_tx2_q) || (gold_ty2_q != gate_ty2_q) || (gold_e_base2_q != gate_e_base2_q))
      assert (skip[1]);
    if ((gold_nx3_q != gate_nx3_q) || (gold_ny3_q != gate_ny3_q) || (gold_e_base3_q != gate_e_base3_q))
      assert (skip[2]);
    if ((gold_nx4_q != gate_nx4_q) || (gold_ny4_q != gate_ny4_q) || (gold_e_base4_q != gate_e_base4_q))
      assert (skip[3]);
    if ((gold_mx5_q != gate_mx5_q) || (gold_my5_q != gate_my5_q) || (gold_enx5_q != gate_enx5_q)
        || (gold_eny5_q != gate_eny5_q) || (gold_e_base5_q != gate_e_base5_q)
        || (gold_degenerate5_q != gate_degenerate5_q))
      assert (skip[4]);
    if ((gold_p6_q != gate_p6_q) || (gold_q6_q != gate_q6_q) || (gold_e6_q != gate_e6_q)
        || (gold_degenerate6_q != gate_degenerate6_q))
      assert (skip[5]);
    if ((gold_t7_q != gate_t7_q) || (gold_p7_q != gate_p7_q) || (gold_e7_q != gate_e7_q)
        || (gold_degenerate7_q != gate_degenerate7_q))
      assert (skip[6]);
    if (valid[7] && ((gold_u_rsqrt_norm1_q != gate_u_rsqrt_norm1_q)
        || (gold_u_rsqrt_seed1_q != gate_u_rsqrt_seed1_q) || (gold_u_rsqrt_square1_q != gate_u_rsqrt_square1_q)
        || (gold_u_rsqrt_half1_q != gate_u_rsqrt_half1_q)))
      assert (skip[7]);
    if (valid[8] && ((gold_u_rsqrt_t2_q != gate_u_rsqrt_t2_q) || (gold_u_rsqrt_seed2_q != gate_u_rsqrt_seed2_q)
        || (gold_u_rsqrt_half2_q != gate_u_rsqrt_half2_q)))
      assert (skip[8]);
    if (valid[9] && ((gold_u_rsqrt_t3_q != gate_u_rsqrt_t3_q) || (gold_u_rsqrt_seed3_q != gate_u_rsqrt_seed3_q)
        || (gold_u_rsqrt_half3_q != gate_u_rsqrt_half3_q)))
      assert (skip[9]);
    if (valid[10] && ((gold_root_y != gate_root_y) || (gold_root_q != gate_root_q))) assert (skip[10]);
    for (delay = 0; delay < 4; delay = delay + 1) begin
      if ((gold_p_delay_q_0_[delay*18+:18] != gate_p_delay_q_0_[delay*18+:18])
          || (gold_degenerate_delay_q_0_[delay] != gate_degenerate_delay_q_0_[delay]))
        assert (skip[7+delay]);
    end
    if ((gold_kappa12_q != gate_kappa12_q) || (gold_shift12_q != gate_shift12_q)
        || (gold_degenerate12_q != gate_degenerate12_q))
      assert (skip[11]);
  end
