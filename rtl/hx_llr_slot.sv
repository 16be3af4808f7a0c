// Per-slot LLR parameters captured from the context broadcast.
module hx_llr_slot
  import hx_pkg::*;
#(
    localparam int unsigned Pairs = MaxStreams,
    localparam int unsigned DestWidth = 8,
    localparam int unsigned BytesWidth = 7,
    localparam int unsigned FactorWidth = InvSigma2Width + 8
) (
    input logic clk,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // only BcDesc beats and their low payload bits are used
    input hx_bcast_t bcast_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic rd_en_i,
    input hx_slot_t rd_slot_i,
    output logic [Pairs-1:0][DestWidth-1:0] pair_dest_o,  // first output position
    output hx_mod_e [Pairs-1:0] pair_mod_o,
    output logic [Pairs-1:0][2:0] pair_member_o,
    output logic [Pairs-1:0] pair_valid_o,  // pair lies inside a bundle
    output logic [BytesWidth-1:0] vec_bytes_o,
    output logic [FactorWidth-1:0] factor_o,  // inv_sigma2 * llr_scale
    output logic [7:0] scale_o,
    output logic [6:0] clip_o,
    output logic report_o,  // job takes a report
    output logic prior_o,  // job carries a priori LLRs
    output logic extrinsic_o  // prior job returning extrinsic LLRs
);

  localparam int unsigned DescBits = $bits(hx_slot_desc_t);

  typedef logic [3:0] streams_t;

  typedef struct packed {
    logic [Pairs-1:0][DestWidth-1:0] pair_dest;
    hx_mod_e [Pairs-1:0] pair_mod;
    logic [Pairs-1:0][2:0] pair_member;
    logic [Pairs-1:0] pair_valid;
    logic [BytesWidth-1:0] vec_bytes;
    logic [FactorWidth-1:0] factor;
    logic [7:0] scale;
    logic [6:0] clip;
    logic report;
    logic prior;
    logic extrinsic;
  } entry_t;

  // member of pair c for n streams, c / n without a divider
  function automatic logic [2:0] pair_member(input int unsigned pair, input streams_t streams);
    logic [2:0] member;
    member = '0;
    for (int unsigned step = 1; step < Pairs; step++) begin
      if (pair >= step * int'(streams)) begin
        member = 3'(step);
      end
    end
    return member;
  endfunction

  // CAPTURE
  logic capture_q;
  hx_slot_t capture_slot_q;
  // verilator lint_off UNUSEDSIGNAL
  // the tree's fields of the descriptor are not needed here
  hx_slot_desc_t desc_q;
  // verilator lint_on UNUSEDSIGNAL
  hx_slot_desc_t desc_in;

  assign desc_in = hx_slot_desc_t'(bcast_i.payload[DescBits-1:0]);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
    end else begin
      capture_q <= bcast_i.valid && (bcast_i.kind == BcDesc);
    end
  end

  always_ff @(posedge clk) begin
    if (bcast_i.valid && (bcast_i.kind == BcDesc)) begin
      capture_slot_q <= bcast_i.slot;
      desc_q <= desc_in;
    end
  end

  // DERIVED FIELDS
  logic [MaxStreams-1:0][3:0] column_bytes;
  logic [MaxStreams-1:0][BytesWidth-1:0] column_offset;
  logic [BytesWidth-1:0] vec_bytes;
  entry_t entry_d;

  always_comb begin
    for (int unsigned column = 0; column < MaxStreams; column++) begin
      if (column < 32'(desc_q.streams)) begin
        column_bytes[column] = {hx_mod_bits(desc_q.mod_det[column]), 1'b0};
      end else begin
        column_bytes[column] = '0;
      end
    end

    vec_bytes = '0;
    for (int unsigned column = 0; column < MaxStreams; column++) begin
      vec_bytes = vec_bytes + BytesWidth'(column_bytes[column]);
    end

    // streams of lower original index come first
    for (int unsigned column = 0; column < MaxStreams; column++) begin
      column_offset[column] = '0;
      for (int unsigned other = 0; other < MaxStreams; other++) begin
        if (desc_q.perm[other] < desc_q.perm[column]) begin
          column_offset[column] = column_offset[column] + BytesWidth'(column_bytes[other]);
        end
      end
    end
  end

  always_comb begin
    logic [2:0] member;
    logic [2:0] column;
    entry_d = '0;
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      member = pair_member(pair, desc_q.streams);
      column = desc_q.streams[2:0] - 3'd1 - 3'(pair) + member * desc_q.streams[2:0];
      entry_d.pair_member[pair] = member;
      entry_d.pair_valid[pair] = (32'(member) + 1) * 32'(desc_q.streams) <= Pairs;
      entry_d.pair_mod[pair] = desc_q.mod_det[column];
      entry_d.pair_dest[pair] = DestWidth'(member) * DestWidth'(vec_bytes)
          + DestWidth'(column_offset[column]);
    end
    entry_d.vec_bytes = vec_bytes;
    entry_d.factor = FactorWidth'(desc_q.inv_sigma2) * FactorWidth'(desc_q.llr_scale);
    entry_d.scale = desc_q.llr_scale;
    entry_d.clip = desc_q.llr_clip;
    entry_d.report = desc_q.report;
    entry_d.prior = desc_q.prior;
    entry_d.extrinsic = desc_q.prior && desc_q.extrinsic;
  end

  // TABLE
  entry_t table_q[NumSlots];

  always_ff @(posedge clk) begin
    if (capture_q) begin
      table_q[capture_slot_q] <= entry_d;
    end
  end

  // READ
  // The entry is registered on the read, in step with the leaf record that
  // hx_llr registers at its input.
  entry_t entry_rd;

  always_ff @(posedge clk) begin
    if (rd_en_i) begin
      entry_rd <= table_q[rd_slot_i];
    end
  end

  assign pair_dest_o = entry_rd.pair_dest;
  assign pair_mod_o = entry_rd.pair_mod;
  assign pair_member_o = entry_rd.pair_member;
  assign pair_valid_o = entry_rd.pair_valid;
  assign vec_bytes_o = entry_rd.vec_bytes;
  assign factor_o = entry_rd.factor;
  assign scale_o = entry_rd.scale;
  assign clip_o = entry_rd.clip;
  assign report_o = entry_rd.report;
  assign prior_o = entry_rd.prior;
  assign extrinsic_o = entry_rd.extrinsic;

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_desc_streams :
  assert property (@(posedge clk) disable iff (!rst_ni)
      capture_q |-> desc_q.streams >= 4'd1 && desc_q.streams <= 4'(MaxStreams))
  else $error("hx_llr_slot: BcDesc with a stream count out of range");

  // verilator lint_on SYNCASYNCNET

endmodule
