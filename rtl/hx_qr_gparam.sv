// Rotation parameters of one Givens array step, computed at once from the pivot column.
module hx_qr_gparam
  import hx_qr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  cword_t [     Slots-1:0] a_i,           // pivot column by slot, from a register
    output logic                    node_valid_o,
    output node_t  [     Nodes-1:0] node_o,
    output logic                    coef_valid_o,
    output coef_t  [UpperNodes-1:0] coef_o,
    output word_t                   pivot_norm_o   // pn of the root
);

  localparam int unsigned NormWidth = 2 * WordWidth + 4;
  localparam int unsigned HalfShiftWidth = $clog2((NormWidth + 1) / 2);
  localparam int unsigned Root = Nodes - 1;
  localparam int unsigned NodeStage = 9;  // root norm at 4, its reciprocal square root at 9
  localparam int unsigned CoefStage = 13;  // norm mantissas at 10, coefficients three later
  localparam int unsigned PmWidth = 20;  // pm is at most 2^19
  localparam int unsigned CoefShift = 22;  // least shift of the coefficient products
  localparam int unsigned ExtraMax = PmWidth + YWidth + 1 - CoefShift;
  localparam int unsigned ExtraWidth = $clog2(ExtraMax + 1);
  localparam logic [HalfShiftWidth-1:0] ExtraCap = HalfShiftWidth'(ExtraMax);
  localparam int unsigned PivotNormStages = 2;  // root partial norm at 11
  localparam logic [YWidth-1:0] YLow = YWidth'(1) << (YWidth - 2);
  localparam logic [YWidth-1:0] YHigh = YWidth'(1) << (YWidth - 1);

  if (NodeLatency != NodeStage || CoefLatency != CoefStage) begin : g_latency_mismatch
    $error("hx_qr_pkg latencies differ from the parameter pipeline");
  end

  // VALID PIPELINE
  logic [CoefLatency-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CoefLatency-2:0], valid_i};
    end
  end

  assign node_valid_o = valid_q[NodeLatency-1];
  assign coef_valid_o = valid_q[CoefLatency-1];

  // PARTIAL NORMS
  logic [Nodes-1:0][NormWidth-1:0] norm;

  hx_qr_gparam_norm #(
      .NormWidth(NormWidth)
  ) u_norm (
      .clk   (clk),
      .a_i   (a_i),
      .norm_o(norm)
  );

  // NODES
  logic [Nodes-1:0] nonzero;
  logic [Nodes-1:0][YWidth-1:0] y;
  logic [Nodes-1:0][HalfShiftWidth-1:0] e_half;
  logic [Nodes-1:0][PmWidth-1:0] pm;
  word_t [Nodes-1:0] pn;

  for (genvar v = 0; v < Nodes; v++) begin : g_node
    hx_qr_gparam_node #(
        .NormWidth(NormWidth),
        .PmWidth  (PmWidth),
        .PivotNorm(v == Root)
    ) u_node (
        .clk      (clk),
        .rst_ni   (rst_ni),
        .norm_i   (norm[v]),
        .nonzero_o(nonzero[v]),
        .y_o      (y[v]),
        .e_half_o (e_half[v]),
        .pm_o     (pm[v]),
        .pn_o     (pn[v])
    );
  end

  // Only the root has a pn and only the nodes below it a pm.
  logic unused_norms;
  assign unused_norms = ^{pm[Root], pn[Root-1:0]};

  // NODE OUTPUTS
  // Nodes below the root are a cycle ahead of it, so only they are registered here.
  node_t [Root-1:0] node_q;
  node_t root_node;

  always_ff @(posedge clk) begin
    for (int unsigned v = 0; v < Root; v++) begin
      node_q[v].nonzero <= nonzero[v];
      node_q[v].y       <= y[v];
      node_q[v].e       <= {e_half[v], 1'b0};
    end
  end

  assign root_node.nonzero = nonzero[Root];
  assign root_node.y = y[Root];
  assign root_node.e = {e_half[Root], 1'b0};
  assign node_o = {root_node, node_q};

  // COEFFICIENTS
  // Node v above the leaves has children 2 (v - Leaves) and 2 (v - Leaves) + 1. Every
  // shift of CoefShift + ExtraMax or more gives a zero coefficient, so the difference of half
  // shifts is capped at ExtraMax.
  for (genvar u = 0; u < UpperNodes; u++) begin : g_coef
    localparam int unsigned Node = Leaves + u;
    localparam int unsigned Lower = 2 * u;
    localparam int unsigned Upper = 2 * u + 1;

    logic [HalfShiftWidth-1:0] node_e_half;
    logic [HalfShiftWidth-1:0] cs_difference;
    logic [HalfShiftWidth-1:0] sn_difference;
    logic [ExtraWidth-1:0] cs_extra;
    logic [ExtraWidth-1:0] sn_extra;

    assign node_e_half = node_o[Node].e[ExpWidth-1:1];
    assign cs_difference = node_e_half - node_o[Lower].e[ExpWidth-1:1];
    assign sn_difference = node_e_half - node_o[Upper].e[ExpWidth-1:1];
    assign cs_extra = ExtraWidth'((cs_difference > ExtraCap) ? ExtraCap : cs_difference);
    assign sn_extra = ExtraWidth'((sn_difference > ExtraCap) ? ExtraCap : sn_difference);

    logic nonzero_q;
    logic [YWidth-1:0] y_q;
    logic [ExtraWidth-1:0] cs_extra_q;
    logic [ExtraWidth-1:0] sn_extra_q;

    always_ff @(posedge clk) begin
      nonzero_q  <= node_o[Node].nonzero;
      y_q        <= node_o[Node].y;
      cs_extra_q <= cs_extra;
      sn_extra_q <= sn_extra;
    end

    hx_qr_gparam_coef #(
        .PmWidth(PmWidth)
    ) u_coef (
        .clk       (clk),
        .nonzero_i (nonzero_q),
        .y_i       (y_q),
        .cs_extra_i(cs_extra_q),
        .sn_extra_i(sn_extra_q),
        .pm_lower_i(pm[Lower]),
        .pm_upper_i(pm[Upper]),
        .coef_o    (coef_o[u])
    );

    a_child_shift :
    assert property (@(posedge clk) disable iff (!rst_ni)
        node_valid_o |-> node_o[Node].e >= node_o[Lower].e && node_o[Node].e >= node_o[Upper].e);
  end

  // PIVOT NORM
  word_t [PivotNormStages-1:0] pivot_norm_q;

  always_ff @(posedge clk) begin
    pivot_norm_q <= {pivot_norm_q[PivotNormStages-2:0], pn[Root]};
  end

  assign pivot_norm_o = pivot_norm_q[PivotNormStages-1];

  // ASSERTIONS
  a_node_latency :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i |-> ##NodeLatency node_valid_o);

  a_coef_latency :
  assert property (@(posedge clk) disable iff (!rst_ni)
      node_valid_o |-> ##(CoefLatency - NodeLatency) coef_valid_o);

  for (genvar v = 0; v < Nodes; v++) begin : g_node_checks
    a_zero_node :
    assert property (@(posedge clk) disable iff (!rst_ni)
        node_valid_o && !node_o[v].nonzero |-> node_o[v].y == '0 && node_o[v].e == '0);

    a_mantissa_range :
    assert property (@(posedge clk) disable iff (!rst_ni)
        node_valid_o && node_o[v].nonzero |-> node_o[v].y >= YLow && node_o[v].y < YHigh);
  end

  for (genvar u = 0; u < UpperNodes; u++) begin : g_tree_checks
    a_nonzero_tree :
    assert property (@(posedge clk) disable iff (!rst_ni)
        node_valid_o |-> node_o[Leaves+u].nonzero == (node_o[2*u].nonzero || node_o[2*u+1].nonzero));
  end

  a_pivot_norm_sign :
  assert property (@(posedge clk) disable iff (!rst_ni) coef_valid_o |-> !pivot_norm_o[WordWidth-1]);

endmodule
