// Schur complement terms conj(r_i) r_j of one R row, diagonal and first half of the
// off-diagonal entries in one pass and the second half in the next.
module hx_qr_schur
  import hx_pkg::*;
#(
    localparam int unsigned RowWidth = 24,
    localparam int unsigned OuterWidth = 2 * RowWidth,
    localparam int unsigned UpdateWidth = OuterWidth + 1 - 14
) (
    input logic clk,
    input logic rst_ni,

    input logic                                first_i,   // x holds the row, first pass
    input logic                                second_i,  // the cycle after first_i
    input logic [MaxStreams-1:0][RowWidth-1:0] x_re_i,
    input logic [MaxStreams-1:0][RowWidth-1:0] x_im_i,

    output logic                                   first_done_o,   // diagonal and first half
    output logic                                   second_done_o,  // second half
    output logic [MaxStreams-1:0][UpdateWidth-1:0] diag_o,
    output logic [   OffDiag-1:0][UpdateWidth-1:0] off_re_o,       // by hx_off_index
    output logic [   OffDiag-1:0][UpdateWidth-1:0] off_im_o
);

  localparam int unsigned Half = OffDiag / 2;
  localparam int unsigned Round = 2 ** 13;

  // Row and column of an off-diagonal index.
  function automatic int unsigned entry_row(input int unsigned index);
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      for (int unsigned col = row + 1; col < MaxStreams; col++) begin
        if (hx_off_index(row, col) == index) begin
          return row;
        end
      end
    end
    return 0;
  endfunction

  function automatic int unsigned entry_col(input int unsigned index);
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      for (int unsigned col = row + 1; col < MaxStreams; col++) begin
        if (hx_off_index(row, col) == index) begin
          return col;
        end
      end
    end
    return 0;
  endfunction

  // PASS TIMING
  logic [1:0] first_q;
  logic [1:0] second_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      second_q <= '0;
      first_done_o <= 1'b0;
      second_done_o <= 1'b0;
    end else begin
      first_q <= {first_q[0], first_i};
      second_q <= {second_q[0], second_i};
      first_done_o <= first_q[1];
      second_done_o <= second_q[1];
    end
  end

  // DIAGONAL
  for (genvar i = 0; i < MaxStreams; i++) begin : g_diag
    logic signed [OuterWidth-1:0] square_re;
    logic signed [OuterWidth-1:0] square_im;
    logic signed [OuterWidth:0] sum;
    logic unused_re_valid;
    logic unused_im_valid;

    hx_qr_mul #(
        .AWidth(RowWidth),
        .BWidth(RowWidth)
    ) u_re_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(first_i),
        .a_i    (x_re_i[i]),
        .b_i    (x_re_i[i]),
        .valid_o(unused_re_valid),
        .prod_o (square_re)
    );

    hx_qr_mul #(
        .AWidth(RowWidth),
        .BWidth(RowWidth)
    ) u_im_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(first_i),
        .a_i    (x_im_i[i]),
        .b_i    (x_im_i[i]),
        .valid_o(unused_im_valid),
        .prod_o (square_im)
    );

    assign sum = (OuterWidth + 1)'(square_re) + (OuterWidth + 1)'(square_im)
        + (OuterWidth + 1)'(Round);

    logic signed [UpdateWidth-1:0] diag_q;

    always_ff @(posedge clk) begin
      if (first_q[1]) begin
        diag_q <= UpdateWidth'(sum >>> 14);
      end
    end

    assign diag_o[i] = diag_q;
  end

  // OFF-DIAGONAL, group g serves entry g in the first pass and entry g + Half in the second
  for (genvar g = 0; g < Half; g++) begin : g_group
    localparam int unsigned RowA = entry_row(g);
    localparam int unsigned ColA = entry_col(g);
    localparam int unsigned RowB = entry_row(g + Half);
    localparam int unsigned ColB = entry_col(g + Half);

    logic signed [RowWidth-1:0] left_re;
    logic signed [RowWidth-1:0] left_im;
    logic signed [RowWidth-1:0] right_re;
    logic signed [RowWidth-1:0] right_im;
    logic signed [OuterWidth-1:0] prod_rr;
    logic signed [OuterWidth-1:0] prod_ii;
    logic signed [OuterWidth-1:0] prod_ri;
    logic signed [OuterWidth-1:0] prod_ir;
    logic signed [OuterWidth:0] sum_re;
    logic signed [OuterWidth:0] sum_im;
    logic pass_valid;
    logic unused_rr_valid;
    logic unused_ii_valid;
    logic unused_ri_valid;
    logic unused_ir_valid;

    assign pass_valid = first_i || second_i;
    assign left_re = second_i ? x_re_i[RowB] : x_re_i[RowA];
    assign left_im = second_i ? x_im_i[RowB] : x_im_i[RowA];
    assign right_re = second_i ? x_re_i[ColB] : x_re_i[ColA];
    assign right_im = second_i ? x_im_i[ColB] : x_im_i[ColA];

    hx_qr_mul #(
        .AWidth(RowWidth),
        .BWidth(RowWidth)
    ) u_rr_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(pass_valid),
        .a_i    (left_re),
        .b_i    (right_re),
        .valid_o(unused_rr_valid),
        .prod_o (prod_rr)
    );

    hx_qr_mul #(
        .AWidth(RowWidth),
        .BWidth(RowWidth)
    ) u_ii_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(pass_valid),
        .a_i    (left_im),
        .b_i    (right_im),
        .valid_o(unused_ii_valid),
        .prod_o (prod_ii)
    );

    hx_qr_mul #(
        .AWidth(RowWidth),
        .BWidth(RowWidth)
    ) u_ri_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(pass_valid),
        .a_i    (left_re),
        .b_i    (right_im),
        .valid_o(unused_ri_valid),
        .prod_o (prod_ri)
    );

    hx_qr_mul #(
        .AWidth(RowWidth),
        .BWidth(RowWidth)
    ) u_ir_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(pass_valid),
        .a_i    (left_im),
        .b_i    (right_re),
        .valid_o(unused_ir_valid),
        .prod_o (prod_ir)
    );

    assign sum_re = (OuterWidth + 1)'(prod_rr) + (OuterWidth + 1)'(prod_ii)
        + (OuterWidth + 1)'(Round);
    assign sum_im = (OuterWidth + 1)'(prod_ri) - (OuterWidth + 1)'(prod_ir)
        + (OuterWidth + 1)'(Round);

    logic signed [UpdateWidth-1:0] first_re_q;
    logic signed [UpdateWidth-1:0] first_im_q;
    logic signed [UpdateWidth-1:0] second_re_q;
    logic signed [UpdateWidth-1:0] second_im_q;

    always_ff @(posedge clk) begin
      if (first_q[1]) begin
        first_re_q <= UpdateWidth'(sum_re >>> 14);
        first_im_q <= UpdateWidth'(sum_im >>> 14);
      end
      if (second_q[1]) begin
        second_re_q <= UpdateWidth'(sum_re >>> 14);
        second_im_q <= UpdateWidth'(sum_im >>> 14);
      end
    end

    assign off_re_o[g] = first_re_q;
    assign off_im_o[g] = first_im_q;
    assign off_re_o[g+Half] = second_re_q;
    assign off_im_o[g+Half] = second_im_q;
  end

  // ASSERTIONS
  a_second_follows_first :
  assert property (@(posedge clk) disable iff (!rst_ni) first_i |=> second_i)
  else $error("hx_qr_schur: second pass missing");

endmodule
