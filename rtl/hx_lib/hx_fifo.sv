// Synchronous first-word-fall-through FIFO in flops.
module hx_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  push,
    input  T                      wdata,
    output logic                  full,
    input  logic                  pop,
    output T                      rdata,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  T mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;

  // POINTERS
  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= wdata;
    end
  end

  assign rdata = mem_q[rd_ptr_q];
  assign full  = (count_q == CountWidth'(Depth));
  assign empty = (count_q == '0);
  assign count = count_q;

  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni) !push || !full || pop)
  else $error("hx_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_ni) !pop || !empty)
  else $error("hx_fifo: pop while empty");

endmodule
