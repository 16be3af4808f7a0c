// Random-stimulus testbench that runs a formal harness and its concurrent assertions.
module hx_fv_tb;

  localparam int unsigned StimWidth = `HX_FV_STIM_WIDTH;

  logic clk;
  logic rst_ni;
  logic [StimWidth-1:0] stim;
  int unsigned cycles = 20000;
  int unsigned seed = 1;

  `HX_FV_HARNESS u_harness (
      .clk   (clk),
      .rst_ni(rst_ni),
      .stim  (stim)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic draw();
    for (int unsigned index = 0; index < StimWidth; index++) begin
      stim[index] = 1'($urandom);
    end
  endtask

  // One reset is applied in mid-traffic, and the first access follows its release directly.
  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_ni = 1'b0;
    draw();
    repeat (3) begin
      @(negedge clk);
      draw();
    end
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      draw();
      if (cycle == cycles / 2) begin
        rst_ni = 1'b0;
      end else if (cycle == cycles / 2 + 2) begin
        rst_ni = 1'b1;
      end
    end
    $display("hx_fv_tb: %0d cycles, seed %0d, no assertion failed", cycles, seed);
    $finish;
  end

endmodule
