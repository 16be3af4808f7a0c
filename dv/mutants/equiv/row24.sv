  // relax: g_row\[(\d)\]\.g_col\[\1\]\.g_upper\.diff_im_q
  // relax: a_im_q\[(31:0|319:288|607:576|895:864|1183:1152|1471:1440|1759:1728|2047:2016)\]
  // relax: prow_im_q\[\d+:\d+\]
  // relax: g_row_mul\[\d\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // relax: prod_im\[\d+:\d+\]
  // induction-case: select_lane 8
  // group: im_valids g_row_mul\[\d\]\.u_im_mul\.valid_q
  // group: stage0 g_row_mul\[0\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage1 g_row_mul\[1\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage2 g_row_mul\[2\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage3 g_row_mul\[3\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage4 g_row_mul\[4\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage5 g_row_mul\[5\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage6 g_row_mul\[6\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)
  // group: stage7 g_row_mul\[7\]\.u_im_mul\.(high_high_q|high_low_q|low_high_q|low_low_q)

  // Input rule that hx_qr_factor asserts: a channel is loaded only in the idle state.
  always @* begin
    if (rst_ni) assume (!load_i || (gold_state_q == 2'd0));
  end

  // The imaginary diagonal of A differs, so the pivot's lane of the pivot row differs, and with it
  // that lane of the imaginary row product. Ghost registers follow that lane from the select to
  // the product and to its result. The pivot leaves the remaining columns when it is selected,
  // and the row of R is taken only from remaining columns.
  reg [2:0] select_lane;
  reg [2:0] issue_lane;
  reg [2:0] write_lane;
  wire run = gold_state_q == 2'd1;
  wire later_step = gold_step_q != 4'd0;
  wire product_valid = gold_im_valids[0];
  always @(posedge clk) begin
    if (gold_port_pivot_valid_o) select_lane <= gold_port_pivot_o;
    if (run && (gold_cycle_q == 4'd7)) issue_lane <= select_lane;
    if (product_valid) write_lane <= issue_lane;
  end

  wire [7:0] stage_differs = {
    gold_stage7 != gate_stage7,
    gold_stage6 != gate_stage6,
    gold_stage5 != gate_stage5,
    gold_stage4 != gate_stage4,
    gold_stage3 != gate_stage3,
    gold_stage2 != gate_stage2,
    gold_stage1 != gate_stage1,
    gold_stage0 != gate_stage0
  };

  integer lane;
  always @* begin
    assert (gold_im_valids == {8{run && (gold_cycle_q == 4'd8)}});
    if (run && (later_step || (gold_cycle_q >= 4'd2))) assert (!gold_remaining_q[select_lane]);
    if (run && (later_step || (gold_cycle_q >= 4'd8))) assert (!gold_remaining_q[issue_lane]);
    if (run && (later_step || (gold_cycle_q >= 4'd9))) assert (!gold_remaining_q[write_lane]);
    if (run && (gold_cycle_q >= 4'd8)) assert (issue_lane == select_lane);
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (gold_prow_im_q[lane*32+:32] != gate_prow_im_q[lane*32+:32]) assert (lane == select_lane);
      if (stage_differs[lane]) assert (lane == issue_lane);
      if (gold_prod_im[(7-lane)*54+:54] != gate_prod_im[(7-lane)*54+:54]) assert (lane == write_lane);
    end
  end
