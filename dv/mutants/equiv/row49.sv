  // relax: (mag_q|neg_q|product_q|saturate_q|product_neg_q)\[\d+:\d+\]
  // induction-case: {rst_ni,rst_ni?gold_mag_valid_q:in_valid_i} 4

  // INPUT RULES
  // Rules that hx_rot_prior asserts: a row is issued only while the stage registers may load,
  // and a column with priors has 1 to 5 label bits per axis and ends within the vector's
  // 80 LLRs, so offset_i plus bits_i is at most 40 pairs.
  always @* begin
    if (rst_ni) begin
      assume (!in_valid_i || load_i);
      if (in_valid_i && enable_i) begin
        assume ((bits_i >= 3'd1) && (bits_i <= 3'd5) && ({1'b0, offset_i} + {4'd0, bits_i} <= 7'd40));
      end
    end
  end

  // STAGES
  // Under the rules the column select reads only pairs 0 to bits_i - 1 of the window, which
  // both copies load alike. The magnitudes differ only after a load without a row, and the
  // product stage does not take them in the next cycle. The product stage is kept apart and
  // asserted equal so that the induction, split by mag_valid_q, finds the operands of its
  // multipliers equal as a fixed fact. The split also fixes rst_ni, which selects the valid
  // bit's reset value, and takes in_valid_i in reset so that every case can occur. Each piece
  // is compared on its own, so that the solver can substitute it.
  always @* begin
    if (gold_mag_valid_q) begin
      assert (gold_mag_q_6_0_ == gate_mag_q_6_0_);
      assert (gold_mag_q_13_7_ == gate_mag_q_13_7_);
      assert (gold_mag_q_20_14_ == gate_mag_q_20_14_);
      assert (gold_mag_q_27_21_ == gate_mag_q_27_21_);
      assert (gold_mag_q_34_28_ == gate_mag_q_34_28_);
      assert (gold_mag_q_41_35_ == gate_mag_q_41_35_);
      assert (gold_mag_q_48_42_ == gate_mag_q_48_42_);
      assert (gold_mag_q_55_49_ == gate_mag_q_55_49_);
      assert (gold_mag_q_62_56_ == gate_mag_q_62_56_);
      assert (gold_mag_q_69_63_ == gate_mag_q_69_63_);
      assert (gold_neg_q_4_0_ == gate_neg_q_4_0_);
      assert (gold_neg_q_9_5_ == gate_neg_q_9_5_);
    end
    assert (gold_product_q == gate_product_q);
    assert (gold_saturate_q == gate_saturate_q);
    assert (gold_product_neg_q == gate_product_neg_q);
  end
