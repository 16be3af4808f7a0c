// Chain of sixteen level engines from the root record to the leaf list.
module hx_tree
  import hx_pkg::*;
  import hx_lvl_pkg::*;
(
    input  logic      clk,
    // Concurrent assertions sample the reset for disable iff.
    // verilator lint_off SYNCASYNCNET
    input  logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic      test_en_i,
    input  hx_bcast_t bcast_i,
    input  logic      root_valid_i,
    output logic      root_ready_o,
    input  hx_rec_t   root_rec_i,
    input  hx_bnd_t   root_bnd_i,
    input  hx_prior_t root_pri_i,
    output logic      leaf_valid_o,
    output logic      leaf_first_o,
    output logic      leaf_last_o,
    output hx_rec_t   leaf_rec_o,
    output hx_bnd_t   leaf_bnd_o,
    input  logic      leaf_room_i,
    output hx_stat_t  stat_o
);

  localparam int unsigned Engines = MaxLevels;
  localparam hx_free_t RootLead = 3'd3;  // a root reaches the bank three cycles after it is taken

  // CHAIN
  logic chain_valid[Engines+1];
  logic chain_first[Engines+1];
  logic chain_last[Engines+1];
  hx_rec_t chain_rec[Engines+1];
  hx_bnd_t chain_bnd[Engines+1];
  hx_prior_t chain_pri[Engines+1];
  hx_resv_t chain_res[Engines+1];
  hx_free_t chain_free[Engines+1];
  logic chain_next_valid[Engines+1];
  hx_slot_t chain_next_slot[Engines+1];
  logic [1:0] nodes[Engines];
  logic decision[Engines];
  hx_cnt_t decision_k[Engines];

  // ROOT
  // The root is registered, so that the first engine, like every other, is told
  // the slot a cycle before the record. The root's residuals reach the first
  // engine's bank two cycles after the record, as between engines.
  logic root_take;
  logic root_valid_q;
  hx_rec_t root_rec_q;
  hx_bnd_t root_bnd_q;
  hx_prior_t root_pri_q;
  hx_resv_t root_res_q[2];

  assign root_ready_o = chain_free[0] <= RootLead;
  assign root_take = root_valid_i && root_ready_o;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid_q <= 1'b0;
    end else begin
      root_valid_q <= root_take;
    end
  end

  always_ff @(posedge clk) begin
    if (root_take) begin
      root_rec_q <= root_rec_i;
      root_bnd_q <= root_bnd_i;
      root_pri_q <= root_pri_i;
    end
    root_res_q[0] <= root_rec_q.res;
    root_res_q[1] <= root_res_q[0];
  end

  assign chain_valid[0] = root_valid_q;
  assign chain_first[0] = 1'b1;
  assign chain_last[0] = 1'b1;
  assign chain_rec[0] = root_rec_q;
  assign chain_bnd[0] = root_bnd_q;
  assign chain_pri[0] = root_pri_q;
  assign chain_res[0] = root_res_q[1];
  assign chain_next_valid[0] = root_take;
  assign chain_next_slot[0] = root_bnd_i.slot;

  // ENGINES
  for (genvar e = 0; e < Engines; e++) begin : g_engine
    hx_lvl #(
        .Position(e)
    ) u_lvl (
        .clk             (clk),
        .rst_ni          (rst_ni),
        .test_en_i       (test_en_i),
        .bcast_i         (bcast_i),
        .in_valid_i      (chain_valid[e]),
        .in_first_i      (chain_first[e]),
        .in_last_i       (chain_last[e]),
        .in_rec_i        (chain_rec[e]),
        .in_bnd_i        (chain_bnd[e]),
        .in_pri_i        (chain_pri[e]),
        .in_res_i        (chain_res[e]),
        .in_next_valid_i (chain_next_valid[e]),
        .in_next_slot_i  (chain_next_slot[e]),
        .in_free_o       (chain_free[e]),
        .out_valid_o     (chain_valid[e+1]),
        .out_first_o     (chain_first[e+1]),
        .out_last_o      (chain_last[e+1]),
        .out_rec_o       (chain_rec[e+1]),
        .out_bnd_o       (chain_bnd[e+1]),
        .out_pri_o       (chain_pri[e+1]),
        .out_res_o       (chain_res[e+1]),
        .out_next_valid_o(chain_next_valid[e+1]),
        .out_next_slot_o (chain_next_slot[e+1]),
        .out_free_i      (chain_free[e+1]),
        .stat_nodes_o    (nodes[e]),
        .stat_decision_o (decision[e]),
        .stat_k_o        (decision_k[e])
    );
  end

  // LEAF
  assign chain_free[Engines] = leaf_room_i ? '0 : FreeUnknown;

  always_comb begin
    leaf_rec_o     = chain_rec[Engines];
    leaf_rec_o.res = '0;
  end

  assign leaf_valid_o = chain_valid[Engines];
  assign leaf_first_o = chain_first[Engines];
  assign leaf_last_o  = chain_last[Engines];
  assign leaf_bnd_o   = chain_bnd[Engines];

  // STATISTICS
  hx_stat_t stat_d;

  always_comb begin
    stat_d = '0;
    for (int e = 0; e < int'(Engines); e++) begin
      stat_d.nodes = stat_d.nodes + 10'(nodes[e]);
      if (decision[e]) begin
        stat_d.decisions = stat_d.decisions + 1'b1;
        stat_d.k_sum     = stat_d.k_sum + 9'(decision_k[e]);
      end
    end
    stat_d.valid = (stat_d.nodes != '0) || (stat_d.decisions != '0);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o <= '0;
    end else begin
      stat_o <= stat_d;
    end
  end

  // ASSERTIONS
  a_leaf_room :
  assert property (@(posedge clk) disable iff (!rst_ni) leaf_valid_o && leaf_first_o |-> $past(
      leaf_room_i
  ))
  else $error("hx_tree: bundle started without room at the LLR generator");

  a_root_single :
  assert property (@(posedge clk) disable iff (!rst_ni)
      root_valid_i && !root_ready_o |=> root_valid_i && $stable(
      root_rec_i
  ) && $stable(
      root_pri_i
  ))
  else $error("hx_tree: root record withdrawn before it was taken");

`ifndef SYNTHESIS
  // A slot's parameters are written into the engines' slot tables in the
  // second cycle after its last column beat, so a root may be taken from the
  // third. Rotation is relied on to keep that distance.
  logic [NumSlots-1:0] slot_ready_q;
  logic [1:0] settle_valid_q;
  hx_slot_t settle_slot_q[2];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ready_q   <= '0;
      settle_valid_q <= '0;
    end else begin
      settle_valid_q <= {settle_valid_q[0], bcast_i.valid && bcast_i.last};
      if (settle_valid_q[1]) begin
        slot_ready_q[settle_slot_q[1]] <= 1'b1;
      end
      if (bcast_i.valid) begin
        slot_ready_q[bcast_i.slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    settle_slot_q[0] <= bcast_i.slot;
    settle_slot_q[1] <= settle_slot_q[0];
  end

  a_root_slot_ready :
  assert property (@(posedge clk) disable iff (!rst_ni) root_take |-> slot_ready_q[root_bnd_i.slot])
  else $error("hx_tree: root of slot %0d taken before its parameters are ready", root_bnd_i.slot);
`endif

endmodule
