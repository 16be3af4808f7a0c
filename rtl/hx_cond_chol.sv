// Cholesky factor of the normalised Gram matrix and the two triangular solves of the inverse-norm estimate.
module hx_cond_chol
  import hx_pkg::*;
  import hx_cond_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic    [           3:0] streams_i,
    input  mant_t   [MaxStreams-1:0] diag_i,
    input  cmant_t  [   OffDiag-1:0] off_i,
    output logic                     done_o,
    output logic                     singular_o,
    output square_t [MaxStreams-1:0] qx_o,        // squared mantissas of x
    output exp_t    [MaxStreams-1:0] ex_o,
    output square_t [MaxStreams-1:0] qy_o,        // squared mantissas of y
    output exp_t    [MaxStreams-1:0] ey_o
);

  localparam int unsigned Lanes = MaxStreams;
  localparam int unsigned ProdWidth = 2 * MantWidth + 1;
  localparam int unsigned StepCycles = 8;
  localparam int unsigned BackCycles = 4;

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic [2:0] index_t;

  typedef enum logic [1:0] {
    StIdle,
    StChol,
    StBack
  } state_e;

  // CONTROL
  state_e state_q;
  logic [3:0] streams_q;
  index_t step_q;  // pivot k, or row i of the backward solve
  logic [2:0] phase_q;
  logic last_step;
  logic singular_now;

  assign last_step = ({1'b0, step_q} == streams_q - 4'd1);

  // MATRIX, R0 IN PLACE
  cmant_t [MaxStreams-1:0][MaxStreams-1:0] a_q;  // [row][column], row <= column
  seed_t [MaxStreams-1:0] p_q;  // reciprocal square root of each pivot
  exp_t [MaxStreams-1:0] q_q;

  mant_t pivot;
  assign pivot = a_q[step_q][step_q].re;
  assign singular_now = (state_q == StChol) && (phase_q == 3'd0) && (pivot <= mant_t'(PivotMin));

  // PIVOT RECIPROCAL SQUARE ROOT
  logic  rsqrt_valid;
  seed_t rsqrt_y;
  exp_t  rsqrt_q;

  hx_cond_rsqrt #(
      .XWidth(MantWidth - 1)
  ) u_rsqrt (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i((state_q == StChol) && (phase_q == 3'd0) && !singular_now),
      .x_i    (pivot[MantWidth-2:0]),
      .e_i    (-10'sd16),
      .valid_o(rsqrt_valid),
      .y_o    (rsqrt_y),
      .q_o    (rsqrt_q)
  );

  // ROW SCALING
  // Row k is copied out of the matrix before the root is ready, and the finished row of R0 is kept
  // beside it, so no multiplier operand waits on a row select.
  cmant_t [MaxStreams-1:0] pivot_row_q;
  cmant_t [MaxStreams-1:0] r_row_q;
  cmant_t [MaxStreams-1:0] sol_r_q;  // row k of R0 (forward) or column i (backward)
  cmant_t [MaxStreams-1:0] new_row;
  logic signed [ProdWidth-1:0] row_prod_re_q[MaxStreams];
  logic signed [ProdWidth-1:0] row_prod_im_q[MaxStreams];
  logic [4:0] row_shift_q;
  logic row_write;

  always_ff @(posedge clk) begin
    if (rsqrt_valid) begin
      for (int unsigned col = 0; col < MaxStreams; col++) begin
        row_prod_re_q[col] <= pivot_row_q[col].re * $signed({1'b0, rsqrt_y});
        row_prod_im_q[col] <= pivot_row_q[col].im * $signed({1'b0, rsqrt_y});
      end
      row_shift_q <= 5'(10'sd17 + rsqrt_q);
    end
  end

  assign row_write = (state_q == StChol) && (phase_q == 3'd5);

  always_comb begin
    for (int unsigned col = 0; col < MaxStreams; col++) begin
      new_row[col] = '0;
      if (3'(col) == step_q) begin
        new_row[col].re = sat_mant_word(wide_t'(row_prod_re_q[col]) >>> row_shift_q);
      end else if ((3'(col) > step_q) && (4'(col) < streams_q)) begin
        new_row[col].re = sat_mant_word(wide_t'(row_prod_re_q[col]) >>> row_shift_q);
        new_row[col].im = sat_mant_word(wide_t'(row_prod_im_q[col]) >>> row_shift_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == StChol) && (phase_q == 3'd1)) begin
      pivot_row_q <= a_q[step_q];
    end
    if (row_write) begin
      r_row_q <= new_row;
    end

    // The solve lanes get their own copy of the row, which the backward solve reloads with a
    // column, so their multipliers take the operand without a select by state and the trailing
    // update keeps r_row_q to itself.
    if (row_write) begin
      sol_r_q <= new_row;
    end else if ((state_q == StBack) && (phase_q == 3'd0)) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        sol_r_q[row] <= a_q[row][step_q];
      end
    end
  end

  // TRAILING UPDATE
  // Rows k+1 to n-1 are issued one a cycle from phase 6, nearest row first, so the next pivot is
  // ready at phase 8 while the farther rows are still being updated behind it.
  // r_ki of the row being issued is picked a cycle ahead into upd_lead_q, from the new row of R0
  // for the first row, so the lane multipliers take it without a select by row.
  logic upd_active_q;
  index_t upd_row_q;
  cmant_t upd_lead_q;
  prod_t [Lanes-1:0][3:0] upd_prod_q;
  logic upd_write_q;
  index_t upd_write_row_q;

  always_ff @(posedge clk) begin
    if (row_write) begin
      upd_lead_q <= new_row[step_q+3'd1];
    end else if (upd_active_q) begin
      upd_lead_q <= r_row_q[upd_row_q+3'd1];
    end
  end

  always_ff @(posedge clk) begin
    if (upd_active_q) begin
      for (int unsigned col = 0; col < Lanes; col++) begin
        upd_prod_q[col][0] <= upd_lead_q.re * r_row_q[col].re;
        upd_prod_q[col][1] <= upd_lead_q.im * r_row_q[col].im;
        upd_prod_q[col][2] <= upd_lead_q.re * r_row_q[col].im;
        upd_prod_q[col][3] <= upd_lead_q.im * r_row_q[col].re;
      end
      upd_write_row_q <= upd_row_q;
    end
  end

  // FORWARD SOLVE
  cacc_t [MaxStreams-1:0] acc_q;  // s during the forward solve, t during the backward solve
  cacc_t w_q;
  cmant_t mw_q;
  exp_t ew_q;
  cmant_t [MaxStreams-1:0] mx_q;
  exp_t [MaxStreams-1:0] ex_q;
  acc_t b_value;
  exp_t w_exp;

  assign b_value = (acc_q[step_q].re <= acc_t'(0)) ? acc_t'(1 << AccFrac) : -acc_t'(1 << AccFrac);
  assign w_exp   = norm_exp(mag(wide_t'(w_q.re)) | mag(wide_t'(w_q.im)));

  function automatic mant_t scale_mant(input mant_t value, input seed_t p);
    logic signed [ProdWidth-1:0] prod;
    prod = value * $signed({1'b0, p});
    return mant_t'(prod >>> 18);
  endfunction

  // The root of the current pivot is also held alone, so x_k is scaled without a select by step.
  seed_t  pivot_p_q;
  exp_t   pivot_q_q;
  cmant_t x_new;
  exp_t   x_exp;

  assign x_new = '{re: scale_mant(mw_q.re, pivot_p_q), im: scale_mant(mw_q.im, pivot_p_q)};
  assign x_exp = ew_q + 10'sd1 - pivot_q_q;

  // BACKWARD SOLVE
  cmant_t mt_q;
  exp_t   et_q;
  exp_t   t_exp;

  assign t_exp = norm_exp(mag(wide_t'(acc_q[step_q].re)) | mag(wide_t'(acc_q[step_q].im)));

  // SOLVE LANES
  // Lane j multiplies column j of row k (forward, conjugated) or row j of column i (backward).
  // The element just solved, x_k or y_i, is kept in its own register beside mx_q, so the lane
  // multipliers take their scalar without a select by step.
  prod_t [Lanes-1:0][3:0] sol_prod_q;  // r.re*m.re, r.im*m.im, r.re*m.im, r.im*m.re
  cmant_t sol_scalar_q;
  exp_t sol_exp_q;
  logic [Lanes-1:0] sol_mask_q;
  logic sol_forward_q;
  exp_t sol_shift_q;
  logic sol_valid_q;
  square_t square_q;
  logic square_x_q;
  logic square_valid_q;
  index_t square_index_q;

  logic sol_issue;
  logic sol_forward;

  always_comb begin
    sol_forward = (state_q == StChol);
    sol_issue = ((state_q == StChol) && (phase_q == 3'd6))
             || ((state_q == StBack) && (phase_q == 3'd2));
  end

  always_ff @(posedge clk) begin
    if (sol_issue) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        sol_prod_q[lane][0] <= sol_r_q[lane].re * sol_scalar_q.re;
        sol_prod_q[lane][1] <= sol_r_q[lane].im * sol_scalar_q.im;
        sol_prod_q[lane][2] <= sol_r_q[lane].re * sol_scalar_q.im;
        sol_prod_q[lane][3] <= sol_r_q[lane].im * sol_scalar_q.re;
        sol_mask_q[lane] <= sol_forward ? (3'(lane) > step_q) && (4'(lane) < streams_q)
                                        : (3'(lane) < step_q);
      end
      sol_forward_q <= sol_forward;
      sol_shift_q <= sol_exp_q - 10'sd16;
      square_q <= square_t'(sol_scalar_q.re * sol_scalar_q.re)
          + square_t'(sol_scalar_q.im * sol_scalar_q.im);
      square_index_q <= step_q;
      square_x_q <= sol_forward;
    end
  end

  // DATAPATH REGISTERS
  always_ff @(posedge clk) begin
    if (start_i) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        for (int unsigned col = 0; col < MaxStreams; col++) begin
          if (row == col) begin
            a_q[row][col] <= '{re: diag_i[row], im: '0};
          end else if (row < col) begin
            a_q[row][col] <= off_i[hx_off_index(row, col)];
          end else begin
            a_q[row][col] <= '0;
          end
        end
        acc_q[row] <= '0;
      end
    end else begin
      // row k of R0
      if (row_write) begin
        for (int unsigned col = 0; col < MaxStreams; col++) begin
          if ((3'(col) >= step_q) && (4'(col) < streams_q)) begin
            a_q[step_q][col] <= new_row[col];
          end
        end
      end

      // trailing rows, a_ij - conj(r_ki) r_kj
      if (upd_write_q) begin
        for (int unsigned col = 0; col < MaxStreams; col++) begin
          if ((3'(col) >= upd_write_row_q) && (4'(col) < streams_q)) begin
            wide_t re, im;
            re = (wide_t'(upd_prod_q[col][0]) + wide_t'(upd_prod_q[col][1])) >>> 16;
            im = (wide_t'(upd_prod_q[col][2]) - wide_t'(upd_prod_q[col][3])) >>> 16;
            if (3'(col) == upd_write_row_q) begin
              a_q[upd_write_row_q][col] <= '{
                  re: sat_mant_word(wide_t'(a_q[upd_write_row_q][col].re) - re),
                  im: '0
              };
            end else begin
              a_q[upd_write_row_q][col] <= '{
                  re: sat_mant_word(wide_t'(a_q[upd_write_row_q][col].re) - re),
                  im: sat_mant_word(wide_t'(a_q[upd_write_row_q][col].im) - im)
              };
            end
          end
        end
      end

      // solve accumulators
      if (sol_valid_q) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (sol_mask_q[lane]) begin
            wide_t re, im;
            acc_t term_re, term_im;
            if (sol_forward_q) begin
              re = wide_t'(sol_prod_q[lane][0]) + wide_t'(sol_prod_q[lane][1]);
              im = wide_t'(sol_prod_q[lane][2]) - wide_t'(sol_prod_q[lane][3]);
            end else begin
              re = wide_t'(sol_prod_q[lane][0]) - wide_t'(sol_prod_q[lane][1]);
              im = wide_t'(sol_prod_q[lane][2]) + wide_t'(sol_prod_q[lane][3]);
            end
            term_re = sat_acc_word(shift_word(re, sol_shift_q));
            term_im = sat_acc_word(shift_word(im, sol_shift_q));
            if (sol_forward_q) begin
              acc_q[lane].re <= sat_acc_word(wide_t'(acc_q[lane].re) + wide_t'(term_re));
              acc_q[lane].im <= sat_acc_word(wide_t'(acc_q[lane].im) + wide_t'(term_im));
            end else begin
              acc_q[lane].re <= sat_acc_word(wide_t'(acc_q[lane].re) - wide_t'(term_re));
              acc_q[lane].im <= sat_acc_word(wide_t'(acc_q[lane].im) - wide_t'(term_im));
            end
          end
        end
      end

      // x to t once the last pivot is known
      if ((state_q == StChol) && (phase_q == 3'd6) && last_step) begin
        for (int unsigned row = 0; row < MaxStreams; row++) begin
          acc_q[row] <= '{
              re: sat_acc_word(shift_word(wide_t'(mx_q[row].re), ex_q[row])),
              im: sat_acc_word(shift_word(wide_t'(mx_q[row].im), ex_q[row]))
          };
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    // forward solve, one element a step
    if ((state_q == StChol) && (phase_q == 3'd0)) begin
      w_q <= '{
          re: sat_acc_word(wide_t'(b_value) - wide_t'(acc_q[step_q].re)),
          im: sat_acc_word(-wide_t'(acc_q[step_q].im))
      };
    end
    if ((state_q == StChol) && (phase_q == 3'd1)) begin
      mw_q <= '{re: norm_mant(wide_t'(w_q.re), w_exp), im: norm_mant(wide_t'(w_q.im), w_exp)};
      ew_q <= w_exp;
    end
    if (start_i) begin
      mx_q <= '0;
      ex_q <= '0;
    end else if ((state_q == StChol) && (phase_q == 3'd5)) begin
      mx_q[step_q] <= x_new;
      ex_q[step_q] <= x_exp;
    end
    if ((state_q == StChol) && (phase_q == 3'd5)) begin
      sol_scalar_q <= x_new;
      sol_exp_q <= x_exp;
    end
    if (rsqrt_valid) begin
      p_q[step_q] <= rsqrt_y;
      q_q[step_q] <= rsqrt_q;
      pivot_p_q   <= rsqrt_y;
      pivot_q_q   <= rsqrt_q;
    end

    // backward solve, one element a step
    if ((state_q == StBack) && (phase_q == 3'd0)) begin
      mt_q <= '{
          re: norm_mant(wide_t'(acc_q[step_q].re), t_exp),
          im: norm_mant(wide_t'(acc_q[step_q].im), t_exp)
      };
      et_q <= t_exp;
    end
    if ((state_q == StBack) && (phase_q == 3'd1)) begin
      sol_scalar_q <= '{
          re: scale_mant(mt_q.re, p_q[step_q]),
          im: scale_mant(mt_q.im, p_q[step_q])
      };
      sol_exp_q <= et_q + 10'sd1 - q_q[step_q];
      ey_o[step_q] <= et_q + 10'sd1 - q_q[step_q];
    end

    // squared magnitudes
    if (start_i) begin
      qx_o <= '0;
      qy_o <= '0;
      ex_o <= '0;
      ey_o <= '0;
    end else if (square_valid_q) begin
      if (square_x_q) begin
        qx_o[square_index_q] <= square_q;
        ex_o[square_index_q] <= ex_q[square_index_q];
      end else begin
        qy_o[square_index_q] <= square_q;
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      streams_q      <= '0;
      step_q         <= '0;
      phase_q        <= '0;
      upd_active_q   <= 1'b0;
      upd_row_q      <= '0;
      upd_write_q    <= 1'b0;
      sol_valid_q    <= 1'b0;
      square_valid_q <= 1'b0;
      done_o         <= 1'b0;
      singular_o     <= 1'b0;
    end else begin
      sol_valid_q    <= sol_issue;
      square_valid_q <= sol_issue;
      upd_write_q    <= upd_active_q;

      // trailing update rows
      if (row_write && !last_step) begin
        upd_active_q <= 1'b1;
        upd_row_q    <= step_q + 3'd1;
      end else if (upd_active_q) begin
        if ({1'b0, upd_row_q} == streams_q - 4'd1) begin
          upd_active_q <= 1'b0;
        end else begin
          upd_row_q <= upd_row_q + 3'd1;
        end
      end

      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q    <= StChol;
            streams_q  <= streams_i;
            step_q     <= '0;
            phase_q    <= '0;
            done_o     <= 1'b0;
            singular_o <= 1'b0;
          end
        end
        StChol: begin
          if (singular_now) begin
            state_q    <= StIdle;
            singular_o <= 1'b1;
            done_o     <= 1'b1;
          end else if (phase_q == 3'(StepCycles - 1)) begin
            phase_q <= '0;
            if (last_step) begin
              state_q <= StBack;
            end else begin
              step_q <= step_q + 3'd1;
            end
          end else begin
            phase_q <= phase_q + 3'd1;
          end
        end
        StBack: begin
          if (phase_q == 3'(BackCycles - 1)) begin
            phase_q <= '0;
            if (step_q == '0) begin
              state_q <= StIdle;
              done_o  <= 1'b1;
            end else begin
              step_q <= step_q - 3'd1;
            end
          end else begin
            phase_q <= phase_q + 3'd1;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> state_q == StIdle && !upd_active_q)
  else $error("hx_cond_chol: start while busy");

  a_rsqrt_phase :
  assert property (@(posedge clk) disable iff (!rst_ni) rsqrt_valid |-> state_q == StChol && phase_q == 3'd4)
  else $error("hx_cond_chol: pivot root out of phase");

  a_update_ahead :
  assert property (@(posedge clk) disable iff (!rst_ni)
      upd_write_q && (state_q == StChol) |-> upd_write_row_q > step_q || phase_q < 3'd4)
  else $error("hx_cond_chol: trailing row written after its step began");

  a_lead_picked :
  assert property (@(posedge clk) disable iff (!rst_ni) upd_active_q |-> upd_lead_q == r_row_q[upd_row_q])
  else $error("hx_cond_chol: trailing update lead is not r_ki of its row");

  a_solve_row :
  assert property (@(posedge clk) disable iff (!rst_ni) sol_issue && sol_forward |-> sol_r_q == r_row_q)
  else $error("hx_cond_chol: forward solve lanes do not hold row k of R0");

  a_scalar_solved :
  assert property (@(posedge clk) disable iff (!rst_ni)
      sol_issue && sol_forward |-> sol_scalar_q == mx_q[step_q] && sol_exp_q == ex_q[step_q])
  else $error("hx_cond_chol: forward solve scalar is not x_k");

  a_pivot_root_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (state_q == StChol) && (phase_q == 3'd5) |-> pivot_p_q == p_q[step_q] && pivot_q_q == q_q[step_q])
  else $error("hx_cond_chol: held root is not that of the current pivot");

  a_term_shift_range :
  assert property (@(posedge clk) disable iff (!rst_ni) sol_valid_q |-> (sol_shift_q >= -10'sd32) && (sol_shift_q <= 10'sd23))
  else
    $error("hx_cond_chol: solve term shift %0d outside the range the shifter covers", sol_shift_q);

  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_ni) sol_issue |-> (sol_exp_q >= -10'sd16) && (sol_exp_q <= 10'sd39))
  else $error("hx_cond_chol: solve exponent %0d outside its range", sol_exp_q);

  a_positive_diagonal :
  assert property (@(posedge clk) disable iff (!rst_ni) row_write |=> a_q[$past(
      step_q
  )][$past(
      step_q
  )].re > 0)
  else $error("hx_cond_chol: non-positive diagonal in R0");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
