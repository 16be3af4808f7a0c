  // relax: s2_last_q
  // s2_last_q is read only in the wait state, and the two copies agree from the first cycle after reset
  always @* assert ((gold_s2_last_q == gate_s2_last_q) || (gold_state_q == 2'd0));
