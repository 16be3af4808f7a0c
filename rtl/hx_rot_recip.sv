// Normalized reciprocal of a slot's prior factor, formed by a seed table and one Newton step.
module hx_rot_recip
  import hx_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  hx_slot_t              slot_i,
    input  hx_inv_sigma2_t        inv_sigma2_i,
    input  logic           [ 7:0] llr_scale_i,
    output logic                  done_o,
    output hx_slot_t              slot_o,
    output logic                  zero_o,        // f = 0
    output logic           [ 4:0] exponent_o,    // index of the most significant one of f
    output logic           [16:0] recip_o        // floor(2^31 / fn)
);

  localparam int unsigned FactorWidth = InvSigma2Width + 8;
  localparam int unsigned NormWidth = 16;
  localparam int unsigned IndexWidth = 7;
  localparam int unsigned SeedWidth = 16;
  localparam int unsigned ErrorWidth = 24;
  localparam int unsigned RecipWidth = 17;
  localparam int unsigned StepWidth = SeedWidth + ErrorWidth + 1 - 31;  // Newton step, -253 to 254
  localparam int unsigned Steps = 6;
  localparam logic [33:0] Numerator = 34'd1 << 31;

  typedef logic [FactorWidth-1:0] factor_t;
  typedef logic [NormWidth-1:0] norm_t;
  typedef logic [RecipWidth-1:0] recip_t;
  typedef logic signed [ErrorWidth-1:0] error_t;

  // STEP PIPE
  // Loads come at least 18 cycles apart, so one set of registers serves every step.
  logic [Steps-1:0] step_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[Steps-2:0], start_i};
    end
  end

  // FACTOR
  factor_t  factor_q;
  hx_slot_t slot_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      factor_q <= factor_t'(inv_sigma2_i) * factor_t'(llr_scale_i);
      slot_q   <= slot_i;
    end
  end

  // NORMALIZATION
  logic [4:0] lead;
  norm_t normalized;
  norm_t fn_q;
  logic [4:0] exponent_q;
  logic zero_q;

  always_comb begin
    lead = '0;
    for (int b = 0; b < FactorWidth; b++) begin
      if (factor_q[b]) begin
        lead = 5'(b);
      end
    end
  end

  assign normalized = NormWidth'((factor_q << (5'(FactorWidth - 1) - lead)) >> (FactorWidth - NormWidth));

  always_ff @(posedge clk) begin
    if (step_q[0]) begin
      fn_q       <= normalized;
      exponent_q <= lead;
      zero_q     <= factor_q == '0;
    end
  end

  // SEED
  logic [SeedWidth-1:0] seed;
  logic [SeedWidth-1:0] seed_q;

  hx_rot_seed u_seed (
      .index(fn_q[NormWidth-2-:IndexWidth]),
      .seed (seed)
  );

  always_ff @(posedge clk) begin
    if (step_q[1]) begin
      seed_q <= seed;
    end
  end

  // NEWTON STEP
  logic [33:0] seed_product;
  error_t error_q;
  // verilator lint_off UNUSEDSIGNAL
  logic signed [SeedWidth+ErrorWidth:0] scaled_error;  // bits below 2^31 are dropped
  // verilator lint_on UNUSEDSIGNAL
  logic signed [StepWidth-1:0] step;
  recip_t refined_q;

  assign seed_product = 34'(fn_q) * 34'(seed_q);
  assign scaled_error = $signed({1'b0, seed_q}) * error_q;
  assign step = scaled_error[SeedWidth+ErrorWidth:31];

  always_ff @(posedge clk) begin
    if (step_q[2]) begin
      error_q <= error_t'(Numerator - seed_product);
    end
    if (step_q[3]) begin
      refined_q <= recip_t'(seed_q) + {{(RecipWidth - StepWidth) {step[StepWidth-1]}}, step};
    end
  end

  // CORRECTION
  // The Newton step never overshoots and falls short by at most one, so one compare of the
  // remainder finishes the quotient.
  logic [33:0] refined_product;
  logic [RecipWidth:0] remainder_q;

  assign refined_product = 34'(refined_q) * 34'(fn_q);

  always_ff @(posedge clk) begin
    if (step_q[4]) begin
      remainder_q <= (RecipWidth + 1)'(Numerator - refined_product);
    end
  end

  assign done_o     = step_q[5];
  assign slot_o     = slot_q;
  assign zero_o     = zero_q;
  assign exponent_o = exponent_q;
  assign recip_o    = zero_q ? '0 : refined_q + recip_t'(remainder_q >= (RecipWidth + 1)'(fn_q));

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_spaced_loads :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> step_q == '0)
  else $error("hx_rot_recip: a load started while the last one was in progress");

  a_reciprocal :
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_o && !zero_o |-> 34'(recip_o) * 34'(fn_q) <= Numerator
      && (34'(recip_o) + 34'd1) * 34'(fn_q) > Numerator)
  else $error("hx_rot_recip: %0d is not floor(2^31 / %0d)", recip_o, fn_q);

  a_normalized :
  assert property (@(posedge clk) disable iff (!rst_ni) done_o && !zero_o |-> fn_q[NormWidth-1])
  else $error("hx_rot_recip: fn %0h not normalized", fn_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
