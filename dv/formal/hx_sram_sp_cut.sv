// One-port RAM cut out for the prover: read data is left undriven and so taken as free.
// The module keeps the wrapper's name and ports, and only the prover reads this file.
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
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
    output logic [    Width-1:0] rdata
);

endmodule
// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
