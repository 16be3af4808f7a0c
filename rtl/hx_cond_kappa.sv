// Finishing pipeline of the estimator: block sums, kappa in U8.8 and the channel's K.
module hx_cond_kappa
  import hx_pkg::*;
  import hx_cond_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic                         skip_i,      // rejected job, outputs zero
    input  logic                         singular_i,
    input  logic        [           3:0] streams_i,
    input  logic signed [  PowWidth-1:0] ar_i,
    input  logic        [  PowWidth-1:0] cr_i,
    input  exp_t                         e10_i,
    input  square_t     [MaxStreams-1:0] qx_i,
    input  exp_t        [MaxStreams-1:0] ex_i,
    input  square_t     [MaxStreams-1:0] qy_i,
    input  exp_t        [MaxStreams-1:0] ey_i,
    input  hx_kappa_t                    kappa_th_i,
    input  hx_k_t                        k_low_i,
    input  hx_k_t                        k_high_i,
    output logic                         valid_o,
    output hx_kappa_t                    kappa_o,
    output hx_k_t                        chan_k_o,
    output logic                         singular_o
);

  localparam int unsigned SumWidth = SquareWidth + 3;
  localparam int unsigned Stages = 14;
  localparam hx_kappa_t KappaMax = '1;

  typedef logic [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic skip;
    logic singular;
    hx_kappa_t kappa_th;
    hx_k_t k_low;
    hx_k_t k_high;
  } side_t;

  logic [Stages-1:0] valid_q;
  side_t side_q[Stages];

  // INPUT AND LARGEST EXPONENTS
  square_t [MaxStreams-1:0] qx1_q, qy1_q;
  exp_t [MaxStreams-1:0] ex1_q, ey1_q;
  logic signed [PowWidth-1:0] ar1_q;
  logic [PowWidth-1:0] cr1_q;
  exp_t e10_1_q;
  exp_t top_x1_q, top_y1_q;
  exp_t top_x, top_y;

  function automatic exp_t larger(input exp_t first, input exp_t second);
    return (second > first) ? second : first;
  endfunction

  // exponents of unused streams are replaced by that of stream 0, which is always used
  function automatic exp_t largest(input exp_t [MaxStreams-1:0] exponents,
                                   input logic [3:0] streams);
    exp_t [MaxStreams-1:0] used;
    exp_t low, high;
    for (int unsigned k = 0; k < MaxStreams; k++) begin
      used[k] = (4'(k) < streams) ? exponents[k] : exponents[0];
    end
    low  = larger(larger(used[0], used[1]), larger(used[2], used[3]));
    high = larger(larger(used[4], used[5]), larger(used[6], used[7]));
    return larger(low, high);
  endfunction

  assign top_x = largest(ex_i, streams_i);
  assign top_y = largest(ey_i, streams_i);

  always_ff @(posedge clk) begin
    if (start_i) begin
      for (int unsigned k = 0; k < MaxStreams; k++) begin
        qx1_q[k] <= (4'(k) < streams_i) ? qx_i[k] : '0;
        qy1_q[k] <= (4'(k) < streams_i) ? qy_i[k] : '0;
      end
      ex1_q    <= ex_i;
      ey1_q    <= ey_i;
      ar1_q    <= ar_i;
      cr1_q    <= cr_i;
      e10_1_q  <= e10_i;
      top_x1_q <= top_x;
      top_y1_q <= top_y;
    end
  end

  // ALIGNED TERMS
  square_t [MaxStreams-1:0] tx2_q, ty2_q;
  logic signed [PowWidth-1:0] ar2_q;
  logic [PowWidth-1:0] cr2_q;
  exp_t e_base2_q;

  function automatic square_t align(input square_t value, input exp_t top, input exp_t exponent);
    exp_t distance;
    distance = (top - exponent) <<< 1;
    return (distance >= exp_t'(SquareWidth)) ? '0 : value >> distance;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned k = 0; k < MaxStreams; k++) begin
        tx2_q[k] <= align(qx1_q[k], top_x1_q, ex1_q[k]);
        ty2_q[k] <= align(qy1_q[k], top_y1_q, ey1_q[k]);
      end
      ar2_q <= ar1_q;
      cr2_q <= cr1_q;
      e_base2_q <= e10_1_q - 10'sd16 + ((top_y1_q - top_x1_q) <<< 1);
    end
  end

  // BLOCK SUMS
  sum_t [1:0] nx3_q, ny3_q;
  logic signed [PowWidth-1:0] ar3_q;
  logic [PowWidth-1:0] cr3_q;
  exp_t e_base3_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned half = 0; half < 2; half++) begin
        nx3_q[half] <= sum_t'(tx2_q[4*half]) + sum_t'(tx2_q[4*half+1]) + sum_t'(tx2_q[4*half+2])
                     + sum_t'(tx2_q[4*half+3]);
        ny3_q[half] <= sum_t'(ty2_q[4*half]) + sum_t'(ty2_q[4*half+1]) + sum_t'(ty2_q[4*half+2])
                     + sum_t'(ty2_q[4*half+3]);
      end
      ar3_q <= ar2_q;
      cr3_q <= cr2_q;
      e_base3_q <= e_base2_q;
    end
  end

  sum_t nx4_q, ny4_q;
  logic signed [PowWidth-1:0] ar4_q;
  logic [PowWidth-1:0] cr4_q;
  exp_t e_base4_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      nx4_q <= nx3_q[0] + nx3_q[1];
      ny4_q <= ny3_q[0] + ny3_q[1];
      ar4_q <= ar3_q;
      cr4_q <= cr3_q;
      e_base4_q <= e_base3_q;
    end
  end

  // NORMALISE
  mant_t ma5_q, mc5_q, mx5_q, my5_q;
  exp_t e_base5_q, ea5_q, ec5_q, enx5_q, eny5_q;
  logic degenerate5_q;
  exp_t ea, ec, enx, eny;

  always_comb begin
    ea  = norm_exp(WideWidth'(ar4_q));
    ec  = norm_exp(WideWidth'(cr4_q));
    enx = norm_exp(WideWidth'(nx4_q));
    eny = norm_exp(WideWidth'(ny4_q));
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      ma5_q <= norm_mant(wide_t'(ar4_q), ea);
      mc5_q <= norm_mant(wide_t'({1'b0, cr4_q}), ec);
      mx5_q <= norm_mant(wide_t'({1'b0, nx4_q}), enx);
      my5_q <= norm_mant(wide_t'({1'b0, ny4_q}), eny);
      e_base5_q <= e_base4_q;
      ea5_q <= ea;
      ec5_q <= ec;
      enx5_q <= enx;
      eny5_q <= eny;
      degenerate5_q <= (ar4_q <= 0) || (cr4_q == '0) || (nx4_q == '0) || (ny4_q == '0);
    end
  end

  // RATIO OPERANDS
  localparam int unsigned OpWidth = 18;
  logic [2*MantWidth-1:0] p_full, q_full;
  logic [OpWidth-1:0] p6_q, q6_q;
  exp_t e6_q;
  logic degenerate6_q;

  assign p_full = MantWidth'(ma5_q) * MantWidth'(my5_q);
  assign q_full = MantWidth'(mc5_q) * MantWidth'(mx5_q);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      p6_q <= OpWidth'(p_full >> 16);
      q6_q <= OpWidth'(q_full >> 16);
      e6_q <= e_base5_q + ea5_q + eny5_q - ec5_q - enx5_q;
      degenerate6_q <= degenerate5_q;
    end
  end

  logic [2*OpWidth-1:0] t7_q;
  logic [OpWidth-1:0] p7_q;
  exp_t e7_q;
  logic degenerate7_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      t7_q <= p6_q * q6_q;
      p7_q <= p6_q;
      e7_q <= -e6_q;
      degenerate7_q <= degenerate6_q;
    end
  end

  // RECIPROCAL SQUARE ROOT OF P*Q*2^-E0
  logic root_valid;
  logic root_start;
  seed_t root_y;
  exp_t root_q;
  logic [OpWidth-1:0] p_delay_q[4];
  logic degenerate_delay_q[4];

  // A rejected or singular job carries no estimate, so the root is not started for it.
  assign root_start = valid_q[6] && !side_q[6].skip && !side_q[6].singular;

  hx_cond_rsqrt #(
      .XWidth(2 * OpWidth)
  ) u_rsqrt (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(root_start),
      .x_i    ((t7_q == '0) ? 36'd1 : t7_q),
      .e_i    (e7_q),
      .valid_o(root_valid),
      .y_o    (root_y),
      .q_o    (root_q)
  );

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      p_delay_q[0] <= p7_q;
      degenerate_delay_q[0] <= degenerate7_q;
    end
    for (int unsigned stage = 1; stage < 4; stage++) begin
      if (valid_q[6+stage]) begin
        p_delay_q[stage] <= p_delay_q[stage-1];
        degenerate_delay_q[stage] <= degenerate_delay_q[stage-1];
      end
    end
  end

  // KAPPA
  logic [OpWidth+SeedWidth-1:0] kappa12_q;
  exp_t shift12_q;
  logic degenerate12_q;

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      kappa12_q <= p_delay_q[3] * root_y;
      shift12_q <= -10'sd9 - root_q;
      degenerate12_q <= degenerate_delay_q[3];
    end
  end

  hx_kappa_t kappa13_q;
  dwide_t kappa_shifted;

  assign kappa_shifted = shift(wide_t'({1'b0, kappa12_q}), shift12_q);

  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      if (side_q[11].skip) begin
        kappa13_q <= '0;
      end else if (side_q[11].singular || degenerate12_q || (kappa_shifted > 128'sd65535)) begin
        kappa13_q <= KappaMax;
      end else begin
        kappa13_q <= hx_kappa_t'(kappa_shifted);
      end
    end
  end

  // CHANNEL K
  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      kappa_o <= kappa13_q;
      singular_o <= side_q[12].singular && !side_q[12].skip;
      if (side_q[12].skip) begin
        chan_k_o <= '0;
      end else begin
        chan_k_o <= (kappa13_q > side_q[12].kappa_th) ? side_q[12].k_high : side_q[12].k_low;
      end
    end
  end

  // VALID AND SIDEBAND
  always_ff @(posedge clk) begin
    if (start_i) begin
      side_q[0] <= '{
          skip: skip_i,
          singular: singular_i,
          kappa_th: kappa_th_i,
          k_low: k_low_i,
          k_high: k_high_i
      };
    end
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_root_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) root_valid |-> valid_q[10])
  else $error("hx_cond_kappa: root out of step with the pipeline");

  a_singular_max :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_o && singular_o |-> kappa_o == KappaMax)
  else $error("hx_cond_kappa: singular channel without the maximum code");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
