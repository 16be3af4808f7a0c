// Formal harness: the raw vector buffer returns every item once, whole and in order, with bounded waits.
module hx_front_rawbuf_fv
  import hx_pkg::*;
#(
    localparam int unsigned StimWidth = 6 + InWidth + $bits(hx_tag_t) + 1
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic [StimWidth-1:0] stim
);

  localparam int unsigned ItemEntries = 1 + MaxPriorBeats;
  localparam int unsigned PartWidth = $clog2(ItemEntries);
  localparam int unsigned SeqWidth = $clog2(RawDepth + 8) + 1;
`ifdef HX_FV_PLAIN
  localparam int unsigned ReadWait = 2;  // cycles a stored item can wait for rd_valid
`else
  localparam int unsigned ReadWait = 3;
`endif
  localparam int unsigned WriteWait = 2;  // cycles of wr_ready low while the reader is ready
  localparam int unsigned WaitWidth = 3;

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [PartWidth-1:0] part_t;
  typedef logic [WaitWidth-1:0] wait_t;
  typedef logic [InWidth-1:0] word_t;

  // STIMULUS
  // In simulation every entry carries its item number and its place in the item in its
  // low bits, and the item number in tag. The prover takes the data free and follows one
  // picked item instead, because the numbered words would make it relate every entry to
  // the pointers.
  logic write_valid;
  logic read_ready;
  logic pick;
  logic end_choice;  // a prior item ends at this entry
  logic prior_choice;  // the item starting here carries priors
  word_t write_word;
  hx_tag_t write_tag;
  logic write_job_end;
  seq_t write_item_q;  // complete items written
  seq_t read_item_q;
  part_t write_part_q;  // entries of the current item already written
  logic write_prior_q;

  assign write_valid = stim[0];
  assign pick = stim[3];
  assign end_choice = stim[4];
  assign prior_choice = stim[5];
`ifdef FORMAL
  assign read_ready = stim[1] || stim[2];
  assign write_word = stim[6+:InWidth];
  assign write_tag = stim[6+InWidth+:$bits(hx_tag_t)];
  assign write_job_end = stim[6+InWidth+$bits(hx_tag_t)];
