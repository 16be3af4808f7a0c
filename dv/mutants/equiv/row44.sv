  // relax: (b_positive_q|log_positive_q|e_positive_q|f_positive_q)

  // INPUT RULE
  // hx_qual keeps this rule, and row44_rules.sv proves it there. No column's rq is zero at a
  // load, so P is never zero.
  wire [7:0] diag_in_nonzero;
  wire [7:0] diag_nonzero;
  genvar column;
  for (column = 0; column < 8; column = column + 1) begin : g_column
    assign diag_in_nonzero[column] = load_diag_i[23*column+:23] != 23'd0;
    assign diag_nonzero[column] = gold_load_diag_q[23*column+:23] != 23'd0;
  end

  always @* begin
    if (rst_ni && load_valid_i) assume (diag_in_nonzero == 8'hff);
  end

  // POWER AND NOISE PRODUCTS
  // P is not zero. S = floor(sigma2 * G2 / 2^18) is zero or at least 24, for any sigma2, because
  // every nonzero G2 is above 2^22, so P = S only where S is at least 16.
  wire signed [45:0] square_sum = ($signed(gold_u_square_mul_high_high_q) <<< 22)
      + ($signed(gold_u_square_mul_high_low_q) <<< 11) + ($signed(gold_u_square_mul_low_high_q) <<< 11)
      + $signed(gold_u_square_mul_low_low_q);
  wire signed [57:0] noise_sum = ($signed(gold_u_noise_mul_high_high_q) <<< 28)
      + ($signed(gold_u_noise_mul_high_low_q) <<< 12) + ($signed(gold_u_noise_mul_low_high_q) <<< 16)
      + $signed(gold_u_noise_mul_low_low_q);

  always @* begin
    assert (gold_u_square_mul_valid_q == gold_u_noise_mul_valid_q);
    assert (gold_u_diff_log_valid1_q == gold_u_noise_log_valid1_q);
    if (gold_load_busy_q) assert (diag_nonzero == 8'hff);
    if (gold_u_square_mul_valid_q) begin
      assert ((square_sum != 46'd0) && !square_sum[45]);
      assert (noise_sum[57:56] == 2'd0);
      assert ((noise_sum == 58'd0) || (noise_sum[55:22] != 34'd0));
    end
    if (gold_square_valid) begin
      assert (gold_power != 45'd0);
      assert ((gold_noise == 38'd0) || (gold_noise[37:4] != 34'd0));
    end
  end

  // POSITIVE FLAGS
  // A flag differs only for D = 0 with S at least 16. LOG2(0) is 6 and LOG2(S) is at least 4096,
  // so the numerator is negative and the clamp gives code 0 in both copies.
  // The table stage is checked on the next value of diff_log, not on the table's output, because
  // Yosys may read the table into a register of its own whose name depends on its version.
  always @* begin
    if (gold_b_positive_q != gate_b_positive_q) begin
      assert (gold_b_diff_q == 45'd0);
      assert (gold_b_noise_q[37:4] != 34'd0);
    end
    if ((gold_log_positive_q[0] != gate_log_positive_q[0]) && gold_u_diff_log_valid1_q) begin
      assert (gold_u_diff_log_lead1_q == 6'd0);
      assert (gold_u_diff_log_index1_q == 7'd0);
      assert (gold_diff_log_next == 16'd6);
      assert (gold_u_noise_log_lead1_q >= 6'd4);
    end
    if ((gold_log_positive_q[1] != gate_log_positive_q[1]) && gold_diff_log_valid) begin
      assert (gold_diff_log == 16'd6);
      assert (gold_noise_log[15:12] != 4'd0);
    end
    if (gold_e_positive_q != gate_e_positive_q) assert ($signed(gold_e_delta_q) <= -17'sd4090);
    if (gold_f_positive_q != gate_f_positive_q) assert (gold_f_snr_num_q[31]);
  end
