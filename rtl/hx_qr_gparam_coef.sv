// Rotation coefficients of one node above the leaves from the partial norms of its halves.
module hx_qr_gparam_coef
  import hx_qr_pkg::*;
#(
    parameter int unsigned HalfShiftWidth = 5
) (
    input  logic                       clk,
    input  logic                       nonzero_i,
    input  logic  [        YWidth-1:0] y_i,
    input  logic  [HalfShiftWidth-1:0] e_half_i,
    input  word_t                      pn_lower_i,  // pn of the lower half
    input  word_t                      pn_upper_i,  // pn of the upper half
    output coef_t                      coef_o       // three cycles after the inputs
);

  localparam int unsigned PnWidth = WordWidth - 1;  // partial norms are never negative
  localparam int unsigned SumWidth = PnWidth + YWidth + 1;
  localparam int unsigned ShiftWidth = HalfShiftWidth + 1;
  localparam logic [ShiftWidth-1:0] BaseShift = ShiftWidth'(4);
  localparam logic [CoefWidth-1:0] CoefMax = '1;
  localparam logic [CoefWidth-1:0] CoefOne = CoefWidth'(1) << (CoefWidth - 1);

  // ROUNDING ADDEND
  logic [SumWidth-1:0] addend;

  assign addend = SumWidth'(1) << (BaseShift - ShiftWidth'(1) + ShiftWidth'(e_half_i));

  // PRODUCTS
  logic [SumWidth-1:0] cs_sum;
  logic [SumWidth-1:0] sn_sum;

  hx_qr_gparam_mul #(
      .AWidth  (PnWidth),
      .BWidth  (YWidth),
      .SumWidth(SumWidth)
  ) u_cs_mul (
      .clk     (clk),
      .a_i     (pn_lower_i[PnWidth-1:0]),
      .b_i     (y_i),
      .addend_i(addend),
      .sum_o   (cs_sum)
  );

  hx_qr_gparam_mul #(
      .AWidth  (PnWidth),
      .BWidth  (YWidth),
      .SumWidth(SumWidth)
  ) u_sn_mul (
      .clk     (clk),
      .a_i     (pn_upper_i[PnWidth-1:0]),
      .b_i     (y_i),
      .addend_i(addend),
      .sum_o   (sn_sum)
  );

  logic [1:0][HalfShiftWidth-1:0] e_half_pipe_q;
  logic [1:0] nonzero_pipe_q;

  always_ff @(posedge clk) begin
    nonzero_pipe_q <= {nonzero_pipe_q[0], nonzero_i};
    e_half_pipe_q  <= {e_half_pipe_q[0], e_half_i};
  end

  // ROUND AND SATURATE
  logic [SumWidth-1:0] cs_shifted;
  logic [SumWidth-1:0] sn_shifted;

  assign cs_shifted = cs_sum >> (BaseShift + ShiftWidth'(e_half_pipe_q[1]));
  assign sn_shifted = sn_sum >> (BaseShift + ShiftWidth'(e_half_pipe_q[1]));

  always_ff @(posedge clk) begin
    if (!nonzero_pipe_q[1]) begin
      coef_o.cs <= CoefOne;
      coef_o.sn <= '0;
    end else begin
      coef_o.cs <= (|cs_shifted[SumWidth-1:CoefWidth]) ? CoefMax : cs_shifted[CoefWidth-1:0];
      coef_o.sn <= (|sn_shifted[SumWidth-1:CoefWidth]) ? CoefMax : sn_shifted[CoefWidth-1:0];
    end
  end

  logic unused_sign;
  assign unused_sign = pn_lower_i[WordWidth-1] ^ pn_upper_i[WordWidth-1];

endmodule
