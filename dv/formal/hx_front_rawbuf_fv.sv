// Formal harness: the raw vector buffer returns every vector once, in order, with bounded waits.
module hx_front_rawbuf_fv
  import hx_pkg::*;
#(
    localparam int unsigned StimWidth = 4 + $bits(hx_vec_t)
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic [StimWidth-1:0] stim
);

  localparam int unsigned SeqWidth = $clog2(RawDepth + 8) + 1;
  localparam int unsigned ReadWait = 2;  // cycles a stored vector can wait for rd_valid
  localparam int unsigned WriteWait = 2;  // cycles of wr_ready low while the reader is ready

  typedef logic [SeqWidth-1:0] seq_t;

  // STIMULUS
  // In simulation every written vector carries its write number in tag and in the first
  // sample. The prover takes the whole word free and follows one picked write instead,
  // because the numbered words would make it relate every entry to the pointers.
  logic write_valid;
  logic read_ready;
  logic pick;
  hx_vec_t write_data;
  seq_t write_seq_q;
  seq_t read_seq_q;

  assign write_valid = stim[0];
  assign pick = stim[3];
`ifdef FORMAL
  assign read_ready = stim[1] || stim[2];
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
`endif

  always_comb begin
    write_data = stim[4+:$bits(hx_vec_t)];
`ifndef FORMAL
    write_data.y[0].i = SampleWidth'(write_seq_q);
    write_data.tag = hx_tag_t'(write_seq_q);
`endif
  end

  logic write_ready;
  logic read_valid;
  hx_vec_t read_data;
  logic write_accept;
  logic read_accept;

  hx_front_rawbuf u_dut (
      .clk       (clk),
      .rst_ni    (rst_ni),
      .wr_valid_i(write_valid),
      .wr_ready_o(write_ready),
      .wr_data_i (write_data),
      .rd_valid_o(read_valid),
      .rd_ready_i(read_ready),
      .rd_data_o (read_data)
  );

  assign write_accept = write_valid && write_ready;
  assign read_accept  = read_valid && read_ready;

  // SCOREBOARD
  // One write, picked freely, is compared when it is read. The compared bits are the
  // side fields and one bit at each end of the macro word, because the buffer never looks
  // at the data and routes every bit alike.
  function automatic logic [$bits(hx_tag_t)+2:0] watch_bits(input hx_vec_t word);
    return {word.tag, word.job_end, word.y[0].i[0], word.y[MaxAntennas-1].q[SampleWidth-1]};
  endfunction

  seq_t stored;
  seq_t watch_seq_q;
  logic [$bits(hx_tag_t)+2:0] watch_data_q;
  logic watch_valid_q;
  logic read_expected;
  logic read_in_order;
  logic read_watched;

  assign stored = write_seq_q - read_seq_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seq_q <= '0;
      read_seq_q <= '0;
      watch_valid_q <= 1'b0;
      watch_seq_q <= '0;
      watch_data_q <= '0;
    end else begin
      if (write_accept) begin
        write_seq_q <= write_seq_q + 1'b1;
      end
      if (read_accept) begin
        read_seq_q <= read_seq_q + 1'b1;
      end
      if (write_accept && pick && !watch_valid_q) begin
        watch_valid_q <= 1'b1;
        watch_seq_q   <= write_seq_q;
        watch_data_q  <= watch_bits(write_data);
      end else if (read_accept && watch_valid_q && read_seq_q == watch_seq_q) begin
        watch_valid_q <= 1'b0;
      end
    end
  end

  assign read_expected = stored != '0;
  assign read_in_order = read_data.y[0].i == SampleWidth'(read_seq_q)
      && read_data.tag == hx_tag_t'(read_seq_q);
  assign read_watched = watch_valid_q && read_seq_q == watch_seq_q;

  // WAIT COUNTERS
  logic [1:0] read_wait_q;
  logic [1:0] write_wait_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q  <= '0;
      write_wait_q <= '0;
    end else begin
      read_wait_q  <= (read_expected && !read_valid) ? read_wait_q + 2'(read_wait_q != '1) : '0;
      write_wait_q <= (!write_ready && read_ready) ? write_wait_q + 2'(write_wait_q != '1) : '0;
    end
  end

`ifdef FORMAL
  // BLOCKED WRITE
  logic blocked_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q <= 1'b0;
    end else begin
      blocked_q <= !write_ready && 32'(stored) < RawDepth;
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

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      assert (!read_accept || read_expected);
`ifdef HX_FV_BMC
      assert (!read_accept || !read_watched || watch_bits(read_data) == watch_data_q);
`else
      assert (32'(stored) <= RawDepth + 4);
      assert (!read_expected || read_valid || read_wait_q < 2'(ReadWait));
      assert (write_ready || !read_ready || write_wait_q < 2'(WriteWait));
      assert (!blocked_q || write_ready);
`endif
    end
  end

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      cover (read_accept && read_watched && read_seq_q == seq_t'(RawDepth + 1));
      cover (!write_ready && 32'(stored) < RawDepth && write_valid);
      cover (write_wait_q == 2'(WriteWait - 1) && !write_ready && read_ready);
    end
  end
`else
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  // PROPERTIES
  a_no_extra_read :
  assert property (@(posedge clk) disable iff (!rst_ni) read_accept |-> read_expected)
  else $error("hx_front_rawbuf_fv: vector read that was never written");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_ni) read_accept |-> read_in_order)
  else $error("hx_front_rawbuf_fv: vector %0d read out of order", read_seq_q);

  a_watched_word :
  assert property (@(posedge clk) disable iff (!rst_ni) read_accept && read_watched |-> watch_bits(
      read_data
  ) == watch_data_q)
  else $error("hx_front_rawbuf_fv: vector %0d corrupted", read_seq_q);

  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(stored) <= RawDepth + 4)
  else $error("hx_front_rawbuf_fv: more vectors held than the buffer holds");

  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_expected && !read_valid |-> ##[1:ReadWait] read_valid)
  else $error("hx_front_rawbuf_fv: stored vector not offered in time");

  a_write_progress :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (!write_ready && read_ready) [* WriteWait] |=> write_ready || !read_ready)
  else $error("hx_front_rawbuf_fv: write held off with the reader ready");

  a_conflict_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !write_ready && 32'(stored) < RawDepth |=> write_ready)
  else $error("hx_front_rawbuf_fv: write blocked past one bank conflict");

  // FILL REACHED
  int unsigned stored_peak;
  int unsigned reads;

  always_ff @(posedge clk) begin
    if (rst_ni) begin
      if (32'(stored) > stored_peak) begin
        stored_peak <= 32'(stored);
      end
      reads <= reads + 32'(read_accept);
    end
  end

  final begin
    $display("hx_front_rawbuf_fv: %0d vectors read, peak %0d held of %0d + 4", reads, stored_peak,
             RawDepth);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
