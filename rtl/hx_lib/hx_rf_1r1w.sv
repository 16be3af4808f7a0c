// Register file with one write and one registered read port.
module hx_rf_1r1w #(
    parameter int unsigned Words = 16,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    Width-1:0] wdata,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    Width-1:0] rdata
);

  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // read returns the old word when both ports meet on one address
  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
