// Schur complement products conj(r_i) r_j of one R row, diagonal and first half of the
// off-diagonal entries in one pass and the second half in the next.
module hx_qr_schur
  import hx_pkg::*;
#(
    localparam int unsigned RowWidth = 24,
    localparam int unsigned OuterWidth = 2 * RowWidth,
    localparam int unsigned Groups = OffDiag / 2
) (
    input logic clk,
    input logic rst_ni,

    input logic                                first_i,   // x holds the row, first pass
    input logic                                second_i,  // the cycle after first_i
    input logic [MaxStreams-1:0][RowWidth-1:0] x_re_i,
    input logic [MaxStreams-1:0][RowWidth-1:0] x_im_i,

    output logic                                  first_ready_o,   // first pass products valid
    output logic                                  second_ready_o,  // second pass products valid
    output logic [MaxStreams-1:0][OuterWidth-1:0] diag_rr_o,       // x_re(i) x_re(i)
    output logic [MaxStreams-1:0][OuterWidth-1:0] diag_ii_o,       // x_im(i) x_im(i)
    output logic [    Groups-1:0][OuterWidth-1:0] group_rr_o,      // x_re(row) x_re(col)
    output logic [    Groups-1:0][OuterWidth-1:0] group_ii_o,      // x_im(row) x_im(col)
    output logic [    Groups-1:0][OuterWidth-1:0] group_ri_o,      // x_re(row) x_im(col)
    output logic [    Groups-1:0][OuterWidth-1:0] group_ir_o       // x_im(row) x_re(col)
);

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
  logic first_q;
  logic second_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      second_q <= 1'b0;
      first_ready_o <= 1'b0;
      second_ready_o <= 1'b0;
    end else begin
      first_q <= first_i;
      second_q <= second_i;
      first_ready_o <= first_q;
      second_ready_o <= second_q;
    end
  end

  // DIAGONAL
  for (genvar i = 0; i < MaxStreams; i++) begin : g_diag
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
        .prod_o (diag_rr_o[i])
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
        .prod_o (diag_ii_o[i])
    );
  end

  // OFF-DIAGONAL, group g serves entry g in the first pass and entry g + Groups in the second
  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int unsigned RowA = entry_row(g);
    localparam int unsigned ColA = entry_col(g);
    localparam int unsigned RowB = entry_row(g + Groups);
    localparam int unsigned ColB = entry_col(g + Groups);

    logic signed [RowWidth-1:0] left_re;
    logic signed [RowWidth-1:0] left_im;
    logic signed [RowWidth-1:0] right_re;
    logic signed [RowWidth-1:0] right_im;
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
        .prod_o (group_rr_o[g])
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
        .prod_o (group_ii_o[g])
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
        .prod_o (group_ri_o[g])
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
        .prod_o (group_ir_o[g])
    );
  end

  // ASSERTIONS
  a_second_follows_first :
  assert property (@(posedge clk) disable iff (!rst_ni) first_i |=> second_i)
  else $error("hx_qr_schur: second pass missing");

endmodule
