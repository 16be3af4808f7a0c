// One exact sum of the Givens array rounded by its node's shift and scaled by the node's mantissa.
module hx_qr_grot_scale
  import hx_qr_pkg::*;
#(
    parameter  int unsigned SumWidth   = 53,
    localparam int unsigned ShiftWidth = ExpWidth - 1,
    localparam int unsigned RoundWidth = 26
) (
    input  logic                         clk,
    input  logic        [           3:0] enable_i,   // stages R1, R2, Y1 and Y2
    input  logic signed [  SumWidth-1:0] sum_i,      // stage R1
    input  logic        [ShiftWidth-1:0] shift_i,    // e/2, stage R1
    input  logic        [    YWidth-1:0] y_i,        // stage Y1
    input  logic                         nonzero_i,  // stage Y2
    input  word_t                        pass_i,     // stage Y2
    output word_t                        value_o     // registered at the end of Y2
);

  localparam int unsigned ShiftedWidth = SumWidth + 1;
  localparam int unsigned MantHigh = YWidth / 2;
  localparam int unsigned MantLow = YWidth - MantHigh;
  localparam int unsigned ValueLow = RoundWidth / 2;
  localparam int unsigned ValueHigh = RoundWidth - ValueLow;
  localparam int unsigned ProdWidth = RoundWidth + YWidth + 1;
  localparam int unsigned MantShift = 20;

  localparam int unsigned LowWidth = RoundWidth + 2;
  localparam logic signed [ShiftedWidth-1:0] ShiftedMax = ShiftedWidth'(2 ** RoundWidth - 2);
  localparam logic signed [ShiftedWidth-1:0] ShiftedMin = -ShiftedWidth'(2 ** RoundWidth + 1);
  localparam logic signed [RoundWidth-1:0] RoundMax = RoundWidth'(2 ** (RoundWidth - 1) - 1);
  localparam logic signed [RoundWidth-1:0] RoundMin = -RoundWidth'(2 ** (RoundWidth - 1));
  localparam logic signed [ProdWidth-1:0] WordMax = ProdWidth'(2 ** (WordWidth - 1) - 1);
  localparam logic signed [ProdWidth-1:0] WordMin = -ProdWidth'(2 ** (WordWidth - 1));

  // R1: SHIFT
  // rnd(x, s) is formed as ((2x >>> s) + 1) >>> 1, which also holds for s = 0.
  logic signed [ShiftedWidth-1:0] doubled;
  logic signed [ShiftedWidth-1:0] shifted_q;

  assign doubled = {sum_i, 1'b0};

  always_ff @(posedge clk) begin
    if (enable_i[0]) begin
      shifted_q <= doubled >>> shift_i;
    end
  end

  // R2: ROUND AND SATURATE
  // The bounds are compared on the shifted value, so that only the low bits that can pass the
  // saturation go through the increment.
  logic signed [  LowWidth-1:0] shifted_low;
  logic signed [RoundWidth-1:0] rounded_low;
  logic signed [RoundWidth-1:0] value_q;

  assign shifted_low = shifted_q[LowWidth-1:0];
  assign rounded_low = RoundWidth'((shifted_low + LowWidth'(1)) >>> 1);

  always_ff @(posedge clk) begin
    if (enable_i[1]) begin
      if (shifted_q > ShiftedMax) begin
        value_q <= RoundMax;
      end else if (shifted_q < ShiftedMin) begin
        value_q <= RoundMin;
      end else begin
        value_q <= rounded_low;
      end
    end
  end

  // Y1: PARTIAL PRODUCTS
  logic signed [ValueHigh-1:0] value_high;
  logic signed [ValueLow:0] value_low;  // zero-extended
  logic signed [MantHigh:0] mant_high;  // zero-extended
  logic signed [MantLow:0] mant_low;  // zero-extended

  assign value_high = value_q[RoundWidth-1:ValueLow];
  assign value_low  = $signed({1'b0, value_q[ValueLow-1:0]});
  assign mant_high  = $signed({1'b0, y_i[YWidth-1:MantLow]});
  assign mant_low   = $signed({1'b0, y_i[MantLow-1:0]});

  logic signed [ ValueHigh+MantHigh:0] high_high_q;
  logic signed [  ValueHigh+MantLow:0] high_low_q;
  logic signed [ValueLow+MantHigh+1:0] low_high_q;
  logic signed [ ValueLow+MantLow+1:0] low_low_q;

  always_ff @(posedge clk) begin
    if (enable_i[2]) begin
      high_high_q <= value_high * mant_high;
      high_low_q  <= value_high * mant_low;
      low_high_q  <= value_low * mant_high;
      low_low_q   <= value_low * mant_low;
    end
  end

  // Y2: SUM, ROUND AND SATURATE
  logic signed [ProdWidth-1:0] product;
  logic signed [ProdWidth-1:0] scaled;

  assign product = (ProdWidth'(high_high_q) <<< (ValueLow + MantLow))
      + (ProdWidth'(high_low_q) <<< ValueLow) + (ProdWidth'(low_high_q) <<< MantLow)
      + ProdWidth'(low_low_q) + (ProdWidth'(1) <<< (MantShift - 1));
  assign scaled = product >>> MantShift;

  always_ff @(posedge clk) begin
    if (enable_i[3]) begin
      if (!nonzero_i) begin
        value_o <= pass_i;
      end else if (scaled > WordMax) begin
        value_o <= WordWidth'(WordMax);
      end else if (scaled < WordMin) begin
        value_o <= WordWidth'(WordMin);
      end else begin
        value_o <= WordWidth'(scaled);
      end
    end
  end

endmodule
