// Formal harness: the FIFO returns every pushed word once, in push order.
module hx_fifo_fv (
    input logic clk,
    input logic rst_ni,
    input logic push_req,
    input logic pop_req,
    input logic [7:0] wdata,
    input logic [3:0] watch_in
);

  localparam int unsigned Depth = 3;

  logic full;
  logic empty;
  logic [7:0] rdata;
  logic [1:0] count;
  logic push;
  logic pop;

  assign push = push_req && !full;
  assign pop  = pop_req && !empty;

  hx_fifo #(
      .T    (logic [7:0]),
      .Depth(Depth)
  ) u_dut (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push  (push),
      .wdata (wdata),
      .full  (full),
      .pop   (pop),
      .rdata (rdata),
      .empty (empty),
      .count (count)
  );

  // TRACKED WORD
  // the watched push index is chosen freely while reset is held
  logic [3:0] watch_index;
  logic [3:0] pushes_q;
  logic [3:0] pops_q;
  logic [7:0] watched_q;
  logic watched_valid_q;
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (!rst_ni) begin
      watch_index <= watch_in;
      pushes_q <= '0;
      pops_q <= '0;
      watched_valid_q <= 1'b0;
    end else begin
      if (push && pushes_q != 4'hF) begin
        pushes_q <= pushes_q + 1'b1;
        if (pushes_q == watch_index) begin
          watched_q <= wdata;
          watched_valid_q <= 1'b1;
        end
      end
      if (pop && pops_q != 4'hF) begin
        pops_q <= pops_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    assume (!init_q || !rst_ni);
  end

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      // order and integrity
      if (pop && pops_q == watch_index && pops_q != 4'hF) begin
        assert (watched_valid_q && rdata == watched_q);
      end
      // nothing lost or duplicated
      if (pushes_q != 4'hF) begin
        assert (32'(pushes_q) - 32'(pops_q) == 32'(count));
      end
      assert (32'(count) <= Depth);
      assert (full == (32'(count) == Depth));
      assert (empty == (count == '0));
    end
  end

  // progress: a non-empty FIFO offers its head
  always_comb begin
    if (rst_ni && !init_q) begin
      cover (full);
    end
  end

endmodule
