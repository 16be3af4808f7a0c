// Simulation model of one ASAP7 1R1W register-file macro, shared by the three shapes.
module fakeregfile_core #(
    parameter int unsigned Bits = 46,
    parameter int unsigned Depth = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    output logic [     Bits-1:0] rdata_out,
    input  logic [AddrWidth-1:0] raddr_in,
    input  logic                 ren_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic                 wen_in,
    input  logic [     Bits-1:0] wmask_in,
    input  logic                 rclk,
    input  logic                 wclk
);

  logic [Bits-1:0] mem[Depth];

  // WORD WIDTH CHECK
  if (Bits > macro_model_pkg::MaxWordBits) begin : g_too_wide
    $error("%m: %0d-bit word is wider than the undefined read data", Bits);
  end

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // READ PORT
  // The data is defined only after a read with the enable high, and not when the read
  // meets a write of the same word in that cycle.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= Bits'(macro_model_pkg::undefined_word(Bits));
    end
  end

endmodule
