// Sorted MMSE QR of the noise-augmented channel, three channels in flight.
module hx_qr
  import hx_pkg::*;
(
    input  logic       clk,
    input  logic       rst_ni,
    input  logic       chan_valid_i,
    output logic       chan_ready_o,
    input  hx_chan_t   chan_i,
    output logic       res_valid_o,
    input  logic       res_ready_i,
    output hx_qr_res_t res_o
);

  localparam int unsigned GExactWidth = 36;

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
      .chan_valid_i      (chan_valid_i),
      .chan_ready_o      (chan_ready_o),
      .chan_i            (chan_i),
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
  assign stage_release = array_done && out_free;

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

  a_stage_together :
  assert property (@(posedge clk) disable iff (!rst_ni) factor_idle == array_idle)
  else $error("hx_qr: ordering engine and Givens array out of step");

  a_res_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(res_valid_o))
  else $error("hx_qr: unknown result valid");

endmodule
