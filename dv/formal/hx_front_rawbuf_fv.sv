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

  // The unbounded proof keeps to items of one entry, because with longer items the
  // prover would have to count the item ends held in the side file.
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
`ifdef HX_FV_BMC
      assert (!read_accept || !read_watched || watched_ok(read_data, watch_q));
`endif
    end
  end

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
