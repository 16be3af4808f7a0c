// Two-stage unsigned multiplier with an addend, from four half-width partial products.
module hx_qr_gparam_mul #(
    parameter int unsigned AWidth   = 24,
    parameter int unsigned BWidth   = 21,
    parameter int unsigned SumWidth = AWidth + BWidth + 1
) (
    input  logic                clk,
    input  logic [  AWidth-1:0] a_i,
    input  logic [  BWidth-1:0] b_i,
    input  logic [SumWidth-1:0] addend_i,
    output logic [SumWidth-1:0] sum_o      // a * b + addend, two cycles after the inputs
);

  localparam int unsigned ALow = AWidth / 2;
  localparam int unsigned BLow = BWidth / 2;
  localparam int unsigned AHigh = AWidth - ALow;
  localparam int unsigned BHigh = BWidth - BLow;

  // PARTIAL PRODUCTS
  logic [AHigh+BHigh-1:0] high_high_q;
  logic [AHigh+BLow-1:0] high_low_q;
  logic [ALow+BHigh-1:0] low_high_q;
  logic [ALow+BLow-1:0] low_low_q;
  logic [SumWidth-1:0] addend_q;

  always_ff @(posedge clk) begin
    high_high_q <= a_i[AWidth-1:ALow] * b_i[BWidth-1:BLow];
    high_low_q  <= a_i[AWidth-1:ALow] * b_i[BLow-1:0];
    low_high_q  <= a_i[ALow-1:0] * b_i[BWidth-1:BLow];
    low_low_q   <= a_i[ALow-1:0] * b_i[BLow-1:0];
    addend_q    <= addend_i;
  end

  // SUM
  always_ff @(posedge clk) begin
    sum_o <= (SumWidth'(high_high_q) << (ALow + BLow)) + (SumWidth'(high_low_q) << ALow)
        + (SumWidth'(low_high_q) << BLow) + SumWidth'(low_low_q) + addend_q;
  end

endmodule
