// SNR codes and EVM offsets of each slot at load, and the EVM codes of the report at job end.
module hx_qual_code
  import hx_pkg::*;
  import hx_qual_tables_pkg::*;
#(
    localparam int unsigned DiagWidth = 23,  // rq, 16 fraction bits
    localparam int unsigned SumWidth  = 46   // error sum, 24 fraction bits
) (
    input  logic                                       clk,
    input  logic                                       rst_ni,
    input  logic                                       load_valid_i,
    input  hx_slot_t                                   load_slot_i,
    input  logic       [           3:0]                load_streams_i,
    input  hx_mod_e    [MaxStreams-1:0]                load_mod_i,
    input  logic       [MaxStreams-1:0][          2:0] load_perm_i,
    input  hx_sigma2_t                                 load_sigma2_i,
    input  logic       [MaxStreams-1:0][DiagWidth-1:0] load_diag_i,     // signed entries
    output logic       [  NumSlots-1:0]                slot_ready_o,
    input  logic                                       end_valid_i,
    input  hx_slot_t                                   end_slot_i,
    input  hx_tag_t                                    end_tag_i,
    input  hx_count_t                                  end_count_i,
    input  logic       [MaxStreams-1:0][ SumWidth-1:0] end_sum_i,
    output logic                                       report_valid_o,
    output hx_report_t                                 report_o
);

  localparam int unsigned LogWidth = 16;
  localparam int unsigned GridWidth = 32;
  localparam int unsigned PowerWidth = 2 * DiagWidth - 1;  // rq squared, 32 fraction bits
  localparam int unsigned ProductWidth = Sigma2Width + GridWidth;
  localparam int unsigned NoiseWidth = ProductWidth - Sigma2Frac;
  localparam int unsigned CodeWidth = LogWidth + 1;  // signed log differences
  localparam int unsigned NumWidth = 32;  // signed quarter-decibel numerators
  localparam int unsigned QuarterShift = 20;
  localparam int unsigned ColWidth = $clog2(MaxStreams);

  typedef logic signed [DiagWidth-1:0] diag_t;
  typedef logic signed [CodeWidth-1:0] code_t;
  typedef logic signed [NumWidth-1:0] num_t;
  typedef logic [LogWidth-1:0] log_t;

  localparam num_t SnrRound = num_t'((1 << (QuarterShift - 1)) + (40 << QuarterShift));
  localparam num_t EvmRound = num_t'((1 << (QuarterShift - 1)) + (240 << QuarterShift));
  localparam code_t OffsetBias = code_t'(24 * 1024);  // error sums carry 24 fraction bits

  // x * 12330, where 12330 / 2^10 is 40 * log10(2) (quarter decibels per octave)
  function automatic num_t quarter_db(input num_t value);
    return (value <<< 13) + (value <<< 12) + (value <<< 5) + (value <<< 3) + (value <<< 1);
  endfunction

  function automatic hx_qcode_t clamp_code(input num_t numerator);
    num_t quarter;
    quarter = numerator >>> QuarterShift;
    if (quarter < 0) begin
      return '0;
    end else if (quarter > 255) begin
      return '1;
    end
    return hx_qcode_t'(quarter);
  endfunction

  // SLOT ENTRIES
  logic [NumSlots-1:0] ready_q;
  logic [NumSlots-1:0][3:0] entry_streams_q;
  logic [NumSlots-1:0][MaxStreams-1:0][2:0] entry_perm_q;
  hx_qcode_t [NumSlots-1:0][MaxStreams-1:0] entry_snr_q;  // per detection column
  code_t [NumSlots-1:0][MaxStreams-1:0] entry_offset_q;  // O_d per detection column

  // LOAD CAPTURE
  logic load_busy_q;
  logic [ColWidth-1:0] load_col_q;
  hx_slot_t load_slot_q;
  hx_sigma2_t load_sigma2_q;
  diag_t [MaxStreams-1:0] load_diag_q;  // column load_col_q at index 0
  hx_mod_e [MaxStreams-1:0] load_mod_q;

  always_ff @(posedge clk) begin
    if (load_valid_i) begin
      load_slot_q   <= load_slot_i;
      load_sigma2_q <= load_sigma2_i;
      load_diag_q   <= load_diag_i;
      load_mod_q    <= load_mod_i;
    end else if (load_busy_q) begin
      for (int unsigned d = 0; d + 1 < MaxStreams; d++) begin
        load_diag_q[d] <= load_diag_q[d+1];
        load_mod_q[d]  <= load_mod_q[d+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid_i) begin
      entry_streams_q[load_slot_i] <= load_streams_i;
      entry_perm_q[load_slot_i] <= load_perm_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q <= 1'b0;
      load_col_q  <= '0;
    end else if (load_valid_i) begin
      load_busy_q <= 1'b1;
      load_col_q  <= '0;
    end else if (load_busy_q) begin
      load_busy_q <= load_col_q != ColWidth'(MaxStreams - 1);
      load_col_q  <= load_col_q + 1'b1;
    end
  end

  // LOAD COLUMN PIPELINE
  typedef struct packed {
    hx_slot_t slot;
    logic [ColWidth-1:0] col;
  } place_t;

  // power and noise products
  // Each product takes two stages, because the load has cycles to spare.
  localparam int unsigned SquareWidth = 2 * DiagWidth;
  localparam int unsigned NoiseProdWidth = ProductWidth + 2;

  logic square_valid;
  logic noise_valid;
  // The square is below 2^45, the noise product below 2^56, and the noise keeps only the bits
  // above the 18 fraction bits of sigma2.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SquareWidth-1:0] square;
  logic signed [NoiseProdWidth-1:0] noise_product;
  /* verilator lint_on UNUSEDSIGNAL */
  place_t [1:0] mul_place_q;
  hx_mod_e [1:0] mul_mod_q;

  hx_qr_mul #(
      .AWidth(DiagWidth),
      .BWidth(DiagWidth)
  ) u_square_mul (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(load_busy_q),
      .a_i    (load_diag_q[0]),
      .b_i    (load_diag_q[0]),
      .valid_o(square_valid),
      .prod_o (square)
  );

  hx_qr_mul #(
      .AWidth(Sigma2Width + 1),
      .BWidth(GridWidth + 1)
  ) u_noise_mul (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(load_busy_q),
      .a_i    ($signed({1'b0, load_sigma2_q})),
      .b_i    ($signed({1'b0, grid_square(load_mod_q[0])})),
      .valid_o(noise_valid),
      .prod_o (noise_product)
  );

  always_ff @(posedge clk) begin
    mul_place_q[0] <= '{slot: load_slot_q, col: load_col_q};
    mul_place_q[1] <= mul_place_q[0];
    mul_mod_q[0]   <= load_mod_q[0];
    mul_mod_q[1]   <= mul_mod_q[0];
  end

  // difference
  logic [PowerWidth-1:0] power;
  logic [NoiseWidth-1:0] noise;
  logic b_valid_q;
  place_t b_place_q;
  hx_mod_e b_mod_q;
  logic b_positive_q;  // D > 0
  logic [PowerWidth-1:0] b_power_q;
  logic [PowerWidth-1:0] b_diff_q;  // used only while positive
  logic [NoiseWidth-1:0] b_noise_q;

  assign power = square[PowerWidth-1:0];
  assign noise = noise_product[ProductWidth-1:Sigma2Frac];

  always_ff @(posedge clk) begin
    if (square_valid) begin
      b_place_q    <= mul_place_q[1];
      b_mod_q      <= mul_mod_q[1];
      b_positive_q <= power > PowerWidth'(noise);
      b_power_q    <= power;
      b_noise_q    <= noise;
      b_diff_q     <= power - PowerWidth'(noise);
    end
  end

  // logarithms
  logic diff_log_valid;
  logic noise_log_valid;
  logic power_log_valid;
  log_t diff_log;
  log_t noise_log;
  log_t power_log;

  hx_qual_log2 #(
      .InWidth(PowerWidth)
  ) u_diff_log (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(b_valid_q),
      .x_i    (b_diff_q),
      .valid_o(diff_log_valid),
      .log_o  (diff_log)
  );

  hx_qual_log2 #(
      .InWidth(NoiseWidth)
  ) u_noise_log (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(b_valid_q),
      .x_i    (b_noise_q),
      .valid_o(noise_log_valid),
      .log_o  (noise_log)
  );

  hx_qual_log2 #(
      .InWidth(PowerWidth)
  ) u_power_log (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(b_valid_q),
      .x_i    (b_power_q),
      .valid_o(power_log_valid),
      .log_o  (power_log)
  );

  place_t [1:0] log_place_q;
  hx_mod_e [1:0] log_mod_q;
  logic [1:0] log_positive_q;

  always_ff @(posedge clk) begin
    log_place_q[0]    <= b_place_q;
    log_place_q[1]    <= log_place_q[0];
    log_mod_q[0]      <= b_mod_q;
    log_mod_q[1]      <= log_mod_q[0];
    log_positive_q[0] <= b_positive_q;
    log_positive_q[1] <= log_positive_q[0];
  end

  // log differences
  logic   e_valid_q;
  place_t e_place_q;
  logic   e_positive_q;
  code_t  e_delta_q;
  code_t  e_offset_q;

  always_ff @(posedge clk) begin
    if (diff_log_valid) begin
      e_place_q <= log_place_q[1];
      e_positive_q <= log_positive_q[1];
      e_delta_q <= CodeWidth'(diff_log) - CodeWidth'(noise_log);
      e_offset_q <= CodeWidth'(power_log) - CodeWidth'(grid_square_log(log_mod_q[1])) + OffsetBias;
    end
  end

  // quarter decibels
  logic   f_valid_q;
  place_t f_place_q;
  logic   f_positive_q;
  num_t   f_snr_num_q;
  code_t  f_offset_q;

  always_ff @(posedge clk) begin
    if (e_valid_q) begin
      f_place_q    <= e_place_q;
      f_positive_q <= e_positive_q;
      f_snr_num_q  <= quarter_db(NumWidth'(e_delta_q)) + SnrRound;
      f_offset_q   <= e_offset_q;
    end
  end

  // entry write
  always_ff @(posedge clk) begin
    if (f_valid_q) begin
      entry_snr_q[f_place_q.slot][f_place_q.col] <= f_positive_q ? clamp_code(f_snr_num_q) : '0;
      entry_offset_q[f_place_q.slot][f_place_q.col] <= f_offset_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else begin
      b_valid_q <= square_valid;
      e_valid_q <= diff_log_valid;
      f_valid_q <= e_valid_q;
    end
  end

  // SLOT READY
  // A new load clears its slot in the cycle of its pulse, so the slot reads as not formed at once.
  logic [NumSlots-1:0] load_hit;

  assign load_hit = load_valid_i ? NumSlots'(1) << load_slot_i : '0;
  assign slot_ready_o = ready_q & ~load_hit;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      if (f_valid_q && f_place_q.col == ColWidth'(MaxStreams - 1)) begin
        ready_q[f_place_q.slot] <= 1'b1;
      end
      if (load_valid_i) begin
        ready_q[load_slot_i] <= 1'b0;
      end
    end
  end

  // REPORT STAGE 1
  // EVM takes (LOG2(sum) - LOG2(N) - O) * 12330. The product is split so that the part of O and N
  // is formed while the sums' logarithms are in their table stage, which keeps the report at three
  // cycles.
  logic [MaxStreams-1:0] sum_log_valid;
  log_t [MaxStreams-1:0] sum_log;

  for (genvar d = 0; d < MaxStreams; d++) begin : g_sum_log
    hx_qual_log2 #(
        .InWidth(SumWidth)
    ) u_sum_log (
        .clk    (clk),
        .rst_ni (rst_ni),
        .valid_i(end_valid_i),
        .x_i    (end_sum_i[d]),
        .valid_o(sum_log_valid[d]),
        .log_o  (sum_log[d])
    );
  end

  // offsets and LOG2(N)
  logic e1_valid_q;
  hx_slot_t e1_slot_q;
  hx_tag_t e1_tag_q;
  logic [MaxStreams-1:0] e1_zero_q;
  code_t [MaxStreams-1:0] e1_offset_q;
  log_t e1_count_log_q;

  always_ff @(posedge clk) begin
    if (end_valid_i) begin
      e1_slot_q <= end_slot_i;
      e1_tag_q <= end_tag_i;
      e1_count_log_q <= count_log(end_count_i);
      for (int unsigned d = 0; d < MaxStreams; d++) begin
        e1_zero_q[d]   <= end_sum_i[d] == '0;
        e1_offset_q[d] <= entry_offset_q[end_slot_i][d];
      end
    end
  end

  // REPORT STAGE 2
  logic e2_valid_q;
  hx_tag_t e2_tag_q;
  logic [MaxStreams-1:0] e2_zero_q;
  num_t [MaxStreams-1:0] e2_const_q;
  logic [MaxStreams-1:0][MaxStreams-1:0] e2_select_q;  // [stream][column]
  hx_qcode_t [MaxStreams-1:0] e2_snr_q;
  logic [MaxStreams-1:0][MaxStreams-1:0] select;
  hx_qcode_t [MaxStreams-1:0] snr_stream;

  // columns at and beyond the stream count select no stream
  always_comb begin
    snr_stream = '0;
    for (int unsigned k = 0; k < MaxStreams; k++) begin
      for (int unsigned d = 0; d < MaxStreams; d++) begin
        select[k][d] = 4'(d) < entry_streams_q[e1_slot_q] && entry_perm_q[e1_slot_q][d] == 3'(k);
        snr_stream[k] |= select[k][d] ? entry_snr_q[e1_slot_q][d] : '0;
      end
    end
  end

  // EVM constant
  always_ff @(posedge clk) begin
    if (e1_valid_q) begin
      e2_tag_q    <= e1_tag_q;
      e2_zero_q   <= e1_zero_q;
      e2_select_q <= select;
      for (int unsigned d = 0; d < MaxStreams; d++) begin
        e2_const_q[d] <= EvmRound -
            quarter_db(NumWidth'(e1_offset_q[d]) + NumWidth'(e1_count_log_q));
      end
      e2_snr_q <= snr_stream;
    end
  end

  // REPORT STAGE 3
  hx_qcode_t [MaxStreams-1:0] evm_code;
  hx_qcode_t [MaxStreams-1:0] evm_stream;

  always_comb begin
    for (int unsigned d = 0; d < MaxStreams; d++) begin
      evm_code[d] = e2_zero_q[d] ? '0 :
          clamp_code(quarter_db(NumWidth'(sum_log[d])) + e2_const_q[d]);
    end
    evm_stream = '0;
    for (int unsigned k = 0; k < MaxStreams; k++) begin
      for (int unsigned d = 0; d < MaxStreams; d++) begin
        evm_stream[k] |= e2_select_q[k][d] ? evm_code[d] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (e2_valid_q) begin
      report_o <= '{tag: e2_tag_q, evm: evm_stream, snr: e2_snr_q};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      report_valid_o <= 1'b0;
    end else begin
      e1_valid_q <= end_valid_i;
      e2_valid_q <= e1_valid_q;
      report_valid_o <= e2_valid_q;
    end
  end

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_load_spacing :
  assert property (@(posedge clk) disable iff (!rst_ni) load_valid_i |-> !load_busy_q)
  else $error("hx_qual_code: load before the previous load's columns were issued");

  a_load_streams :
  assert property (@(posedge clk) disable iff (!rst_ni)
      load_valid_i |-> load_streams_i >= 4'd1 && load_streams_i <= 4'(MaxStreams))
  else $error("hx_qual_code: stream count out of range");

  // the first n columns name each of the n streams once
  function automatic logic perm_complete(input logic [MaxStreams-1:0][2:0] perm,
                                         input logic [3:0] streams);
    logic [MaxStreams-1:0] named;
    named = '0;
    for (int unsigned d = 0; d < MaxStreams; d++) begin
      if (4'(d) < streams) begin
        named[perm[d]] = 1'b1;
      end
    end
    return named == MaxStreams'((1 << streams) - 1);
  endfunction

  a_load_perm :
  assert property (@(posedge clk) disable iff (!rst_ni) load_valid_i |-> perm_complete(
      load_perm_i, load_streams_i
  ))
  else $error("hx_qual_code: permutation does not name each stream once");

  a_load_known :
  assert property (@(posedge clk) disable iff (!rst_ni) load_valid_i |-> !$isunknown(
      {load_slot_i, load_streams_i, load_mod_i, load_perm_i, load_sigma2_i, load_diag_i}
  ))
  else $error("hx_qual_code: unknown load input");

  a_end_formed :
  assert property (@(posedge clk) disable iff (!rst_ni) end_valid_i |-> slot_ready_o[end_slot_i])
  else $error("hx_qual_code: job end on a slot whose entry is not formed");

  a_end_count :
  assert property (@(posedge clk) disable iff (!rst_ni)
      end_valid_i |-> end_count_i >= 7'd1 && end_count_i <= 7'(MaxVectors))
  else $error("hx_qual_code: member count out of range");

  a_reload_after_read :
  assert property (@(posedge clk) disable iff (!rst_ni)
      load_valid_i |-> !(e1_valid_q && e1_slot_q == load_slot_i))
  else $error("hx_qual_code: slot reloaded while its report reads the entry");

  a_write_unformed :
  assert property (@(posedge clk) disable iff (!rst_ni) f_valid_q |-> !ready_q[f_place_q.slot])
  else $error("hx_qual_code: entry written while marked formed");

  a_products_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) square_valid == noise_valid)
  else $error("hx_qual_code: load products out of step");

  a_load_logs_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni)
      diff_log_valid == noise_log_valid && diff_log_valid == power_log_valid)
  else $error("hx_qual_code: load logarithms out of step");

  a_sum_logs_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) sum_log_valid == {MaxStreams{e2_valid_q}})
  else $error("hx_qual_code: sum logarithms out of step with the report pipeline");

  a_report_latency :
  assert property (@(posedge clk) disable iff (!rst_ni) end_valid_i |-> ##3 report_valid_o)
  else $error("hx_qual_code: report not three cycles after its job end");
  // verilator lint_on SYNCASYNCNET

endmodule
