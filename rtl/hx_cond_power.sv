// Power method on the normalised Gram matrix, ten iterations with a block exponent.
module hx_cond_power
  import hx_pkg::*;
  import hx_cond_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic        [           3:0] streams_i,
    input  mant_t       [MaxStreams-1:0] diag_i,     // normalised Gram, real diagonal
    input  cmant_t      [   OffDiag-1:0] off_i,      // index hx_off_index(row, column)
    output logic                         done_o,
    output logic signed [  PowWidth-1:0] ar_o,       // Rayleigh numerator
    output logic        [  PowWidth-1:0] cr_o,       // squared norm of the ninth vector
    output exp_t                         e_o         // block exponent of the tenth vector
);

  localparam int unsigned Lanes = MaxStreams;
  localparam int unsigned ImagWidth = MantWidth + 1;  // holds the negated imaginary parts
  localparam int unsigned ProdWidth = MantWidth + ImagWidth;
  localparam int unsigned LaneWidth = ProdWidth + 1;
  localparam int unsigned PairWidth = ProdWidth + 2;

  typedef logic signed [ImagWidth-1:0] imag_t;
  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [PowWidth-1:0] sum_t;

  typedef struct packed {
    imag_t im;
    mant_t re;
  } operand_t;

  typedef struct packed {
    sum_t im;
    sum_t re;
  } csum_t;

  typedef enum logic [1:0] {
    StIdle,
    StIssue,
    StWait,
    StRayleigh
  } state_e;

  // what a lane pass computes
  typedef enum logic [1:0] {
    PassRow,
    PassNumerator,
    PassDenominator
  } pass_e;

  // HERMITIAN MATRIX
  // The lower triangle is stored conjugated, so every lane forms a plain complex product.
  operand_t [MaxStreams-1:0][MaxStreams-1:0] herm_q;  // [row][column]

  always_ff @(posedge clk) begin
    if (start_i) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        for (int unsigned col = 0; col < MaxStreams; col++) begin
          if (row == col) begin
            herm_q[row][col] <= '{re: diag_i[row], im: '0};
          end else if (row < col) begin
            herm_q[row][col] <= '{
                re: off_i[hx_off_index(row, col)].re,
                im: imag_t'(off_i[hx_off_index(row, col)].im)
            };
          end else begin
            herm_q[row][col] <= '{
                re: off_i[hx_off_index(col, row)].re,
                im: -imag_t'(off_i[hx_off_index(col, row)].im)
            };
          end
        end
      end
    end
  end

  // CONTROL
  state_e state_q;
  logic [3:0] iter_q;
  logic [2:0] issue_q;  // row, row pair or Rayleigh pass being issued
  logic [3:0] issues;
  logic pair_mode_q;
  logic [3:0] streams_q;
  logic issue_valid;
  logic last_issue;
  logic norm_now;
  pass_e issue_pass;

  assign issues = pair_mode_q ? ((streams_q + 4'd1) >> 1) : streams_q;
  assign issue_valid = (state_q == StIssue) || (state_q == StRayleigh);
  assign last_issue = (state_q == StIssue) && ({1'b0, issue_q} == issues - 4'd1);

  always_comb begin
    if (state_q != StRayleigh) begin
      issue_pass = PassRow;
    end else if (issue_q == '0) begin
      issue_pass = PassNumerator;
    end else begin
      issue_pass = PassDenominator;
    end
  end

  // LANE OPERANDS
  // Lanes 4 to 7 take the second row of a pair when four streams or fewer are detected. The
  // Rayleigh passes multiply conj(v9) by v10 and by v9.
  logic [Lanes-1:0][2:0] lane_row;
  logic [Lanes-1:0][2:0] lane_col;
  operand_t [Lanes-1:0] lane_a;
  cmant_t [Lanes-1:0] lane_b;
  cmant_t [MaxStreams-1:0] vec_q;
  cmant_t [MaxStreams-1:0] prev_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (pair_mode_q && (issue_pass == PassRow)) begin
        lane_row[lane] = {issue_q[1:0], (lane >= Lanes / 2) ? 1'b1 : 1'b0};
        lane_col[lane] = 3'(lane % (Lanes / 2));
      end else begin
        lane_row[lane] = issue_q;
        lane_col[lane] = 3'(lane);
      end
      if (issue_pass == PassRow) begin
        lane_a[lane] = herm_q[lane_row[lane]][lane_col[lane]];
        lane_b[lane] = vec_q[lane_col[lane]];
      end else begin
        lane_a[lane] = '{re: prev_q[lane].re, im: -imag_t'(prev_q[lane].im)};
        lane_b[lane] = (issue_pass == PassNumerator) ? vec_q[lane] : prev_q[lane];
      end
    end
  end

  // MULTIPLY
  prod_t [Lanes-1:0][3:0] prod_q;  // a.re*b.re, a.im*b.im, a.re*b.im, a.im*b.re
  logic [2:0] m_row_q;
  pass_e m_pass_q;
  logic m_valid_q;
  logic m_last_q;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        prod_q[lane][0] <= lane_a[lane].re * lane_b[lane].re;
        prod_q[lane][1] <= lane_a[lane].im * lane_b[lane].im;
        prod_q[lane][2] <= lane_a[lane].re * lane_b[lane].im;
        prod_q[lane][3] <= lane_a[lane].im * lane_b[lane].re;
      end
      m_row_q  <= lane_row[0];
      m_pass_q <= issue_pass;
    end
  end

  // FIRST ADDS
  pair_t [Lanes/2-1:0] part_re_q;
  pair_t [Lanes/2-1:0] part_im_q;
  logic [2:0] s1_row_q;
  pass_e s1_pass_q;
  logic s1_valid_q;
  logic s1_last_q;

  always_ff @(posedge clk) begin
    if (m_valid_q) begin
      for (int unsigned half = 0; half < Lanes / 2; half++) begin
        part_re_q[half] <= PairWidth'(LaneWidth'(prod_q[2*half][0]) - LaneWidth'(prod_q[2*half][1]))
            + PairWidth'(LaneWidth'(prod_q[2*half+1][0]) - LaneWidth'(prod_q[2*half+1][1]));
        part_im_q[half] <= PairWidth'(LaneWidth'(prod_q[2*half][2]) + LaneWidth'(prod_q[2*half][3]))
            + PairWidth'(LaneWidth'(prod_q[2*half+1][2]) + LaneWidth'(prod_q[2*half+1][3]));
      end
      s1_row_q  <= m_row_q;
      s1_pass_q <= m_pass_q;
    end
  end

  // SECOND ADDS
  csum_t [MaxStreams-1:0] z_q;
  logic [WideWidth-1:0] or_q;
  logic s2_last_q;
  sum_t low_re, low_im, high_re, high_im, full_re, full_im;
  logic [WideWidth-1:0] row_or;

  always_comb begin
    low_re  = sum_t'(part_re_q[0]) + sum_t'(part_re_q[1]);
    low_im  = sum_t'(part_im_q[0]) + sum_t'(part_im_q[1]);
    high_re = sum_t'(part_re_q[2]) + sum_t'(part_re_q[3]);
    high_im = sum_t'(part_im_q[2]) + sum_t'(part_im_q[3]);
    full_re = low_re + high_re;
    full_im = low_im + high_im;
    if (pair_mode_q) begin
      row_or = mag(wide_t'(low_re)) | mag(wide_t'(low_im)) | mag(wide_t'(high_re)) |
          mag(wide_t'(high_im));
    end else begin
      row_or = mag(wide_t'(full_re)) | mag(wide_t'(full_im));
    end
  end

  // NORMALISE
  exp_t norm_e;
  cmant_t [MaxStreams-1:0] norm_vec;

  always_comb begin
    norm_e = norm_exp(or_q);
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      norm_vec[row].re = norm_mant(wide_t'(z_q[row].re), norm_e);
      norm_vec[row].im = norm_mant(wide_t'(z_q[row].im), norm_e);
    end
  end

  assign norm_now = (state_q == StWait) && s2_last_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        vec_q[row] <= '{re: (4'(row) < streams_i) ? mant_t'(1 << 16) : '0, im: '0};
        z_q[row]   <= '0;
      end
      prev_q <= '0;
      or_q   <= '0;
    end else begin
      if (s1_valid_q && (s1_pass_q == PassRow)) begin
        if (pair_mode_q) begin
          z_q[s1_row_q]      <= '{re: low_re, im: low_im};
          z_q[s1_row_q+3'd1] <= '{re: high_re, im: high_im};
        end else begin
          z_q[s1_row_q] <= '{re: full_re, im: full_im};
        end
      end
      if (norm_now) begin
        vec_q  <= norm_vec;
        prev_q <= vec_q;
        or_q   <= '0;
      end else if (s1_valid_q && (s1_pass_q == PassRow)) begin
        or_q <= or_q | row_or;
      end
    end
  end

  // RAYLEIGH SUMS
  always_ff @(posedge clk) begin
    if (s1_valid_q && (s1_pass_q == PassNumerator)) begin
      ar_o <= full_re;
    end
    if (s1_valid_q && (s1_pass_q == PassDenominator)) begin
      cr_o <= full_re;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      iter_q      <= '0;
      issue_q     <= '0;
      pair_mode_q <= 1'b0;
      streams_q   <= '0;
      m_valid_q   <= 1'b0;
      m_last_q    <= 1'b0;
      s1_valid_q  <= 1'b0;
      s1_last_q   <= 1'b0;
      s2_last_q   <= 1'b0;
      done_o      <= 1'b0;
      e_o         <= '0;
    end else begin
      m_valid_q  <= issue_valid;
      m_last_q   <= last_issue;
      s1_valid_q <= m_valid_q;
      s1_last_q  <= m_last_q;
      s2_last_q  <= s1_last_q;
      if (s1_valid_q && (s1_pass_q == PassDenominator)) begin
        done_o <= 1'b1;
      end
      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q     <= StIssue;
            iter_q      <= 4'd1;
            issue_q     <= '0;
            streams_q   <= streams_i;
            pair_mode_q <= streams_i <= 4'd4;
            done_o      <= 1'b0;
          end
        end
        StIssue: begin
          if (last_issue) begin
            state_q <= StWait;
          end else begin
            issue_q <= issue_q + 3'd1;
          end
        end
        StWait: begin
          if (norm_now) begin
            e_o     <= norm_e;
            issue_q <= '0;
            if (iter_q == 4'(Iterations)) begin
              state_q <= StRayleigh;
            end else begin
              state_q <= StIssue;
              iter_q  <= iter_q + 4'd1;
            end
          end
        end
        StRayleigh: begin
          if (issue_q == 3'd1) begin
            state_q <= StIdle;
          end
          issue_q <= issue_q + 3'd1;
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
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> state_q == StIdle && !m_valid_q && !s1_valid_q)
  else $error("hx_cond_power: start while busy");

  a_streams_range :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> streams_i inside {[4'd1 : 4'd8]})
  else $error("hx_cond_power: stream count out of range");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_ni) done_o |-> state_q == StIdle)
  else $error("hx_cond_power: done while iterating");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
