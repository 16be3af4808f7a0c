// Sorted MMSE QR of the noise-augmented channel, three channels in flight.
module hx_qr
  import hx_pkg::*;
(
    input  logic         clk,
    input  logic         rst_ni,
    input  logic         chan_valid_i,
    output logic         chan_ready_o,
    input  hx_chan_t     chan_i,
    output logic         order_valid_o,
    input  logic         order_ready_i,
    output hx_qr_order_t order_o,
    output logic         res_valid_o,
    input  logic         res_ready_i,
    output hx_qr_res_t   res_o
);

  localparam int unsigned GExactWidth = 36;

  // PORT REGISTER
  // The channel is registered at the port and the Gram stage takes it in the next cycle. The
  // unit's inputs arrive late in the cycle, too late for the masking of H and for a load enable
  // that fans out to all of it, so they drive only D pins here and chan_valid_i two flops.
  // chan_ready_o comes straight from a flop for the same reason at the output. It is set one
  // cycle after the Gram stage is ready with the port register empty and nothing taken, which
  // holds into the cycle of the handshake because an idle Gram stage stays ready.
  logic port_valid_q;
  logic ready_q;
  logic gram_chan_ready;
  hx_chan_t port_chan_q;

  assign chan_ready_o = ready_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      port_valid_q <= chan_valid_i && ready_q;
      ready_q <= gram_chan_ready && !port_valid_q && !(chan_valid_i && ready_q);
    end
  end

  always_ff @(posedge clk) begin
    if (chan_ready_o) begin
      port_chan_q <= chan_i;
    end
  end

  // GRAM STAGE
  logic gram_valid;
  logic gram_ready;
  logic array_free_soon;
  hx_job_t gram_job;
  hx_sigma2_t gram_sigma2;
  hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] gram_h;
  logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] gram_re;
  logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] gram_im;
  hx_inv_sigma2_t gram_inv_sigma2;
  hx_qr_pkg::word_t gram_sig;

  hx_qr_gram u_gram (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .chan_valid_i      (port_valid_q),
      .chan_ready_o      (gram_chan_ready),
      .chan_i            (port_chan_q),
      .factor_free_soon_i(array_free_soon),
      .gram_valid_o      (gram_valid),
      .gram_ready_i      (gram_ready),
      .job_o             (gram_job),
      .sigma2_o          (gram_sigma2),
      .h_o               (gram_h),
      .g_re_o            (gram_re),
      .g_im_o            (gram_im),
      .inv_sigma2_o      (gram_inv_sigma2),
      .sig_o             (gram_sig)
  );

  // FACTOR STAGE
  // The ordering engine and the Givens array take a channel together and release it together
  // when its result enters the output register.
  logic stage_load;
  logic stage_release;
  logic factor_idle;
  logic array_idle;
  logic array_done;
  logic pivot_valid;
  logic [2:0] pivot_step;
  logic [2:0] pivot;
  logic live;

  assign gram_ready = factor_idle && array_idle;
  assign stage_load = gram_valid && gram_ready;
  assign live = !hx_rejected(gram_job.status) && (gram_job.cfg.streams != '0);

  hx_job_t factor_job;
  logic [MaxStreams-1:0][2:0] factor_perm;
  logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] factor_re;
  logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] factor_im;
  hx_inv_sigma2_t factor_inv_sigma2;

  hx_qr_factor u_factor (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .load_i       (stage_load),
      .job_i        (gram_job),
      .sigma2_i     (gram_sigma2),
      .g_re_i       (gram_re),
      .g_im_i       (gram_im),
      .inv_sigma2_i (gram_inv_sigma2),
      .idle_o       (factor_idle),
      .release_i    (stage_release),
      .pivot_valid_o(pivot_valid),
      .pivot_step_o (pivot_step),
      .pivot_o      (pivot),
      .job_o        (factor_job),
      .perm_o       (factor_perm),
      .g_re_o       (factor_re),
      .g_im_o       (factor_im),
      .inv_sigma2_o (factor_inv_sigma2)
  );

  hx_cplx_r_t [MaxStreams-1:0][MaxStreams-1:0] array_r_row;
  hx_r_t [MaxStreams-1:0] array_r_diag;
  hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] array_qh;

  hx_qr_givens u_givens (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .load_i       (stage_load),
      .live_i       (live),
      .streams_i    (gram_job.cfg.streams),
      .antennas_i   (gram_job.cfg.antennas),
      .h_i          (gram_h),
      .sig_i        (gram_sig),
      .pivot_valid_i(pivot_valid),
      .pivot_step_i (pivot_step),
      .pivot_i      (pivot),
      .idle_o       (array_idle),
      .free_soon_o  (array_free_soon),
      .done_o       (array_done),
      .release_i    (stage_release),
      .r_row_o      (array_r_row),
      .r_diag_o     (array_r_diag),
      .qh_o         (array_qh)
  );

  // RESULT
  hx_qr_res_t result;
  hx_qr_res_t res_q;
  logic res_valid_q;
  logic out_free;
  logic order_owed_q;  // order of the factor stage's channel not yet captured

  hx_qr_out u_out (
      .job_i       (factor_job),
      .perm_i      (factor_perm),
      .r_row_i     (array_r_row),
      .r_diag_i    (array_r_diag),
      .qh_i        (array_qh),
      .g_re_i      (factor_re),
      .g_im_i      (factor_im),
      .inv_sigma2_i(factor_inv_sigma2),
      .result_o    (result)
  );

  assign out_free = !res_valid_q || res_ready_i;
  assign stage_release = array_done && out_free && !order_owed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (stage_release) begin
      res_valid_q <= 1'b1;
    end else if (res_ready_i) begin
      res_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_release) begin
      res_q <= result;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o = res_q;

  // ORDER REGISTER
  // The order of a channel is captured as soon as it is final and waits here, so the factor
  // stage never waits for the estimator to take it. A channel without pivot steps is captured in
  // its load cycle. The stage is released only after its order was captured, which keeps the
  // order ahead of the result. An estimator that takes every order before its result never sees
  // this wait.
  hx_qr_order_t order;
  hx_qr_order_t order_q;
  logic order_valid_q;
  logic order_final_q;
  logic order_free;
  logic last_pivot;
  logic capture_load;
  logic capture_final;
  logic order_capture;

  assign last_pivot = pivot_valid && ({1'b0, pivot_step} == factor_job.cfg.streams - 4'd1);
  assign order_free = !order_valid_q || order_ready_i;
  assign capture_load = stage_load && !live && order_free;
  assign capture_final = order_owed_q && order_final_q && order_free;
  assign order_capture = capture_load || capture_final;

  always_comb begin
    order = '0;
    if (capture_load) begin
      order.job = gram_job;
    end else begin
      order.job  = result.job;
      order.perm = result.perm;
      order.gram = result.gram;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
      order_owed_q  <= 1'b0;
      order_final_q <= 1'b0;
    end else begin
      if (order_capture) begin
        order_valid_q <= 1'b1;
      end else if (order_ready_i) begin
        order_valid_q <= 1'b0;
      end

      if (stage_load) begin
        order_owed_q <= !capture_load;
      end else if (capture_final) begin
        order_owed_q <= 1'b0;
      end

      if (stage_load) begin
        order_final_q <= !live;
      end else if (last_pivot) begin
        order_final_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_capture) begin
      order_q <= order;
    end
  end

  assign order_valid_o = order_valid_q;
  assign order_o = order_q;

  // ASSERTIONS
  // Tags of the channels in flight, oldest first, to check that results leave in order.
  // These flops feed only assertions and are removed by synthesis.
  localparam int unsigned TrackDepth = 4;

  hx_tag_t [TrackDepth-1:0] track_tag_q;
  logic [2:0] track_count_q;
  logic chan_fire;
  logic res_fire;

  assign chan_fire = chan_valid_i && chan_ready_o;
  assign res_fire  = res_valid_o && res_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      track_count_q <= '0;
      track_tag_q   <= '0;
    end else begin
      if (res_fire) begin
        for (int unsigned i = 0; i + 1 < TrackDepth; i++) begin
          track_tag_q[i] <= track_tag_q[i+1];
        end
      end
      if (chan_fire) begin
        track_tag_q[track_count_q-3'(res_fire)] <= chan_i.job.tag;
      end
      track_count_q <= track_count_q + 3'(chan_fire) - 3'(res_fire);
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      res_valid_o |-> (track_count_q != '0) && (res_o.job.tag == track_tag_q[0]))
  else $error("hx_qr: result out of order or without a channel");

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) track_count_q < 3'(TrackDepth))
  else $error("hx_qr: more channels in flight than the two stages and the output hold");

  a_rejected_empty :
  assert property (@(posedge clk) disable iff (!rst_ni) res_valid_o && hx_rejected(
      res_o.job.status
  ) |-> (res_o.perm == '0) && (res_o.r == '0) && (res_o.gram == '0) && (res_o.qh == '0) &&
      (res_o.inv_sigma2 == '0))
  else $error("hx_qr: rejected job with a result");

  a_chan_shape :
  assert property (@(posedge clk) disable iff (!rst_ni) chan_valid_i && !hx_rejected(
      chan_i.job.status
  ) |-> (chan_i.job.cfg.streams >= 4'd1) && (chan_i.job.cfg.streams <= 4'(MaxStreams)) &&
      (chan_i.job.cfg.antennas >= chan_i.job.cfg.streams) &&
      (chan_i.job.cfg.antennas <= 4'(MaxAntennas)))
  else $error("hx_qr: accepted job with a stream or antenna count out of range");

  a_chan_ready_in_reset :
  assert property (@(posedge clk) !rst_ni |-> !chan_ready_o)
  else $error("hx_qr: channel ready during reset");

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_ni)
      res_valid_o && !res_ready_i |=> res_valid_o && $stable(
      res_o
  ))
  else $error("hx_qr: result dropped or changed under backpressure");

  // The Gram stage stays ready while the port register holds a channel, because it is idle
  // and the factor stage only drains until the Gram stage gives it the next channel.
  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_ni)
      chan_ready_o |-> gram_chan_ready && !port_valid_q)
  else $error("hx_qr: channel ready while the port register or the Gram stage is taken");

  a_port_taken :
  assert property (@(posedge clk) disable iff (!rst_ni) port_valid_q |-> gram_chan_ready)
  else $error("hx_qr: channel left waiting in the port register");

  a_stage_together :
  assert property (@(posedge clk) disable iff (!rst_ni) factor_idle == array_idle)
  else $error("hx_qr: ordering engine and Givens array out of step");

  a_res_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(res_valid_o))
  else $error("hx_qr: unknown result valid");

  // Order port: tags of the channels whose order has not been taken, oldest first, and the
  // number of orders captured ahead of their results.
  localparam int unsigned OrderTrackDepth = 5;

  hx_tag_t [OrderTrackDepth-1:0] order_tag_q;
  logic [2:0] order_count_q;
  logic [1:0] order_ahead_q;
  logic order_fire;

  assign order_fire = order_valid_o && order_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      order_count_q <= '0;
      order_tag_q   <= '0;
      order_ahead_q <= '0;
    end else begin
      if (order_fire) begin
        for (int unsigned i = 0; i + 1 < OrderTrackDepth; i++) begin
          order_tag_q[i] <= order_tag_q[i+1];
        end
      end
      if (chan_fire) begin
        order_tag_q[order_count_q-3'(order_fire)] <= chan_i.job.tag;
      end
      order_count_q <= order_count_q + 3'(chan_fire) - 3'(order_fire);
      order_ahead_q <= order_ahead_q + 2'(order_capture) - 2'(stage_release);
    end
  end

  a_order_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      order_valid_o |-> (order_count_q != '0) && (order_o.job.tag == order_tag_q[0]))
  else $error("hx_qr: order out of order or without a channel");

  a_order_track_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) order_count_q < 3'(OrderTrackDepth))
  else $error("hx_qr: more orders owed than channels in flight");

  a_order_before_result :
  assert property (@(posedge clk) disable iff (!rst_ni) stage_release |-> order_ahead_q == 2'd1)
  else $error("hx_qr: result released before its order was offered");

  a_order_once :
  assert property (@(posedge clk) disable iff (!rst_ni) order_capture |-> order_ahead_q == '0)
  else $error("hx_qr: second order captured for one channel");

  a_order_tag_matches :
  assert property (@(posedge clk) disable iff (!rst_ni)
      stage_release |-> result.job.tag == order_q.job.tag)
  else $error("hx_qr: result and the last order belong to different channels");

  a_order_hold :
  assert property (@(posedge clk) disable iff (!rst_ni)
      order_valid_o && !order_ready_i |=> order_valid_o && $stable(
      order_o
  ))
  else $error("hx_qr: order dropped or changed under backpressure");

  a_order_rejected_empty :
  assert property (@(posedge clk) disable iff (!rst_ni) order_valid_o && hx_rejected(
      order_o.job.status
  ) |-> (order_o.perm == '0) && (order_o.gram == '0))
  else $error("hx_qr: rejected job with an order");

  a_order_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(order_valid_o))
  else $error("hx_qr: unknown order valid");

endmodule
