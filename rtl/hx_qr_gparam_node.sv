// Reciprocal square root and partial norm of one node of the rotation tree.
module hx_qr_gparam_node
  import hx_qr_pkg::*;
#(
    parameter  int unsigned NormWidth      = 2 * WordWidth + 4,
    localparam int unsigned HalfShiftWidth = $clog2((NormWidth + 1) / 2)
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic  [     NormWidth-1:0] norm_i,     // N, 2^-32 units
    output logic                       nonzero_o,  // five cycles after norm_i
    output logic  [        YWidth-1:0] y_o,        // five cycles after norm_i
    output logic  [HalfShiftWidth-1:0] e_half_o,   // five cycles after norm_i
    output word_t                      pn_o        // seven cycles after norm_i
);

  localparam int unsigned ScaledWidth = (NormWidth - 1) / 2 + 3;  // 2N >> e/2
  localparam int unsigned ClampWidth = 25;  // rnd(N, e/2) saturated to 26 signed bits
  localparam int unsigned AlignStages = 3;
  localparam int unsigned PnShift = 20;
  localparam int unsigned PnSumWidth = ClampWidth + YWidth + 1;
  localparam logic [ClampWidth-1:0] ClampMax = '1;
  localparam word_t PnMax = word_t'({1'b0, {(WordWidth - 1) {1'b1}}});

  // RECIPROCAL SQUARE ROOT
  // A zero norm reaches the table's default arm and leaves as y = 0, e = 0.
  hx_qr_rsqrt #(
      .InWidth(NormWidth)
  ) u_rsqrt (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .d_i     (norm_i),
      .y_o     (y_o),
      .e_half_o(e_half_o)
  );

  // NORM SCALING
  logic [NormWidth:0] norm_pad;
  logic [HalfShiftWidth-1:0] lead_pair;

  assign norm_pad = {1'b0, norm_i};

  always_comb begin
    lead_pair = '0;
    for (int unsigned b = 0; b < (NormWidth + 1) / 2; b++) begin
      if (|norm_pad[2*b+:2]) begin
        lead_pair = HalfShiftWidth'(b);
      end
    end
  end

  logic [ScaledWidth-1:0] scaled_q;
  logic nonzero_q;

  always_ff @(posedge clk) begin
    scaled_q  <= ScaledWidth'({norm_i, 1'b0} >> lead_pair);
    nonzero_q <= |norm_i;
  end

  // rnd(N, e/2) is (2N >> e/2 + 1) >> 1, which also holds for e = 0
  logic [ ScaledWidth:0] rounded;
  logic [ClampWidth-1:0] clamped_q;

  assign rounded = ({1'b0, scaled_q} + (ScaledWidth + 1)'(1)) >> 1;

  always_ff @(posedge clk) begin
    if (rounded > (ScaledWidth + 1)'(ClampMax)) begin
      clamped_q <= ClampMax;
    end else begin
      clamped_q <= ClampWidth'(rounded);
    end
  end

  // ALIGN WITH THE MANTISSA
  logic [AlignStages-1:0][ClampWidth-1:0] clamped_pipe_q;
  logic [AlignStages:0] nonzero_pipe_q;

  always_ff @(posedge clk) begin
    nonzero_pipe_q <= {nonzero_pipe_q[AlignStages-1:0], nonzero_q};
    clamped_pipe_q <= {clamped_pipe_q[AlignStages-2:0], clamped_q};
  end

  assign nonzero_o = nonzero_pipe_q[AlignStages];

  // PARTIAL NORM
  logic [PnSumWidth-1:0] pn_sum;

  hx_qr_gparam_mul #(
      .AWidth  (ClampWidth),
      .BWidth  (YWidth),
      .SumWidth(PnSumWidth)
  ) u_pn_mul (
      .clk     (clk),
      .a_i     (clamped_pipe_q[AlignStages-1]),
      .b_i     (y_o),
      .addend_i(PnSumWidth'(1) << (PnShift - 1)),
      .sum_o   (pn_sum)
  );

  always_comb begin
    if (|pn_sum[PnSumWidth-1:PnShift+WordWidth-1]) begin
      pn_o = PnMax;
    end else begin
      pn_o = word_t'(pn_sum[PnShift+:WordWidth-1]);
    end
  end

  logic unused_round;
  assign unused_round = ^pn_sum[PnShift-1:0];

endmodule
