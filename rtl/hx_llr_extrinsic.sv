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
  localparam int unsigned TotalWidth = MetricWidth + 2;  // M1 - M0 - 16 L_A + 8, signed
  localparam int unsigned ScaledWidth = TotalWidth - RoundShift;

  // The prior comes off the unsaturated difference, so a bit with a strong
  // prior keeps its channel evidence.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // the rounding shift drops the low bits
    logic signed [ TotalWidth-1:0] total;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [ScaledWidth-1:0] scaled;
    for (int unsigned position = 0; position < Positions; position++) begin
      total = TotalWidth'($signed(min1_i[position])) - TotalWidth'($signed(min0_i[position])) - (
          TotalWidth'(la_i[position]) <<< RoundShift) + $signed(TotalWidth'(1 << (RoundShift - 1)));
      scaled = total[TotalWidth-1:RoundShift];
      if (scaled > $signed(ScaledWidth'(LlrMax))) begin
        llr_o[position] = hx_llr_t'(LlrMax);
      end else if (scaled < -$signed(ScaledWidth'(LlrMax))) begin
        llr_o[position] = -hx_llr_t'(LlrMax);
      end else begin
        llr_o[position] = scaled[LlrWidth-1:0];
      end
    end
  end

endmodule
