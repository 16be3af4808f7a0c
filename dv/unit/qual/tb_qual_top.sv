// Quality code unit and a stand-alone 46-bit logarithm, with flat ports for the harness.
module tb_qual_top
  import hx_pkg::*;
#(
    localparam int unsigned DiagWidth = 23,
    localparam int unsigned SumWidth  = 46
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            load_valid,
    input  logic [                     2:0] load_slot,
    input  logic [                     3:0] load_streams,
    input  logic [        3*MaxStreams-1:0] load_mod,
    input  logic [        3*MaxStreams-1:0] load_perm,
    input  logic [         Sigma2Width-1:0] load_sigma2,
    input  logic [DiagWidth*MaxStreams-1:0] load_diag,
    output logic [            NumSlots-1:0] slot_ready,
    input  logic                            end_valid,
    input  logic [                     2:0] end_slot,
    input  logic [                     7:0] end_tag,
    input  logic [                     6:0] end_count,
    input  logic [ SumWidth*MaxStreams-1:0] end_sum,
    output logic                            report_valid,
    output logic [  $bits(hx_report_t)-1:0] report,
    input  logic                            log_valid,
    input  logic [            SumWidth-1:0] log_x,
    output logic                            log_valid_out,
    output logic [                    15:0] log_out
);

  typedef hx_mod_e [MaxStreams-1:0] mods_t;

  hx_report_t report_struct;

  hx_qual_code u_code (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .load_valid_i  (load_valid),
      .load_slot_i   (load_slot),
      .load_streams_i(load_streams),
      .load_mod_i    (mods_t'(load_mod)),
      .load_perm_i   (load_perm),
      .load_sigma2_i (load_sigma2),
      .load_diag_i   (load_diag),
      .slot_ready_o  (slot_ready),
      .end_valid_i   (end_valid),
      .end_slot_i    (end_slot),
      .end_tag_i     (end_tag),
      .end_count_i   (end_count),
      .end_sum_i     (end_sum),
      .report_valid_o(report_valid),
      .report_o      (report_struct)
  );

  assign report = report_struct;

  hx_qual_log2 #(
      .InWidth(SumWidth)
  ) u_log (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(log_valid),
      .x_i    (log_x),
      .valid_o(log_valid_out),
      .log_o  (log_out)
  );

endmodule
