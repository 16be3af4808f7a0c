// Two-stage signed multiplier from four partial products of at most 17x17 bits.
module hx_qr_mul #(
    parameter int unsigned AWidth = 24,
    parameter int unsigned BWidth = 24,
    localparam int unsigned ProdWidth = AWidth + BWidth
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic signed [   AWidth-1:0] a_i,
    input  logic signed [   BWidth-1:0] b_i,
    output logic                        valid_o,
    output logic signed [ProdWidth-1:0] prod_o
);

  localparam int unsigned ALow = AWidth / 2;
  localparam int unsigned BLow = BWidth / 2;
  localparam int unsigned AHigh = AWidth - ALow;
  localparam int unsigned BHigh = BWidth - BLow;

  // PARTIAL PRODUCTS
  logic signed [AHigh-1:0] a_high;
  logic signed [BHigh-1:0] b_high;
  logic signed [ALow:0] a_low;  // zero-extended low half
  logic signed [BLow:0] b_low;

  assign a_high = a_i[AWidth-1:ALow];
  assign b_high = b_i[BWidth-1:BLow];
  assign a_low  = $signed({1'b0, a_i[ALow-1:0]});
  assign b_low  = $signed({1'b0, b_i[BLow-1:0]});

  logic signed [AHigh+BHigh-1:0] high_high_q;
  logic signed [AHigh+BLow:0] high_low_q;
  logic signed [ALow+BHigh:0] low_high_q;
  logic signed [ALow+BLow+1:0] low_low_q;
  logic valid_q;

  always_ff @(posedge clk) begin
    if (valid_i) begin
      high_high_q <= a_high * b_high;
      high_low_q  <= a_high * b_low;
      low_high_q  <= a_low * b_high;
      low_low_q   <= a_low * b_low;
    end
  end

  // SUM
  logic signed [ProdWidth-1:0] sum;

  assign sum = (ProdWidth'(high_high_q) <<< (ALow + BLow)) + (ProdWidth'(high_low_q) <<< ALow)
      + (ProdWidth'(low_high_q) <<< BLow) + ProdWidth'(low_low_q);

  always_ff @(posedge clk) begin
    if (valid_q) begin
      prod_o <= sum;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= valid_i;
      valid_o <= valid_q;
    end
  end

endmodule
