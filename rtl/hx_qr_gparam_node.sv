// Reciprocal square root and norm mantissa of one node of the rotation tree.
module hx_qr_gparam_node
  import hx_qr_pkg::*;
#(
    parameter  int unsigned NormWidth      = 2 * WordWidth + 4,
    parameter  int unsigned PmWidth        = 20,
    parameter  bit          PivotNorm      = 1'b0,                        // pn instead of pm
    localparam int unsigned HalfShiftWidth = $clog2((NormWidth + 1) / 2)
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic  [     NormWidth-1:0] norm_i,     // N, 2^-32 units
    output logic                       nonzero_o,  // five cycles after norm_i
    output logic  [        YWidth-1:0] y_o,        // five cycles after norm_i
    output logic  [HalfShiftWidth-1:0] e_half_o,   // five cycles after norm_i
    output logic  [       PmWidth-1:0] pm_o,       // seven cycles after norm_i
    output word_t                      pn_o        // seven cycles after norm_i
);

  localparam int unsigned MantWidth = 24;  // mn of the reciprocal square root, U2.22
  localparam int unsigned MantPoint = 22;
  localparam int unsigned AlignStages = 4;
  localparam int unsigned EvenShiftWidth = HalfShiftWidth + 1;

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

  // NORMALISE
  logic [NormWidth:0] norm_pad;
  logic [HalfShiftWidth-1:0] lead_pair;
  logic [EvenShiftWidth-1:0] exp_even;

  assign norm_pad = {1'b0, norm_i};

  always_comb begin
    lead_pair = '0;
    for (int unsigned b = 0; b < (NormWidth + 1) / 2; b++) begin
      if (|norm_pad[2*b+:2]) begin
        lead_pair = HalfShiftWidth'(b);
      end
    end
  end

  assign exp_even = {lead_pair, 1'b0};

  logic nonzero_q;
  logic [AlignStages-1:0] nonzero_pipe_q;

  always_ff @(posedge clk) begin
    nonzero_q      <= |norm_i;
    nonzero_pipe_q <= {nonzero_pipe_q[AlignStages-2:0], nonzero_q};
  end

  assign nonzero_o = nonzero_pipe_q[AlignStages-1];

  if (PivotNorm) begin : g_pivot_norm
    localparam int unsigned ScaledWidth = (NormWidth - 1) / 2 + 3;  // 2N >> e/2
    localparam int unsigned ClampWidth = 25;  // rnd(N, e/2) saturated to 26 signed bits
    localparam int unsigned ClampStages = AlignStages - 1;
    localparam int unsigned PnShift = 20;
    localparam int unsigned PnSumWidth = ClampWidth + YWidth + 1;
    localparam logic [ClampWidth-1:0] ClampMax = '1;
    localparam word_t PnMax = word_t'({1'b0, {(WordWidth - 1) {1'b1}}});

    // NORM SCALING
    logic [ScaledWidth-1:0] scaled_q;

    always_ff @(posedge clk) begin
      scaled_q <= ScaledWidth'({norm_i, 1'b0} >> lead_pair);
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
    logic [ClampStages-1:0][ClampWidth-1:0] clamped_pipe_q;

    always_ff @(posedge clk) begin
      clamped_pipe_q <= {clamped_pipe_q[ClampStages-2:0], clamped_q};
    end

    // PIVOT NORM
    logic [PnSumWidth-1:0] pn_sum;

    hx_qr_gparam_mul #(
        .AWidth  (ClampWidth),
        .BWidth  (YWidth),
        .SumWidth(PnSumWidth)
    ) u_pn_mul (
        .clk     (clk),
        .a_i     (clamped_pipe_q[ClampStages-1]),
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

    assign pm_o = '0;

    logic unused_pivot;
    assign unused_pivot = ^{pn_sum[PnShift-1:0], exp_even};

  end else begin : g_mantissa_norm
    localparam int unsigned PmShift = MantWidth;
    localparam int unsigned PmSumWidth = MantWidth + YWidth + 1;
    localparam logic [EvenShiftWidth-1:0] MantPointExp = EvenShiftWidth'(MantPoint);

    // NORM MANTISSA
    // mn is the normalised N of the reciprocal square root, formed again here because
    // that unit keeps it internal.
    logic [MantWidth-1:0] mant_d;

    always_comb begin
      if (exp_even <= MantPointExp) begin
        mant_d = MantWidth'({1'b0, norm_i} << (MantPointExp - exp_even));
      end else begin
        mant_d = MantWidth'(norm_i >> (exp_even - MantPointExp));
      end
    end

    // ALIGN WITH Y
    logic [AlignStages:0][MantWidth-1:0] mant_pipe_q;

    always_ff @(posedge clk) begin
      mant_pipe_q <= {mant_pipe_q[AlignStages-1:0], mant_d};
    end

    // NORM MANTISSA TIMES Y
    logic [PmSumWidth-1:0] pm_sum;

    hx_qr_gparam_mul #(
        .AWidth  (MantWidth),
        .BWidth  (YWidth),
        .SumWidth(PmSumWidth)
    ) u_pm_mul (
        .clk     (clk),
        .a_i     (mant_pipe_q[AlignStages]),
        .b_i     (y_o),
        .addend_i(PmSumWidth'(1) << (PmShift - 1)),
        .sum_o   (pm_sum)
    );

    assign pm_o = pm_sum[PmShift+:PmWidth];
    assign pn_o = '0;

    logic unused_mantissa;
    assign unused_mantissa = ^{pm_sum[PmSumWidth-1:PmShift+PmWidth], pm_sum[PmShift-1:0]};

  end

endmodule
