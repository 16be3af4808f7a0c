// Q1 columns of the QR unit by substitution, one column per pivot step.
module hx_qr_qcol
  import hx_pkg::*;
#(
    localparam int unsigned RowWidth  = 24,
    localparam int unsigned QColWidth = 18,
    localparam int unsigned RootWidth = 21
) (
    input logic clk,
    input logic rst_ni,

    input logic load_i,
    input hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] h_i,
    input logic start_i,
    input logic [2:0] step_i,
    input logic [2:0] pivot_i,
    input logic [MaxStreams-1:0][MaxStreams-1:0][RowWidth-1:0] rr_re_i,  // [step][column]
    input logic [MaxStreams-1:0][MaxStreams-1:0][RowWidth-1:0] rr_im_i,
    input logic [MaxStreams-1:0][RootWidth-1:0] root_mant_i,
    input logic [MaxStreams-1:0][3:0] root_half_shift_i,

    output logic [MaxStreams-1:0][MaxAntennas-1:0][QColWidth-1:0] q_re_o,      // [column][antenna]
    output logic [MaxStreams-1:0][MaxAntennas-1:0][QColWidth-1:0] q_im_o,
    output logic                                                  done_o,
    output logic [           2:0]                                 done_step_o
);

  localparam int unsigned TermWidth = QColWidth + RowWidth;
  localparam int unsigned AccWidth = 48;
  localparam int unsigned ResidualWidth = 24;
  localparam int unsigned ScaledWidth = ResidualWidth + RootWidth + 1;
  localparam int unsigned LastTerm = MaxStreams - 2;  // the last column needs seven terms

  // Cycles of a column
  localparam logic [3:0] CntResidual = 4'd10;
  localparam logic [3:0] CntScale = 4'd11;
  localparam logic [3:0] CntWrite = 4'd13;

  logic active_q;
  logic [3:0] count_q;
  logic [2:0] step_q;
  logic [2:0] pivot_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      count_q  <= '0;
      step_q   <= '0;
      pivot_q  <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      count_q  <= '0;
      step_q   <= step_i;
      pivot_q  <= pivot_i;
    end else if (active_q) begin
      count_q <= count_q + 4'd1;
      if (count_q == CntWrite) begin
        active_q <= 1'b0;
      end
    end
  end

  hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] h_q;

  always_ff @(posedge clk) begin
    if (load_i) begin
      h_q <= h_i;
    end
  end

  // TERM SELECT
  logic [2:0] term;
  logic term_valid;
  logic signed [RowWidth-1:0] r_re;
  logic signed [RowWidth-1:0] r_im;

  assign term = count_q[2:0];
  assign term_valid = active_q && (count_q <= 4'(LastTerm)) && (term < step_q);
  assign r_re = $signed(rr_re_i[term][pivot_q]);
  assign r_im = $signed(rr_im_i[term][pivot_q]);

  // COLUMN STATE
  logic [MaxStreams-1:0][MaxAntennas-1:0][QColWidth-1:0] q_re_q;
  logic [MaxStreams-1:0][MaxAntennas-1:0][QColWidth-1:0] q_im_q;
  logic [RootWidth:0] root_mant;
  logic scale_cycle;
  logic [4:0] scale_shift;

  assign root_mant   = {1'b0, root_mant_i[step_q]};
  assign scale_shift = 5'd11 + 5'(root_half_shift_i[step_q]);
  assign scale_cycle = active_q && (count_q == CntScale);

  for (genvar a = 0; a < MaxAntennas; a++) begin : g_antenna
    // TERM PRODUCTS
    logic signed [QColWidth-1:0] q_re;
    logic signed [QColWidth-1:0] q_im;
    logic signed [TermWidth-1:0] prod_rr;
    logic signed [TermWidth-1:0] prod_ii;
    logic signed [TermWidth-1:0] prod_ri;
    logic signed [TermWidth-1:0] prod_ir;
    logic term_done;
    logic unused_ii_valid;
    logic unused_ri_valid;
    logic unused_ir_valid;

    assign q_re = $signed(q_re_q[term][a]);
    assign q_im = $signed(q_im_q[term][a]);

    hx_qr_mul #(
        .AWidth(QColWidth),
        .BWidth(RowWidth)
    ) u_rr_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(term_valid),
        .a_i    (q_re),
        .b_i    (r_re),
        .valid_o(term_done),
        .prod_o (prod_rr)
    );

    hx_qr_mul #(
        .AWidth(QColWidth),
        .BWidth(RowWidth)
    ) u_ii_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(term_valid),
        .a_i    (q_im),
        .b_i    (r_im),
        .valid_o(unused_ii_valid),
        .prod_o (prod_ii)
    );

    hx_qr_mul #(
        .AWidth(QColWidth),
        .BWidth(RowWidth)
    ) u_ri_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(term_valid),
        .a_i    (q_re),
        .b_i    (r_im),
        .valid_o(unused_ri_valid),
        .prod_o (prod_ri)
    );

    hx_qr_mul #(
        .AWidth(QColWidth),
        .BWidth(RowWidth)
    ) u_ir_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(term_valid),
        .a_i    (q_im),
        .b_i    (r_re),
        .valid_o(unused_ir_valid),
        .prod_o (prod_ir)
    );

    // ACCUMULATE
    // The running sum is kept as a sum word and a carry word, so a term costs
    // one full-adder level and the carry chain is resolved once, at the
    // residual. The subtraction adds the inverted term and puts the +1 in the
    // free low carry bit. The pair equals the plain sum modulo 2^AccWidth.
    logic [AccWidth-1:0] sum_re_q;
    logic [AccWidth-1:0] carry_re_q;
    logic [AccWidth-1:0] sum_im_q;
    logic [AccWidth-1:0] carry_im_q;
    logic [AccWidth-1:0] minus_re;
    logic [AccWidth-1:0] minus_im;
    logic signed [AccWidth-1:0] acc_re;
    logic signed [AccWidth-1:0] acc_im;

    logic signed [TermWidth:0] term_re_q;
    logic signed [TermWidth:0] term_im_q;
    logic term_ready_q;

    always_ff @(posedge clk) begin
      if (term_done) begin
        term_re_q <= (TermWidth + 1)'(prod_rr) - (TermWidth + 1)'(prod_ii);
        term_im_q <= (TermWidth + 1)'(prod_ri) + (TermWidth + 1)'(prod_ir);
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        term_ready_q <= 1'b0;
      end else begin
        term_ready_q <= term_done;
      end
    end

    assign minus_re = ~AccWidth'(term_re_q);
    assign minus_im = ~AccWidth'(term_im_q);

    always_ff @(posedge clk) begin
      if (active_q && (count_q == '0)) begin
        sum_re_q   <= AccWidth'(h_q[pivot_q][a].i) <<< 21;
        carry_re_q <= '0;
        sum_im_q   <= AccWidth'(h_q[pivot_q][a].q) <<< 21;
        carry_im_q <= '0;
      end else if (term_ready_q) begin
        sum_re_q <= sum_re_q ^ carry_re_q ^ minus_re;
        carry_re_q <= {
          (sum_re_q[AccWidth-2:0] & carry_re_q[AccWidth-2:0])
              | (sum_re_q[AccWidth-2:0] & minus_re[AccWidth-2:0])
              | (carry_re_q[AccWidth-2:0] & minus_re[AccWidth-2:0]),
          1'b1
        };
        sum_im_q <= sum_im_q ^ carry_im_q ^ minus_im;
        carry_im_q <= {
          (sum_im_q[AccWidth-2:0] & carry_im_q[AccWidth-2:0])
              | (sum_im_q[AccWidth-2:0] & minus_im[AccWidth-2:0])
              | (carry_im_q[AccWidth-2:0] & minus_im[AccWidth-2:0]),
          1'b1
        };
      end
    end

    assign acc_re = $signed(sum_re_q + carry_re_q);
    assign acc_im = $signed(sum_im_q + carry_im_q);

    // RESIDUAL AND SCALE
    logic signed [ResidualWidth-1:0] res_re_q;
    logic signed [ResidualWidth-1:0] res_im_q;
    logic signed [ScaledWidth-1:0] scaled_re;
    logic signed [ScaledWidth-1:0] scaled_im;
    logic unused_scale_re_valid;
    logic unused_scale_im_valid;

    always_ff @(posedge clk) begin
      if (active_q && (count_q == CntResidual)) begin
        res_re_q <= round_residual(acc_re);
        res_im_q <= round_residual(acc_im);
      end
    end

    hx_qr_mul #(
        .AWidth(ResidualWidth),
        .BWidth(RootWidth + 1)
    ) u_scale_re_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(scale_cycle),
        .a_i    (res_re_q),
        .b_i    ($signed(root_mant)),
        .valid_o(unused_scale_re_valid),
        .prod_o (scaled_re)
    );

    hx_qr_mul #(
        .AWidth(ResidualWidth),
        .BWidth(RootWidth + 1)
    ) u_scale_im_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(scale_cycle),
        .a_i    (res_im_q),
        .b_i    ($signed(root_mant)),
        .valid_o(unused_scale_im_valid),
        .prod_o (scaled_im)
    );

    // COLUMN STORE
    for (genvar c = 0; c < MaxStreams; c++) begin : g_column
      always_ff @(posedge clk) begin
        if (active_q && (count_q == CntWrite) && (step_q == 3'(c))) begin
          q_re_q[c][a] <= round_column(scaled_re, scale_shift);
          q_im_q[c][a] <= round_column(scaled_im, scale_shift);
        end
      end
    end
  end

  function automatic logic signed [ResidualWidth-1:0] round_residual(
      input logic signed [AccWidth-1:0] value);
    logic signed [AccWidth-1:0] rounded;
    rounded = (value + AccWidth'(2 ** 15)) >>> 16;
    if (rounded > AccWidth'(2 ** (ResidualWidth - 1) - 1)) begin
      return (ResidualWidth)'(2 ** (ResidualWidth - 1) - 1);
    end else if (rounded < -AccWidth'(2 ** (ResidualWidth - 1))) begin
      return (ResidualWidth)'(-(2 ** (ResidualWidth - 1)));
    end
    return ResidualWidth'(rounded);
  endfunction

  function automatic logic signed [QColWidth-1:0] round_column(
      input logic signed [ScaledWidth-1:0] value, input logic [4:0] shift);
    logic signed [ScaledWidth-1:0] rounded;
    rounded = (value + (ScaledWidth'(1) <<< (shift - 5'd1))) >>> shift;
    if (rounded > ScaledWidth'(2 ** (QColWidth - 1) - 1)) begin
      return QColWidth'(2 ** (QColWidth - 1) - 1);
    end else if (rounded < -ScaledWidth'(2 ** (QColWidth - 1))) begin
      return QColWidth'(-(2 ** (QColWidth - 1)));
    end
    return QColWidth'(rounded);
  endfunction

  assign q_re_o = q_re_q;
  assign q_im_o = q_im_q;
  assign done_o = active_q && (count_q == CntWrite);
  assign done_step_o = step_q;

  // ASSERTIONS
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !active_q || count_q == CntWrite)
  else $error("hx_qr_qcol: column started while the previous one runs");

endmodule
