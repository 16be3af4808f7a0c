// Asynchronous-assert, synchronous-release reset synchronizer.
module hx_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_ni,
    input  logic test_en,
    output logic rst_no
);

  logic [Stages-1:0] chain_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  // Test mode takes rst_ni around the chain, because scan shifts through the chain's flops
  // and the clear of every reset flop must stay under the pin's control during shift.
  assign rst_no = test_en ? rst_ni : chain_q[Stages-1];

  // ASSERTIONS
  a_test_bypass :
  assert property (@(posedge clk) test_en |-> rst_no == rst_ni)
  else $error("hx_rst_sync: reset differs from rst_ni in test mode");

  a_reset_held :
  assert property (@(posedge clk) !test_en && !rst_ni |-> !rst_no)
  else $error("hx_rst_sync: reset released while rst_ni is low");

endmodule
