// Soft-output K-best MIMO detector top level.
module hx_detector
  import hx_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_ni,
    input  logic                    test_en,
    // input stream
    input  logic [     InWidth-1:0] s_axis_tdata,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic                    s_axis_tlast,
    // output stream
    output logic [    OutWidth-1:0] m_axis_tdata,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic                    m_axis_tlast,
    output logic [  OutWidth/8-1:0] m_axis_tkeep,
    output logic [OutUserWidth-1:0] m_axis_tuser,
    // registers
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq
);

  // RESET
  logic rst_n;

  hx_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_ni (rst_ni),
      .test_en(test_en),
      .rst_no (rst_n)
  );

  // CONFIGURATION AND REGISTERS
  hx_cfg_t [NumSets-1:0] sets;
  logic [NumSets-1:0] set_ok;
  hx_cfg_req_t cfg_req;
  hx_cfg_rsp_t cfg_rsp;
  logic in_en;
  logic take_valid;
  hx_set_t take_set;
  logic hdr_evt;
  logic vec_evt;
  hx_done_t done;
  logic report_evt;
  hx_stat_t stat;

  hx_regs u_regs (
      .clk         (clk),
      .rst_ni      (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq_o       (irq),
      .in_en_o     (in_en),
      .hdr_evt_i   (hdr_evt),
      .done_i      (done),
      .report_evt_i(report_evt),
      .vec_evt_i   (vec_evt),
      .stat_i      (stat),
      .cfg_req_o   (cfg_req),
      .cfg_rsp_i   (cfg_rsp)
  );

  hx_cfg u_cfg (
      .clk         (clk),
      .rst_ni      (rst_n),
      .cfg_req_i   (cfg_req),
      .cfg_rsp_o   (cfg_rsp),
      .take_valid_i(take_valid),
      .take_set_i  (take_set),
      .done_i      (done),
      .sets_o      (sets),
      .set_ok_o    (set_ok)
  );

  // FRONT END
  logic chan_valid;
  logic chan_ready;
  hx_chan_t chan;
  logic vec_valid;
  logic vec_ready;
  hx_vec_t vec;
  logic eoj_valid;
  logic eoj_ready;
  hx_eoj_t eoj;

  hx_front u_front (
      .clk          (clk),
      .rst_ni       (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .in_en_i      (in_en),
      .sets_i       (sets),
      .set_ok_i     (set_ok),
      .take_valid_o (take_valid),
      .take_set_o   (take_set),
      .chan_valid_o (chan_valid),
      .chan_ready_i (chan_ready),
      .chan_o       (chan),
      .vec_valid_o  (vec_valid),
      .vec_ready_i  (vec_ready),
      .vec_o        (vec),
      .eoj_valid_o  (eoj_valid),
      .eoj_ready_i  (eoj_ready),
      .eoj_o        (eoj),
      .hdr_evt_o    (hdr_evt)
  );

  // PREPROCESSING
  logic order_valid;
  logic order_ready;
  hx_qr_order_t order;
  logic qr_valid;
  logic qr_ready;
  hx_qr_res_t qr_res;
  logic ctx_valid;
  logic ctx_ready;
  hx_ctx_t ctx;

  hx_qr u_qr (
      .clk          (clk),
      .rst_ni       (rst_n),
      .chan_valid_i (chan_valid),
      .chan_ready_o (chan_ready),
      .chan_i       (chan),
      .order_valid_o(order_valid),
      .order_ready_i(order_ready),
      .order_o      (order),
      .res_valid_o  (qr_valid),
      .res_ready_i  (qr_ready),
      .res_o        (qr_res)
  );

  hx_cond u_cond (
      .clk          (clk),
      .rst_ni       (rst_n),
      .order_valid_i(order_valid),
      .order_ready_o(order_ready),
      .order_i      (order),
      .res_valid_i  (qr_valid),
      .res_ready_o  (qr_ready),
      .res_i        (qr_res),
      .ctx_valid_o  (ctx_valid),
      .ctx_ready_i  (ctx_ready),
      .ctx_o        (ctx)
  );

  // CONTEXT STORE
  hx_bcast_t bcast;
  logic dispatch_valid;
  logic dispatch_ready;
  hx_dispatch_t dispatch;

  hx_ctx u_ctx (
      .clk             (clk),
      .rst_ni          (rst_n),
      .ctx_valid_i     (ctx_valid),
      .ctx_ready_o     (ctx_ready),
      .ctx_i           (ctx),
      .bcast_o         (bcast),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_ready_i(dispatch_ready),
      .dispatch_o      (dispatch),
      .done_i          (done)
  );

  // ROTATION
  // The tree takes a root record only while the quality unit's ŷ FIFO has a
  // free entry, and the root of a prior bundle only while the L_A FIFO has one.
  logic root_valid;
  logic root_ready;
  logic tree_root_valid;
  logic tree_root_ready;
  logic root_take;
  logic la_push;
  logic root_room;
  logic y_room;
  logic la_room;
  hx_rec_t root_rec;
  hx_bnd_t root_bnd;
  hx_prior_t root_pri;
  hx_la_t root_la;

  assign root_room = y_room && (la_room || !root_bnd.prior);
  assign tree_root_valid = root_valid && root_room;
  assign root_ready = tree_root_ready && root_room;
  assign root_take = root_valid && root_ready;
  assign la_push = root_take && root_bnd.prior;

  hx_rot u_rot (
      .clk             (clk),
      .rst_ni          (rst_n),
      .dispatch_valid_i(dispatch_valid),
      .dispatch_ready_o(dispatch_ready),
      .dispatch_i      (dispatch),
      .vec_valid_i     (vec_valid),
      .vec_ready_o     (vec_ready),
      .vec_i           (vec),
      .bcast_i         (bcast),
      .root_valid_o    (root_valid),
      .root_ready_i    (root_ready),
      .root_rec_o      (root_rec),
      .root_bnd_o      (root_bnd),
      .root_pri_o      (root_pri),
      .root_la_o       (root_la)
  );

  // TREE
  logic leaf_valid;
  logic leaf_first;
  logic leaf_last;
  hx_rec_t leaf_rec;
  hx_bnd_t leaf_bnd;
  logic leaf_room;

  hx_tree u_tree (
      .clk         (clk),
      .rst_ni      (rst_n),
      .test_en_i   (test_en),
      .bcast_i     (bcast),
      .root_valid_i(tree_root_valid),
      .root_ready_o(tree_root_ready),
      .root_rec_i  (root_rec),
      .root_bnd_i  (root_bnd),
      .root_pri_i  (root_pri),
      .leaf_valid_o(leaf_valid),
      .leaf_first_o(leaf_first),
      .leaf_last_o (leaf_last),
      .leaf_rec_o  (leaf_rec),
      .leaf_bnd_o  (leaf_bnd),
      .leaf_room_i (leaf_room),
      .stat_o      (stat)
  );

  // LLR, QUALITY AND OUTPUT
  logic llr_valid;
  logic llr_ready;
  hx_llr_vec_t llr;
  logic out_room;
  logic qual_room;
  logic hard_valid;
  hx_hard_t hard;
  logic report_valid;
  logic report_ready;
  hx_report_t report;

  hx_llr u_llr (
      .clk         (clk),
      .rst_ni      (rst_n),
      .bcast_i     (bcast),
      .leaf_valid_i(leaf_valid),
      .leaf_first_i(leaf_first),
      .leaf_last_i (leaf_last),
      .leaf_rec_i  (leaf_rec),
      .leaf_bnd_i  (leaf_bnd),
      .leaf_room_o (leaf_room),
      .llr_valid_o (llr_valid),
      .llr_ready_i (llr_ready),
      .llr_o       (llr),
      .out_room_i  (out_room),
      .qual_room_i (qual_room),
      .hard_valid_o(hard_valid),
      .hard_o      (hard),
      .la_push_i   (la_push),
      .la_i        (root_la),
      .la_room_o   (la_room)
  );

  hx_qual u_qual (
      .clk           (clk),
      .rst_ni        (rst_n),
      .bcast_i       (bcast),
      .root_take_i   (root_take),
      .root_rec_i    (root_rec),
      .root_bnd_i    (root_bnd),
      .y_room_o      (y_room),
      .leaf_valid_i  (leaf_valid),
      .leaf_first_i  (leaf_first),
      .leaf_bnd_i    (leaf_bnd),
      .room_o        (qual_room),
      .hard_valid_i  (hard_valid),
      .hard_i        (hard),
      .report_valid_o(report_valid),
      .report_ready_i(report_ready),
      .report_o      (report)
  );

  hx_out u_out (
      .clk           (clk),
      .rst_ni        (rst_n),
      .eoj_valid_i   (eoj_valid),
      .eoj_ready_o   (eoj_ready),
      .eoj_i         (eoj),
      .llr_valid_i   (llr_valid),
      .llr_ready_o   (llr_ready),
      .llr_i         (llr),
      .out_room_o    (out_room),
      .report_valid_i(report_valid),
      .report_ready_o(report_ready),
      .report_i      (report),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tuser  (m_axis_tuser),
      .done_o        (done),
      .report_evt_o  (report_evt),
      .vec_evt_o     (vec_evt)
  );

  // ASSERTIONS
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ))
  else $error("s_axis: source changed a beat before it was accepted");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ))
  else $error("m_axis: beat changed before it was accepted");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !m_axis_tvalid && !pready)
  else $error("a port is live while the block is in reset");

endmodule
