  // relax: cycle_q
  // cycle_q is read only in the run state, and the load that leaves the idle state clears it
  always @* assert ((gold_cycle_q == gate_cycle_q) || (gold_state_q == 2'd0));
  // case: gold_state_q == 2'd0
