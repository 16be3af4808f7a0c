// Raw vector buffer with its pointers, stored entries and output items brought out for the induction proof.
module hx_front_rawbuf_probe
  import hx_pkg::*;
#(
    localparam int unsigned PtrWidth = $clog2(RawDepth) + 1,
    localparam int unsigned PartWidth = $clog2(1 + MaxPriorBeats),
    localparam int unsigned OutDepth = 4,
    localparam int unsigned OutPtrWidth = $clog2(OutDepth),
    localparam int unsigned OutCountWidth = $clog2(OutDepth + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_ni,
    input  logic                                     wr_valid_i,
    output logic                                     wr_ready_o,
    input  logic    [      InWidth-1:0]              wr_word_i,
    input  hx_tag_t                                  wr_tag_i,
    input  logic                                     wr_job_end_i,
    input  logic                                     wr_last_i,
    input  logic                                     wr_prior_i,
    output logic                                     rd_valid_o,
    input  logic                                     rd_ready_i,
    output hx_vec_t                                  rd_data_o,
    // pointers and item assembly
    output logic    [     PtrWidth-1:0]              write_ptr_o,
    output logic    [     PtrWidth-1:0]              read_ptr_o,
    output logic                                     read_pending_o,
    output logic                                     read_bank_o,
    output logic    [    PartWidth-1:0]              part_o,
    output logic                                     prior_o,
    output logic    [      InWidth-1:0]              y_o,
    output logic    [MaxPriorBeats-2:0][InWidth-1:0] la_o,
    // stored entries by entry address, and the read registers by bank
    output logic    [     RawDepth-1:0]              entry_last_o,
    output logic    [     RawDepth-1:0]              entry_prior_o,
    output logic    [     RawDepth-1:0]              entry_job_end_o,
    output hx_tag_t [     RawDepth-1:0]              entry_tag_o,
    output logic    [     RawDepth-1:0][InWidth-1:0] entry_word_o,
    output logic    [              1:0]              read_last_o,
    output logic    [              1:0]              read_prior_o,
    output logic    [              1:0]              read_job_end_o,
    output hx_tag_t [              1:0]              read_tag_o,
    output logic    [              1:0][InWidth-1:0] read_word_o,
    // output items
    output hx_vec_t [     OutDepth-1:0]              out_item_o,
    output logic    [  OutPtrWidth-1:0]              out_write_ptr_o,
    output logic    [  OutPtrWidth-1:0]              out_read_ptr_o,
    output logic    [OutCountWidth-1:0]              out_count_o
);

  // Stored side words are plain vectors in the register file, so their fields are cut here
  // in the order of the buffer's side_t. A wrong cut fails the proof, never passes it.
  localparam int unsigned PriorBit = 0;
  localparam int unsigned LastBit = 1;
  localparam int unsigned JobEndBit = 2;
  localparam int unsigned TagLsb = 3;
  localparam int unsigned SideWidth = TagLsb + $bits(hx_tag_t);

  hx_front_rawbuf u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .wr_valid_i  (wr_valid_i),
      .wr_ready_o  (wr_ready_o),
      .wr_word_i   (wr_word_i),
      .wr_tag_i    (wr_tag_i),
      .wr_job_end_i(wr_job_end_i),
      .wr_last_i   (wr_last_i),
      .wr_prior_i  (wr_prior_i),
      .rd_valid_o  (rd_valid_o),
      .rd_ready_i  (rd_ready_i),
      .rd_data_o   (rd_data_o)
  );

  // POINTERS AND ASSEMBLY
  assign write_ptr_o = u_dut.write_ptr_q;
  assign read_ptr_o = u_dut.read_ptr_q;
  assign read_pending_o = u_dut.read_pending_q;
  assign read_bank_o = u_dut.read_bank_q;
  assign part_o = u_dut.part_q;
  assign prior_o = u_dut.prior_q;
  assign y_o = u_dut.y_q;
  assign la_o = u_dut.la_q;

  // STORED ENTRIES
  // Entry address a sits in bank a[0] at word a / 2.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar w = 0; w < RawDepth / 2; w++) begin : g_word
      logic [SideWidth-1:0] side;

      assign side = u_dut.g_bank[b].u_side.g_flops.g_tile[0].mem[w];
      assign entry_last_o[2*w+b] = side[LastBit];
      assign entry_prior_o[2*w+b] = side[PriorBit];
      assign entry_job_end_o[2*w+b] = side[JobEndBit];
      assign entry_tag_o[2*w+b] = side[TagLsb+:$bits(hx_tag_t)];
      assign entry_word_o[2*w+b] = u_dut.g_bank[b].u_data.mem[w];
    end

    assign read_last_o[b] = u_dut.side_rdata[b].last;
    assign read_prior_o[b] = u_dut.side_rdata[b].prior;
    assign read_job_end_o[b] = u_dut.side_rdata[b].job_end;
    assign read_tag_o[b] = u_dut.side_rdata[b].tag;
    assign read_word_o[b] = u_dut.bank_rdata[b];
  end

  // OUTPUT ITEMS
  for (genvar i = 0; i < OutDepth; i++) begin : g_out
    assign out_item_o[i] = u_dut.u_out.mem_q[i];
  end

  assign out_write_ptr_o = u_dut.u_out.wr_ptr_q;
  assign out_read_ptr_o  = u_dut.u_out.rd_ptr_q;
  assign out_count_o     = u_dut.u_out.count_q;

endmodule
