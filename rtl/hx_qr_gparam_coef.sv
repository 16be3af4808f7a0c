// Rotation coefficients of one node above the leaves from the norm mantissas of its halves.
module hx_qr_gparam_coef
  import hx_qr_pkg::*;
#(
    parameter  int unsigned PmWidth    = 20,
    localparam int unsigned BaseShift  = 22,
    localparam int unsigned ExtraMax   = PmWidth + YWidth + 1 - BaseShift,
    localparam int unsigned ExtraWidth = $clog2(ExtraMax + 1)
) (
    input  logic                   clk,
    input  logic                   nonzero_i,
    input  logic  [    YWidth-1:0] y_i,
    input  logic  [ExtraWidth-1:0] cs_extra_i,  // (e[v] - e[L]) / 2 capped at ExtraMax
    input  logic  [ExtraWidth-1:0] sn_extra_i,  // (e[v] - e[R]) / 2 capped at ExtraMax
    input  logic  [   PmWidth-1:0] pm_lower_i,  // pm of the lower half
    input  logic  [   PmWidth-1:0] pm_upper_i,  // pm of the upper half
    output coef_t                  coef_o       // three cycles after the inputs
);

  localparam int unsigned SumWidth = PmWidth + YWidth + 1;
  localparam int unsigned BaseWidth = SumWidth - BaseShift;
  localparam logic [CoefWidth-1:0] CoefMax = '1;
  localparam logic [CoefWidth-1:0] CoefOne = CoefWidth'(1) << (CoefWidth - 1);

  // ROUNDING ADDENDS
  logic [SumWidth-1:0] cs_addend;
  logic [SumWidth-1:0] sn_addend;

  assign cs_addend = SumWidth'(1) << (BaseShift - 1 + int'(cs_extra_i));
  assign sn_addend = SumWidth'(1) << (BaseShift - 1 + int'(sn_extra_i));

  // PRODUCTS
  logic [SumWidth-1:0] cs_sum;
  logic [SumWidth-1:0] sn_sum;

  hx_qr_gparam_mul #(
      .AWidth  (PmWidth),
      .BWidth  (YWidth),
      .SumWidth(SumWidth)
  ) u_cs_mul (
      .clk     (clk),
      .a_i     (pm_lower_i),
      .b_i     (y_i),
      .addend_i(cs_addend),
      .sum_o   (cs_sum)
  );

  hx_qr_gparam_mul #(
      .AWidth  (PmWidth),
      .BWidth  (YWidth),
      .SumWidth(SumWidth)
  ) u_sn_mul (
      .clk     (clk),
      .a_i     (pm_upper_i),
      .b_i     (y_i),
      .addend_i(sn_addend),
      .sum_o   (sn_sum)
  );

  logic [1:0][ExtraWidth-1:0] cs_extra_pipe_q;
  logic [1:0][ExtraWidth-1:0] sn_extra_pipe_q;
  logic [1:0] nonzero_pipe_q;

  always_ff @(posedge clk) begin
    nonzero_pipe_q  <= {nonzero_pipe_q[0], nonzero_i};
    cs_extra_pipe_q <= {cs_extra_pipe_q[0], cs_extra_i};
    sn_extra_pipe_q <= {sn_extra_pipe_q[0], sn_extra_i};
  end

  // ROUND AND SATURATE
  // The shift is 22 + extra, and the 22 bits below the rounding point are dropped first.
  logic [BaseWidth-1:0] cs_shifted;
  logic [BaseWidth-1:0] sn_shifted;

  assign cs_shifted = cs_sum[SumWidth-1:BaseShift] >> cs_extra_pipe_q[1];
  assign sn_shifted = sn_sum[SumWidth-1:BaseShift] >> sn_extra_pipe_q[1];

  always_ff @(posedge clk) begin
    if (!nonzero_pipe_q[1]) begin
      coef_o.cs <= CoefOne;
      coef_o.sn <= '0;
    end else begin
      coef_o.cs <= (|cs_shifted[BaseWidth-1:CoefWidth]) ? CoefMax : cs_shifted[CoefWidth-1:0];
      coef_o.sn <= (|sn_shifted[BaseWidth-1:CoefWidth]) ? CoefMax : sn_shifted[CoefWidth-1:0];
    end
  end

  logic unused_low;
  assign unused_low = ^{cs_sum[BaseShift-1:0], sn_sum[BaseShift-1:0]};

endmodule
