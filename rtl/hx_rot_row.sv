// Complex dot product of one Q1^H row with one received vector, two register stages deep.
module hx_rot_row
  import hx_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  tag_t                         in_tag_i,
    input  hx_cplx16_t [MaxAntennas-1:0] q_i,
    input  hx_cplx16_t [MaxAntennas-1:0] y_i,
    output logic                         out_valid_o,
    output tag_t                         out_tag_o,
    output hx_res_t                      out_re_o,
    output hx_res_t                      out_im_o
);

  localparam int unsigned ProdWidth = 2 * SampleWidth;
  localparam int unsigned PartWidth = ProdWidth + 2;  // four products
  localparam int unsigned SumWidth = ProdWidth + 4;  // sixteen products
  localparam int unsigned Shift = QFrac + SampleFrac - ResFrac;
  localparam int unsigned RoundedWidth = SumWidth - Shift;
  localparam int unsigned Parts = MaxAntennas / 2;
  localparam logic signed [SumWidth-1:0] RoundBias = SumWidth'(1) <<< (Shift - 1);
  localparam logic signed [RoundedWidth-1:0] ResMax = RoundedWidth'((1 << (ResWidth - 1)) - 1);
  localparam logic signed [RoundedWidth-1:0] ResMin = -RoundedWidth'(1 << (ResWidth - 1));

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;

  typedef struct packed {
    prod_t ii;
    prod_t qq;
    prod_t iq;
    prod_t qi;
  } prods_t;

  // PRODUCTS
  prods_t [MaxAntennas-1:0] prod_d;
  prods_t [MaxAntennas-1:0] prod_q;
  logic prod_valid_q;
  tag_t prod_tag_q;

  always_comb begin
    for (int a = 0; a < MaxAntennas; a++) begin
      prod_d[a].ii = prod_t'(q_i[a].i) * prod_t'(y_i[a].i);
      prod_d[a].qq = prod_t'(q_i[a].q) * prod_t'(y_i[a].q);
      prod_d[a].iq = prod_t'(q_i[a].i) * prod_t'(y_i[a].q);
      prod_d[a].qi = prod_t'(q_i[a].q) * prod_t'(y_i[a].i);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      prod_q <= prod_d;
      prod_tag_q <= in_tag_i;
    end
  end

  // PARTIAL SUMS
  part_t [Parts-1:0] part_re_d;
  part_t [Parts-1:0] part_im_d;
  part_t [Parts-1:0] part_re_q;
  part_t [Parts-1:0] part_im_q;
  logic part_valid_q;
  tag_t part_tag_q;

  always_comb begin
    for (int k = 0; k < Parts; k++) begin
      part_re_d[k] = part_t'(prod_q[2*k].ii) - part_t'(prod_q[2*k].qq)
          + part_t'(prod_q[2*k+1].ii) - part_t'(prod_q[2*k+1].qq);
      part_im_d[k] = part_t'(prod_q[2*k].iq) + part_t'(prod_q[2*k].qi)
          + part_t'(prod_q[2*k+1].iq) + part_t'(prod_q[2*k+1].qi);
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      part_re_q  <= part_re_d;
      part_im_q  <= part_im_d;
      part_tag_q <= prod_tag_q;
    end
  end

  // ROUND AND SATURATE
  function automatic hx_res_t round_saturate(input part_t [Parts-1:0] parts);
    sum_t sum;
    rounded_t rounded;
    sum = RoundBias;
    for (int k = 0; k < Parts; k++) begin
      sum = sum + sum_t'(parts[k]);
    end
    rounded = sum[SumWidth-1:Shift];
    if (rounded > ResMax) begin
      return ResMax[ResWidth-1:0];
    end else if (rounded < ResMin) begin
      return ResMin[ResWidth-1:0];
    end
    return rounded[ResWidth-1:0];
  endfunction

  // The caller registers the result, which is the third stage.
  assign out_re_o    = round_saturate(part_re_q);
  assign out_im_o    = round_saturate(part_im_q);
  assign out_tag_o   = part_tag_q;
  assign out_valid_o = part_valid_q;

  // VALID PIPE
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= in_valid_i;
      part_valid_q <= prod_valid_q;
    end
  end

endmodule
