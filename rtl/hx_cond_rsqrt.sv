// Four-stage reciprocal square root of a mantissa and exponent, by seed table and one Newton step.
module hx_cond_rsqrt
  import hx_cond_pkg::*;
#(
    parameter int unsigned XWidth = 36
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic  [XWidth-1:0] x_i,      // x > 0
    input  exp_t               e_i,      // value x * 2^e
    output logic               valid_o,
    output seed_t              y_o,      // (x * 2^e)^(-1/2) = y * 2^(-17-q)
    output exp_t               q_o
);

  localparam int unsigned NormWidth = 18;
  localparam int unsigned TableWidth = 19;
  localparam int unsigned ProdWidth = NormWidth + TableWidth;
  localparam int unsigned DiffWidth = 21;
  localparam logic signed [DiffWidth-1:0] Three = DiffWidth'(3 << 17);
  localparam logic [SeedWidth-1:0] SeedMax = '1;

  // NORMALISE TO AN EVEN EXPONENT
  logic [6:0] msb;
  exp_t even_shift;
  logic [NormWidth-1:0] norm;
  exp_t half;

  always_comb begin
    msb = lead(WideWidth'(x_i));
    even_shift = exp_t'($signed({3'b000, msb})) - 10'sd17;
    if ((even_shift[0] ^ e_i[0]) != 1'b0) begin
      even_shift = even_shift + 10'sd1;
    end
    norm = NormWidth'(shift(wide_t'(x_i), -even_shift));
    half = (10'sd18 + even_shift + e_i) >>> 1;
  end

  logic [ SeedWidth-1:0] seed;
  logic [TableWidth-1:0] square;

  hx_cond_seed u_seed (
      .index (norm[NormWidth-1-:6]),
      .seed  (seed),
      .square(square)
  );

  logic [3:0] valid_q;
  logic [NormWidth-1:0] norm1_q;
  seed_t seed1_q;
  logic [TableWidth-1:0] square1_q;
  exp_t half1_q;

  always_ff @(posedge clk) begin
    norm1_q   <= norm;
    seed1_q   <= seed;
    square1_q <= square;
    half1_q   <= half;
  end

  // NEWTON PRODUCT
  logic [DiffWidth-1:0] t2_q;
  seed_t seed2_q;
  exp_t half2_q;
  logic [ProdWidth-1:0] t2_full;

  assign t2_full = norm1_q * square1_q;

  always_ff @(posedge clk) begin
    t2_q    <= DiffWidth'(t2_full >> 18);
    seed2_q <= seed1_q;
    half2_q <= half1_q;
  end

  // NEWTON DIFFERENCE
  // t2 stays near 2^17 for any seed of the table, so 3 * 2^17 - t2 is positive and fits 19 bits.
  localparam int unsigned FactorWidth = 19;
  logic signed [DiffWidth-1:0] difference;
  logic [FactorWidth-1:0] t3_q;
  seed_t seed3_q;
  exp_t half3_q;

  assign difference = Three - $signed(t2_q);

  always_ff @(posedge clk) begin
    t3_q    <= FactorWidth'(difference);
    seed3_q <= seed2_q;
    half3_q <= half2_q;
  end

  // NEWTON RESULT
  logic [SeedWidth+FactorWidth-1:0] y_full;
  logic [SeedWidth:0] y_shifted;

  assign y_full = seed3_q * t3_q;
  assign y_shifted = (SeedWidth + 1)'(y_full >> 18);

  always_ff @(posedge clk) begin
    y_o <= y_shifted[SeedWidth] ? SeedMax : y_shifted[SeedWidth-1:0];
    q_o <= half3_q;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
    end
  end

  assign valid_o = valid_q[3];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_positive :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i |-> x_i != '0)
  else $error("hx_cond_rsqrt: zero input");

  a_seed_range :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i |-> norm[NormWidth-1-:2] != 2'b00)
  else $error("hx_cond_rsqrt: normalised input below range");

  a_difference_positive :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_q[1] |-> !difference[DiffWidth-1] && (difference < (1 <<< FactorWidth)))
  else $error("hx_cond_rsqrt: Newton difference negative");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
