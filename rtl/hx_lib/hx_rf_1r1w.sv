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

  // TILING
  // The PDK has no two-port macro, so the array is kept in flops. It is cut
  // by width into tiles of at most 4,096 bits, the largest array synthesis
  // accepts as one memory.
  localparam int unsigned MaxTileBits = 4096;
  localparam int unsigned TileWidthMax = (MaxTileBits / Words > 0) ? MaxTileBits / Words : 1;
  localparam int unsigned TileWidth = (Width < TileWidthMax) ? Width : TileWidthMax;
  localparam int unsigned Tiles = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned PaddedWidth = Tiles * TileWidth;

  logic [PaddedWidth-1:0] wdata_padded;
  // the pad bits of the last tile are stored but never read out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PaddedWidth-1:0] rdata_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata_padded = PaddedWidth'(wdata);

  for (genvar t = 0; t < Tiles; t++) begin : g_tile
    logic [TileWidth-1:0] mem[Words];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata_padded[t*TileWidth+:TileWidth];
      end
    end

    // read returns the old word when both ports meet on one address
    always_ff @(posedge clk) begin
      if (re) begin
        rdata_padded[t*TileWidth+:TileWidth] <= mem[raddr];
      end
    end
  end

  assign rdata = rdata_padded[Width-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) !we || 32'(waddr) < Words)
  else $error("hx_rf_1r1w: write address out of range");

  a_raddr_range :
  assert property (@(posedge clk) !re || 32'(raddr) < Words)
  else $error("hx_rf_1r1w: read address out of range");
`endif

endmodule
