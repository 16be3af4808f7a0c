  // relax: u_gram\.mult_valid_q
  // relax: u_gram\.g_row\[\d\]\.g_col\[\d\]\.g_upper\.sum_(re|im)_q
  // group: sums u_gram\.g_row\[\d\]\.g_col\[\d\]\.g_upper\.sum_(re|im)_q
  // set by the first channel that the Gram stage takes after reset, which moves it out of idle
  reg accepted_state;
  wire accepted = rst_ni && accepted_state;
  always @(posedge clk) begin
    accepted_state <= rst_ni && (accepted_state ||
        (gold_u_gram_state_q == 2'd0 && gold_u_gram_state_q_next != 2'd0));
  end

  // mult_valid_q differs only during reset and in the first cycle after it, when no channel can be
  // taken, so the sums differ only until the first channel clears them, and no Gram result is
  // offered before that

  always @* begin
    if (!gold_u_gram_out_of_reset_q) assert (!accepted);
    if (!accepted) assert (gold_u_gram_state_q == 2'd0);
    if (gold_u_gram_mult_valid_q != gate_u_gram_mult_valid_q) assert (!gold_u_gram_out_of_reset_q);
    if (gold_sums != gate_sums) assert (!accepted);
  end
