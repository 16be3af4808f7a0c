// Sorted MMSE QR of the noise-augmented channel, two channels in flight.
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
  logic factor_free_soon;
  hx_job_t gram_job;
  hx_sigma2_t gram_sigma2;
  hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] gram_h;
  logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] gram_re;
  logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] gram_im;
  hx_inv_sigma2_t gram_inv_sigma2;

  hx_qr_gram u_gram (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .chan_valid_i      (chan_valid_i),
      .chan_ready_o      (chan_ready_o),
      .chan_i            (chan_i),
      .factor_free_soon_i(factor_free_soon),
      .gram_valid_o      (gram_valid),
      .gram_ready_i      (gram_ready),
      .job_o             (gram_job),
      .sigma2_o          (gram_sigma2),
      .h_o               (gram_h),
      .g_re_o            (gram_re),
      .g_im_o            (gram_im),
      .inv_sigma2_o      (gram_inv_sigma2)
  );

  // FACTOR STAGE
  hx_qr_factor u_factor (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .gram_valid_i(gram_valid),
      .gram_ready_o(gram_ready),
      .free_soon_o (factor_free_soon),
      .job_i       (gram_job),
      .sigma2_i    (gram_sigma2),
      .h_i         (gram_h),
      .g_re_i      (gram_re),
      .g_im_i      (gram_im),
      .inv_sigma2_i(gram_inv_sigma2),
      .res_valid_o (res_valid_o),
      .res_ready_i (res_ready_i),
      .res_o       (res_o)
  );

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

  a_res_known :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(res_valid_o))
  else $error("hx_qr: unknown result valid");

endmodule
