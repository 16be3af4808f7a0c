// Simulation model of one ASAP7 one-port RAM macro, shared by the two shapes.
module fakeram7_core #(
    parameter int unsigned Bits = 256,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    output logic [     Bits-1:0] rd_out,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic                 we_in,
    input  logic [     Bits-1:0] wd_in,
    input  logic                 clk,
    input  logic                 ce_in
);

  logic [Bits-1:0] mem[Depth];

  // WORD WIDTH CHECK
  if (Bits > macro_model_pkg::MaxWordBits) begin : g_too_wide
    $error("%m: %0d-bit word is wider than the undefined read data", Bits);
  end

  // The read data is defined only after a read, a cycle with ce_in high and we_in low.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= Bits'(macro_model_pkg::undefined_word(Bits));
    end
  end

endmodule
