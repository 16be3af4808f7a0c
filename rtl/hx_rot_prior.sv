// Conversion of one detection column's a priori LLRs into PED weights, beside the row pipeline.
module hx_rot_prior
  import hx_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_ni,
    input  logic                 load_i,       // stage registers may load, a superset of valid
    input  logic                 in_valid_i,
    input  logic                 enable_i,     // the row's slot carries priors
    input  hx_la_t               la_i,         // one vector's a priori LLRs in output order
    input  logic          [ 5:0] offset_i,     // first LLR of the column, in pairs
    input  logic          [ 2:0] bits_i,       // label bits per axis, 1 to 5
    input  logic                 zero_i,
    input  logic          [ 4:0] exponent_i,
    input  logic          [16:0] recip_i,
    output logic                 out_valid_o,
    output hx_prior_lvl_t        out_re_o,     // axis 0, I bits
    output hx_prior_lvl_t        out_im_o      // axis 1, Q bits
);

  localparam int unsigned Axes = 2;
  localparam int unsigned Window = Axes * MaxLevelBits;
  localparam int unsigned Pairs = MaxBits / 2;
  localparam int unsigned WindowPairs = 8;  // five used, padded to a power of two
  localparam int unsigned MagWidth = LlrWidth - 1;
  localparam int unsigned ProductWidth = 23;  // 127 * 2^16 is below 2^23
  localparam int unsigned Guard = 13;  // twelve bits of 2^12 and one rounding bit
  localparam int unsigned ShiftedWidth = ProductWidth + Guard;
  localparam hx_ped_t PedMax = '1;

  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [ShiftedWidth-1:0] shifted_t;

  // COLUMN SELECT
  // The window starts at an even LLR, because every column and every vector holds an even count.
  logic [Pairs-1:0][2*LlrWidth-1:0] la_pairs;
  logic [WindowPairs-1:0][2*LlrWidth-1:0] window;
  hx_llr_t [Axes-1:0][MaxLevelBits-1:0] picked;

  assign la_pairs = la_i;

  always_comb begin
    for (int j = 0; j < WindowPairs; j++) begin
      window[j] = '0;
      if (j < Window / 2 && 32'(offset_i) + 32'(j) < Pairs) begin
        window[j] = la_pairs[32'(offset_i)+32'(j)];
      end
    end
  end

  function automatic hx_llr_t window_byte(input logic [WindowPairs-1:0][2*LlrWidth-1:0] pairs,
                                          input logic [3:0] index);
    return index[0] ? pairs[index[3:1]][2*LlrWidth-1-:LlrWidth] : pairs[index[3:1]][LlrWidth-1:0];
  endfunction

  always_comb begin
    for (int t = 0; t < MaxLevelBits; t++) begin
      picked[0][t] = '0;
      picked[1][t] = '0;
      if (3'(t) < bits_i) begin
        picked[0][t] = window_byte(window, 4'(t));
        picked[1][t] = window_byte(window, 4'(bits_i) + 4'(t));
      end
    end
  end

  // MAGNITUDES
  mag_t [Axes-1:0][MaxLevelBits-1:0] mag_q;
  logic [Axes-1:0][MaxLevelBits-1:0] neg_q;
  logic zero_q;
  logic [4:0] exponent_q;
  logic [16:0] recip_q;
  logic mag_valid_q;

  always_ff @(posedge clk) begin
    if (load_i) begin
      for (int a = 0; a < Axes; a++) begin
        for (int t = 0; t < MaxLevelBits; t++) begin
          mag_q[a][t] <= '0;
          neg_q[a][t] <= 1'b0;
          if (enable_i) begin
            mag_q[a][t] <= picked[a][t][LlrWidth-1] ? mag_t'(-picked[a][t]) : mag_t'(picked[a][t]);
            neg_q[a][t] <= picked[a][t][LlrWidth-1];
          end
        end
      end
      zero_q     <= zero_i;
      exponent_q <= exponent_i;
      recip_q    <= recip_i;
    end
  end

  // PRODUCTS
  product_t [Axes-1:0][MaxLevelBits-1:0] product_q;
  logic [Axes-1:0][MaxLevelBits-1:0] saturate_q;
  logic [Axes-1:0][MaxLevelBits-1:0] product_neg_q;
  logic [4:0] product_exponent_q;
  logic product_valid_q;

  always_ff @(posedge clk) begin
    if (mag_valid_q) begin
      for (int a = 0; a < Axes; a++) begin
        for (int t = 0; t < MaxLevelBits; t++) begin
          product_q[a][t]  <= product_t'(mag_q[a][t]) * product_t'(recip_q);
          saturate_q[a][t] <= zero_q && mag_q[a][t] != '0;
        end
      end
      product_neg_q      <= neg_q;
      product_exponent_q <= exponent_q;
    end
  end

  // SCALE, ROUND AND SATURATE
  // w = x * 2^(12-e) rounded half up: x is shifted up by 13 and down by e, which keeps one
  // bit below the weight's point, and that bit is then rounded in.
  function automatic hx_ped_t weight(input product_t product, input logic saturate,
                                     input logic [4:0] exponent);
    shifted_t shifted;
    shifted_t rounded;
    shifted = {product, Guard'(0)} >> exponent;
    rounded = (shifted + 1'b1) >> 1;
    if (saturate || rounded > shifted_t'(PedMax)) begin
      return PedMax;
    end
    return hx_ped_t'(rounded);
  endfunction

  always_comb begin
    out_re_o = '0;
    out_im_o = '0;
    for (int t = 0; t < MaxLevelBits; t++) begin
      out_re_o.weight[t] = weight(product_q[0][t], saturate_q[0][t], product_exponent_q);
      out_im_o.weight[t] = weight(product_q[1][t], saturate_q[1][t], product_exponent_q);
    end
    out_re_o.neg = product_neg_q[0];
    out_im_o.neg = product_neg_q[1];
  end

  assign out_valid_o = product_valid_q;

  // VALID PIPE
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q     <= 1'b0;
      product_valid_q <= 1'b0;
    end else begin
      mag_valid_q     <= in_valid_i;
      product_valid_q <= mag_valid_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_load_covers_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) in_valid_i |-> load_i)
  else $error("hx_rot_prior: row issued while the stage registers hold");

  a_column_in_vector :
  assert property (@(posedge clk) disable iff (!rst_ni)
      in_valid_i && enable_i |-> bits_i >= 3'd1 && bits_i <= 3'(MaxLevelBits)
      && 32'(offset_i) * 2 + 2 * 32'(bits_i) <= MaxBits)
  else $error("hx_rot_prior: column at pair %0d with %0d bits", offset_i, bits_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
