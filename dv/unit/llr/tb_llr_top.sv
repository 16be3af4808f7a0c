// LLR generator and output formatter joined as in the detector, with flat ports for the harness.
module tb_llr_top
  import hx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic [  $bits(hx_bcast_t)-1:0] bcast,
    input  logic                           leaf_valid,
    input  logic                           leaf_first,
    input  logic                           leaf_last,
    input  logic [    $bits(hx_rec_t)-1:0] leaf_rec,
    input  logic [    $bits(hx_bnd_t)-1:0] leaf_bnd,
    output logic                           leaf_room,
    input  logic                           eoj_valid,
    output logic                           eoj_ready,
    input  logic [    $bits(hx_eoj_t)-1:0] eoj,
    output logic                           llr_valid,
    output logic                           llr_ready,
    output logic [$bits(hx_llr_vec_t)-1:0] llr,
    output logic [           OutWidth-1:0] m_axis_tdata,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,
    output logic                           m_axis_tlast,
    output logic [         OutWidth/8-1:0] m_axis_tkeep,
    output logic [       OutUserWidth-1:0] m_axis_tuser,
    output logic [   $bits(hx_done_t)-1:0] done,
    output logic                           vec_evt,
    output logic                           hard_valid,
    output logic [   $bits(hx_hard_t)-1:0] hard,
    input  logic                           qual_room,
    input  logic                           report_valid,
    output logic                           report_ready,
    input  logic [ $bits(hx_report_t)-1:0] report,
    output logic                           report_evt,
    input  logic                           la_push,
    input  logic [     $bits(hx_la_t)-1:0] la,
    output logic                           la_room
);

  hx_llr_vec_t llr_vec;
  hx_done_t done_event;
  hx_hard_t hard_decisions;
  logic out_room;

  hx_llr u_llr (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .bcast_i     (hx_bcast_t'(bcast)),
      .leaf_valid_i(leaf_valid),
      .leaf_first_i(leaf_first),
      .leaf_last_i (leaf_last),
      .leaf_rec_i  (hx_rec_t'(leaf_rec)),
      .leaf_bnd_i  (hx_bnd_t'(leaf_bnd)),
      .leaf_room_o (leaf_room),
      .llr_valid_o (llr_valid),
      .llr_ready_i (llr_ready),
      .llr_o       (llr_vec),
      .out_room_i  (out_room),
      .hard_valid_o(hard_valid),
      .hard_o      (hard_decisions),
      .qual_room_i (qual_room),
      .la_push_i   (la_push),
      .la_i        (hx_la_t'(la)),
      .la_room_o   (la_room)
  );

  hx_out u_out (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .eoj_valid_i   (eoj_valid),
      .eoj_ready_o   (eoj_ready),
      .eoj_i         (hx_eoj_t'(eoj)),
      .llr_valid_i   (llr_valid),
      .llr_ready_o   (llr_ready),
      .llr_i         (llr_vec),
      .out_room_o    (out_room),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tuser  (m_axis_tuser),
      .done_o        (done_event),
      .vec_evt_o     (vec_evt),
      .report_valid_i(report_valid),
      .report_ready_o(report_ready),
      .report_i      (hx_report_t'(report)),
      .report_evt_o  (report_evt)
  );

  assign llr  = llr_vec;
  assign done = done_event;
  assign hard = hard_decisions;

endmodule
