// Extrinsic LLR of every output position: the minima difference less the prior, saturated once.
module hx_llr_extrinsic
  import hx_pkg::*;
#(
    localparam int unsigned Positions   = MaxBits,
    localparam int unsigned MetricWidth = 21
) (
    input  logic    [Positions-1:0][MetricWidth-1:0] min0_i,
    input  logic    [Positions-1:0][MetricWidth-1:0] min1_i,
    input  hx_la_t                                   la_i,
    output hx_llr_t [Positions-1:0]                  llr_o
);

  localparam int unsigned RoundShift = 4;
  localparam int unsigned LlrMax = 127;
  localparam int unsigned TotalWidth = MetricWidth + 2;  // M1 - M0 - 16 L_A, signed
  localparam int unsigned ScaledWidth = TotalWidth - RoundShift;

  // The prior comes off the unsaturated difference, so a bit with a strong
  // prior keeps its channel evidence. The magnitude is rounded as the a
  // posteriori LLR is, half away from zero, so zero priors give that LLR.
  always_comb begin
    logic signed [TotalWidth-1:0] total;
    logic [TotalWidth-1:0] magnitude;
    // verilator lint_off UNUSEDSIGNAL
    // the rounding shift drops the low bits
    logic [TotalWidth-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    logic [ScaledWidth-1:0] scaled;
    logic [LlrWidth-1:0] clipped;
    for (int unsigned position = 0; position < Positions; position++) begin
      total = TotalWidth'($signed(min1_i[position])) - TotalWidth'($signed(min0_i[position])) - (
          TotalWidth'(la_i[position]) <<< RoundShift);
      magnitude = total[TotalWidth-1] ? TotalWidth'(-total) : TotalWidth'(total);
      rounded = magnitude + TotalWidth'(1 << (RoundShift - 1));
      scaled = rounded[TotalWidth-1:RoundShift];
      clipped = (scaled > ScaledWidth'(LlrMax)) ? LlrWidth'(LlrMax) : scaled[LlrWidth-1:0];
      llr_o[position] = total[TotalWidth-1] ? -hx_llr_t'(clipped) : hx_llr_t'(clipped);
    end
  end

endmodule
