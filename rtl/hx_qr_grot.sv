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

  // LEAF SUMS IN CARRY-SAVE FORM
  // The leaf stage only compresses the four products of each part of P and X into a sum word
  // and a carry word, so it holds no carry chain that synthesis could stretch to the clock.
  // The words are exact modulo 2^PairWidth, as the level-2 sums need. A negated product enters
  // inverted, and its +1 fills the free low bit of a carry word.
  typedef struct packed {
    logic [PairWidth-1:0] carry;
    logic [PairWidth-1:0] sum;
  } redundant_t;

  typedef struct packed {
    redundant_t im;
    redundant_t re;
  } credundant_t;

  function automatic redundant_t compress(
      input logic [PairWidth-1:0] w, input logic [PairWidth-1:0] x, input logic [PairWidth-1:0] y,
      input logic [PairWidth-1:0] z, input logic [1:0] ones);
    redundant_t result;
    logic [PairWidth-1:0] first_sum;
    logic [PairWidth-2:0] first_major;
    logic [PairWidth-1:0] first_carry;
    logic [PairWidth-2:0] second_major;
    first_sum = w ^ x ^ y;
    first_major = (PairWidth - 1)'((w & x) | (w & y) | (x & y));
    first_carry = {first_major, ones[0]};
    second_major = (PairWidth - 1)'((first_sum & first_carry) | (first_sum & z)
        | (first_carry & z));
    result.sum = first_sum ^ first_carry ^ z;
    result.carry = {second_major, ones[1]};
    return result;
  endfunction

  credundant_t leaf_p_cs_q[Leaves];
  credundant_t leaf_x_cs_q[Leaves];

  for (genvar j = 0; j < Leaves; j++) begin : g_leaf_cs
    localparam int unsigned Lo = 2 * j;
    localparam int unsigned Hi = 2 * j + 1;

    always_ff @(posedge clk) begin
      if (valid_q[StLeaf-1]) begin
        leaf_p_cs_q[j].re <= compress(
            PairWidth'(product[Lo][DotRr]),
            PairWidth'(product[Lo][DotIi]),
            PairWidth'(product[Hi][DotRr]),
            PairWidth'(product[Hi][DotIi]),
            2'b00
        );
        leaf_p_cs_q[j].im <= compress(
            PairWidth'(product[Lo][DotRi]),
            ~PairWidth'(product[Lo][DotIr]),
            PairWidth'(product[Hi][DotRi]),
            ~PairWidth'(product[Hi][DotIr]),
            2'b11
        );
        leaf_x_cs_q[j].re <= compress(
            PairWidth'(product[Lo][CrossRr]),
            ~PairWidth'(product[Lo][CrossIi]),
            ~PairWidth'(product[Hi][CrossRr]),
            PairWidth'(product[Hi][CrossIi]),
            2'b11
        );
        leaf_x_cs_q[j].im <= compress(
            PairWidth'(product[Lo][CrossRi]),
            PairWidth'(product[Lo][CrossIr]),
            ~PairWidth'(product[Hi][CrossRi]),
            ~PairWidth'(product[Hi][CrossIr]),
            2'b11
        );
      end
    end
  end

  // LEAF AND LEVEL-2 SUMS
  // P = conj(a) b over the slots of the node, X = a[2j] b[2j + 1] - a[2j + 1] b[2j]
  leaf_t leaf_p_q[Leaves];
  leaf_t leaf_x_q[Leaves];
  pair_t pair_p_q[ Pairs];

  for (genvar j = 0; j < Leaves; j++) begin : g_leaf
    always_ff @(posedge clk) begin
      if (valid_q[StTree-1]) begin
        leaf_p_q[j].re <= LeafWidth'(leaf_p_cs_q[j].re.sum) + LeafWidth'(leaf_p_cs_q[j].re.carry);
        leaf_p_q[j].im <= LeafWidth'(leaf_p_cs_q[j].im.sum) + LeafWidth'(leaf_p_cs_q[j].im.carry);
        leaf_x_q[j].re <= LeafWidth'(leaf_x_cs_q[j].re.sum) + LeafWidth'(leaf_x_cs_q[j].re.carry);
        leaf_x_q[j].im <= LeafWidth'(leaf_x_cs_q[j].im.sum) + LeafWidth'(leaf_x_cs_q[j].im.carry);
      end
    end
  end

  for (genvar j = 0; j < Pairs; j++) begin : g_pair
    always_ff @(posedge clk) begin
      if (valid_q[StTree-1]) begin
        pair_p_q[j].re <= leaf_p_cs_q[2*j].re.sum + leaf_p_cs_q[2*j].re.carry
            + leaf_p_cs_q[2*j+1].re.sum + leaf_p_cs_q[2*j+1].re.carry;
        pair_p_q[j].im <= leaf_p_cs_q[2*j].im.sum + leaf_p_cs_q[2*j].im.carry
            + leaf_p_cs_q[2*j+1].im.sum + leaf_p_cs_q[2*j+1].im.carry;
      end
    end
  end

  // LEVEL-3 AND ROOT SUMS
  // The root adds the four level-2 sums rather than the two level-3 sums of the same stage.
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
        node_p_q[Level3+j].re <= SumWidth'(pair_p_q[2*j].re) + SumWidth'(pair_p_q[2*j+1].re);
        node_p_q[Level3+j].im <= SumWidth'(pair_p_q[2*j].im) + SumWidth'(pair_p_q[2*j+1].im);
      end
      node_p_q[Root].re <= SumWidth'(pair_p_q[0].re) + SumWidth'(pair_p_q[1].re)
          + SumWidth'(pair_p_q[2].re) + SumWidth'(pair_p_q[3].re);
      node_p_q[Root].im <= SumWidth'(pair_p_q[0].im) + SumWidth'(pair_p_q[1].im)
          + SumWidth'(pair_p_q[2].im) + SumWidth'(pair_p_q[3].im);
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
