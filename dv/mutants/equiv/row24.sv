  // relax: g_row\[(\d)\]\.g_col\[\1\]\.g_upper\.diff_im_q
  // relax: a_im_q\[(31:0|319:288|607:576|895:864|1183:1152|1471:1440|1759:1728|2047:2016)\]
  // relax: prow_im_q\[\d+:\d+\]
  // relax: g_row_mul\[\d\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // relax: prod_im\[\d+:\d+\]
  // induction-case: gold_pivot_q 8
  // group: im_valids g_row_mul\[\d\]\.u_im_mul\.valid_q
  // group: stage0 g_row_mul\[0\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage1 g_row_mul\[1\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage2 g_row_mul\[2\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage3 g_row_mul\[3\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage4 g_row_mul\[4\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage5 g_row_mul\[5\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage6 g_row_mul\[6\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage7 g_row_mul\[7\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // The diagonal imaginary entries of A differ, so the pivot's lane of the imaginary row product
  // differs. That lane is never rounded into R, because the pivot's column takes zero.
  wire active = (gold_state_q == 2'd1) && (gold_step_q < gold_streams_q);
  wire product_cycle = active && (gold_cycle_q == 4'd7);
  wire product_valid = gold_g_row_mul_0__u_im_mul_valid_q;

  // pivot lane of the last product issued and of the last product written
  reg [2:0] issued_lane;
  reg [2:0] written_lane;
  always @(posedge clk) begin
    if (product_cycle) issued_lane <= gold_pivot_q;
    if (product_valid) written_lane <= issued_lane;
  end

  integer lane;
  always @* begin
    assert (gold_im_valids == {8{product_valid}});
    if (product_valid) assert (gold_cycle_q == 4'd8);
    if (active && (gold_cycle_q == 4'd8)) assert (product_valid);
    if (active && (gold_cycle_q >= 4'd8) && (gold_cycle_q <= 4'd13)) assert (issued_lane == gold_pivot_q);
    if (active && (gold_cycle_q >= 4'd9) && (gold_cycle_q <= 4'd13)) assert (written_lane == gold_pivot_q);
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (gold_prow_im_q[lane*32+:32] != gate_prow_im_q[lane*32+:32]) assert (gold_pivot_q == lane);
      if (gold_prod_im[(7-lane)*54+:54] != gate_prod_im[(7-lane)*54+:54]) assert (written_lane == lane);
    end
    if (gold_stage0 != gate_stage0) assert (issued_lane == 3'd0);
    if (gold_stage1 != gate_stage1) assert (issued_lane == 3'd1);
    if (gold_stage2 != gate_stage2) assert (issued_lane == 3'd2);
    if (gold_stage3 != gate_stage3) assert (issued_lane == 3'd3);
    if (gold_stage4 != gate_stage4) assert (issued_lane == 3'd4);
    if (gold_stage5 != gate_stage5) assert (issued_lane == 3'd5);
    if (gold_stage6 != gate_stage6) assert (issued_lane == 3'd6);
    if (gold_stage7 != gate_stage7) assert (issued_lane == 3'd7);
  end
