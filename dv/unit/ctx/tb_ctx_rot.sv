// Context store and rotation joined by their broadcast and dispatch, for the unit testbench.
module tb_ctx_rot
  import hx_pkg::*;
(
    input  logic         clk,
    input  logic         rst_ni,
    input  logic         ctx_valid_i,
    output logic         ctx_ready_o,
    input  hx_ctx_t      ctx_i,
    input  hx_done_t     done_i,
    input  logic         dispatch_hold_i,
    input  logic         vec_valid_i,
    output logic         vec_ready_o,
    input  hx_vec_t      vec_i,
    output logic         root_valid_o,
    input  logic         root_ready_i,
    output hx_rec_t      root_rec_o,
    output hx_bnd_t      root_bnd_o,
    output hx_prior_t    root_pri_o,
    output hx_la_t       root_la_o,
    output hx_bcast_t    bcast_o,
    output logic         dispatch_offer_o,
    output logic         dispatch_fire_o,
    output hx_dispatch_t dispatch_o
);

  logic dispatch_valid;
  logic dispatch_ready;

  hx_ctx u_ctx (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .ctx_valid_i     (ctx_valid_i),
      .ctx_ready_o     (ctx_ready_o),
      .ctx_i           (ctx_i),
      .bcast_o         (bcast_o),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_ready_i(dispatch_ready && !dispatch_hold_i),
      .dispatch_o      (dispatch_o),
      .done_i          (done_i)
  );

  hx_rot u_rot (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid && !dispatch_hold_i),
      .dispatch_ready_o(dispatch_ready),
      .dispatch_i      (dispatch_o),
      .vec_valid_i     (vec_valid_i),
      .vec_ready_o     (vec_ready_o),
      .vec_i           (vec_i),
      .bcast_i         (bcast_o),
      .root_valid_o    (root_valid_o),
      .root_ready_i    (root_ready_i),
      .root_rec_o      (root_rec_o),
      .root_bnd_o      (root_bnd_o),
      .root_pri_o      (root_pri_o),
      .root_la_o       (root_la_o)
  );

  assign dispatch_offer_o = dispatch_valid;
  assign dispatch_fire_o  = dispatch_valid && dispatch_ready && !dispatch_hold_i;

endmodule
