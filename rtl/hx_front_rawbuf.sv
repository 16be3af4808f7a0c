// Raw vector buffer on two one-port macros interleaved by entry parity.
module hx_front_rawbuf
  import hx_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  wr_valid_i,
    output logic                  wr_ready_o,
    // samples of a vector entry or bytes of a prior entry
    input  logic    [InWidth-1:0] wr_word_i,
    input  hx_tag_t               wr_tag_i,
    input  logic                  wr_job_end_i,
    // the entry ends its item, and the item's job carries priors
    input  logic                  wr_last_i,
    input  logic                  wr_prior_i,
    output logic                  rd_valid_o,
    input  logic                  rd_ready_i,
    output hx_vec_t               rd_data_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankWords = RawDepth / NumBanks;
  localparam int unsigned BankAddrWidth = $clog2(BankWords);
  localparam int unsigned PtrWidth = $clog2(RawDepth) + 1;
  localparam int unsigned OutDepth = 4;  // three cover the read latency, four keep a power of two
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned LaWidth = $bits(hx_la_t);
  localparam int unsigned ItemEntries = 1 + MaxPriorBeats;
  localparam int unsigned PartWidth = $clog2(ItemEntries);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [InWidth-1:0] word_t;
  typedef logic [PartWidth-1:0] part_t;

  // side file entry
  typedef struct packed {
    hx_tag_t tag;
    logic job_end;
    logic last;
    logic prior;
  } side_t;

  localparam int unsigned SideWidth = $bits(side_t);

  // POINTERS
  ptr_t write_ptr_q;
  ptr_t read_ptr_q;
  logic read_pending_q;  // a read was issued last cycle
  logic read_bank_q;
  logic [OutCountWidth-1:0] out_count;
  logic full;
  logic read_issue;
  logic write_accept;
  logic write_bank;
  logic read_bank;

  // Reads are issued from registered state only, so s_axis_tready never
  // depends on the consumer's ready in the same cycle. The read in flight
  // counts as a push whether or not it ends its item.
  assign full = (write_ptr_q - read_ptr_q) == ptr_t'(RawDepth);
  assign read_issue = (write_ptr_q != read_ptr_q)
      && ((out_count + OutCountWidth'(read_pending_q)) < OutCountWidth'(OutDepth));
  assign write_bank = write_ptr_q[0];
  assign read_bank = read_ptr_q[0];

  // the read wins a bank conflict
  assign wr_ready_o = !full && !(read_issue && (read_bank == write_bank));
  assign write_accept = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      read_pending_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      if (write_accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      read_pending_q <= read_issue;
      read_bank_q <= read_bank;
    end
  end

  // BANKS
  side_t write_side;
  logic [NumBanks-1:0][InWidth-1:0] bank_rdata;
  side_t [NumBanks-1:0] side_rdata;

  assign write_side = '{
          tag: wr_tag_i,
          job_end: wr_job_end_i,
          last: wr_last_i,
          prior: wr_prior_i
      };

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = read_issue && (read_bank == 1'(b));
    assign bank_write = write_accept && (write_bank == 1'(b));

    hx_sram_sp #(
        .Words(BankWords),
        .Width(InWidth)
    ) u_data (
        .clk  (clk),
        .en   (bank_read || bank_write),
        .we   (bank_write),
        .addr (bank_read ? read_ptr_q[BankAddrWidth:1] : write_ptr_q[BankAddrWidth:1]),
        .wdata(wr_word_i),
        .rdata(bank_rdata[b])
    );

    // tag, job end, item end and prior flag beside the macro, which is exactly one beat wide
    hx_rf_1r1w #(
        .Words(BankWords),
        .Width(SideWidth)
    ) u_side (
        .clk  (clk),
        .we   (bank_write),
        .waddr(write_ptr_q[BankAddrWidth:1]),
        .wdata(write_side),
        .re   (bank_read),
        .raddr(read_ptr_q[BankAddrWidth:1]),
        .rdata(side_rdata[b])
    );
  end

  // ITEM ASSEMBLY
  // An item is a vector entry and up to three prior entries. The entries
  // before the last are kept here, and the item is pushed in the cycle its
  // last entry arrives from the bank.
  word_t read_word;
  side_t read_side;
  part_t part_q;  // entries of the current item already read
  word_t y_q;
  word_t [MaxPriorBeats-2:0] la_q;
  logic prior_q;
  logic item_push;

  assign read_word = bank_rdata[read_bank_q];
  assign read_side = side_rdata[read_bank_q];
  assign item_push = read_pending_q && read_side.last;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q  <= '0;
      prior_q <= 1'b0;
    end else if (read_pending_q) begin
      part_q <= read_side.last ? '0 : part_q + 1'b1;
      if (part_q == '0) begin
        prior_q <= read_side.prior;
      end
    end
  end

  // entry words need no reset, because only the entries read for the current item are used
  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      if (part_q == '0) begin
        y_q <= read_word;
      end
      for (int w = 0; w < MaxPriorBeats - 1; w++) begin
        if (part_q == part_t'(w + 1)) begin
          la_q[w] <= read_word;
        end
      end
    end
  end

  // Prior words the item did not reach leave as zero. Bytes of the third
  // word past the 80th are cut here, and the front end wrote them as zero.
  // verilator lint_off UNUSEDSIGNAL
  word_t [MaxPriorBeats-1:0] la_words;
  // verilator lint_on UNUSEDSIGNAL
  hx_vec_t item;

  always_comb begin
    for (int w = 0; w < MaxPriorBeats - 1; w++) begin
      if (part_q == part_t'(w + 1)) begin
        la_words[w] = read_word;
      end else if (part_q > part_t'(w + 1)) begin
        la_words[w] = la_q[w];
      end else begin
        la_words[w] = '0;
      end
    end
    la_words[MaxPriorBeats-1] = (part_q == part_t'(MaxPriorBeats)) ? read_word : '0;

    item.la = LaWidth'(la_words);
    item.prior = (part_q == '0) ? read_side.prior : prior_q;
    item.y = (part_q == '0) ? read_word : y_q;
    item.tag = read_side.tag;
    item.job_end = read_side.job_end;
  end

  // OUTPUT ITEMS
  logic out_full;
  logic out_empty;

  hx_fifo #(
      .T(hx_vec_t),
      .Depth(OutDepth)
  ) u_out (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push  (item_push),
      .wdata (item),
      .full  (out_full),
      .pop   (rd_valid_o && rd_ready_i),
      .rdata (rd_data_o),
      .empty (out_empty),
      .count (out_count)
  );

  assign rd_valid_o = !out_empty;

  // ASSERTIONS
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_ni) (write_ptr_q - read_ptr_q) <= ptr_t'(RawDepth))
  else $error("hx_front_rawbuf: level out of range");

  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_ni) write_accept |-> !full)
  else $error("hx_front_rawbuf: write while full");

  a_one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_ni) write_accept && read_issue |-> write_bank != read_bank)
  else $error("hx_front_rawbuf: read and write on one bank");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_ni) item_push |-> !out_full || (rd_valid_o && rd_ready_i))
  else $error("hx_front_rawbuf: output items overrun");

  a_item_length :
  assert property (@(posedge clk) disable iff (!rst_ni) read_pending_q && (part_q == part_t'(ItemEntries - 1)) |-> read_side.last)
  else $error("hx_front_rawbuf: item longer than a vector and its prior entries");

  a_item_prior :
  assert property (@(posedge clk) disable iff (!rst_ni) read_pending_q && (part_q != '0) |-> read_side.prior && prior_q)
  else $error("hx_front_rawbuf: prior entry in an item without priors");

  a_rd_valid_held :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_data_o
  ))
  else $error("hx_front_rawbuf: read side dropped or changed an item");

endmodule
