// Givens array of the QR unit: complex rotations of [H; sigma I] and the identity columns.
module hx_qr_givens
  import hx_pkg::*;
  import hx_qr_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    input logic                                         load_i,
    input logic                                         live_i,      // not rejected
    input logic       [           3:0]                  streams_i,
    input logic       [           3:0]                  antennas_i,
    input hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] h_i,         // zero outside the job's shape
    input word_t                                        sig_i,

    input logic       pivot_valid_i,
    input logic [2:0] pivot_step_i,
    input logic [2:0] pivot_i,

    output logic idle_o,
    output logic free_soon_o,
    output logic done_o,
    input  logic release_i,

    output hx_cplx_r_t [MaxStreams-1:0][ MaxStreams-1:0] r_row_o,   // [step][original column]
    output hx_r_t      [MaxStreams-1:0]                  r_diag_o,
    output hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] qh_o       // [step][antenna]
);

  localparam int unsigned Stages = 11;  // rotation pipeline, M1 to C2
  localparam int unsigned StR1 = 5;
  localparam int unsigned StR2 = 6;
  localparam int unsigned StY1 = 7;
  localparam int unsigned StY2 = 8;
  localparam int unsigned StC1 = 9;
  localparam int unsigned StC2 = 10;
  localparam int unsigned OpenDelay = 3;  // step start to the first column select
  localparam int unsigned HShift = WordWidth - SampleWidth - 3;  // Q4.11 to 2^-16
  localparam word_t One = word_t'(1 << 16);

  typedef enum logic [1:0] {
    GvIdle,
    GvRun,
    GvDone
  } givens_state_e;

  typedef struct packed {
    logic valid;
    logic [3:0] column;  // H column c or identity column 8 + a
    logic [2:0] step;
  } tag_t;

  givens_state_e state_q;
  logic [3:0] streams_q;
  logic [3:0] antennas_q;

  // CHANNEL STATE
  cword_t [Columns-1:0][Slots-1:0] w_q;  // [column][slot]
  logic [MaxStreams-1:0][2:0] perm_q;
  logic [MaxStreams-1:0] perm_known_q;
  logic [MaxStreams-1:0] remaining_q;  // H columns not yet a pivot
  logic [2:0] step_q;  // step whose parameters are in the parameter unit

  logic live_load;
  logic start_first;
  logic start_next;
  logic start_step;
  cword_t [Slots-1:0] next_pivot;
  logic [2:0] start_index;
  logic [2:0] start_column;

  assign live_load = load_i && live_i;

  // CONTROL
  logic pipe_empty;
  logic upstream_empty;  // nothing before the write-back stage
  logic last_open_q;
  logic [Columns-1:0] pending_q;  // columns still to select in the open step
  tag_t [Stages-1:0] stage_q;  // entries of the rotation pipeline, M1 to C2

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GvIdle;
      streams_q <= '0;
      antennas_q <= '0;
    end else begin
      unique case (state_q)
        GvIdle: begin
          if (load_i) begin
            state_q <= live_i ? GvRun : GvDone;
            streams_q <= streams_i;
            antennas_q <= antennas_i;
          end
        end
        GvRun: begin
          // The last column's row is written in the cycle this condition holds.
          if (last_open_q && (pending_q == '0) && upstream_empty) begin
            state_q <= GvDone;
          end
        end
        GvDone: begin
          if (release_i) begin
            state_q <= GvIdle;
          end
        end
        default: state_q <= GvIdle;
      endcase
    end
  end

  assign idle_o = (state_q == GvIdle);
  assign done_o = (state_q == GvDone);
  // A channel offered at the unit's port from now on reaches this stage as it goes idle.
  assign free_soon_o = (state_q != GvRun) || (last_open_q && (pending_q == '0));

  // PIVOTS
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_known_q <= '0;
      perm_q <= '0;
    end else if (load_i) begin
      perm_known_q <= '0;
    end else if (pivot_valid_i) begin
      perm_known_q[pivot_step_i] <= 1'b1;
      perm_q[pivot_step_i] <= pivot_i;
    end
  end

  // STEP START
  // Step 0 starts in the cycle the ordering engine chooses its pivot. Every later step starts
  // in the cycle its pivot column leaves the rotation pipeline, straight from the pipeline
  // output.
  cword_t [Slots-1:0] rotated;
  cword_t [Slots-1:0] out;
  logic write_back;
  tag_t write_tag;
  logic [3:0] next_step;

  assign write_tag = stage_q[StC2];
  assign next_step = {1'b0, write_tag.step} + 4'd1;
  assign start_first = (state_q == GvRun) && pivot_valid_i && (pivot_step_i == '0);
  assign start_next = write_back && !write_tag.column[3] && (next_step < streams_q) &&
      perm_known_q[next_step[2:0]] && (write_tag.column[2:0] == perm_q[next_step[2:0]]);
  assign start_step = start_first || start_next;
  assign start_index = start_first ? 3'd0 : next_step[2:0];
  assign start_column = start_first ? pivot_i : perm_q[next_step[2:0]];

  always_comb begin
    for (int unsigned s = 0; s + 1 < Slots; s++) begin
      rotated[s] = out[s+1];
    end
    rotated[Slots-1] = '0;
  end

  logic [3:0] read_column;
  cword_t [Slots-1:0] read_data;

  assign read_data  = w_q[read_column];
  assign next_pivot = start_first ? read_data : rotated;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      remaining_q <= '0;
    end else if (live_load) begin
      step_q <= '0;
      remaining_q <= MaxStreams'((9'd1 << streams_i) - 9'd1);
    end else if (start_step) begin
      step_q <= start_index;
      remaining_q[start_column] <= 1'b0;
    end
  end

  // PARAMETER UNIT
  logic [OpenDelay-1:0] open_q;  // open_q[0] drives the parameter unit
  cword_t [Slots-1:0] gp_a_q;
  logic node_valid;
  node_t [Nodes-1:0] node;
  logic coef_valid;
  coef_t [UpperNodes-1:0] coef;
  word_t pivot_norm;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= {open_q[OpenDelay-2:0], start_step};
    end
  end

  always_ff @(posedge clk) begin
    if (start_step) begin
      gp_a_q <= next_pivot;
    end
  end

  hx_qr_gparam u_gparam (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .valid_i     (open_q[0]),
      .a_i         (gp_a_q),
      .node_valid_o(node_valid),
      .node_o      (node),
      .coef_valid_o(coef_valid),
      .coef_o      (coef),
      .pivot_norm_o(pivot_norm)
  );

  // Two banks by step parity, because the last columns of a step still read their parameters
  // when the parameters of the next step arrive.
  logic [Nodes-1:0][ExpWidth-2:0] node_shift;
  logic [1:0][Nodes-1:0][ExpWidth-2:0] shift_bank_q;
  logic [1:0][Nodes-1:0][YWidth-1:0] mant_bank_q;
  logic [1:0][Nodes-1:0] nonzero_bank_q;
  coef_t [1:0][UpperNodes-1:0] coef_bank_q;

  always_comb begin
    for (int unsigned v = 0; v < Nodes; v++) begin
      node_shift[v] = node[v].e[ExpWidth-1:1];
    end
  end

  always_ff @(posedge clk) begin
    if (node_valid) begin
      shift_bank_q[step_q[0]] <= node_shift;
      for (int unsigned v = 0; v < Nodes; v++) begin
        mant_bank_q[step_q[0]][v] <= node[v].y;
        nonzero_bank_q[step_q[0]][v] <= node[v].nonzero;
      end
    end
    if (coef_valid) begin
      coef_bank_q[step_q[0]] <= coef;
    end
  end

  // STEP WINDOW
  // The columns of a step are selected one per cycle from OpenDelay cycles after the step
  // starts. The next pivot goes first when it is known; otherwise H columns go before
  // identity columns, so that the unknown next pivot leaves the pipeline early. A step of
  // fifteen columns whose first column was the next pivot still has one column to select
  // when the next step opens, so the opening waits for it.
  logic open_step;
  logic open_wait_q;
  logic [2:0] window_step_q;
  cword_t [Slots-1:0] a_q;
  logic [Columns-1:0] busy_q;  // columns in the rotation pipeline
  logic [Columns-1:0] identity_mask;
  logic [Columns-1:0] candidates;
  logic [3:0] next_pivot_step;
  logic prefer_pivot;
  logic [3:0] pick;
  logic select;

  assign open_step = (open_q[OpenDelay-1] || open_wait_q) && (pending_q == '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_wait_q <= 1'b0;
    end else if (live_load) begin
      open_wait_q <= 1'b0;
    end else begin
      open_wait_q <= (open_q[OpenDelay-1] || open_wait_q) && (pending_q != '0);
    end
  end

  always_comb begin
    identity_mask = '0;
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      identity_mask[MaxStreams+a] = (a < 32'(antennas_q));
    end
  end

  assign candidates = pending_q & ~busy_q;
  assign next_pivot_step = {1'b0, window_step_q} + 4'd1;
  assign prefer_pivot = (next_pivot_step < streams_q) && perm_known_q[next_pivot_step[2:0]] &&
      candidates[{1'b0, perm_q[next_pivot_step[2:0]]}];
  assign select = (candidates != '0);

  always_comb begin
    pick = '0;
    for (int i = Columns - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        pick = 4'(i);
      end
    end
    if (prefer_pivot) begin
      pick = {1'b0, perm_q[next_pivot_step[2:0]]};
    end
  end

  assign read_column = start_first ? {1'b0, pivot_i} : pick;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      last_open_q <= 1'b0;
      window_step_q <= '0;
    end else if (live_load) begin
      pending_q <= '0;
      last_open_q <= 1'b0;
      window_step_q <= '0;
    end else if (open_step) begin
      pending_q <= {8'd0, remaining_q} | identity_mask;
      last_open_q <= ({1'b0, step_q} + 4'd1 == streams_q);
      window_step_q <= step_q;
    end else if (select) begin
      pending_q[pick] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (open_step) begin
      a_q <= gp_a_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (live_load) begin
      busy_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Columns; c++) begin
        if (select && (pick == 4'(c))) begin
          busy_q[c] <= 1'b1;
        end else if (write_back && (write_tag.column == 4'(c))) begin
          busy_q[c] <= 1'b0;
        end
      end
    end
  end

  // ROTATION PIPELINE
  cword_t [Slots-1:0] b_q;
  cword_t [Slots-1:0] pass_q;
  logic grot_valid;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[0].valid  <= select;
      stage_q[0].column <= pick;
      stage_q[0].step   <= window_step_q;
      for (int unsigned i = 1; i < Stages; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      b_q <= read_data;
    end
    if (stage_q[StY1].valid) begin
      pass_q <= w_q[stage_q[StY1].column];
    end
  end

  always_comb begin
    upstream_empty = 1'b1;
    for (int unsigned i = 0; i < StC2; i++) begin
      if (stage_q[i].valid) begin
        upstream_empty = 1'b0;
      end
    end
  end

  assign pipe_empty = upstream_empty && !stage_q[StC2].valid;

  // The parameters of a step reach the first column in the cycle they arrive, so that cycle
  // takes them from the parameter unit and later cycles from the bank.
  logic [Nodes-1:0][ExpWidth-2:0] stage_shift;
  coef_t [UpperNodes-1:0] stage_coef;

  assign stage_shift = node_valid ? node_shift : shift_bank_q[stage_q[StR1].step[0]];
  assign stage_coef  = coef_valid ? coef : coef_bank_q[stage_q[StC1].step[0]];

  // The mantissas are read from the bank in R2 and registered, so that the multipliers of
  // Y1 start from a register instead of the bank select, which fans out to every node.
  logic [Nodes-1:0][YWidth-1:0] stage_mant_q;

  always_ff @(posedge clk) begin
    if (stage_q[StR2].valid) begin
      stage_mant_q <= mant_bank_q[stage_q[StR2].step[0]];
    end
  end

  hx_qr_grot u_grot (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .valid_i  (stage_q[0].valid),
      .a_i      (a_q),
      .b_i      (b_q),
      .shift_i  (stage_shift),
      .mant_i   (stage_mant_q),
      .nonzero_i(nonzero_bank_q[stage_q[StY2].step[0]]),
      .pass_i   (pass_q),
      .coef_i   (stage_coef),
      .valid_o  (grot_valid),
      .out_o    (out)
  );

  assign write_back = write_tag.valid;

  // ARRAY
  // [H; sigma I] with sigma on slot m + c of column c, and the identity on the H rows
  cword_t [Columns-1:0][Slots-1:0] w_start;

  always_comb begin
    for (int unsigned c = 0; c < Columns; c++) begin
      w_start[c] = '0;
    end
    for (int unsigned c = 0; c < MaxStreams; c++) begin
      for (int unsigned a = 0; a < MaxAntennas; a++) begin
        w_start[c][a].re = word_t'(h_i[c][a].i) <<< HShift;
        w_start[c][a].im = word_t'(h_i[c][a].q) <<< HShift;
      end
      if (c < 32'(streams_i)) begin
        w_start[c][32'(antennas_i)+c].re = sig_i;
      end
    end
    for (int unsigned a = 0; a < MaxAntennas; a++) begin
      if (a < 32'(antennas_i)) begin
        w_start[MaxStreams+a][a].re = One;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live_load) begin
      w_q <= w_start;
    end else if (write_back) begin
      w_q[write_tag.column] <= rotated;
    end
  end

  // RESULT ROWS
  localparam int unsigned BiasedWidth = WordWidth + 1;
  localparam int unsigned RowWidth = BiasedWidth - 5;
  localparam int unsigned QRoundWidth = BiasedWidth - 2;

  function automatic hx_r_t round_r(input word_t value);
    logic signed [BiasedWidth-1:0] biased;
    logic signed [RowWidth-1:0] rounded;
    biased  = BiasedWidth'(value) + BiasedWidth'(16);
    rounded = RowWidth'(biased >>> 5);
    if (rounded > RowWidth'(2 ** (RWidth - 1) - 1)) begin
      return hx_r_t'(2 ** (RWidth - 1) - 1);
    end else if (rounded < -RowWidth'(2 ** (RWidth - 1))) begin
      return hx_r_t'(-(2 ** (RWidth - 1)));
    end
    return hx_r_t'(rounded);
  endfunction

  function automatic logic signed [QWidth-1:0] round_q(input word_t value);
    logic signed [BiasedWidth-1:0] biased;
    logic signed [QRoundWidth-1:0] rounded;
    biased  = BiasedWidth'(value) + BiasedWidth'(2);
    rounded = QRoundWidth'(biased >>> 2);
    if (rounded > QRoundWidth'(2 ** (QWidth - 1) - 1)) begin
      return QWidth'(2 ** (QWidth - 1) - 1);
    end else if (rounded < -QRoundWidth'(2 ** (QWidth - 1))) begin
      return QWidth'(-(2 ** (QWidth - 1)));
    end
    return QWidth'(rounded);
  endfunction

  // The pivot norm is never negative, so the diagonal saturates to the positive range only.
  function automatic hx_r_t round_diag(input word_t value);
    logic [BiasedWidth-1:0] biased;
    logic [RowWidth-1:0] rounded;
    biased  = {1'b0, value} + BiasedWidth'(16);
    rounded = RowWidth'(biased >> 5);
    if (rounded > RowWidth'(2 ** (RWidth - 1) - 1)) begin
      return hx_r_t'(2 ** (RWidth - 1) - 1);
    end
    return hx_r_t'(rounded);
  endfunction

  hx_cplx_r_t [MaxStreams-1:0][MaxStreams-1:0] r_row_q;
  hx_r_t [MaxStreams-1:0] r_diag_q;
  hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] qh_q;

  always_ff @(posedge clk) begin
    if (coef_valid) begin
      r_diag_q[step_q] <= round_diag(pivot_norm);
    end
    if (write_back) begin
      if (write_tag.column[3]) begin
        qh_q[write_tag.step][write_tag.column[2:0]].i <= round_q(out[0].re);
        qh_q[write_tag.step][write_tag.column[2:0]].q <= round_q(out[0].im);
      end else begin
        r_row_q[write_tag.step][write_tag.column[2:0]].i <= round_r(out[0].re);
        r_row_q[write_tag.step][write_tag.column[2:0]].q <= round_r(out[0].im);
      end
    end
  end

  assign r_row_o  = r_row_q;
  assign r_diag_o = r_diag_q;
  assign qh_o     = qh_q;

  // ASSERTIONS
  logic [MaxStreams-1:0] chosen_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q <= '0;
    end else if (load_i) begin
      chosen_q <= '0;
    end else if (pivot_valid_i) begin
      chosen_q[pivot_i] <= 1'b1;
    end
  end

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) load_i |-> state_q == GvIdle)
  else $error("hx_qr_givens: channel loaded while busy");

  a_pivot_fresh :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pivot_valid_i |-> !chosen_q[pivot_i] && (32'(pivot_i) < 32'(streams_q)) &&
      (32'(pivot_step_i) < 32'(streams_q)) && !perm_known_q[pivot_step_i])
  else $error("hx_qr_givens: pivot already used or outside the job");

  a_pivot_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pivot_valid_i && (pivot_step_i != '0) |-> perm_known_q[pivot_step_i-3'd1])
  else $error("hx_qr_givens: pivot given out of order");

  a_start_remaining :
  assert property (@(posedge clk) disable iff (!rst_ni) start_step |-> remaining_q[start_column])
  else $error("hx_qr_givens: step started on a column already used");

  a_next_pivot_known :
  assert property (@(posedge clk) disable iff (!rst_ni)
      write_back && !write_tag.column[3] && (next_step < streams_q) |->
      perm_known_q[next_step[2:0]])
  else $error("hx_qr_givens: H column rotated before the next pivot was known");

  a_stage_mant :
  assert property (@(posedge clk) disable iff (!rst_ni)
      stage_q[StY1].valid |-> stage_mant_q == mant_bank_q[stage_q[StY1].step[0]])
  else $error("hx_qr_givens: mantissa bank written between R2 and Y1");

  a_open_wait_short :
  assert property (@(posedge clk) disable iff (!rst_ni) open_wait_q |-> open_step)
  else $error("hx_qr_givens: step opening waited more than one cycle");

  a_select_free :
  assert property (@(posedge clk) disable iff (!rst_ni)
      select |-> !busy_q[pick] && (state_q == GvRun))
  else $error("hx_qr_givens: column selected while in the pipeline");

  a_pipeline_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) grot_valid == write_back)
  else $error("hx_qr_givens: rotation pipeline out of step with its tags");

  a_parameters_current :
  assert property (@(posedge clk) disable iff (!rst_ni)
      node_valid |-> !stage_q[StR1].valid || (stage_q[StR1].step == step_q))
  else $error("hx_qr_givens: parameters arrived while an older step was rounding");

  a_coefficients_current :
  assert property (@(posedge clk) disable iff (!rst_ni)
      coef_valid |-> !stage_q[StC1].valid || (stage_q[StC1].step == step_q))
  else $error("hx_qr_givens: coefficients arrived while an older step was rotating");

  a_one_step_in_flight :
  assert property (@(posedge clk) disable iff (!rst_ni)
      start_step |-> (open_q == '0) && !open_wait_q && !node_valid)
  else $error("hx_qr_givens: step started while the previous one was still opening");

  a_last_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_ni) write_back |=> w_q[$past(
      write_tag.column
  )][Slots-1] == '0)
  else $error("hx_qr_givens: slot 15 of a rotated column not zero");

  for (genvar v = 0; v < Nodes; v++) begin : g_node_checks
    a_even_shift :
    assert property (@(posedge clk) disable iff (!rst_ni) node_valid |-> !node[v].e[0])
    else $error("hx_qr_givens: odd shift from the parameter unit");
  end

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_o |-> pipe_empty && (open_q == '0) && !open_wait_q && !node_valid && !coef_valid)
  else $error("hx_qr_givens: done with a step in flight");

endmodule
