// Gram stage of the QR unit: exact H^H H one antenna per cycle, 1/sigma2 and sigma.
module hx_qr_gram
  import hx_pkg::*;
  import hx_qr_pkg::word_t;
#(
    localparam int unsigned GExactWidth = 36
) (
    input logic clk,
    input logic rst_ni,

    input  logic     chan_valid_i,
    output logic     chan_ready_o,
    input  hx_chan_t chan_i,
    input  logic     factor_free_soon_i,

    output logic gram_valid_o,
    input logic gram_ready_i,
    output hx_job_t job_o,
    output hx_sigma2_t sigma2_o,  // clamped
    output hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] h_o,  // masked
    output logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] g_re_o,  // [i][j], i <= j
    output logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] g_im_o,
    output hx_inv_sigma2_t inv_sigma2_o,
    output word_t sig_o  // sigma, 2^-16
);

  localparam int unsigned ProdWidth = 2 * SampleWidth;
  localparam int unsigned LastAntenna = MaxAntennas - 1;

  typedef enum logic [1:0] {
    GrIdle,
    GrAccum,
    GrDrain,
    GrHold
  } gram_state_e;

  gram_state_e state_q;
  logic [2:0] antenna_q;
  logic mult_valid_q;
  logic accept;

  hx_job_t job_q;
  hx_sigma2_t sigma2_q;
  hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] h_q;

  // READY
  // Ready stays low in the first cycle after reset so that nothing is taken while it ends. A
  // channel is taken only when the factor stage will be free by the time its Gram matrix is
  // done, so that no channel waits here and the latency holds under back-to-back traffic.
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign chan_ready_o = (state_q == GrIdle) && out_of_reset_q && factor_free_soon_i;
  assign accept = chan_valid_i && chan_ready_o;

  // CONTROL
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GrIdle;
      antenna_q <= '0;
      mult_valid_q <= 1'b0;
    end else begin
      mult_valid_q <= (state_q == GrAccum);
      unique case (state_q)
        GrIdle: begin
          if (accept) begin
            state_q   <= hx_rejected(chan_i.job.status) ? GrHold : GrAccum;
            antenna_q <= '0;
          end
        end
        GrAccum: begin
          antenna_q <= antenna_q + 3'd1;
          if (antenna_q == 3'(LastAntenna)) begin
            state_q <= GrDrain;
          end
        end
        GrDrain: state_q <= GrHold;
        GrHold: begin
          if (gram_ready_i) begin
            state_q <= GrIdle;
          end
        end
        default: state_q <= GrIdle;
      endcase
    end
  end

  // CHANNEL CAPTURE
  logic [3:0] streams;
  logic [3:0] antennas;

  assign streams  = chan_i.job.cfg.streams;
  assign antennas = chan_i.job.cfg.antennas;

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q <= chan_i.job;
      sigma2_q <= (chan_i.job.sigma2 < Sigma2Min) ? Sigma2Min : chan_i.job.sigma2;
      for (int unsigned c = 0; c < MaxStreams; c++) begin
        for (int unsigned a = 0; a < MaxAntennas; a++) begin
          if (!hx_rejected(chan_i.job.status) && (c < 32'(streams)) && (a < 32'(antennas))) begin
            h_q[c][a] <= chan_i.h[c][a];
          end else begin
            h_q[c][a] <= '0;
          end
        end
      end
    end else if (state_q == GrAccum) begin
      for (int unsigned c = 0; c < MaxStreams; c++) begin
        for (int unsigned a = 0; a < MaxAntennas; a++) begin
          h_q[c][a] <= h_q[c][(a+1)%MaxAntennas];
        end
      end
    end
  end

  // GRAM ARRAY
  // H rotates by one antenna a cycle, so the array always reads antenna slot 0 and needs no
  // multiplexer in front of its multipliers. Eight rotations restore the order for h_o.
  hx_cplx16_t [MaxStreams-1:0] column_sample;

  always_comb begin
    for (int unsigned c = 0; c < MaxStreams; c++) begin
      column_sample[c] = h_q[c][0];
    end
  end

  for (genvar i = 0; i < MaxStreams; i++) begin : g_row
    for (genvar j = 0; j < MaxStreams; j++) begin : g_col
      if (j >= i) begin : g_upper
        logic signed [ProdWidth-1:0] prod_ii_q;
        logic signed [ProdWidth-1:0] prod_qq_q;
        logic signed [ProdWidth-1:0] prod_iq_q;
        logic signed [ProdWidth-1:0] prod_qi_q;

        always_ff @(posedge clk) begin
          if (state_q == GrAccum) begin
            prod_ii_q <= column_sample[i].i * column_sample[j].i;
            prod_qq_q <= column_sample[i].q * column_sample[j].q;
            prod_iq_q <= column_sample[i].i * column_sample[j].q;
            prod_qi_q <= column_sample[i].q * column_sample[j].i;
          end
        end

        logic signed [GExactWidth-1:0] sum_re_q;
        logic signed [GExactWidth-1:0] sum_im_q;

        always_ff @(posedge clk) begin
          if (accept) begin
            sum_re_q <= '0;
            sum_im_q <= '0;
          end else if (mult_valid_q) begin
            sum_re_q <= sum_re_q + GExactWidth'(prod_ii_q) + GExactWidth'(prod_qq_q);
            sum_im_q <= sum_im_q + GExactWidth'(prod_iq_q) - GExactWidth'(prod_qi_q);
          end
        end

        assign g_re_o[i][j] = sum_re_q;
        assign g_im_o[i][j] = sum_im_q;
      end else begin : g_lower
        assign g_re_o[i][j] = '0;
        assign g_im_o[i][j] = '0;
      end
    end
  end

  // NOISE RECIPROCAL
  localparam hx_inv_sigma2_t InvSigma2Max = '1;

  logic [20:0] root_mant;
  logic [3:0] root_half_shift;
  logic [3:0] root_half_shift_q;
  logic [43:0] inv_rounded;
  hx_inv_sigma2_t inv_sigma2_q;

  hx_qr_rsqrt u_rsqrt (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .d_i     (31'(sigma2_q)),
      .y_o     (root_mant),
      .e_half_o(root_half_shift)
  );

  logic signed [43:0] root_square;
  logic unused_square_valid;
  logic [3:0] root_half_shift_d_q;

  hx_qr_mul #(
      .AWidth(22),
      .BWidth(22)
  ) u_square_mul (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    ($signed({1'b0, root_mant})),
      .b_i    ($signed({1'b0, root_mant})),
      .valid_o(unused_square_valid),
      .prod_o (root_square)
  );

  always_ff @(posedge clk) begin
    root_half_shift_d_q <= root_half_shift;
    root_half_shift_q   <= root_half_shift_d_q;
  end

  // The reciprocal settles during accumulation, so it is written only then and held in GrHold.
  always_ff @(posedge clk) begin
    if (accept) begin
      inv_sigma2_q <= '0;
    end else if ((state_q == GrAccum) || (state_q == GrDrain)) begin
      inv_sigma2_q <= (inv_rounded > 44'(InvSigma2Max)) ? InvSigma2Max : InvSigma2Width'(inv_rounded);
    end
  end

  logic [5:0] inv_shift;

  assign inv_shift   = 6'd12 + {1'b0, root_half_shift_q, 1'b0};
  assign inv_rounded = ($unsigned(root_square) + (44'd1 << (inv_shift - 6'd1))) >> inv_shift;

  // NOISE ROOT
  localparam int unsigned SigProdWidth = Sigma2Width + 22 + 1;
  localparam logic signed [SigProdWidth-1:0] SigMax = SigProdWidth'(2 ** (hx_qr_pkg::WordWidth - 1) - 1);

  logic signed [SigProdWidth-1:0] sig_prod;
  logic signed [SigProdWidth-1:0] sig_rounded;
  logic unused_sig_valid;
  logic [5:0] sig_shift;
  word_t sig_q;

  hx_qr_mul #(
      .AWidth(Sigma2Width + 1),
      .BWidth(22)
  ) u_sig_mul (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    ($signed({1'b0, sigma2_q})),
      .b_i    ($signed({1'b0, root_mant})),
      .valid_o(unused_sig_valid),
      .prod_o (sig_prod)
  );

  assign sig_shift   = 6'd13 + {2'd0, root_half_shift_q};
  assign sig_rounded = (sig_prod + (SigProdWidth'(1) <<< (sig_shift - 6'd1))) >>> sig_shift;

  always_ff @(posedge clk) begin
    if (accept) begin
      sig_q <= '0;
    end else if ((state_q == GrAccum) || (state_q == GrDrain)) begin
      sig_q <= (sig_rounded > SigMax) ? word_t'(SigMax) : word_t'(sig_rounded);
    end
  end

  // OUTPUTS
  assign gram_valid_o = (state_q == GrHold);
  assign job_o = job_q;
  assign sigma2_o = sigma2_q;
  assign h_o = h_q;
  assign inv_sigma2_o = inv_sigma2_q;
  assign sig_o = sig_q;

  // ASSERTIONS
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      gram_valid_o && !gram_ready_i |=> gram_valid_o && $stable(
      job_o
  ) && $stable(
      g_re_o
  ) && $stable(
      inv_sigma2_o
  ) && $stable(
      sig_o
  ))
  else $error("hx_qr_gram: result changed while held");

  a_no_accept_busy :
  assert property (@(posedge clk) disable iff (!rst_ni) accept |-> state_q == GrIdle)
  else $error("hx_qr_gram: channel accepted while busy");

endmodule
