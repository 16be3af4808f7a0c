// Squared partial norms of the pivot column over every node of the rotation tree.
module hx_qr_gparam_norm
  import hx_qr_pkg::*;
#(
    parameter int unsigned NormWidth = 2 * WordWidth + 4
) (
    input  logic                              clk,
    input  cword_t [Slots-1:0]                a_i,
    output logic   [Nodes-1:0][NormWidth-1:0] norm_o  // root one cycle behind the rest
);

  localparam int unsigned Parts = 2 * Slots;  // real and imaginary part of every slot
  localparam int unsigned LeafParts = Parts / Leaves;
  localparam int unsigned HalfWidth = WordWidth / 2;
  localparam int unsigned SumWidth = NormWidth + 1;
  localparam int unsigned Level2Base = Leaves;
  localparam int unsigned Level3Base = Leaves + Leaves / 2;
  localparam int unsigned Root = Nodes - 1;
  localparam int unsigned Pairs = Leaves / 2;
  localparam int unsigned PairParts = 2 * LeafParts;

  // A part squared is at most 2^(2 WordWidth - 2), so each level needs one bit more than the
  // one below it and the root needs 2 WordWidth + 4.
  localparam int unsigned LeafWidth = 2 * WordWidth + 1;
  localparam int unsigned PairWidth = LeafWidth + 1;

  typedef logic signed [SumWidth-1:0] sum_t;

  if (NormWidth < PairWidth + 2) begin : g_width_check
    $error("NormWidth is too narrow for the root norm");
  end

  // PART SQUARES
  // Each part x splits into a signed upper half and an unsigned lower half, so that
  // x^2 = high^2 * 2^24 + high * low * 2^13 + low^2 with products of at most 12x13 bits.
  logic signed [Parts-1:0][HalfWidth-1:0] part_high;
  logic [Parts-1:0][HalfWidth-1:0] part_low;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      part_high[2*s]   = a_i[s].re[WordWidth-1:HalfWidth];
      part_low[2*s]    = a_i[s].re[HalfWidth-1:0];
      part_high[2*s+1] = a_i[s].im[WordWidth-1:HalfWidth];
      part_low[2*s+1]  = a_i[s].im[HalfWidth-1:0];
    end
  end

  logic [Parts-1:0][2*HalfWidth-1:0] high_high_q;
  logic signed [Parts-1:0][2*HalfWidth:0] high_low_q;
  logic [Parts-1:0][2*HalfWidth-1:0] low_low_q;

  function automatic sum_t square(input logic [2*HalfWidth-1:0] high_high,
                                  input logic signed [2*HalfWidth:0] high_low,
                                  input logic [2*HalfWidth-1:0] low_low);
    return (sum_t'(high_high) << WordWidth) + (sum_t'(high_low) <<< (HalfWidth + 1))
        + sum_t'(low_low);
  endfunction

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < Parts; q++) begin
      high_high_q[q] <= $signed(part_high[q]) * $signed(part_high[q]);
      high_low_q[q]  <= $signed(part_high[q]) * $signed({1'b0, part_low[q]});
      low_low_q[q]   <= part_low[q] * part_low[q];
    end
  end

  // LEAF AND PAIR NORMS
  // The level-2 sums are formed here from the squares, beside the leaf sums, because this
  // stage has slack and the next one would otherwise hold a four-input sum of leaf norms.
  sum_t [Leaves-1:0] leaf_sum;
  sum_t [ Pairs-1:0] pair_sum;

  always_comb begin
    for (int unsigned j = 0; j < Leaves; j++) begin
      leaf_sum[j] = '0;
      for (int unsigned q = LeafParts * j; q < LeafParts * (j + 1); q++) begin
        leaf_sum[j] += square(high_high_q[q], high_low_q[q], low_low_q[q]);
      end
    end
    for (int unsigned j = 0; j < Pairs; j++) begin
      pair_sum[j] = '0;
      for (int unsigned q = PairParts * j; q < PairParts * (j + 1); q++) begin
        pair_sum[j] += square(high_high_q[q], high_low_q[q], low_low_q[q]);
      end
    end
  end

  logic [Leaves-1:0][LeafWidth-1:0] leaf_q;
  logic [ Pairs-1:0][PairWidth-1:0] pair_q;

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < Leaves; j++) begin
      leaf_q[j] <= LeafWidth'(leaf_sum[j]);
    end
    for (int unsigned j = 0; j < Pairs; j++) begin
      pair_q[j] <= PairWidth'(pair_sum[j]);
    end
  end

  // UPPER LEVELS
  // Level 3 is summed from the pairs in one stage and the root in the next, which keeps
  // each stage to a two-input sum.
  logic [Root-1:0][NormWidth-1:0] norm_q;
  logic [NormWidth-1:0] root_q;

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < Leaves; j++) begin
      norm_q[j] <= NormWidth'(leaf_q[j]);
    end
    for (int unsigned j = 0; j < Pairs; j++) begin
      norm_q[Level2Base+j] <= NormWidth'(pair_q[j]);
    end
    for (int unsigned j = 0; j < Pairs / 2; j++) begin
      norm_q[Level3Base+j] <= NormWidth'(pair_q[2*j]) + NormWidth'(pair_q[2*j+1]);
    end
  end

  always_ff @(posedge clk) begin
    root_q <= norm_q[Level3Base] + norm_q[Level3Base+1];
  end

  assign norm_o = {root_q, norm_q};

endmodule
