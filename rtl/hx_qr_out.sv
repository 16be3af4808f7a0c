// Result assembly of the QR unit: detection order and the Gram matrix rounding.
module hx_qr_out
  import hx_pkg::*;
#(
    localparam int unsigned GExactWidth = 36
) (
    input hx_job_t                                                           job_i,
    input logic           [MaxStreams-1:0][            2:0]                  perm_i,
    input hx_cplx_r_t     [MaxStreams-1:0][ MaxStreams-1:0]                  r_row_i,
    input hx_r_t          [MaxStreams-1:0]                                   r_diag_i,
    input hx_cplx16_t     [MaxStreams-1:0][MaxAntennas-1:0]                  qh_i,
    input logic           [MaxStreams-1:0][ MaxStreams-1:0][GExactWidth-1:0] g_re_i,
    input logic           [MaxStreams-1:0][ MaxStreams-1:0][GExactWidth-1:0] g_im_i,
    input hx_inv_sigma2_t                                                    inv_sigma2_i,

    output hx_qr_res_t result_o
);

  // Gram entries are below 2^35 in magnitude, so the rounded value always fits 32 bits.
  function automatic hx_gram_real_t round_gram(input logic signed [GExactWidth:0] value);
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [GExactWidth:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    rounded = (value + (GExactWidth + 1)'(32)) >>> 6;
    return hx_gram_real_t'(rounded);
  endfunction

  // ASSEMBLY
  logic live;
  logic [3:0] streams;
  logic [3:0] antennas;

  assign live = !hx_rejected(job_i.status);
  assign streams = job_i.cfg.streams;
  assign antennas = job_i.cfg.antennas;

  always_comb begin
    logic [2:0] row_column;
    logic [2:0] col_column;
    int unsigned index;
    row_column = '0;
    col_column = '0;
    index = 0;
    result_o = '0;
    result_o.job = job_i;
    if (live) begin
      result_o.inv_sigma2 = inv_sigma2_i;
      for (int unsigned k = 0; k < MaxStreams; k++) begin
        if (k < 32'(streams)) begin
          row_column = perm_i[k];
          result_o.perm[k] = perm_i[k];
          result_o.r.diag[k] = r_diag_i[k];
          result_o.gram.diag[k] = round_gram($signed({g_re_i[row_column][row_column][GExactWidth-1],
                                                      g_re_i[row_column][row_column]}));
          for (int unsigned a = 0; a < MaxAntennas; a++) begin
            if (a < 32'(antennas)) begin
              result_o.qh[k][a] = qh_i[k][a];
            end
          end
          for (int unsigned l = k + 1; l < MaxStreams; l++) begin
            if (l < 32'(streams)) begin
              col_column = perm_i[l];
              index = hx_off_index(k, l);
              result_o.r.off[index] = r_row_i[k][col_column];
              if (row_column < col_column) begin
                result_o.gram.off[index].i = round_gram(
                  $signed(
                      {
                        g_re_i[row_column][col_column][GExactWidth-1],
                        g_re_i[row_column][col_column]
                      })
                );
                result_o.gram.off[index].q = round_gram(
                  $signed(
                      {
                        g_im_i[row_column][col_column][GExactWidth-1],
                        g_im_i[row_column][col_column]
                      })
                );
              end else begin
                result_o.gram.off[index].i = round_gram(
                  $signed(
                      {
                        g_re_i[col_column][row_column][GExactWidth-1],
                        g_re_i[col_column][row_column]
                      })
                );
                result_o.gram.off[index].q = round_gram(
                  -$signed(
                      {
                        g_im_i[col_column][row_column][GExactWidth-1],
                        g_im_i[col_column][row_column]
                      })
                );
              end
            end
          end
        end
      end
    end
  end

endmodule
