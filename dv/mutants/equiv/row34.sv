  // relax: has1_q
  // Input rules that hx_llr asserts: a record outside a bundle opens one, and a bundle's records
  // are consecutive.
  reg in_bundle_state;
  wire in_bundle = rst_ni && in_bundle_state;
  always @(posedge clk) begin
    if (!rst_ni) begin
      in_bundle_state <= 1'b0;
    end else if (leaf_valid_i) begin
      in_bundle_state <= !leaf_last_i;
    end
  end
  always @* begin
    if (!first && rst_ni) begin
      assume (!leaf_valid_i || in_bundle || leaf_first_i);
      assume (!in_bundle || (leaf_valid_i && !leaf_first_i));
    end
  end

  // has1_q differs only until the first record of a bundle reaches stage 3 and overwrites it, so
  // every record ahead of that one is a first record and no bundle ends before it
  wire first_at_input = gold_in_valid_q && gold_in_first_q;
  wire first_at_s1 = gold_s1_valid_q && gold_s1_first_q;
  wire first_at_s2 = gold_s2_valid_q && gold_s2_first_q;
  always @* begin
    if (gold_has1_q != gate_has1_q) begin
      assert (!gold_s3_done_q);
      assert (!gold_s2_valid_q || gold_s2_first_q);
      assert (!gold_s1_valid_q || gold_s1_first_q || first_at_s2);
      assert (!gold_in_valid_q || gold_in_first_q || first_at_s1 || first_at_s2);
      assert (!in_bundle || first_at_input || first_at_s1 || first_at_s2);
    end
  end
