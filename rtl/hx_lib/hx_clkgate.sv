// Latch-based clock gate; synthesis maps it to the library's integrated gate.
module hx_clkgate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef HX_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = en | test_en;
    end
  end

  assign gclk = clk & enable_latched;
`endif

endmodule
