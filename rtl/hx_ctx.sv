// Context ring, job descriptor queue, context loader and detection slot allocation.
module hx_ctx
  import hx_pkg::*;
(
    input  logic         clk,
    input  logic         rst_ni,
    input  logic         ctx_valid_i,
    output logic         ctx_ready_o,
    input  hx_ctx_t      ctx_i,
    output hx_bcast_t    bcast_o,
    output logic         dispatch_valid_o,
    input  logic         dispatch_ready_i,
    output hx_dispatch_t dispatch_o,
    input  hx_done_t     done_i
);

  // LAYOUT
  localparam int unsigned WordWidth = 256;
  localparam int unsigned ContextWords = 16;
  localparam int unsigned Macros = 4;
  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam int unsigned MacroSelWidth = $clog2(Macros);
  localparam int unsigned WordIndexWidth = $clog2(ContextWords);
  localparam int unsigned RingPtrWidth = $clog2(NumContexts) + 1;
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth) + 1;
  localparam int unsigned DescBits = $bits(hx_slot_desc_t);
  localparam int unsigned RowWidth = MaxAntennas * $bits(hx_cplx16_t);
  localparam int unsigned DescWord = 0;
  localparam int unsigned QhWord = 1;  // row i in word QhWord + i
  localparam int unsigned RWord = QhWord + MaxStreams;
  localparam int unsigned RBits = RWidth * MaxStreams * MaxStreams;
  localparam int unsigned RWords = (RBits + WordWidth - 1) / WordWidth;
  localparam int unsigned FracWord = RWord + RWords;
  localparam int unsigned FracBits = $bits(hx_rmat_frac_t);
  localparam int unsigned UsedWords = FracWord + 1;

  // LOADER SCHEDULE
  localparam int unsigned BeatCount = 2 + 2 * MaxStreams;
  localparam int unsigned FormLag = 2;  // read, then window register, then beat
  localparam int unsigned LastStep = BeatCount + FormLag - 1;
  localparam int unsigned FracStep = BeatCount - 1;  // the fraction word is read for the last beat
  localparam int unsigned StepWidth = $clog2(LastStep + 1);

  typedef logic [RingPtrWidth-1:0] ring_ptr_t;
  typedef logic [QueuePtrWidth-1:0] queue_ptr_t;
  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef logic [WordWidth-1:0] word_t;

  // Column b of R occupies bits [18 b^2, 18 (b+1)^2) of the R words, in its beat format.
  function automatic int unsigned column_offset(input int unsigned column);
    return RWidth * column * column;
  endfunction

  function automatic int unsigned column_width(input int unsigned column);
    return RWidth * (2 * column + 1);
  endfunction

  function automatic int unsigned column_top(input int unsigned column);
    return (column_offset(column) + column_width(column) - 1) / WordWidth;
  endfunction

  function automatic int unsigned column_bottom(input int unsigned column);
    return column_offset(column) / WordWidth;
  endfunction

  // bit position of a column inside {newest R word, the one before}
  function automatic int unsigned column_shift(input int unsigned column);
    return column_offset(column) + WordWidth - WordWidth * column_top(column);
  endfunction

  function automatic int unsigned first_column_of(input int unsigned r_word);
    for (int unsigned column = 0; column < MaxStreams; column++) begin
      if (column_top(column) == r_word) begin
        return column;
      end
    end
    return MaxStreams;
  endfunction

  // R word j is read two steps before the beat of the first column that ends in it.
  function automatic int unsigned r_read_step(input int unsigned r_word);
    return RWord + first_column_of(r_word);
  endfunction

  // The fraction nibble of field j of column b sits at a quarter of that field's R offset.
  function automatic int unsigned frac_offset(input int unsigned column, input int unsigned field);
    return RFracExtra * (column * column + field);
  endfunction

  // BUILD-TIME CHECKS
  if (UsedWords > ContextWords) begin : g_layout_too_big
    $error("hx_ctx: context layout needs %0d words of %0d", UsedWords, ContextWords);
  end
  if (DescBits > WordWidth || RowWidth != WordWidth) begin : g_layout_word
    $error("hx_ctx: descriptor or Q1^H row does not fit one word");
  end
  if (FracBits != frac_offset(MaxStreams, 0) || FracBits > WordWidth) begin : g_layout_frac
    $error("hx_ctx: R fraction bits do not fit one word");
  end
  if (WordWidth > BcastWidth) begin : g_layout_beat
    $error("hx_ctx: a context word does not fit one beat");
  end
  if (Macros * MacroWords != NumContexts * ContextWords) begin : g_layout_ring
    $error("hx_ctx: macros do not hold the ring");
  end
  for (genvar column = 0; column < MaxStreams; column++) begin : g_column_check
    if (column_top(column) - column_bottom(column) > 1) begin : g_span
      $error("hx_ctx: R column %0d spans more than two words", column);
    end
  end
  for (genvar r_word = 0; r_word < RWords; r_word++) begin : g_word_check
    if (first_column_of(r_word) == MaxStreams) begin : g_unread
      $error("hx_ctx: R word %0d ends no column and would never be read", r_word);
    end
    // the fraction word enters the window only after the last column beat has been formed
    if (r_read_step(r_word) >= FracStep) begin : g_frac_order
      $error("hx_ctx: R word %0d is read at or after the fraction word", r_word);
    end
  end

  logic active_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // CONTEXT WORDS
  hx_slot_desc_t desc;
  logic [RWords*WordWidth-1:0] r_region;
  logic [MaxStreams-1:0][BcastWidth-1:0] column_bits;  // zero above each column's width
  word_t frac_region;
  word_t [ContextWords-1:0] ctx_words;

  always_comb begin
    desc              = '0;
    desc.extrinsic    = ctx_i.job.cfg.extrinsic;
    desc.prior        = ctx_i.job.cfg.prior;
    desc.report       = ctx_i.job.cfg.report;
    desc.tag          = ctx_i.job.tag;
    desc.set          = ctx_i.job.set;
    desc.streams      = ctx_i.job.cfg.streams;
    desc.antennas     = ctx_i.job.cfg.antennas;
    desc.perm         = ctx_i.perm;
    desc.k_policy     = ctx_i.job.cfg.k_policy;
    desc.k_fixed      = ctx_i.job.cfg.k_fixed;
    desc.chan_k       = ctx_i.chan_k;
    desc.k_gamma_low  = ctx_i.job.cfg.k_gamma_low;
    desc.k_gamma_mid  = ctx_i.job.cfg.k_gamma_mid;
    desc.k_gamma_high = ctx_i.job.cfg.k_gamma_high;
    desc.sic_en       = ctx_i.job.cfg.sic_en;
    desc.ltv          = ctx_i.job.cfg.ltv;
    desc.htv          = ctx_i.job.cfg.htv;
    desc.sigma2       = ctx_i.job.sigma2;
    desc.inv_sigma2   = ctx_i.inv_sigma2;
    desc.llr_scale    = ctx_i.job.cfg.llr_scale;
    desc.llr_clip     = ctx_i.job.cfg.llr_clip;
    for (int i = 0; i < MaxStreams; i++) begin
      if (4'(i) < ctx_i.job.cfg.streams) begin
        desc.mod_det[i] = ctx_i.job.cfg.mod[ctx_i.perm[i]];
      end
    end
  end

  always_comb begin
    for (int column = 0; column < MaxStreams; column++) begin
      column_bits[column] = '0;
      column_bits[column][RWidth-1:0] = ctx_i.r.diag[column];
      for (int row = 0; row < column; row++) begin
        column_bits[column][RWidth+2*RWidth*row+:2*RWidth] = ctx_i.r.off[hx_off_index(row, column)];
      end
    end
  end

  always_comb begin
    r_region = '0;
    for (int unsigned column = 0; column < MaxStreams; column++) begin
      r_region[column_offset(column)+:BcastWidth] |= column_bits[column];
    end
  end

  always_comb begin
    frac_region = '0;
    for (int unsigned column = 0; column < MaxStreams; column++) begin
      frac_region[frac_offset(column, 0)+:RFracExtra] = ctx_i.r_frac.diag[column];
      for (int unsigned row = 0; row < column; row++) begin
        frac_region[frac_offset(column, 2*row+1)+:2*RFracExtra] =
            ctx_i.r_frac.off[hx_off_index(row, column)];
      end
    end
  end

  always_comb begin
    ctx_words = '0;
    ctx_words[DescWord] = word_t'(desc);
    for (int row = 0; row < MaxStreams; row++) begin
      ctx_words[QhWord+row] = ctx_i.qh[row];
    end
    for (int r_word = 0; r_word < RWords; r_word++) begin
      ctx_words[RWord+r_word] = r_region[r_word*WordWidth+:WordWidth];
    end
  end

  // DESCRIPTOR QUEUE AND RING POINTERS
  logic [QueueDepth-1:0] rejected_q;  // per queue entry
  queue_ptr_t tail_q;
  queue_ptr_t head_q;
  queue_ptr_t load_ptr_q;
  ring_ptr_t write_ctx_q;
  ring_ptr_t free_ctx_q;
  queue_ptr_t queue_count;
  ring_ptr_t ring_count;
  logic queue_full;
  logic ring_full;

  assign queue_count = tail_q - head_q;
  assign ring_count  = write_ctx_q - free_ctx_q;
  assign queue_full  = queue_count == queue_ptr_t'(QueueDepth);
  assign ring_full   = ring_count == ring_ptr_t'(NumContexts);

  // WRITER
  logic ctx_rejected;
  logic write_go;
  logic write_word;
  logic write_last;
  logic push;
  word_index_t write_index_q;
  logic [MacroSelWidth-1:0] write_macro;

  // loader port signals, driven below
  logic load_read;
  word_index_t load_index;
  logic [MacroSelWidth-1:0] load_macro;

  assign ctx_rejected = hx_rejected(ctx_i.job.status);
  assign write_macro = write_ctx_q[MacroSelWidth-1:0];
  assign write_go = active_q && ctx_valid_i && !ctx_rejected && !ring_full && !queue_full;

  // The loader owns a macro while it reads, so beats stay on consecutive cycles.
  assign write_word = write_go && !(load_read && load_macro == write_macro);
  assign write_last = write_word && write_index_q == word_index_t'(FracWord - 1);
  assign ctx_ready_o = active_q && !ring_full && !queue_full && (ctx_rejected || write_last);
  assign push = ctx_valid_i && ctx_ready_o;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
    end else if (write_last) begin
      write_index_q <= '0;
    end else if (write_word) begin
      write_index_q <= write_index_q + 1'b1;
    end
  end

  // FRACTION WORD
  // The fraction word is held when the context is taken and written in the next cycle in which
  // the loader leaves its macro free, so the take still follows the fourteenth word. The loader
  // blocks a macro for at most ten cycles in a row, and reads the word in step 17 of a load
  // that starts after the take, so the word is always written by then.
  word_t frac_hold_q;
  logic frac_pending_q;
  hx_ctx_idx_t frac_ctx_q;
  logic [MacroSelWidth-1:0] frac_macro;
  logic frac_write;

  assign frac_macro = frac_ctx_q[MacroSelWidth-1:0];
  assign frac_write = frac_pending_q && !(load_read && load_macro == frac_macro);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_pending_q <= 1'b0;
      frac_ctx_q     <= '0;
    end else if (write_last) begin
      frac_pending_q <= 1'b1;
      frac_ctx_q     <= write_ctx_q[RingPtrWidth-2:0];
    end else if (frac_write) begin
      frac_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_last) begin
      frac_hold_q <= frac_region;
    end
  end

  // LOADER CONTROL
  logic load_busy_q;
  step_t load_step_q;
  ring_ptr_t load_ctx_q;
  hx_slot_t load_slot_q;
  hx_ctx_idx_t current_ctx_q;
  hx_slot_t current_slot_q;
  hx_tag_t current_tag_q;
  logic [NumSlots-1:0] slot_busy_q;
  hx_slot_t free_slot_q;
  logic entry_pending;
  logic entry_rejected;
  logic skip;
  logic loader_free;
  logic start;
  logic finish;
  logic head_rejected;

  logic done;
  logic queue_empty;
  logic done_head;
  logic settle;
  queue_ptr_t ahead_q;  // done pulses of rejected jobs whose contexts have not arrived

  assign entry_pending = load_ptr_q != tail_q;
  assign entry_rejected = rejected_q[load_ptr_q[QueuePtrWidth-2:0]];
  assign skip = entry_pending && entry_rejected;
  assign finish = load_busy_q && load_step_q == step_t'(LastStep);
  assign loader_free = !load_busy_q || finish;
  assign start = entry_pending && !entry_rejected && loader_free && !slot_busy_q[load_slot_q];
  assign done = done_i.valid;
  assign queue_empty = queue_count == '0;
  assign done_head = done && !queue_empty;

  // A rejected job has no vectors, so its status beat, and with it the done pulse, can leave
  // before its context has passed QR and the estimator. Such pulses are counted, and the
  // contexts they name are then taken without a queue entry.
  assign settle = push && queue_empty && (ahead_q != '0 || done);
  assign head_rejected = rejected_q[head_q[QueuePtrWidth-2:0]];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rejected_q  <= '0;
      tail_q      <= '0;
      head_q      <= '0;
      load_ptr_q  <= '0;
      write_ctx_q <= '0;
      free_ctx_q  <= '0;
      load_ctx_q  <= '0;
      load_slot_q <= '0;
      free_slot_q <= '0;
      slot_busy_q <= '0;
      ahead_q     <= '0;
    end else begin
      if (push && !settle) begin
        rejected_q[tail_q[QueuePtrWidth-2:0]] <= ctx_rejected;
        tail_q <= tail_q + 1'b1;
        if (!ctx_rejected) begin
          write_ctx_q <= write_ctx_q + 1'b1;
        end
      end
      if (skip || start) begin
        load_ptr_q <= load_ptr_q + 1'b1;
      end
      if (start) begin
        load_ctx_q <= load_ctx_q + 1'b1;
        load_slot_q <= load_slot_q + 1'b1;
        slot_busy_q[load_slot_q] <= 1'b1;
      end
      ahead_q <= ahead_q + queue_ptr_t'(done && queue_empty) - queue_ptr_t'(settle);
      if (done_head) begin
        head_q <= head_q + 1'b1;
        if (!head_rejected) begin
          free_ctx_q <= free_ctx_q + 1'b1;
          free_slot_q <= free_slot_q + 1'b1;
          slot_busy_q[free_slot_q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q    <= 1'b0;
      load_step_q    <= '0;
      current_ctx_q  <= '0;
      current_slot_q <= '0;
    end else if (start) begin
      load_busy_q    <= 1'b1;
      load_step_q    <= '0;
      current_ctx_q  <= load_ctx_q[RingPtrWidth-2:0];
      current_slot_q <= load_slot_q;
    end else if (finish) begin
      load_busy_q <= 1'b0;
    end else if (load_busy_q) begin
      load_step_q <= load_step_q + 1'b1;
    end
  end

  // LOADER READS
  always_comb begin
    load_read  = 1'b0;
    load_index = '0;
    if (load_busy_q) begin
      if (32'(load_step_q) < RWord) begin
        load_read  = 1'b1;
        load_index = word_index_t'(load_step_q);
      end
      for (int unsigned r_word = 0; r_word < RWords; r_word++) begin
        if (32'(load_step_q) == r_read_step(r_word)) begin
          load_read  = 1'b1;
          load_index = word_index_t'(RWord + r_word);
        end
      end
      if (32'(load_step_q) == FracStep) begin
        load_read  = 1'b1;
        load_index = word_index_t'(FracWord);
      end
    end
  end

  assign load_macro = current_ctx_q[MacroSelWidth-1:0];

  // CONTEXT RAM
  word_t write_data;
  word_t [Macros-1:0] ram_rdata;
  logic read_valid_q;
  logic [MacroSelWidth-1:0] read_macro_q;

  assign write_data = ctx_words[write_index_q];

  for (genvar macro = 0; macro < Macros; macro++) begin : g_ram
    logic ram_read;
    logic ram_write;
    logic frac_here;
    logic [MacroAddrWidth-1:0] ram_addr;
    word_t ram_wdata;

    assign ram_read  = load_read && load_macro == macro;
    assign frac_here = frac_write && frac_macro == macro;
    assign ram_write = (write_word && write_macro == macro) || frac_here;
    assign ram_wdata = frac_here ? frac_hold_q : write_data;

    always_comb begin
      if (ram_read) begin
        ram_addr = {current_ctx_q[RingPtrWidth-2:MacroSelWidth], load_index};
      end else if (frac_here) begin
        ram_addr = {frac_ctx_q[RingPtrWidth-2:MacroSelWidth], word_index_t'(FracWord)};
      end else begin
        ram_addr = {write_ctx_q[RingPtrWidth-2:MacroSelWidth], write_index_q};
      end
    end

    hx_sram_sp #(
        .Words(MacroWords),
        .Width(WordWidth)
    ) u_ram (
        .clk  (clk),
        .en   (ram_read || ram_write),
        .we   (ram_write),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata[macro])
    );
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_macro_q <= '0;
    end else begin
      read_valid_q <= load_read;
      read_macro_q <= load_macro;
    end
  end

  // READ WINDOW
  word_t window_new_q;
  word_t window_old_q;
  // Only the tag of the descriptor word is needed for the dispatch entry.
  // verilator lint_off UNUSEDSIGNAL
  hx_slot_desc_t window_desc;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      window_new_q <= ram_rdata[read_macro_q];
      window_old_q <= window_new_q;
    end
  end

  assign window_desc = hx_slot_desc_t'(window_new_q[DescBits-1:0]);

  // BEATS
  logic [2*WordWidth-1:0] window_pair;
  logic [MaxStreams-1:0][BcastWidth-1:0] column_payload;
  logic forming;
  step_t beat;
  hx_bcast_t beat_d;

  assign window_pair = {window_new_q, window_old_q};

  for (genvar column = 0; column < MaxStreams; column++) begin : g_unpack_column
    assign column_payload[column] = BcastWidth'(window_pair[column_shift(
        column
    )+:column_width(
        column
    )]);
  end

  // The last beat is formed in the finishing step and goes out while the next load, if it
  // starts then, is in its step 0, three steps before its own first beat.
  assign forming = load_busy_q && load_step_q >= step_t'(FormLag);
  assign beat = load_step_q - step_t'(FormLag);

  always_comb begin
    beat_d       = '0;
    beat_d.valid = forming;
    beat_d.slot  = current_slot_q;
    beat_d.last  = beat == step_t'(BeatCount - 1);
    if (beat == '0) begin
      beat_d.kind    = BcDesc;
      beat_d.payload = BcastWidth'(window_new_q);
    end else if (32'(beat) <= MaxStreams) begin
      beat_d.kind    = BcQh;
      beat_d.index   = 3'(beat - 1'b1);
      beat_d.payload = BcastWidth'(window_new_q);
    end else if (32'(beat) <= 2 * MaxStreams) begin
      beat_d.kind    = BcRcol;
      beat_d.index   = 3'(beat - step_t'(1 + MaxStreams));
      beat_d.payload = column_payload[beat_d.index];
    end else begin
      beat_d.kind    = BcRfrac;
      beat_d.payload = BcastWidth'(window_new_q);
    end
    if (!forming) begin
      beat_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_o <= '0;
    end else begin
      bcast_o <= beat_d;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      current_tag_q <= '0;
    end else if (forming && beat == '0) begin
      current_tag_q <= window_desc.tag;
    end
  end

  // DISPATCH QUEUE
  hx_dispatch_t dispatch_entry;
  logic dispatch_full;
  logic dispatch_empty;
  logic [$clog2(NumSlots+1)-1:0] dispatch_count;

  assign dispatch_entry.slot = current_slot_q;
  assign dispatch_entry.tag  = current_tag_q;
  assign dispatch_entry.ctx  = current_ctx_q;

  hx_fifo #(
      .T    (hx_dispatch_t),
      .Depth(NumSlots)
  ) u_dispatch (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push  (finish),
      .wdata (dispatch_entry),
      .full  (dispatch_full),
      .pop   (dispatch_valid_o && dispatch_ready_i),
      .rdata (dispatch_o),
      .empty (dispatch_empty),
      .count (dispatch_count)
  );

  assign dispatch_valid_o = !dispatch_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_ring_free :
  assert property (@(posedge clk) disable iff (!rst_ni)
      write_word |-> ring_count < ring_ptr_t'(NumContexts))
  else $error("hx_ctx: context written over one still referenced");

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_ni) start |-> !slot_busy_q[load_slot_q])
  else $error("hx_ctx: slot %0d allocated while held", load_slot_q);

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_ni) done && queue_empty |-> hx_rejected(
      done_i.eoj.status
  ))
  else $error("hx_ctx: done pulse for an accepted job that is not held");

  a_settle_rejected :
  assert property (@(posedge clk) disable iff (!rst_ni) settle |-> ctx_rejected)
  else $error("hx_ctx: accepted context arrives after its done pulse");

  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ahead_q != '0 |-> queue_empty && ahead_q < queue_ptr_t'(QueueDepth))
  else $error("hx_ctx: done pulses ahead of their contexts out of range");

  a_done_loaded :
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_head && !head_rejected |-> head_q != load_ptr_q && slot_busy_q[free_slot_q])
  else $error("hx_ctx: done pulse for a job that was never loaded");

  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !(load_read && write_word && load_macro == write_macro))
  else $error("hx_ctx: loader and writer on one macro");

  a_frac_port :
  assert property (@(posedge clk) disable iff (!rst_ni) frac_write |->
      !(load_read && load_macro == frac_macro) && !(write_word && write_macro == frac_macro))
  else $error("hx_ctx: held fraction word written on a macro in use");

  a_frac_single :
  assert property (@(posedge clk) disable iff (!rst_ni) write_last |-> !frac_pending_q || frac_write)
  else $error("hx_ctx: fraction word taken while the one before still waits");

  a_frac_written :
  assert property (@(posedge clk) disable iff (!rst_ni)
      load_read && load_index == word_index_t'(FracWord) |->
      !(frac_pending_q && frac_ctx_q == current_ctx_q))
  else $error("hx_ctx: fraction word read before it was written");

  a_dispatch_room :
  assert property (@(posedge clk) disable iff (!rst_ni) finish |-> !dispatch_full)
  else $error("hx_ctx: dispatch queue overflow");

  a_dispatch_count :
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(dispatch_count) <= $countones(
      slot_busy_q
  ))
  else $error("hx_ctx: more dispatches than slots held");

  a_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      dispatch_valid_o && !dispatch_ready_i |=> dispatch_valid_o && $stable(
      dispatch_o
  ))
  else $error("hx_ctx: dispatch changed before it was taken");

  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ctx_valid_i && !ctx_ready_o |=> ctx_valid_i && $stable(
      ctx_i
  ))
  else $error("hx_ctx: context withdrawn or changed before it was taken");

  a_beat_run :
  assert property (@(posedge clk) disable iff (!rst_ni)
      bcast_o.valid && !bcast_o.last |=> bcast_o.valid && $stable(
      bcast_o.slot
  ))
  else $error("hx_ctx: broadcast interrupted");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
