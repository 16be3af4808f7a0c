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
  localparam int unsigned ProdWidth = 2 * MantWidth;
  localparam int unsigned LaneWidth = ProdWidth + 1;
  localparam int unsigned PairWidth = ProdWidth + 2;

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [PowWidth-1:0] sum_t;

  typedef struct packed {
    sum_t im;
    sum_t re;
  } csum_t;

  typedef enum logic [1:0] {
    StIdle,
    StIssue,
    StWait
  } state_e;

  // MATRIX COPY
  cmant_t [MaxStreams-1:0][MaxStreams-1:0] upper_q;  // [row][column], row <= column

  always_ff @(posedge clk) begin
    if (start_i) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        for (int unsigned col = 0; col < MaxStreams; col++) begin
          if (row == col) begin
            upper_q[row][col] <= '{re: diag_i[row], im: '0};
          end else if (row < col) begin
            upper_q[row][col] <= off_i[hx_off_index(row, col)];
          end else begin
            upper_q[row][col] <= '0;
          end
        end
      end
    end
  end

  // CONTROL
  state_e state_q;
  logic [3:0] iter_q;
  logic [2:0] issue_q;  // row, or row pair, being issued
  logic [3:0] issues;
  logic pair_mode_q;
  logic [3:0] streams_q;
  logic issue_valid;
  logic last_issue;
  logic norm_now;

  assign issues = pair_mode_q ? ((streams_q + 4'd1) >> 1) : streams_q;
  assign issue_valid = (state_q == StIssue);
  assign last_issue = issue_valid && ({1'b0, issue_q} == issues - 4'd1);

  // ROW OPERANDS
  // Lanes 4 to 7 take the second row of a pair when four streams or fewer are detected.
  logic [Lanes-1:0][2:0] lane_row;
  logic [Lanes-1:0][2:0] lane_col;
  cmant_t [Lanes-1:0] lane_a;
  logic [Lanes-1:0] lane_conj;
  cmant_t [MaxStreams-1:0] vec_q;
  cmant_t [MaxStreams-1:0] prev_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (pair_mode_q) begin
        lane_row[lane] = {issue_q[1:0], (lane >= Lanes / 2) ? 1'b1 : 1'b0};
        lane_col[lane] = 3'(lane % (Lanes / 2));
      end else begin
        lane_row[lane] = issue_q;
        lane_col[lane] = 3'(lane);
      end
      lane_conj[lane] = lane_row[lane] > lane_col[lane];
      lane_a[lane] = lane_conj[lane] ? upper_q[lane_col[lane]][lane_row[lane]]
                                     : upper_q[lane_row[lane]][lane_col[lane]];
    end
  end

  // MULTIPLY
  prod_t [Lanes-1:0][3:0] prod_q;  // re*re, im*im, re*im, im*re
  logic [Lanes-1:0] conj_q;
  logic [2:0] m_row_q;
  logic m_valid_q;
  logic m_last_q;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        prod_q[lane][0] <= lane_a[lane].re * vec_q[lane_col[lane]].re;
        prod_q[lane][1] <= lane_a[lane].im * vec_q[lane_col[lane]].im;
        prod_q[lane][2] <= lane_a[lane].re * vec_q[lane_col[lane]].im;
        prod_q[lane][3] <= lane_a[lane].im * vec_q[lane_col[lane]].re;
        conj_q[lane]    <= lane_conj[lane];
      end
      m_row_q <= lane_row[0];
    end
  end

  // FIRST ADDS
  // A lane below the diagonal multiplies by the conjugate, which flips the sign of the cross terms.
  pair_t [Lanes/2-1:0] part_re_q;
  pair_t [Lanes/2-1:0] part_im_q;
  logic [2:0] s1_row_q;
  logic s1_valid_q;
  logic s1_last_q;

  function automatic logic signed [LaneWidth-1:0] lane_sum(input prod_t first, input prod_t second,
                                                           input logic add);
    return add ? LaneWidth'(first) + LaneWidth'(second) : LaneWidth'(first) - LaneWidth'(second);
  endfunction


  always_ff @(posedge clk) begin
    if (m_valid_q) begin
      for (int unsigned half = 0; half < Lanes / 2; half++) begin
        part_re_q[half] <= PairWidth'(lane_sum(
            prod_q[2*half][0], prod_q[2*half][1], conj_q[2*half]
        )) + PairWidth'(lane_sum(
            prod_q[2*half+1][0], prod_q[2*half+1][1], conj_q[2*half+1]
        ));
        part_im_q[half] <= PairWidth'(lane_sum(
            prod_q[2*half][2], prod_q[2*half][3], !conj_q[2*half]
        )) + PairWidth'(lane_sum(
            prod_q[2*half+1][2], prod_q[2*half+1][3], !conj_q[2*half+1]
        ));
      end
      s1_row_q <= m_row_q;
    end
  end

  // SECOND ADDS
  csum_t [MaxStreams-1:0] z_q;
  logic [WideWidth-1:0] or_q;
  logic s2_last_q;
  sum_t low_re, low_im, high_re, high_im;
  logic [WideWidth-1:0] row_or;

  always_comb begin
    low_re  = sum_t'(part_re_q[0]) + sum_t'(part_re_q[1]);
    low_im  = sum_t'(part_im_q[0]) + sum_t'(part_im_q[1]);
    high_re = sum_t'(part_re_q[2]) + sum_t'(part_re_q[3]);
    high_im = sum_t'(part_im_q[2]) + sum_t'(part_im_q[3]);
    if (pair_mode_q) begin
      row_or = mag(wide_t'(low_re)) | mag(wide_t'(low_im)) | mag(wide_t'(high_re)) |
          mag(wide_t'(high_im));
    end else begin
      row_or = mag(wide_t'(low_re) + wide_t'(high_re)) | mag(wide_t'(low_im) + wide_t'(high_im));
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
      if (s1_valid_q) begin
        if (pair_mode_q) begin
          z_q[s1_row_q]      <= '{re: low_re, im: low_im};
          z_q[s1_row_q+3'd1] <= '{re: high_re, im: high_im};
        end else begin
          z_q[s1_row_q] <= '{re: low_re + high_re, im: low_im + high_im};
        end
      end
      if (norm_now) begin
        vec_q  <= norm_vec;
        prev_q <= vec_q;
        or_q   <= '0;
      end else if (s1_valid_q) begin
        or_q <= or_q | row_or;
      end
    end
  end

  // RAYLEIGH QUOTIENT
  prod_t [MaxStreams-1:0][3:0] ray_q;  // v9.re*v10.re, v9.im*v10.im, v9.re^2, v9.im^2
  sum_t [MaxStreams/2-1:0][1:0] ray_part_q;
  logic [2:0] ray_stage_q;

  always_ff @(posedge clk) begin
    if (ray_stage_q[0]) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        ray_q[row][0] <= prev_q[row].re * vec_q[row].re;
        ray_q[row][1] <= prev_q[row].im * vec_q[row].im;
        ray_q[row][2] <= prev_q[row].re * prev_q[row].re;
        ray_q[row][3] <= prev_q[row].im * prev_q[row].im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ray_stage_q[1]) begin
      for (int unsigned pair = 0; pair < MaxStreams / 2; pair++) begin
        ray_part_q[pair][0] <= sum_t'(ray_q[2*pair][0]) + sum_t'(ray_q[2*pair][1])
                             + sum_t'(ray_q[2*pair+1][0]) + sum_t'(ray_q[2*pair+1][1]);
        ray_part_q[pair][1] <= sum_t'(ray_q[2*pair][2]) + sum_t'(ray_q[2*pair][3])
                             + sum_t'(ray_q[2*pair+1][2]) + sum_t'(ray_q[2*pair+1][3]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ray_stage_q[2]) begin
      ar_o <= ray_part_q[0][0] + ray_part_q[1][0] + ray_part_q[2][0] + ray_part_q[3][0];
      cr_o <= ray_part_q[0][1] + ray_part_q[1][1] + ray_part_q[2][1] + ray_part_q[3][1];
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
      ray_stage_q <= '0;
      done_o      <= 1'b0;
      e_o         <= '0;
    end else begin
      m_valid_q   <= issue_valid;
      m_last_q    <= last_issue;
      s1_valid_q  <= m_valid_q;
      s1_last_q   <= m_last_q;
      s2_last_q   <= s1_last_q;
      ray_stage_q <= {ray_stage_q[1:0], norm_now && (iter_q == 4'(Iterations))};
      if (ray_stage_q[2]) begin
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
            e_o <= norm_e;
            if (iter_q == 4'(Iterations)) begin
              state_q <= StIdle;
            end else begin
              state_q <= StIssue;
              iter_q  <= iter_q + 4'd1;
              issue_q <= '0;
            end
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
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> state_q == StIdle && ray_stage_q == '0)
  else $error("hx_cond_power: start while busy");

  a_streams_range :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> streams_i inside {[4'd1 : 4'd8]})
  else $error("hx_cond_power: stream count out of range");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
