// In-order FIFO of the raw a priori LLRs of prior bundles, from the root handshake to their LLRs.
module hx_llr_prior
  import hx_pkg::*;
#(
    localparam int unsigned Depth = 64,
    localparam int unsigned PointerWidth = $clog2(Depth)
) (
    input  logic   clk,
    input  logic   rst_ni,
    input  logic   push_i,
    input  hx_la_t la_i,
    output logic   room_o,  // an entry is free
    input  logic   pop_i,   // read the head entry and free it
    output hx_la_t la_o     // the entry popped two cycles earlier, held until the next one
);

  // POINTERS
  logic [PointerWidth-1:0] write_ptr_q;
  logic [PointerWidth-1:0] read_ptr_q;
  logic [PointerWidth:0] count_q;
  logic [PointerWidth:0] count_next;
  logic room_q;
  logic read_q;

  assign count_next = count_q + (PointerWidth + 1)'(push_i) - (PointerWidth + 1)'(pop_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      room_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + PointerWidth'(1);
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + PointerWidth'(1);
      end
      count_q <= count_next;
      room_q  <= count_next != (PointerWidth + 1)'(Depth);
      read_q  <= pop_i;
    end
  end

  assign room_o = room_q;

  // STORE
  // The register file's read data is defined only in the cycle after the read, so it is
  // registered there and the LLR stage sees a flop.
  hx_la_t read_data;
  hx_la_t la_q;

  hx_rf_1r1w #(
      .Words(Depth),
      .Width($bits(hx_la_t))
  ) u_store (
      .clk  (clk),
      .we   (push_i),
      .waddr(write_ptr_q),
      .wdata(la_i),
      .re   (pop_i),
      .raddr(read_ptr_q),
      .rdata(read_data)
  );

  always_ff @(posedge clk) begin
    if (read_q) begin
      la_q <= read_data;
    end
  end

  assign la_o = la_q;

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_ni)
      push_i |-> count_q != (PointerWidth + 1)'(Depth))
  else $error("hx_llr_prior: L_A FIFO pushed while full");

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_ni) push_i |-> room_o)
  else $error("hx_llr_prior: L_A FIFO pushed without room");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_ni) pop_i |-> count_q != '0)
  else $error("hx_llr_prior: L_A FIFO popped while empty");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) count_q <= (PointerWidth + 1)'(Depth))
  else $error("hx_llr_prior: L_A FIFO count above its depth");

  // verilator lint_on SYNCASYNCNET

endmodule
