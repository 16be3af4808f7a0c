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

  // UNDEFINED READ DATA
  // as in the register-file model: random bits in a two-state simulator, X elsewhere
  function automatic logic [Bits-1:0] undefined_word();
`ifdef VERILATOR
    logic [Bits-1:0] word = '0;
    for (int chunk = 0; chunk < Bits; chunk += 32) begin
      word = (word << 32) | Bits'($urandom());
    end
    return word;
`else
    return 'x;
`endif
  endfunction

  // The read data is defined only after a read, a cycle with ce_in high and we_in low.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= undefined_word();
    end
  end

endmodule
