// Rotation of one column of the Givens array by the tree of one step, one column per cycle.
module hx_qr_grot
  import hx_qr_pkg::*;
(
    input logic clk,
    input logic rst_ni,

    input logic                                  valid_i,    // stage M1
    input cword_t [     Slots-1:0]               a_i,        // pivot column
    input cword_t [     Slots-1:0]               b_i,        // column to rotate
    input logic   [     Nodes-1:0][ExpWidth-2:0] shift_i,    // e[v] / 2, stage R1
    input logic   [     Nodes-1:0][  YWidth-1:0] mant_i,     // y[v], stage Y1
    input logic   [     Nodes-1:0]               nonzero_i,  // stage Y2
    input cword_t [     Slots-1:0]               pass_i,     // stage Y2, the column as it entered
    input coef_t  [UpperNodes-1:0]               coef_i,     // stage C1

    output logic               valid_o,  // stage C2
    output cword_t [Slots-1:0] out_o     // out[s] of the step, not registered
);

  localparam int unsigned Kinds = 8;
  localparam int unsigned ProdWidth = 2 * WordWidth;
  localparam int unsigned LeafWidth = ProdWidth + 2;
  localparam int unsigned PairWidth = ProdWidth + 3;
  localparam int unsigned SumWidth = ProdWidth + 5;  // 32 products at most
  localparam int unsigned LowWidth = 22;  // resolved one stage ahead of the high bits
  localparam int unsigned HighWidth = SumWidth - LowWidth;
  localparam int unsigned Pairs = Leaves / 2;  // level-2 nodes
  localparam int unsigned Level3 = Leaves + Pairs;  // first level-3 node
  localparam int unsigned Root = Nodes - 1;
  localparam int unsigned CoefProdWidth = CoefWidth + WordWidth + 1;
  localparam int unsigned DiffWidth = CoefProdWidth + 1;
  localparam int unsigned AccLow = WordWidth / 2;
  localparam int unsigned AccHigh = WordWidth - AccLow;
  localparam int unsigned CoefShift = 16;

  // Stages from the product stage M1
  localparam int unsigned StLeaf = 2;
  localparam int unsigned StTree = 3;
  localparam int unsigned StRoot = 4;
  localparam int unsigned StR1 = 5;
  localparam int unsigned StY2 = 8;
  localparam int unsigned StC1 = 9;
  localparam int unsigned StC2 = 10;

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic signed [LeafWidth-1:0] im;
    logic signed [LeafWidth-1:0] re;
  } leaf_t;

  typedef struct packed {
    logic signed [PairWidth-1:0] im;
    logic signed [PairWidth-1:0] re;
  } pair_t;

  typedef struct packed {
    sum_t im;
    sum_t re;
  } csum_t;

  // Products of one slot: the four of conj(a[s]) b[s], then the four of a[s] b[s ^ 1]
  typedef enum int unsigned {
    DotRr,
    DotIi,
    DotRi,
    DotIr,
    CrossRr,
    CrossIi,
    CrossRi,
    CrossIr
  } kind_e;

  // VALID PIPELINE
  // valid_q[i - 1] marks an entry in stage i
  logic [StC2-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[StC2-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[StC2-1];

  // M1, M2: EXACT PRODUCTS
  prod_t product[Slots][Kinds];

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    for (genvar k = 0; k < Kinds; k++) begin : g_kind
      localparam int unsigned Other = (k >= CrossRr) ? (s ^ 1) : s;
      localparam bit AImag = (k == DotIi) || (k == DotIr) || (k == CrossIi) || (k == CrossIr);
      localparam bit BImag = (k == DotIi) || (k == DotRi) || (k == CrossIi) || (k == CrossRi);

      logic unused_valid;

      hx_qr_mul #(
          .AWidth(WordWidth),
          .BWidth(WordWidth)
      ) u_mul (
          .clk    (clk),
          .rst_ni (rst_ni),
          .valid_i(valid_i),
          .a_i    (AImag ? a_i[s].im : a_i[s].re),
          .b_i    (BImag ? b_i[Other].im : b_i[Other].re),
          .valid_o(unused_valid),
          .prod_o (product[s][k])
      );
    end
  end

  // SPLIT SUMS
  // Synthesis builds every carry chain only as fast as the clock requires, so a full-width chain
  // in any stage from the leaf sums to the root leaves that stage no margin. The low LowWidth
  // bits of every node are therefore resolved one stage ahead of its high bits, and the rest is
  // kept as a sum word and a carry word, so no chain is longer than HighWidth bits. The words
  // are exact modulo 2^SumWidth. A negated product enters inverted, with its +1 in the free low
  // bit of a carry word.
  typedef struct packed {
    logic [SumWidth-1:0] carry_word;
    logic [SumWidth-1:0] sum_word;
  } redundant_t;

  typedef struct packed {
    redundant_t im;
    redundant_t re;
  } credundant_t;

  typedef struct packed {
    logic [HighWidth-1:0] high_carry;
    logic [HighWidth-1:0] high_sum;
    logic                 low_carry;   // into bit LowWidth
    logic [LowWidth-1:0]  low;
  } split_t;

  typedef struct packed {
    split_t im;
    split_t re;
  } csplit_t;

  typedef struct packed {
    logic   twice;  // second carry into bit LowWidth
    split_t split;
  } root_t;

  typedef struct packed {
    root_t im;
    root_t re;
  } croot_t;

  // four words to two, by two rows of full adders
  function automatic redundant_t compress(
      input logic [SumWidth-1:0] w, input logic [SumWidth-1:0] x, input logic [SumWidth-1:0] y,
      input logic [SumWidth-1:0] z, input logic [1:0] ones);
    redundant_t result;
    logic [SumWidth-1:0] first_sum;
    logic [SumWidth-2:0] first_major;
    logic [SumWidth-1:0] first_carry;
    logic [SumWidth-2:0] second_major;
    first_sum = w ^ x ^ y;
    first_major = (SumWidth - 1)'((w & x) | (w & y) | (x & y));
    first_carry = {first_major, ones[0]};
    second_major = (SumWidth - 1)'((first_sum & first_carry) | (first_sum & z) | (first_carry & z));
    result.sum_word = first_sum ^ first_carry ^ z;
    result.carry_word = {second_major, ones[1]};
    return result;
  endfunction

  // resolve the low bits of a sum and a carry word
  function automatic split_t split_low(input redundant_t value);
    split_t result;
    logic [LowWidth:0] low;
    low = {1'b0, value.sum_word[LowWidth-1:0]} + {1'b0, value.carry_word[LowWidth-1:0]};
    result.high_carry = value.carry_word[SumWidth-1:LowWidth];
    result.high_sum = value.sum_word[SumWidth-1:LowWidth];
    result.low_carry = low[LowWidth];
    result.low = low[LowWidth-1:0];
    return result;
  endfunction

  // the whole sum, sign included
  function automatic sum_t resolve(input split_t value);
    logic [HighWidth-1:0] high;
    high = value.high_sum + value.high_carry + HighWidth'(value.low_carry);
    return {high, value.low};
  endfunction

  // the root's sum, with both carries of its low bits
  function automatic sum_t resolve_root(input root_t value);
    logic [HighWidth-1:0] high;
    high = value.split.high_sum + value.split.high_carry
        + HighWidth'({value.twice, value.split.low_carry});
    return {high, value.split.low};
  endfunction

  // LEAF STAGE
  // P = conj(a) b over the slots of the node, X = a[2j] b[2j + 1] - a[2j + 1] b[2j]
  credundant_t [Leaves-1:0] leaf_p_cs;
  credundant_t [Leaves-1:0] leaf_x_cs;
  credundant_t [ Pairs-1:0] pair_p_cs;

  always_comb begin
    for (int unsigned j = 0; j < Leaves; j++) begin
      leaf_p_cs[j].re = compress(
        SumWidth'(product[2*j][DotRr]),
        SumWidth'(product[2*j][DotIi]),
        SumWidth'(product[2*j+1][DotRr]),
        SumWidth'(product[2*j+1][DotIi]),
        2'b00
      );
      leaf_p_cs[j].im = compress(
        SumWidth'(product[2*j][DotRi]),
        ~SumWidth'(product[2*j][DotIr]),
        SumWidth'(product[2*j+1][DotRi]),
        ~SumWidth'(product[2*j+1][DotIr]),
        2'b11
      );
      leaf_x_cs[j].re = compress(
        SumWidth'(product[2*j][CrossRr]),
        ~SumWidth'(product[2*j][CrossIi]),
        ~SumWidth'(product[2*j+1][CrossRr]),
        SumWidth'(product[2*j+1][CrossIi]),
        2'b11
      );
      leaf_x_cs[j].im = compress(
        SumWidth'(product[2*j][CrossRi]),
        SumWidth'(product[2*j][CrossIr]),
        ~SumWidth'(product[2*j+1][CrossRi]),
        ~SumWidth'(product[2*j+1][CrossIr]),
        2'b11
      );
    end
    for (int unsigned j = 0; j < Pairs; j++) begin
      pair_p_cs[j].re = compress(
        leaf_p_cs[2*j].re.sum_word,
        leaf_p_cs[2*j].re.carry_word,
        leaf_p_cs[2*j+1].re.sum_word,
        leaf_p_cs[2*j+1].re.carry_word,
        2'b00
      );
      pair_p_cs[j].im = compress(
        leaf_p_cs[2*j].im.sum_word,
        leaf_p_cs[2*j].im.carry_word,
        leaf_p_cs[2*j+1].im.sum_word,
        leaf_p_cs[2*j+1].im.carry_word,
        2'b00
      );
    end
  end

  csplit_t leaf_p_split_q[Leaves];
  csplit_t leaf_x_split_q[Leaves];
  csplit_t pair_p_split_q[ Pairs];

  always_ff @(posedge clk) begin
    if (valid_q[StLeaf-1]) begin
      for (int unsigned j = 0; j < Leaves; j++) begin
        leaf_p_split_q[j].re <= split_low(leaf_p_cs[j].re);
        leaf_p_split_q[j].im <= split_low(leaf_p_cs[j].im);
        leaf_x_split_q[j].re <= split_low(leaf_x_cs[j].re);
        leaf_x_split_q[j].im <= split_low(leaf_x_cs[j].im);
      end
      for (int unsigned j = 0; j < Pairs; j++) begin
        pair_p_split_q[j].re <= split_low(pair_p_cs[j].re);
        pair_p_split_q[j].im <= split_low(pair_p_cs[j].im);
      end
    end
  end

  // TREE STAGE
  // The root adds the low bits of the four level-2 nodes, because those of the level-3 nodes are
  // resolved in the same stage. Its low sum can carry up to 3 into the high bits. Both carry
  // bits are kept and added when the root is resolved, so that the four-way low sum does not
  // feed the compression of the high words.
  function automatic split_t level3_split(input split_t a, input split_t b);
    split_t result;
    redundant_t high;
    logic [1:0] lower_carries;
    logic [LowWidth:0] low;
    lower_carries = {b.low_carry, a.low_carry};
    low = (LowWidth + 1)'(a.low) + (LowWidth + 1)'(b.low);
    high = compress(
        SumWidth'(a.high_sum),
        SumWidth'(a.high_carry),
        SumWidth'(b.high_sum),
        SumWidth'(b.high_carry),
        lower_carries
    );
    result.high_carry = HighWidth'(high.carry_word);
    result.high_sum = HighWidth'(high.sum_word);
    result.low_carry = low[LowWidth];
    result.low = low[LowWidth-1:0];
    return result;
  endfunction

  function automatic root_t root_split(input split_t a, input split_t b, input split_t c,
                                       input split_t d);
    root_t result;
    redundant_t lower;
    redundant_t upper;
    redundant_t high;
    logic [1:0] lower_carries;
    logic [1:0] upper_carries;
    logic [LowWidth+1:0] low;
    lower_carries = {b.low_carry, a.low_carry};
    upper_carries = {d.low_carry, c.low_carry};
    low = (LowWidth + 2)'(a.low) + (LowWidth + 2)'(b.low) + (LowWidth + 2)'(c.low)
        + (LowWidth + 2)'(d.low);
    lower = compress(
        SumWidth'(a.high_sum),
        SumWidth'(a.high_carry),
        SumWidth'(b.high_sum),
        SumWidth'(b.high_carry),
        lower_carries
    );
    upper = compress(
        SumWidth'(c.high_sum),
        SumWidth'(c.high_carry),
        SumWidth'(d.high_sum),
        SumWidth'(d.high_carry),
        upper_carries
    );
    high = compress(lower.sum_word, lower.carry_word, upper.sum_word, upper.carry_word, 2'b00);
    result.split.high_carry = HighWidth'(high.carry_word);
    result.split.high_sum = HighWidth'(high.sum_word);
    result.split.low_carry = low[LowWidth];
    result.split.low = low[LowWidth-1:0];
    result.twice = low[LowWidth+1];
    return result;
  endfunction

  leaf_t leaf_p_q[Leaves];
  leaf_t leaf_x_q[Leaves];
  pair_t pair_p_q[Pairs];
  csplit_t level3_p_split_q[2];
  croot_t root_p_split_q;

  always_ff @(posedge clk) begin
    if (valid_q[StTree-1]) begin
      for (int unsigned j = 0; j < Leaves; j++) begin
        leaf_p_q[j].re <= LeafWidth'(resolve(leaf_p_split_q[j].re));
        leaf_p_q[j].im <= LeafWidth'(resolve(leaf_p_split_q[j].im));
        leaf_x_q[j].re <= LeafWidth'(resolve(leaf_x_split_q[j].re));
        leaf_x_q[j].im <= LeafWidth'(resolve(leaf_x_split_q[j].im));
      end
      for (int unsigned j = 0; j < Pairs; j++) begin
        pair_p_q[j].re <= PairWidth'(resolve(pair_p_split_q[j].re));
        pair_p_q[j].im <= PairWidth'(resolve(pair_p_split_q[j].im));
      end
      for (int unsigned j = 0; j < 2; j++) begin
        level3_p_split_q[j].re <= level3_split(pair_p_split_q[2*j].re, pair_p_split_q[2*j+1].re);
        level3_p_split_q[j].im <= level3_split(pair_p_split_q[2*j].im, pair_p_split_q[2*j+1].im);
      end
      root_p_split_q.re <= root_split(
          pair_p_split_q[0].re, pair_p_split_q[1].re, pair_p_split_q[2].re, pair_p_split_q[3].re
      );
      root_p_split_q.im <= root_split(
          pair_p_split_q[0].im, pair_p_split_q[1].im, pair_p_split_q[2].im, pair_p_split_q[3].im
      );
    end
  end

  // ROOT STAGE
  csum_t node_p_q[ Nodes];
  csum_t node_x_q[Leaves];

  always_ff @(posedge clk) begin
    if (valid_q[StRoot-1]) begin
      for (int unsigned j = 0; j < Leaves; j++) begin
        node_p_q[j].re <= SumWidth'(leaf_p_q[j].re);
        node_p_q[j].im <= SumWidth'(leaf_p_q[j].im);
        node_x_q[j].re <= SumWidth'(leaf_x_q[j].re);
        node_x_q[j].im <= SumWidth'(leaf_x_q[j].im);
      end
      for (int unsigned j = 0; j < Pairs; j++) begin
        node_p_q[Leaves+j].re <= SumWidth'(pair_p_q[j].re);
        node_p_q[Leaves+j].im <= SumWidth'(pair_p_q[j].im);
      end
      for (int unsigned j = 0; j < 2; j++) begin
        node_p_q[Level3+j].re <= resolve(level3_p_split_q[j].re);
        node_p_q[Level3+j].im <= resolve(level3_p_split_q[j].im);
      end
      node_p_q[Root].re <= resolve_root(root_p_split_q.re);
      node_p_q[Root].im <= resolve_root(root_p_split_q.im);
    end
  end

  // R1 TO Y2: ROUNDING BY e AND PRODUCT WITH y
  logic [3:0] scale_enable;
  cword_t [Nodes-1:0] acc;
  cword_t [Leaves-1:0] leaf_z;

  assign scale_enable = valid_q[StY2-1:StR1-1];

  // first(v): 2v for a leaf, 4j for level-2 node j, 8j for level-3 node j and 0 for the root
  function automatic int unsigned first_slot(input int unsigned v);
    if (v < Leaves) begin
      return 2 * v;
    end else if (v < 12) begin
      return 4 * (v - Leaves);
    end else if (v < Root) begin
      return 8 * (v - 12);
    end
    return 0;
  endfunction

  for (genvar v = 0; v < Nodes; v++) begin : g_acc
    localparam int unsigned First = first_slot(v);

    hx_qr_grot_scale #(
        .SumWidth(SumWidth)
    ) u_re (
        .clk      (clk),
        .enable_i (scale_enable),
        .sum_i    (node_p_q[v].re),
        .shift_i  (shift_i[v]),
        .y_i      (mant_i[v]),
        .nonzero_i(nonzero_i[v]),
        .pass_i   (pass_i[First].re),
        .value_o  (acc[v].re)
    );

    hx_qr_grot_scale #(
        .SumWidth(SumWidth)
    ) u_im (
        .clk      (clk),
        .enable_i (scale_enable),
        .sum_i    (node_p_q[v].im),
        .shift_i  (shift_i[v]),
        .y_i      (mant_i[v]),
        .nonzero_i(nonzero_i[v]),
        .pass_i   (pass_i[First].im),
        .value_o  (acc[v].im)
    );
  end

  for (genvar j = 0; j < Leaves; j++) begin : g_cross
    hx_qr_grot_scale #(
        .SumWidth(SumWidth)
    ) u_re (
        .clk      (clk),
        .enable_i (scale_enable),
        .sum_i    (node_x_q[j].re),
        .shift_i  (shift_i[j]),
        .y_i      (mant_i[j]),
        .nonzero_i(nonzero_i[j]),
        .pass_i   (pass_i[2*j+1].re),
        .value_o  (leaf_z[j].re)
    );

    hx_qr_grot_scale #(
        .SumWidth(SumWidth)
    ) u_im (
        .clk      (clk),
        .enable_i (scale_enable),
        .sum_i    (node_x_q[j].im),
        .shift_i  (shift_i[j]),
        .y_i      (mant_i[j]),
        .nonzero_i(nonzero_i[j]),
        .pass_i   (pass_i[2*j+1].im),
        .value_o  (leaf_z[j].im)
    );
  end

  // C1: COEFFICIENT PRODUCTS
  // z[v] = cs[v] acc[R] - sn[v] acc[L] for node v with children L = 2 (v - 8) and R = L + 1.
  typedef struct packed {
    logic signed [CoefWidth+AccHigh:0]  high;
    logic signed [CoefWidth+AccLow+1:0] low;
  } split_prod_t;

  function automatic split_prod_t split_mul(input logic [CoefWidth-1:0] coef, input word_t value);
    split_prod_t prod;
    logic signed [CoefWidth:0] coef_signed;
    logic signed [AccHigh-1:0] value_high;
    logic signed [AccLow:0] value_low;
    coef_signed = $signed({1'b0, coef});
    value_high = value[WordWidth-1:AccLow];
    value_low = $signed({1'b0, value[AccLow-1:0]});
    prod.high = coef_signed * value_high;
    prod.low = coef_signed * value_low;
    return prod;
  endfunction

  split_prod_t [UpperNodes-1:0] cs_re_q;
  split_prod_t [UpperNodes-1:0] cs_im_q;
  split_prod_t [UpperNodes-1:0] sn_re_q;
  split_prod_t [UpperNodes-1:0] sn_im_q;
  cword_t acc_root_q;
  cword_t [Leaves-1:0] leaf_z_q;

  always_ff @(posedge clk) begin
    if (valid_q[StC1-1]) begin
      for (int unsigned u = 0; u < UpperNodes; u++) begin
        cs_re_q[u] <= split_mul(coef_i[u].cs, acc[2*u+1].re);
        cs_im_q[u] <= split_mul(coef_i[u].cs, acc[2*u+1].im);
        sn_re_q[u] <= split_mul(coef_i[u].sn, acc[2*u].re);
        sn_im_q[u] <= split_mul(coef_i[u].sn, acc[2*u].im);
      end
      acc_root_q <= acc[Root];
      leaf_z_q   <= leaf_z;
    end
  end

  // C2: ROTATED ROWS OF THE UPPER NODES
  localparam logic signed [DiffWidth-1:0] WordMax = DiffWidth'(2 ** (WordWidth - 1) - 1);
  localparam logic signed [DiffWidth-1:0] WordMin = -DiffWidth'(2 ** (WordWidth - 1));

  function automatic word_t rotate(input split_prod_t cs_prod, input split_prod_t sn_prod);
    logic signed [DiffWidth-1:0] diff;
    diff = (DiffWidth'(cs_prod.high) <<< AccLow) + DiffWidth'(cs_prod.low)
        - (DiffWidth'(sn_prod.high) <<< AccLow) - DiffWidth'(sn_prod.low)
        + (DiffWidth'(1) <<< (CoefShift - 1));
    diff = diff >>> CoefShift;
    if (diff > WordMax) begin
      return WordWidth'(WordMax);
    end else if (diff < WordMin) begin
      return WordWidth'(WordMin);
    end
    return WordWidth'(diff);
  endfunction

  cword_t [UpperNodes-1:0] node_z;

  always_comb begin
    for (int unsigned u = 0; u < UpperNodes; u++) begin
      node_z[u].re = rotate(cs_re_q[u], sn_re_q[u]);
      node_z[u].im = rotate(cs_im_q[u], sn_im_q[u]);
    end
  end

  // OUTPUT SLOTS
  // out[0] is the accumulated row of the root, out[2j + 1] the rotated row of leaf j, and
  // out[first(R)] the rotated row of every node above the leaves.
  always_comb begin
    out_o[0] = acc_root_q;
    for (int unsigned j = 0; j < Leaves; j++) begin
      out_o[2*j+1] = leaf_z_q[j];
    end
    for (int unsigned j = 0; j < 4; j++) begin
      out_o[4*j+2] = node_z[j];
    end
    out_o[4]  = node_z[4];
    out_o[12] = node_z[5];
    out_o[8]  = node_z[6];
  end

  // ASSERTIONS
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(valid_o))
  else $error("hx_qr_grot: unknown output valid");

  a_known_out :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_o |-> !$isunknown(out_o))
  else $error("hx_qr_grot: unknown rotated column");

endmodule
