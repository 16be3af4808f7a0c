// Two-stage base-2 logarithm from the leading-one position and a table of 128 entries.
module hx_qual_log2
  import hx_qual_tables_pkg::*;
#(
    parameter  int unsigned InWidth  = 46,
    localparam int unsigned LogWidth = 16
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic [ InWidth-1:0] x_i,      // at least 1, zero gives an unused code
    output logic                valid_o,
    output logic [LogWidth-1:0] log_o     // U6.10, two cycles after x_i
);

  localparam int unsigned PosWidth = 6;
  localparam int unsigned IndexWidth = 7;
  localparam int unsigned PadWidth = InWidth + IndexWidth;

  if (InWidth < 1 || InWidth > 2 ** PosWidth) begin : g_width_check
    $error("hx_qual_log2: InWidth must be 1 to 64");
  end

  // LEADING ONE
  logic [  PosWidth-1:0] lead;
  logic [IndexWidth-1:0] index;

  always_comb begin
    lead = '0;
    for (int unsigned b = 0; b < InWidth; b++) begin
      if (x_i[b]) begin
        lead = PosWidth'(b);
      end
    end
  end

  // the seven bits below the leading one, with zeros below bit 0
  logic [PadWidth-1:0] padded;

  assign padded = {x_i, IndexWidth'(0)};
  assign index  = IndexWidth'(padded >> lead);

  logic valid1_q;
  logic [PosWidth-1:0] lead1_q;
  logic [IndexWidth-1:0] index1_q;

  always_ff @(posedge clk) begin
    if (valid_i) begin
      lead1_q  <= lead;
      index1_q <= index;
    end
  end

  // TABLE
  always_ff @(posedge clk) begin
    if (valid1_q) begin
      log_o <= {lead1_q, log2_table(index1_q)};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid_o  <= 1'b0;
    end else begin
      valid1_q <= valid_i;
      valid_o  <= valid1_q;
    end
  end

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i |-> !$isunknown(x_i))
  else $error("hx_qual_log2: unknown input");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i |-> ##2 valid_o)
  else $error("hx_qual_log2: result did not follow two cycles after its input");

  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      valid_o |-> 32'(log_o[LogWidth-1-:PosWidth]) < InWidth)
  else $error("hx_qual_log2: leading-one position beyond the input width");
  // verilator lint_on SYNCASYNCNET

endmodule
