// Quality unit with flat ports for the harness.
module tb_qual_unit_top
  import hx_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_ni,
    input  logic [ $bits(hx_bcast_t)-1:0] bcast,
    input  logic                          root_take,
    input  logic [   $bits(hx_rec_t)-1:0] root_rec,
    input  logic [   $bits(hx_bnd_t)-1:0] root_bnd,
    output logic                          y_room,
    input  logic                          leaf_valid,
    input  logic                          leaf_first,
    input  logic [   $bits(hx_bnd_t)-1:0] leaf_bnd,
    output logic                          room,
    input  logic                          hard_valid,
    input  logic [  $bits(hx_hard_t)-1:0] hard,
    output logic                          report_valid,
    input  logic                          report_ready,
    output logic [$bits(hx_report_t)-1:0] report
);

  hx_report_t report_struct;

  hx_qual u_qual (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .bcast_i       (hx_bcast_t'(bcast)),
      .root_take_i   (root_take),
      .root_rec_i    (hx_rec_t'(root_rec)),
      .root_bnd_i    (hx_bnd_t'(root_bnd)),
      .y_room_o      (y_room),
      .leaf_valid_i  (leaf_valid),
      .leaf_first_i  (leaf_first),
      .leaf_bnd_i    (hx_bnd_t'(leaf_bnd)),
      .room_o        (room),
      .hard_valid_i  (hard_valid),
      .hard_i        (hx_hard_t'(hard)),
      .report_valid_o(report_valid),
      .report_ready_i(report_ready),
      .report_o      (report_struct)
  );

  assign report = report_struct;

endmodule
