// Ordering engine of the QR unit: pivoted Cholesky of H^H H + sigma2 I for the detection order.
module hx_qr_factor
  import hx_pkg::*;
#(
    localparam int unsigned GExactWidth = 36,
    localparam int unsigned AWidth = 32,
    localparam int unsigned RowWidth = 24,
    localparam int unsigned RootWidth = 21
) (
    input logic clk,
    input logic rst_ni,

    input  logic                                                             load_i,
    input  hx_job_t                                                          job_i,
    input  hx_sigma2_t                                                       sigma2_i,
    input  logic           [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] g_re_i,
    input  logic           [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] g_im_i,
    input  hx_inv_sigma2_t                                                   inv_sigma2_i,
    output logic                                                             idle_o,
    input  logic                                                             release_i,

    output logic       pivot_valid_o,
    output logic [2:0] pivot_step_o,
    output logic [2:0] pivot_o,

    output hx_job_t                                                          job_o,
    output logic           [MaxStreams-1:0][           2:0]                  perm_o,
    output logic           [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] g_re_o,
    output logic           [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] g_im_o,
    output hx_inv_sigma2_t                                                   inv_sigma2_o
);

  localparam int unsigned StepCycles = 14;
  localparam int unsigned PivotWidth = 31;
  localparam int unsigned RowProdWidth = AWidth + RootWidth + 1;
  localparam int unsigned ShiftWidth = 5;

  // Cycles of a pivot step
  localparam logic [3:0] CycSelect = 4'd1;
  localparam logic [3:0] CycRoot = 4'd2;
  localparam logic [3:0] CycProduct = 4'd7;
  localparam logic [3:0] CycRow = 4'd9;
  localparam logic [3:0] CycOuter = 4'd10;
  localparam logic [3:0] CycUpdate = 4'd13;

  typedef enum logic [1:0] {
    FcIdle,
    FcRun,
    FcHold
  } factor_state_e;

  typedef logic signed [AWidth-1:0] a_word_t;
  typedef logic signed [RowWidth-1:0] row_word_t;

  factor_state_e state_q;
  logic [3:0] cycle_q;
  logic [3:0] step_q;
  logic [3:0] streams_q;
  logic [MaxStreams-1:0] remaining_q;
  logic load;
  logic step_active;
  logic last_select;

  assign idle_o = (state_q == FcIdle);
  assign load = load_i;
  assign step_active = (state_q == FcRun);

  // JOB REGISTERS
  hx_job_t job_q;
  hx_sigma2_t sigma2_q;
  hx_inv_sigma2_t inv_sigma2_q;
  logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] g_re_q;
  logic [MaxStreams-1:0][MaxStreams-1:0][GExactWidth-1:0] g_im_q;

  always_ff @(posedge clk) begin
    if (load) begin
      job_q <= job_i;
      sigma2_q <= sigma2_i;
      inv_sigma2_q <= inv_sigma2_i;
      g_re_q <= g_re_i;
      g_im_q <= g_im_i;
    end
  end

  // CONTROL
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FcIdle;
      cycle_q <= '0;
      step_q <= '0;
      streams_q <= '0;
    end else begin
      unique case (state_q)
        FcIdle: begin
          if (load) begin
            // A job with no streams has no pivot step, so it only waits for its result.
            if (hx_rejected(job_i.status) || (job_i.cfg.streams == '0)) begin
              state_q <= FcHold;
            end else begin
              state_q <= FcRun;
            end
            cycle_q <= '0;
            step_q <= '0;
            streams_q <= job_i.cfg.streams;
          end
        end
        FcRun: begin
          if (cycle_q == 4'(StepCycles - 1)) begin
            cycle_q <= '0;
            step_q  <= step_q + 4'd1;
          end else begin
            cycle_q <= cycle_q + 4'd1;
          end
          // The order is complete with the last pivot, so the last Schur update is dropped.
          if (last_select) begin
            state_q <= FcHold;
          end
        end
        FcHold: begin
          if (release_i) begin
            state_q <= FcIdle;
          end
        end
        default: state_q <= FcIdle;
      endcase
    end
  end

  // PIVOT SEARCH
  a_word_t [MaxStreams-1:0][MaxStreams-1:0] a_re_q;  // Schur complement, [i][j] for i <= j
  a_word_t [MaxStreams-1:0][MaxStreams-1:0] a_im_q;
  logic [1:0][2:0] half_index_q;
  logic [1:0] half_valid_q;
  a_word_t [1:0] half_value_q;

  function automatic logic take_upper(input logic lower_valid, input a_word_t lower_value,
                                      input logic upper_valid, input a_word_t upper_value);
    return upper_valid && (!lower_valid || (upper_value < lower_value));
  endfunction

  a_word_t [MaxStreams-1:0] diag_value;

  always_comb begin
    for (int unsigned j = 0; j < MaxStreams; j++) begin
      diag_value[j] = a_re_q[j][j];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned half = 0; half < 2; half++) begin
      logic [1:0][2:0] pair_index;
      logic [1:0] pair_valid;
      a_word_t [1:0] pair_value;
      for (int unsigned pair = 0; pair < 2; pair++) begin
        int unsigned low;
        low = 4 * half + 2 * pair;
        if (take_upper(
                remaining_q[low], diag_value[low], remaining_q[low+1], diag_value[low+1]
            )) begin
          pair_index[pair] = 3'(low + 1);
          pair_valid[pair] = 1'b1;
          pair_value[pair] = diag_value[low+1];
        end else begin
          pair_index[pair] = 3'(low);
          pair_valid[pair] = remaining_q[low];
          pair_value[pair] = diag_value[low];
        end
      end
      if (take_upper(pair_valid[0], pair_value[0], pair_valid[1], pair_value[1])) begin
        half_index_q[half] <= pair_index[1];
        half_valid_q[half] <= 1'b1;
        half_value_q[half] <= pair_value[1];
      end else begin
        half_index_q[half] <= pair_index[0];
        half_valid_q[half] <= pair_valid[0];
        half_value_q[half] <= pair_value[0];
      end
    end
  end

  logic [2:0] pivot;
  a_word_t pivot_value;

  always_comb begin
    if (take_upper(half_valid_q[0], half_value_q[0], half_valid_q[1], half_value_q[1])) begin
      pivot = half_index_q[1];
      pivot_value = half_value_q[1];
    end else begin
      pivot = half_index_q[0];
      pivot_value = half_value_q[0];
    end
  end

  // PIVOT ROW
  logic [PivotWidth-1:0] pivot_diag_q;
  a_word_t [MaxStreams-1:0] prow_re_q;
  a_word_t [MaxStreams-1:0] prow_im_q;
  logic [MaxStreams-1:0][2:0] perm_q;
  logic select_cycle;

  assign select_cycle = step_active && (cycle_q == CycSelect);

  always_ff @(posedge clk) begin
    if (select_cycle) begin
      perm_q[step_q[2:0]] <= pivot;
      if (pivot_value < $signed({8'd0, sigma2_q})) begin
        pivot_diag_q <= PivotWidth'(sigma2_q);
      end else begin
        pivot_diag_q <= PivotWidth'(pivot_value);
      end
      for (int unsigned j = 0; j < MaxStreams; j++) begin
        if (3'(j) > pivot) begin
          prow_re_q[j] <= a_re_q[pivot][j];
          prow_im_q[j] <= a_im_q[pivot][j];
        end else begin
          prow_re_q[j] <= a_re_q[j][pivot];
          prow_im_q[j] <= -a_im_q[j][pivot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else if (load) begin
      remaining_q <= MaxStreams'((9'd1 << job_i.cfg.streams) - 9'd1);
    end else if (select_cycle) begin
      remaining_q[pivot] <= 1'b0;
    end
  end

  // PIVOT ROOT
  logic [RootWidth-1:0] root_mant;
  logic [3:0] root_half_shift;

  hx_qr_rsqrt u_rsqrt (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .d_i     (pivot_diag_q),
      .y_o     (root_mant),
      .e_half_o(root_half_shift)
  );

  // ROW PRODUCTS
  logic signed [RowProdWidth-1:0] prod_re[MaxStreams];
  logic signed [RowProdWidth-1:0] prod_im[MaxStreams];
  logic [ShiftWidth-1:0] row_shift_q;
  logic signed [RootWidth:0] root_signed;
  logic product_cycle;

  assign root_signed   = $signed({1'b0, root_mant});
  assign product_cycle = step_active && (cycle_q == CycProduct);

  for (genvar j = 0; j < MaxStreams; j++) begin : g_row_mul
    logic unused_re_valid;
    logic unused_im_valid;

    hx_qr_mul #(
        .AWidth(AWidth),
        .BWidth(RootWidth + 1)
    ) u_re_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(product_cycle),
        .a_i    (prow_re_q[j]),
        .b_i    (root_signed),
        .valid_o(unused_re_valid),
        .prod_o (prod_re[j])
    );

    hx_qr_mul #(
        .AWidth(AWidth),
        .BWidth(RootWidth + 1)
    ) u_im_mul (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(product_cycle),
        .a_i    (prow_im_q[j]),
        .b_i    (root_signed),
        .valid_o(unused_im_valid),
        .prod_o (prod_im[j])
    );
  end

  always_ff @(posedge clk) begin
    if (product_cycle) begin
      row_shift_q <= ShiftWidth'(13) + ShiftWidth'(root_half_shift);
    end
  end

  // PIVOT ROW OF R
  function automatic row_word_t round_row(input logic signed [RowProdWidth-1:0] value,
                                          input logic [ShiftWidth-1:0] shift);
    logic signed [RowProdWidth-1:0] rounded;
    rounded = (value + (RowProdWidth'(1) <<< (shift - 1'b1))) >>> shift;
    if (rounded > RowProdWidth'(2 ** (RowWidth - 1) - 1)) begin
      return row_word_t'(2 ** (RowWidth - 1) - 1);
    end else if (rounded < -RowProdWidth'(2 ** (RowWidth - 1))) begin
      return row_word_t'(-(2 ** (RowWidth - 1)));
    end
    return row_word_t'(rounded);
  endfunction

  row_word_t [MaxStreams-1:0] x_re_q;
  row_word_t [MaxStreams-1:0] x_im_q;

  always_ff @(posedge clk) begin
    if (step_active && (cycle_q == CycRow)) begin
      for (int unsigned j = 0; j < MaxStreams; j++) begin
        if (remaining_q[j]) begin
          x_re_q[j] <= round_row(prod_re[j], row_shift_q);
          x_im_q[j] <= round_row(prod_im[j], row_shift_q);
        end else begin
          x_re_q[j] <= '0;
          x_im_q[j] <= '0;
        end
      end
    end
  end

  // SCHUR UPDATE
  // Products of the diagonal and the first half of the off-diagonal entries arrive on cycle 12
  // and are written on cycle 13. The second half arrives on cycle 13 and is written on cycle 0
  // of the next step, which reads only the diagonal, before the pivot row is selected.
  localparam int unsigned OuterWidth = 2 * RowWidth;
  localparam int unsigned Groups = OffDiag / 2;
  localparam int unsigned SumWidth = OuterWidth + 3;
  localparam int unsigned DiffWidth = SumWidth - 14;

  logic [MaxStreams-1:0][OuterWidth-1:0] diag_rr;
  logic [MaxStreams-1:0][OuterWidth-1:0] diag_ii;
  logic [Groups-1:0][OuterWidth-1:0] group_rr;
  logic [Groups-1:0][OuterWidth-1:0] group_ii;
  logic [Groups-1:0][OuterWidth-1:0] group_ri;
  logic [Groups-1:0][OuterWidth-1:0] group_ir;
  logic first_ready;
  logic second_ready;

  hx_qr_schur u_schur (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .first_i       (step_active && (cycle_q == CycOuter)),
      .second_i      (step_active && (cycle_q == CycOuter + 4'd1)),
      .x_re_i        (x_re_q),
      .x_im_i        (x_im_q),
      .first_ready_o (first_ready),
      .second_ready_o(second_ready),
      .diag_rr_o     (diag_rr),
      .diag_ii_o     (diag_ii),
      .group_rr_o    (group_rr),
      .group_ii_o    (group_ii),
      .group_ri_o    (group_ri),
      .group_ir_o    (group_ir)
  );

  // The update enables are decoded a cycle early because they fan out to every entry of A.
  logic first_update_q;
  logic second_update_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      first_update_q  <= 1'b0;
      second_update_q <= 1'b0;
    end else begin
      first_update_q  <= step_active && (cycle_q == CycUpdate - 4'd1);
      second_update_q <= step_active && (cycle_q == CycUpdate);
    end
  end

  // a - rnd(t, 14) is formed as (a * 2^14 - t + 2^13 - 1) >>> 14 in one sum, which leaves only
  // the saturation for the write cycle.
  function automatic logic signed [DiffWidth-1:0] schur_diff(
      input a_word_t value, input logic signed [OuterWidth-1:0] minus_a,
      input logic signed [OuterWidth-1:0] minus_b, input logic minus_b_negated);
    logic signed [SumWidth-1:0] sum;
    sum = (SumWidth'(value) <<< 14) - SumWidth'(minus_a) + SumWidth'(2 ** 13 - 1);
    if (minus_b_negated) begin
      sum = sum + SumWidth'(minus_b);
    end else begin
      sum = sum - SumWidth'(minus_b);
    end
    return DiffWidth'(sum >>> 14);
  endfunction

  function automatic a_word_t start_value(input logic [GExactWidth-1:0] gram_value,
                                          input logic [Sigma2Width-1:0] add_value);
    logic signed [GExactWidth-1:0] rounded;
    rounded = ($signed(gram_value) + GExactWidth'(8)) >>> 4;
    return a_word_t'(rounded + GExactWidth'($signed({1'b0, add_value})));
  endfunction

  for (genvar i = 0; i < MaxStreams; i++) begin : g_row
    for (genvar j = 0; j < MaxStreams; j++) begin : g_col
      if (j >= i) begin : g_upper
        logic signed [DiffWidth-1:0] diff_re_q;
        logic signed [DiffWidth-1:0] diff_im_q;
        logic ready;
        logic update;

        if (i == j) begin : g_diag
          assign ready  = first_ready;
          assign update = first_update_q;

          always_ff @(posedge clk) begin
            if (ready) begin
              diff_re_q <= schur_diff(a_re_q[i][j], diag_rr[i], diag_ii[i], 1'b0);
              diff_im_q <= '0;
            end
          end
        end else begin : g_off
          localparam int unsigned Index = hx_off_index(i, j);
          localparam int unsigned Group = Index % Groups;

          assign ready  = (Index < Groups) ? first_ready : second_ready;
          assign update = (Index < Groups) ? first_update_q : second_update_q;

          always_ff @(posedge clk) begin
            if (ready) begin
              diff_re_q <= schur_diff(a_re_q[i][j], group_rr[Group], group_ii[Group], 1'b0);
              diff_im_q <= schur_diff(a_im_q[i][j], group_ri[Group], group_ir[Group], 1'b1);
            end
          end
        end

        always_ff @(posedge clk) begin
          if (load) begin
            if ((i < 32'(job_i.cfg.streams)) && (j < 32'(job_i.cfg.streams))) begin
              a_re_q[i][j] <= start_value(g_re_i[i][j], (i == j) ? sigma2_i : '0);
              a_im_q[i][j] <= start_value(g_im_i[i][j], '0);
            end else begin
              a_re_q[i][j] <= '0;
              a_im_q[i][j] <= '0;
            end
          end else if (update && remaining_q[i] && remaining_q[j]) begin
            a_re_q[i][j] <= saturate_a(diff_re_q);
            a_im_q[i][j] <= saturate_a(diff_im_q);
          end
        end
      end else begin : g_lower
        assign a_re_q[i][j] = '0;
        assign a_im_q[i][j] = '0;
      end
    end
  end

  // The value fits when its bits from AWidth - 1 upward are all equal.
  function automatic a_word_t saturate_a(input logic signed [DiffWidth-1:0] value);
    if (!(&value[DiffWidth-1:AWidth-1]) && (|value[DiffWidth-1:AWidth-1])) begin
      return value[DiffWidth-1] ? a_word_t'(-(2 ** (AWidth - 1))) : a_word_t'(2 ** (AWidth - 1) - 1);
    end
    return a_word_t'(value);
  endfunction

  // OUTPUTS
  assign last_select = select_cycle && (step_q == streams_q - 4'd1);
  assign pivot_valid_o = select_cycle;
  assign pivot_step_o = step_q[2:0];
  assign pivot_o = pivot;
  assign job_o = job_q;
  assign perm_o = perm_q;
  assign g_re_o = g_re_q;
  assign g_im_o = g_im_q;
  assign inv_sigma2_o = inv_sigma2_q;

  // ASSERTIONS
  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_ni) load_i |-> state_q == FcIdle)
  else $error("hx_qr_factor: channel loaded while busy");

  a_step_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni) step_active |-> step_q < streams_q)
  else $error("hx_qr_factor: pivot step past the stream count");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_ni) release_i |-> state_q == FcHold)
  else $error("hx_qr_factor: released before the order was complete");

  a_held_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (state_q == FcHold) && !release_i |=> $stable(
      perm_o
  ) && $stable(
      job_o
  ) && $stable(
      g_re_o
  ))
  else $error("hx_qr_factor: result fields changed while held");

  a_schur_first_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) first_update_q |-> $past(first_ready))
  else $error("hx_qr_factor: Schur products of the first pass are late");

  a_schur_second_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) second_update_q |-> $past(second_ready))
  else $error("hx_qr_factor: Schur products of the second pass are late");

  a_pivot_remaining :
  assert property (@(posedge clk) disable iff (!rst_ni) select_cycle |-> remaining_q[pivot])
  else $error("hx_qr_factor: pivot outside the remaining columns");

  a_pivot_diag_positive :
  assert property (@(posedge clk) disable iff (!rst_ni)
      step_active && (cycle_q == CycRoot) |-> pivot_diag_q >= PivotWidth'(Sigma2Min))
  else $error("hx_qr_factor: pivot below the noise floor");

endmodule