`else
  // In simulation the reader stops for the first quarter of every 4,096 cycles, so that
  // the buffer fills and writes meet a full buffer.
  logic [11:0] phase_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign read_ready = (stim[1] || stim[2]) && phase_q[11:10] != '0;

  always_comb begin
    {write_job_end, write_tag, write_word} = stim[6+:InWidth+$bits(hx_tag_t)+1];
    write_word[SampleWidth-1:0] = SampleWidth'(write_item_q);
    write_word[SampleWidth+:PartWidth] = write_part_q;
    write_tag = hx_tag_t'(write_item_q);
    write_job_end = write_item_q[0];
  end
`endif

  // ITEM SHAPE
  // A vector entry starts every item. An item without priors ends there, and a prior
  // item ends where the stimulus says or at its fourth entry.
  logic write_prior;
  logic write_last;

  assign write_prior = (write_part_q == '0) ? prior_choice : write_prior_q;
  assign write_last  = !write_prior || end_choice || (write_part_q == part_t'(ItemEntries - 1));

  logic write_ready;
  logic read_valid;
  hx_vec_t read_data;
  logic write_accept;
  logic read_accept;

`ifdef HX_FV_INDUCT
  // The induction proof reads the buffer's state through the probe, which holds the buffer
  // read without its own assertions and brings its registers and arrays out as ports.
  localparam int unsigned PtrWidth = $clog2(RawDepth) + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrWidth = $clog2(OutDepth);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;

  ptr_t                        probe_write_ptr;
  ptr_t                        probe_read_ptr;
  logic                        probe_read_pending;
  logic                        probe_read_bank;
  part_t                       probe_part;
  logic                        probe_prior;
  word_t                       probe_y;
  word_t   [MaxPriorBeats-2:0] probe_la;
  logic    [     RawDepth-1:0] probe_entry_last;
  logic    [     RawDepth-1:0] probe_entry_prior;
  logic    [     RawDepth-1:0] probe_entry_job_end;
  hx_tag_t [     RawDepth-1:0] probe_entry_tag;
  word_t   [     RawDepth-1:0] probe_entry_word;
  logic    [              1:0] probe_read_last;
  logic    [              1:0] probe_read_prior;
  logic    [              1:0] probe_read_job_end;
  hx_tag_t [              1:0] probe_read_tag;
  word_t   [              1:0] probe_read_word;
  hx_vec_t [     OutDepth-1:0] probe_out_item;
  logic    [  OutPtrWidth-1:0] probe_out_write_ptr;
  logic    [  OutPtrWidth-1:0] probe_out_read_ptr;
  logic    [OutCountWidth-1:0] probe_out_count;

  hx_front_rawbuf_probe u_probe (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .wr_valid_i     (write_valid),
      .wr_ready_o     (write_ready),
      .wr_word_i      (write_word),
      .wr_tag_i       (write_tag),
      .wr_job_end_i   (write_job_end),
      .wr_last_i      (write_last),
      .wr_prior_i     (write_prior),
      .rd_valid_o     (read_valid),
      .rd_ready_i     (read_ready),
      .rd_data_o      (read_data),
      .write_ptr_o    (probe_write_ptr),
      .read_ptr_o     (probe_read_ptr),
      .read_pending_o (probe_read_pending),
      .read_bank_o    (probe_read_bank),
      .part_o         (probe_part),
      .prior_o        (probe_prior),
      .y_o            (probe_y),
      .la_o           (probe_la),
      .entry_last_o   (probe_entry_last),
      .entry_prior_o  (probe_entry_prior),
      .entry_job_end_o(probe_entry_job_end),
      .entry_tag_o    (probe_entry_tag),
      .entry_word_o   (probe_entry_word),
      .read_last_o    (probe_read_last),
      .read_prior_o   (probe_read_prior),
      .read_job_end_o (probe_read_job_end),
      .read_tag_o     (probe_read_tag),
      .read_word_o    (probe_read_word),
      .out_item_o     (probe_out_item),
      .out_write_ptr_o(probe_out_write_ptr),
      .out_read_ptr_o (probe_out_read_ptr),
      .out_count_o    (probe_out_count)
  );
`else
  hx_front_rawbuf u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .wr_valid_i  (write_valid),
      .wr_ready_o  (write_ready),
      .wr_word_i   (write_word),
      .wr_tag_i    (write_tag),
      .wr_job_end_i(write_job_end),
      .wr_last_i   (write_last),
      .wr_prior_i  (write_prior),
      .rd_valid_o  (read_valid),
      .rd_ready_i  (read_ready),
      .rd_data_o   (read_data)
  );
`endif

  assign write_accept = write_valid && write_ready;
  assign read_accept  = read_valid && read_ready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_part_q  <= '0;
      write_prior_q <= 1'b0;
      write_item_q  <= '0;
      read_item_q   <= '0;
    end else begin
      if (write_accept) begin
        write_part_q  <= write_last ? '0 : write_part_q + 1'b1;
        write_prior_q <= write_prior;
        write_item_q  <= write_item_q + seq_t'(write_last);
      end
      if (read_accept) begin
        read_item_q <= read_item_q + 1'b1;
      end
    end
  end

  // SCOREBOARD
  // One item, picked freely at its vector entry, is compared when it is read. The compared
  // bits are the side fields and one bit at each end of the vector word and of every prior
  // word, which must be zero where the item holds no such word. The buffer never looks at
  // the data and routes every bit of a word alike.
  typedef struct packed {
    hx_tag_t tag;
    logic job_end;
    logic prior;
    part_t entries;  // prior entries of the item
    logic [1:0] y_bits;
    logic [MaxPriorBeats-1:0][1:0] la_bits;
  } watch_t;

  function automatic logic [1:0] word_bits(input word_t word);
    return {word[InWidth/2-1], word[0]};
  endfunction

  function automatic word_t la_word(input hx_la_t la, input int unsigned index);
    logic [MaxPriorBeats*InWidth-1:0] words;
    words = (MaxPriorBeats * InWidth)'(la);
    return words[InWidth*index+:InWidth];
  endfunction

  function automatic logic watched_ok(input hx_vec_t item, input watch_t watch);
    logic ok;
    ok = item.tag == watch.tag && item.job_end == watch.job_end && item.prior == watch.prior
        && word_bits(item.y) == watch.y_bits;
    for (int unsigned w = 0; w < MaxPriorBeats; w++) begin
      if (w < 32'(watch.entries)) begin
        ok = ok && word_bits(la_word(item.la, w)) == watch.la_bits[w];
      end else begin
        ok = ok && word_bits(la_word(item.la, w)) == '0;
      end
    end
    return ok;
  endfunction

  seq_t   items_held;
  seq_t   watch_seq_q;
  watch_t watch_q;
  logic   watch_valid_q;
  logic   watch_writing_q;
  logic   read_expected;
  logic   read_watched;

  assign items_held = write_item_q - read_item_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      watch_writing_q <= 1'b0;
      watch_seq_q <= '0;
      watch_q <= '0;
    end else begin
      if (write_accept && pick && !watch_valid_q && write_part_q == '0) begin
        watch_valid_q <= 1'b1;
        watch_writing_q <= !write_last;
        watch_seq_q <= write_item_q;
        watch_q <= '0;
        watch_q.tag <= write_tag;
        watch_q.job_end <= write_job_end;
        watch_q.prior <= write_prior;
        watch_q.y_bits <= word_bits(write_word);
      end else if (write_accept && watch_writing_q) begin
        watch_writing_q <= !write_last;
        watch_q.tag <= write_tag;
        watch_q.job_end <= write_job_end;
        watch_q.entries <= write_part_q;
        watch_q.la_bits[write_part_q-1'b1] <= word_bits(write_word);
      end else if (read_accept && watch_valid_q && read_item_q == watch_seq_q) begin
        watch_valid_q <= 1'b0;
      end
    end
  end

  assign read_expected = items_held != '0;
  assign read_watched  = watch_valid_q && read_item_q == watch_seq_q;

  // WAIT COUNTERS
  wait_t read_wait_q;
  wait_t write_wait_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q  <= '0;
      write_wait_q <= '0;
    end else begin
      read_wait_q <= (read_expected && !read_valid) ? read_wait_q + wait_t'(read_wait_q != '1) : '0;
      write_wait_q <= (!write_ready && read_ready) ? write_wait_q + wait_t'(write_wait_q != '1) : '0;
    end
  end

`ifdef FORMAL
  // BLOCKED WRITE
  // Every item holds at most four entries and the one being written at most three, so
  // this many complete items leave the buffer short of full.
  logic roomy;
  logic blocked_q;

`ifdef HX_FV_PLAIN
  assign roomy = 32'(items_held) < RawDepth;
`else
  assign roomy = ItemEntries * 32'(items_held) + ItemEntries - 1 < RawDepth;
`endif

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= 1'b0;
    end else begin
      blocked_q <= !write_ready && roomy;
    end
  end

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (!init_q || !rst_ni);
  end

  // The pdr proof keeps to items of one entry, because with longer items it would have to
  // count the item ends held in the side file. The induction proof states that count.
`ifdef HX_FV_PLAIN
  always_comb begin
    assume (!prior_choice);
  end
`endif

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      assert (!read_accept || read_expected);
      assert (32'(items_held) <= RawDepth + 4);
      assert (!read_expected || read_valid || read_wait_q < wait_t'(ReadWait));
      assert (write_ready || !read_ready || write_wait_q < wait_t'(WriteWait));
      assert (!blocked_q || write_ready);
`ifdef HX_FV_ORDER
      assert (!read_accept || !read_watched || watched_ok(read_data, watch_q));
`endif
    end
  end

`ifdef HX_FV_INDUCT
  // INDUCTION INVARIANTS
  typedef struct packed {
    logic last;
    logic prior;
    logic job_end;
    hx_tag_t tag;
    logic [1:0] bits;
  } entry_t;

  typedef struct packed {
    part_t part;
    seq_t  item;
    logic  ok;
  } walk_t;

  // One step of the walk over the entries held: the entry must fit the item it continues,
  // and an entry of the watched item must carry what the harness wrote.
  function automatic walk_t walk_entry(input walk_t walk, input entry_t entry, input logic watching,
                                       input seq_t watch_seq, input watch_t watch,
                                       input logic watch_writing);
    walk_t next;
    next = walk;

    // item shape
    next.ok = next.ok && (walk.part != part_t'(ItemEntries - 1) || entry.last);
    next.ok = next.ok && (entry.prior || (walk.part == '0 && entry.last));
    next.ok = next.ok && (walk.part == '0 || entry.prior);

    // watched item
    if (watching && walk.item == watch_seq) begin
      if (walk.part == '0) begin
        next.ok = next.ok && entry.bits == watch.y_bits && entry.prior == watch.prior;
      end else begin
        next.ok = next.ok && entry.bits == watch.la_bits[walk.part-1'b1];
      end
      if (entry.last) begin
        next.ok = next.ok && !watch_writing && entry.tag == watch.tag
            && entry.job_end == watch.job_end && watch.entries == walk.part;
      end
    end

    next.part = entry.last ? '0 : walk.part + 1'b1;
    next.item = walk.item + seq_t'(entry.last);
    return next;
  endfunction

  // BUFFER STATE
  // The compared bits are cut from every word before a word is picked by pointer, which
  // keeps the solver's terms narrow.
  entry_t [RawDepth-1:0] stored;  // by entry address
  entry_t [1:0] in_flight;  // read registers, by bank
  logic [OutDepth-1:0] slot_ok;  // output slot holds the watched item whole
  ptr_t level;
  logic read_issue;
  logic item_push;
  seq_t current_item;  // the item in assembly, or the next to enter it

  for (genvar a = 0; a < RawDepth; a++) begin : g_stored
    assign stored[a] = '{
            last: probe_entry_last[a],
            prior: probe_entry_prior[a],
            job_end: probe_entry_job_end[a],
            tag: probe_entry_tag[a],
            bits: word_bits(probe_entry_word[a])
        };
  end

  for (genvar b = 0; b < 2; b++) begin : g_in_flight
    assign in_flight[b] = '{
            last: probe_read_last[b],
            prior: probe_read_prior[b],
            job_end: probe_read_job_end[b],
            tag: probe_read_tag[b],
            bits: word_bits(probe_read_word[b])
        };
  end

  for (genvar i = 0; i < OutDepth; i++) begin : g_slot
    assign slot_ok[i] = watched_ok(probe_out_item[i], watch_q);
  end

  assign level = probe_write_ptr - probe_read_ptr;
  assign read_issue = level != '0 && 32'(probe_out_count) + 32'(probe_read_pending) < OutDepth;
  assign item_push = probe_read_pending && in_flight[probe_read_bank].last;
  assign current_item = read_item_q + seq_t'(probe_out_count);

  // ENTRY WALK
  // The entries are walked from the read in flight to the write pointer, each with its
  // place in its item and its item number. The walk must end where the writer is, so the
  // item ends held match the harness's item count. The first item end found gives the
  // cycles until its item is pushed if a read issues every cycle.
  walk_t walk;
  logic last_held;
  int unsigned push_delay;

  always_comb begin
    entry_t entry;
    ptr_t   address;

    walk = '{part: probe_part, item: current_item, ok: 1'b1};
    last_held = 1'b0;
    push_delay = 0;

    // read in flight
    if (probe_read_pending) begin
      entry = in_flight[probe_read_bank];
      walk = walk_entry(walk, entry, watch_valid_q, watch_seq_q, watch_q, watch_writing_q);
      last_held = entry.last;
    end

    // entries stored
    for (int unsigned k = 0; k < RawDepth; k++) begin
      address = probe_read_ptr + ptr_t'(k);
      address[PtrWidth-1] = 1'b0;
      if (ptr_t'(k) < level) begin
        entry = stored[address];
        walk  = walk_entry(walk, entry, watch_valid_q, watch_seq_q, watch_q, watch_writing_q);
        if (!last_held) begin
          push_delay = k + 1;
          last_held  = entry.last;
        end
      end
    end
  end

  // ASSEMBLY AND OUTPUT ITEMS
  logic assembly_ok;
  logic out_ok;

  always_comb begin
    assembly_ok = probe_part == '0 || probe_prior;
    if (watch_valid_q && current_item == watch_seq_q && probe_part != '0) begin
      assembly_ok = assembly_ok && word_bits(probe_y) == watch_q.y_bits &&
          probe_prior == watch_q.prior;
      for (int unsigned w = 0; w < MaxPriorBeats - 1; w++) begin
        if (w + 1 < 32'(probe_part)) begin
          assembly_ok = assembly_ok && word_bits(probe_la[w]) == watch_q.la_bits[w];
        end
      end
    end
  end

  always_comb begin
    logic [OutPtrWidth-1:0] slot;
    out_ok = 1'b1;
    for (int unsigned j = 0; j < OutDepth; j++) begin
      slot = probe_out_read_ptr + OutPtrWidth'(j);
      if (j < 32'(probe_out_count) && watch_valid_q && read_item_q + seq_t'(j) == watch_seq_q) begin
        out_ok = out_ok && !watch_writing_q && slot_ok[slot];
      end
    end
  end

  // HELD ITEM
  logic    held_q;
  hx_vec_t held_item_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= read_valid && !read_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_item_q <= read_data;
  end

  // INVARIANTS
  // They are checked in the cycle they describe, so that k-induction assumes them in
  // every earlier step.
  always_comb begin
    if (rst_ni) begin
      // pointers
      assert (32'(level) <= RawDepth);
      assert (!probe_read_pending || probe_read_bank != probe_read_ptr[0]);
      assert (32'(probe_out_count) + 32'(probe_read_pending) <= OutDepth);
      assert (probe_out_write_ptr == probe_out_read_ptr + OutPtrWidth'(probe_out_count));

      // entries and items held
      assert (walk.ok);
      assert (walk.part == write_part_q);
      assert (walk.item == write_item_q);
      assert (assembly_ok);
      assert (out_ok);

      // waits
      assert (!last_held || push_delay <= 32'(probe_out_count) + 32'(probe_read_pending) + 1);
      assert (last_held || level <= 1 || 32'(level) <= 32'(probe_out_count) + 32'(probe_read_pending));
      assert (probe_out_count != '0 || !last_held || 32'(read_wait_q) + push_delay < ReadWait);
      assert (write_wait_q == '0 || level != ptr_t'(RawDepth)
          || 32'(probe_out_count) + 32'(probe_read_pending) < OutDepth);
      assert (write_wait_q < wait_t'(2)
          || (level != ptr_t'(RawDepth) && probe_read_ptr[0] != probe_write_ptr[0]));
      assert (!blocked_q || (level != ptr_t'(RawDepth) && probe_read_ptr[0] != probe_write_ptr[0]));

      // writer and watched item
      assert (write_part_q == '0 || write_prior_q);
      assert (!watch_writing_q || (watch_valid_q && watch_seq_q == write_item_q
          && write_part_q != '0 && watch_q.prior && watch_q.entries == write_part_q - 1'b1));
      assert (!watch_valid_q
          || 32'(seq_t'(watch_seq_q - read_item_q)) < 32'(items_held) + 32'(watch_writing_q));

      // the buffer's own assertions, restated because the proofs read it without them
      assert (!write_accept || level != ptr_t'(RawDepth));
      assert (!write_accept || !read_issue || probe_write_ptr[0] != probe_read_ptr[0]);
      assert (!item_push || probe_out_count != OutCountWidth'(OutDepth) || read_accept);
      assert (!probe_read_pending || probe_part != part_t'(ItemEntries - 1)
          || in_flight[probe_read_bank].last);
      assert (!probe_read_pending || probe_part == '0
          || (in_flight[probe_read_bank].prior && probe_prior));
      assert (!held_q || (read_valid && read_data == held_item_q));
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      cover (read_accept && read_watched && watch_q.entries == part_t'(MaxPriorBeats)
             && read_item_q == seq_t'(RawDepth / ItemEntries + 1));
      cover (read_accept && read_watched && watch_q.prior && watch_q.entries == '0);
      cover (!write_ready && roomy && write_valid);
      cover (write_wait_q == wait_t'(WriteWait - 1) && !write_ready && read_ready);
      cover (read_wait_q == wait_t'(ReadWait - 1) && !read_valid && read_expected);
    end
  end
`else
  // ENTRIES HELD
  // The simulation keeps the length of every item in flight, which the prover does not.
  part_t length_q[2**SeqWidth];
  logic prior_q[2**SeqWidth];
  logic [SeqWidth+2:0] entries_held_q;
  logic roomy;

  always_ff @(posedge clk) begin
    if (write_accept && write_last) begin
      length_q[write_item_q] <= write_part_q;
      prior_q[write_item_q]  <= write_prior;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_held_q <= '0;
    end else begin
      entries_held_q <= entries_held_q + (SeqWidth + 3)'(write_accept)
          - (read_accept ? (SeqWidth + 3)'(length_q[read_item_q]) + 1'b1 : '0);
    end
  end

  assign roomy = 32'(entries_held_q) < RawDepth;

  function automatic logic item_in_order(input hx_vec_t item, input seq_t seq, input part_t length,
                                         input logic prior);
    logic  ok;
    word_t word;
    ok = item.tag == hx_tag_t'(seq) && item.job_end == seq[0] && item.prior == prior
        && item.y[0].i == SampleWidth'(seq) && item.y[0].q[PartWidth-1:0] == '0;
    for (int unsigned w = 0; w < MaxPriorBeats; w++) begin
      word = la_word(item.la, w);
      if (w < 32'(length)) begin
        ok = ok && word[SampleWidth-1:0] == SampleWidth'(seq)
            && word[SampleWidth+:PartWidth] == part_t'(w + 1);
      end else begin
        ok = ok && word == '0;
      end
    end
    return ok;
  endfunction

  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  // PROPERTIES
  a_no_extra_read :
  assert property (@(posedge clk) disable iff (!rst_ni) read_accept |-> read_expected)
  else $error("hx_front_rawbuf_fv: item read that was never written");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_ni) read_accept |-> item_in_order(
      read_data, read_item_q, length_q[read_item_q], prior_q[read_item_q]
  ))
  else $error("hx_front_rawbuf_fv: item %0d read out of order or not whole", read_item_q);

  a_watched_item :
  assert property (@(posedge clk) disable iff (!rst_ni) read_accept && read_watched |-> watched_ok(
      read_data, watch_q
  ))
  else $error("hx_front_rawbuf_fv: item %0d corrupted", read_item_q);

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(entries_held_q) <= RawDepth + 4 * ItemEntries)
  else $error("hx_front_rawbuf_fv: more entries held than the buffer and its output hold");

  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_expected && !read_valid |-> ##[1:ReadWait] read_valid)
  else $error("hx_front_rawbuf_fv: stored item not offered in time");

  a_write_progress :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (!write_ready && read_ready) [* WriteWait] |=> write_ready || !read_ready)
  else $error("hx_front_rawbuf_fv: write held off with the reader ready");

  a_conflict_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni) !write_ready && roomy |=> write_ready)
  else $error("hx_front_rawbuf_fv: write blocked past one bank conflict");

  // FILL REACHED
  int unsigned entries_peak;
  int unsigned reads;
  int unsigned prior_reads;

  always_ff @(posedge clk) begin
    if (rst_ni) begin
      if (32'(entries_held_q) > entries_peak) begin
        entries_peak <= 32'(entries_held_q);
      end
      reads <= reads + 32'(read_accept);
      prior_reads <= prior_reads + 32'(read_accept && length_q[read_item_q] == part_t'(MaxPriorBeats));
    end
  end

  final begin
    $display(
        "hx_front_rawbuf_fv: %0d items read (%0d of four entries), peak %0d entries held of %0d + %0d",
        reads, prior_reads, entries_peak, RawDepth, 4 * ItemEntries);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
