// Register file with one write and one registered read port, mapped to the PDK's 1R1W macros in synthesis.
module hx_rf_1r1w #(
    parameter int unsigned Words = 16,
    parameter int unsigned Width = 64,
    parameter bit ForceMacro = 1'b0,  // macros under the guard at any size
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    Width-1:0] wdata,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    Width-1:0] rdata   // defined only in the cycle after a read
);

  // Arrays above this size go to macros under the macro guard, and smaller ones where the
  // caller forces it. The same limit splits the flop build into tiles, because synthesis
  // takes no larger array as one memory.
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit MacroMapped = ForceMacro || (Words * Width > MaxFlopBits);

`ifdef HX_ASAP7_MACROS
  localparam bit UseMacro = MacroMapped;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // MACRO TILES
    // The smallest macro whose depth holds the array, tiled across the width. The write
    // mask is tied to all ones and both clock pins are on clk.
    localparam int unsigned MacroWords = (Words <= 32) ? 32 : (Words <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (MacroWords == 32) ? 46 : 64;
    localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
    localparam int unsigned Tiles = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = Tiles * MacroWidth;

    logic [PaddedWidth-1:0] wdata_padded;
    // the pad bits of the last tile are written as zeros and never read out
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [MacroAddrWidth-1:0] macro_raddr;

    assign wdata_padded = PaddedWidth'(wdata);
    assign macro_waddr  = MacroAddrWidth'(waddr);
    assign macro_raddr  = MacroAddrWidth'(raddr);

    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      if (MacroWords == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rdata_out(rdata_padded[t*MacroWidth+:MacroWidth]),
            .raddr_in (macro_raddr),
            .ren_in   (re),
            .wdata_in (wdata_padded[t*MacroWidth+:MacroWidth]),
            .waddr_in (macro_waddr),
            .wen_in   (we),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk),
            .wclk     (clk)
        );
      end else if (MacroWords == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rdata_out(rdata_padded[t*MacroWidth+:MacroWidth]),
            .raddr_in (macro_raddr),
            .ren_in   (re),
            .wdata_in (wdata_padded[t*MacroWidth+:MacroWidth]),
            .waddr_in (macro_waddr),
            .wen_in   (we),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk),
            .wclk     (clk)
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rdata_out(rdata_padded[t*MacroWidth+:MacroWidth]),
            .raddr_in (macro_raddr),
            .ren_in   (re),
            .wdata_in (wdata_padded[t*MacroWidth+:MacroWidth]),
            .waddr_in (macro_waddr),
            .wen_in   (we),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk),
            .wclk     (clk)
        );
      end
    end

    assign rdata = rdata_padded[Width-1:0];

    if (Words > 128) begin : g_unmapped
      $error("hx_rf_1r1w: no register-file macro holds %0d words", Words);
    end
  end else begin : g_flops
    // FLOP TILES
    localparam int unsigned TileWidthMax = (MaxFlopBits / Words > 0) ? MaxFlopBits / Words : 1;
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

      always_ff @(posedge clk) begin
        if (re) begin
          rdata_padded[t*TileWidth+:TileWidth] <= mem[raddr];
        end
      end
    end

    assign rdata = rdata_padded[Width-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) !we || 32'(waddr) < Words)
  else $error("hx_rf_1r1w: write address out of range");

  a_raddr_range :
  assert property (@(posedge clk) !re || 32'(raddr) < Words)
  else $error("hx_rf_1r1w: read address out of range");

  // The macros leave a read of the word being written undefined, so an array that maps to
  // them never sees both in one cycle, in either build.
  if (MacroMapped) begin : g_collision_check
    a_no_read_write_collision :
    assert property (@(posedge clk) !(we && re && waddr == raddr))
    else $error("hx_rf_1r1w: read and write of one address in one cycle");
  end
`endif

endmodule
