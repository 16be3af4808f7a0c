// Five-stage reciprocal square root by seed table and one Newton step.
module hx_qr_rsqrt #(
    parameter int unsigned InWidth = 31,
    localparam int unsigned MantWidth = 24,
    localparam int unsigned SeedWidth = 17,
    localparam int unsigned CubeWidth = 25,
    localparam int unsigned OutWidth = 21,
    localparam int unsigned HalfShiftWidth = $clog2((InWidth + 1) / 2)
) (
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic [       InWidth-1:0] d_i,      // 1 <= d < 2^InWidth, zero gives zero
    output logic [      OutWidth-1:0] y_o,      // U1.20, valid five cycles after d_i
    output logic [HalfShiftWidth-1:0] e_half_o  // 1/sqrt(d) = y * 2^-20 * 2^-e_half
);

  localparam int unsigned ProdWidth = MantWidth + CubeWidth;
  localparam int unsigned DiffWidth = ProdWidth + 2;
  localparam int unsigned NewtonShift = 27;
  localparam int unsigned ExpWidth = HalfShiftWidth + 1;
  localparam logic [ExpWidth-1:0] MantPoint = ExpWidth'(22);

  // NORMALISE
  logic [InWidth:0] d_pad;
  logic [HalfShiftWidth-1:0] lead_pair;
  logic [ExpWidth-1:0] exp_even;
  logic [MantWidth-1:0] mant_d;

  assign d_pad = {1'b0, d_i};

  always_comb begin
    lead_pair = '0;
    for (int unsigned b = 0; b < (InWidth + 1) / 2; b++) begin
      if (|d_pad[2*b+:2]) begin
        lead_pair = HalfShiftWidth'(b);
      end
    end
    exp_even = {lead_pair, 1'b0};
    if (exp_even <= MantPoint) begin
      mant_d = MantWidth'({1'b0, d_i} << (MantPoint - exp_even));
    end else begin
      mant_d = MantWidth'(d_i >> (exp_even - MantPoint));
    end
  end

  logic [MantWidth-1:0] mant1_q;
  logic [HalfShiftWidth-1:0] ehalf1_q;

  always_ff @(posedge clk) begin
    mant1_q  <= mant_d;
    ehalf1_q <= lead_pair;
  end

  // SEED TABLE
  logic [9:0] table_index;
  logic [SeedWidth-1:0] seed_d;
  logic [CubeWidth-1:0] cube_d;

  assign table_index = mant1_q[MantWidth-1:14] - 10'd256;

  hx_qr_tables u_tables (
      .index(table_index),
      .seed (seed_d),
      .cube (cube_d)
  );

  logic [MantWidth-1:0] mant2_q;
  logic [SeedWidth-1:0] seed2_q;
  logic [CubeWidth-1:0] cube2_q;
  logic [HalfShiftWidth-1:0] ehalf2_q;

  always_ff @(posedge clk) begin
    mant2_q  <= mant1_q;
    seed2_q  <= seed_d;
    cube2_q  <= cube_d;
    ehalf2_q <= ehalf1_q;
  end

  // NEWTON PRODUCT
  logic signed [ProdWidth+1:0] prod4;
  logic [SeedWidth+1:0] triple3_q;
  logic [SeedWidth+1:0] triple4_q;
  logic [HalfShiftWidth-1:0] ehalf3_q;
  logic [HalfShiftWidth-1:0] ehalf4_q;
  logic unused_valid;

  hx_qr_mul #(
      .AWidth(MantWidth + 1),
      .BWidth(CubeWidth + 1)
  ) u_newton_mul (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    ($signed({1'b0, mant2_q})),
      .b_i    ($signed({1'b0, cube2_q})),
      .valid_o(unused_valid),
      .prod_o (prod4)
  );

  always_ff @(posedge clk) begin
    triple3_q <= (SeedWidth + 2)'(seed2_q) + ((SeedWidth + 2)'(seed2_q) << 1);
    triple4_q <= triple3_q;
    ehalf3_q  <= ehalf2_q;
    ehalf4_q  <= ehalf3_q;
  end

  // NEWTON DIFFERENCE
  logic signed [DiffWidth-1:0] diff;
  // The Newton result is below 2^21, so the upper bits of the shift are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DiffWidth-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign diff = $signed(DiffWidth'(triple4_q) << 30) - DiffWidth'(prod4);
  assign rounded = (diff + (DiffWidth'(1) <<< (NewtonShift - 1))) >>> NewtonShift;

  always_ff @(posedge clk) begin
    y_o      <= OutWidth'(rounded);
    e_half_o <= ehalf4_q;
  end

endmodule
