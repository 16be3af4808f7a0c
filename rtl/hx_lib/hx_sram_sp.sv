// One-port RAM with registered read data, mapped to the PDK macros in synthesis.
module hx_sram_sp #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata   // defined only in the cycle after a read
);

`ifdef HX_ASAP7_MACROS
  // MACRO
  if (Words == 256 && Width == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (Words == 64 && Width == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_unmapped
    $error("hx_sram_sp: no macro for %0d x %0d", Words, Width);
  end
`else
  // BEHAVIOURAL MODEL
  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) !en || 32'(addr) < Words)
  else $error("hx_sram_sp: address out of range");
`endif

endmodule
