// Raw vector buffer on two one-port macros interleaved by entry parity.
module hx_front_rawbuf
  import hx_pkg::*;
(
    input  logic    clk,
    input  logic    rst_ni,
    input  logic    wr_valid_i,
    output logic    wr_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // a priori LLRs are not stored yet
    input  hx_vec_t wr_data_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    rd_valid_o,
    input  logic    rd_ready_i,
    output hx_vec_t rd_data_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankWords = RawDepth / NumBanks;
  localparam int unsigned BankAddrWidth = $clog2(BankWords);
  localparam int unsigned PtrWidth = $clog2(RawDepth) + 1;
  localparam int unsigned DataWidth = MaxAntennas * 2 * SampleWidth;
  localparam int unsigned SideWidth = $bits(hx_tag_t) + 1;
  localparam int unsigned OutDepth = 4;  // three cover the read latency, four keep a power of two
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;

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
  // depends on the consumer's ready in the same cycle.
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
  logic [NumBanks-1:0][DataWidth-1:0] bank_rdata;
  logic [NumBanks-1:0][SideWidth-1:0] side_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = read_issue && (read_bank == 1'(b));
    assign bank_write = write_accept && (write_bank == 1'(b));

    hx_sram_sp #(
        .Words(BankWords),
        .Width(DataWidth)
    ) u_data (
        .clk  (clk),
        .en   (bank_read || bank_write),
        .we   (bank_write),
        .addr (bank_read ? read_ptr_q[BankAddrWidth:1] : write_ptr_q[BankAddrWidth:1]),
        .wdata(wr_data_i.y),
        .rdata(bank_rdata[b])
    );

    // tag and job-end flag beside the macro, which is exactly one vector wide
    hx_rf_1r1w #(
        .Words(BankWords),
        .Width(SideWidth)
    ) u_side (
        .clk  (clk),
        .we   (bank_write),
        .waddr(write_ptr_q[BankAddrWidth:1]),
        .wdata({wr_data_i.tag, wr_data_i.job_end}),
        .re   (bank_read),
        .raddr(read_ptr_q[BankAddrWidth:1]),
        .rdata(side_rdata[b])
    );
  end

  // OUTPUT ENTRIES
  hx_vec_t read_word;
  logic out_full;
  logic out_empty;

  assign read_word.la = '0;
  assign read_word.prior = 1'b0;
  assign read_word.y = bank_rdata[read_bank_q];
  assign {read_word.tag, read_word.job_end} = side_rdata[read_bank_q];

  hx_fifo #(
      .T(hx_vec_t),
      .Depth(OutDepth)
  ) u_out (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push  (read_pending_q),
      .wdata (read_word),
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
  assert property (@(posedge clk) disable iff (!rst_ni) read_pending_q |-> !out_full || (rd_valid_o && rd_ready_i))
  else $error("hx_front_rawbuf: output entries overrun");

  a_rd_valid_held :
  assert property (@(posedge clk) disable iff (!rst_ni) rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_data_o
  ))
  else $error("hx_front_rawbuf: read side dropped or changed a vector");

endmodule
