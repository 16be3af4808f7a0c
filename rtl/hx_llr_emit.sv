// Bundle buffers of the LLR generator, the vector emitter and the room offered to the last engine.
module hx_llr_emit
  import hx_pkg::*;
#(
    parameter type meta_t = logic,
    localparam int unsigned Positions = MaxBits,
    localparam int unsigned Buffers = 2,
    localparam int unsigned BytesWidth = 7
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        start_i,      // first record of a bundle at the leaf input
    input  logic                        write_i,      // the bundle's LLRs are complete
    input  hx_llr_t     [Positions-1:0] llr_i,
    input  meta_t                       meta_i,
    input  logic                        out_room_i,
    input  logic                        qual_room_i,
    output logic                        leaf_room_o,
    output logic                        llr_valid_o,
    input  logic                        llr_ready_i,
    output hx_llr_vec_t                 llr_o
);

  logic active_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // BUNDLE BUFFERS
  hx_llr_t [Buffers-1:0][Positions-1:0] buffer_llr_q;
  meta_t [Buffers-1:0] buffer_meta_q;
  logic [Buffers-1:0] buffer_full_q;
  logic write_ptr_q;
  logic read_ptr_q;
  logic [2:0] emit_member_q;
  logic [BytesWidth-1:0] emit_offset_q;
  logic emit_take;
  logic emit_release;
  // verilator lint_off UNUSEDSIGNAL
  // the clip value and the prior options are used before the buffers only
  meta_t emit_meta;
  // verilator lint_on UNUSEDSIGNAL

  assign emit_meta = buffer_meta_q[read_ptr_q];
  assign emit_take = llr_valid_o && llr_ready_i;
  assign emit_release = emit_take && ({1'b0, emit_member_q} + 4'd1 == emit_meta.members);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_full_q <= '0;
      write_ptr_q <= 1'b0;
      read_ptr_q <= 1'b0;
      emit_member_q <= '0;
      emit_offset_q <= '0;
    end else begin
      if (write_i) begin
        buffer_full_q[write_ptr_q] <= 1'b1;
        write_ptr_q <= !write_ptr_q;
      end
      if (emit_release) begin
        buffer_full_q[read_ptr_q] <= 1'b0;
        read_ptr_q <= !read_ptr_q;
        emit_member_q <= '0;
        emit_offset_q <= '0;
      end else if (emit_take) begin
        emit_member_q <= emit_member_q + 3'd1;
        emit_offset_q <= emit_offset_q + emit_meta.vec_bytes;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_i) begin
      buffer_llr_q[write_ptr_q]  <= llr_i;
      buffer_meta_q[write_ptr_q] <= meta_i;
    end
  end

  // EMITTER
  always_comb begin
    logic [Positions*LlrWidth-1:0] shifted;
    shifted = buffer_llr_q[read_ptr_q] >> {emit_offset_q, 3'b000};
    llr_o.tag = emit_meta.tag;
    llr_o.index = emit_meta.first_index + hx_vidx_t'(emit_member_q);
    llr_o.job_end = emit_meta.job_end && ({1'b0, emit_member_q} + 4'd1 == emit_meta.members);
    llr_o.bytes = emit_meta.vec_bytes;
    for (int unsigned position = 0; position < Positions; position++) begin
      if (position < 32'(emit_meta.vec_bytes)) begin
        llr_o.llr[position] = shifted[position*LlrWidth+:LlrWidth];
      end else begin
        llr_o.llr[position] = '0;
      end
    end
  end

  assign llr_valid_o = buffer_full_q[read_ptr_q];

  // ROOM
  // A bundle holds a buffer from its first record to its last vector. The
  // first record at the input is counted too, because the last engine
  // decides a start one cycle before the record arrives. A buffer whose last
  // vector is taken in this cycle is offered at once, which is safe because
  // a new bundle writes its buffer no earlier than five cycles after its
  // first record. The quality unit's room joins the gate, so a report
  // bundle also finds an entry for its decisions.
  logic [1:0] held_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 2'(start_i) - 2'(emit_release);
    end
  end

  assign leaf_room_o = active_q && out_room_i && qual_room_i &&
      ({1'b0, held_q} + 3'(start_i) < 3'(Buffers) + 3'(emit_release));

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  logic room_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= leaf_room_o;
    end
  end

  a_start_with_room :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> room_q)
  else $error("hx_llr_emit: bundle started without room");

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) held_q <= 2'(Buffers))
  else $error("hx_llr_emit: more bundles held than buffers");

  a_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_ni) write_i |-> !buffer_full_q[write_ptr_q])
  else $error("hx_llr_emit: bundle buffer overwritten");

  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      llr_valid_o && !llr_ready_i |=> llr_valid_o && $stable(
      llr_o
  ))
  else $error("hx_llr_emit: vector changed before it was taken");

  // verilator lint_on SYNCASYNCNET

endmodule
