// Penalty tables of a level engine's two banks and the priors it passes down the chain.
module hx_lvl_prior
  import hx_pkg::*;
  import hx_lvl_pkg::*;
#(
    parameter int unsigned Position = 0
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  logic                test_en_i,
    // first record of a bundle at the engine's input
    input  logic                arrive_i,
    input  logic                arrive_bank_i,
    input  logic                arrive_prior_i,     // the bundle carries priors
    input  logic          [5:0] pam_i,              // this position's PAM size
    // Entries up to this position are read here or were read by earlier engines.
    // verilator lint_off UNUSEDSIGNAL
    input  hx_prior_t           prior_i,
    // verilator lint_on UNUSEDSIGNAL
    // the same record a cycle later
    input  logic                table_i,
    input  logic                table_bank_i,
    output hx_prior_lvl_t       level_o,            // from the label's low bit
    output hx_pen_t             penalty_o     [2],
    // first record of an emitted bundle, the only record that prior_o is valid with, unused at
    // the last position, which passes nothing on
    // verilator lint_off UNUSEDSIGNAL
    input  logic                start_i,
    input  logic                start_bank_i,
    // verilator lint_on UNUSEDSIGNAL
    output hx_prior_t           prior_o             // zero up to this position
);

  localparam int unsigned Passed = MaxLevels - 1 - Position;  // positions the next engines read

  // LEVEL WEIGHTS
  // The model orders the weights from the label's high bit. They are turned around here, for
  // the level's own bit count, so that a symbol's label bits select them directly.
  hx_prior_lvl_t level_d;
  hx_prior_lvl_t level_q;

  always_comb begin
    level_d = '0;
    for (int bits = 1; bits <= int'(MaxLevelBits); bits++) begin
      if (pam_i == 6'(1 << bits)) begin
        for (int k = 0; k < bits; k++) begin
          level_d.weight[k] = prior_i[Position].weight[bits-1-k];
          level_d.neg[k]    = prior_i[Position].neg[bits-1-k];
        end
      end
    end
    if (!arrive_prior_i) begin
      level_d = '0;
    end
  end

  // The two pairs of low label bits are summed on arrival, so that a table entry adds three
  // terms instead of five.
  typedef logic [PedWidth:0] pair_t;

  pair_t pair_low_q;
  pair_t pair_high_q;

  always_ff @(posedge clk) begin
    if (arrive_i) begin
      level_q     <= level_d;
      pair_low_q  <= pair_t'(level_d.weight[0]) + pair_t'(level_d.weight[1]);
      pair_high_q <= pair_t'(level_d.weight[2]) + pair_t'(level_d.weight[3]);
    end
  end

  assign level_o = level_q;

  function automatic pair_t pair_term(input logic [1:0] disagree, input hx_ped_t low,
                                      input hx_ped_t high, input pair_t both);
    unique case (disagree)
      2'b00:   return '0;
      2'b01:   return pair_t'(low);
      2'b10:   return pair_t'(high);
      default: return both;
    endcase
  endfunction

  // PENALTY TABLES
  // A bank may still emit its previous bundle in the cycle after the next one's first record
  // arrives, so its table is written a cycle later, from the registered weights.
  localparam int unsigned TableGroups = 8;  // clock gates of each table
  localparam int unsigned GroupEntries = Symbols / TableGroups;

  hx_pen_t table_d;

  always_comb begin
    for (int u = 0; u < int'(Symbols); u++) begin
      logic [SymWidth-1:0] disagree;
      logic [PenWidth-1:0] sum;
      disagree = gray_label(hx_sym_t'(u)) ^ level_q.neg;
      sum = PenWidth'(pair_term(disagree[1:0], level_q.weight[0], level_q.weight[1], pair_low_q))
          + PenWidth'(pair_term(disagree[3:2], level_q.weight[2], level_q.weight[3], pair_high_q))
          + PenWidth'(disagree[4] ? level_q.weight[4] : '0);
      table_d[u] = (sum >= PenWidth'(PedMax)) ? PedMax : sum[PedWidth-1:0];
    end
  end

  // Each table is split over several clock gates, so that no gate drives a branch of the
  // clock tree far deeper than the rest of the engine's. The registers also load only on the
  // gate's enable, because test_en opens the gates while a bank still reads its table.
  logic [1:0] table_write;

  assign table_write = {2{table_i}} & {table_bank_i, !table_bank_i};

  for (genvar b = 0; b < 2; b++) begin : g_table
    hx_pen_t table_q;

    for (genvar g = 0; g < TableGroups; g++) begin : g_group
      logic group_clk;
      hx_ped_t [GroupEntries-1:0] group_q;

      hx_clkgate u_gate (
          .clk    (clk),
          .en     (table_write[b]),
          .test_en(test_en_i),
          .gclk   (group_clk)
      );

      always_ff @(posedge group_clk) begin
        if (table_write[b]) begin
          group_q <= table_d[g*GroupEntries+:GroupEntries];
        end
      end

      assign table_q[g*GroupEntries+:GroupEntries] = group_q;
    end

    assign penalty_o[b] = table_q;
  end

  // PRIORS OF LATER POSITIONS
  // Three bundles can be alive at once: one leaving, one waiting in the other bank and one
  // arriving for the bank that is still emitting. Each bank keeps its bundle's priors from the
  // first record's arrival, and prior_o shows the leaving bank's with the first record, which
  // is when the next engine stores them. The next bundle for that bank arrives two cycles after
  // the start at the earliest, so the first record has left by the time its bank is written.
  if (Passed > 0) begin : g_pass
    hx_prior_lvl_t [1:0][Passed-1:0] stored;
    logic [1:0] store_write;
    logic out_bank_q;

    assign store_write = {2{arrive_i}} & {arrive_bank_i, !arrive_bank_i};

    // One clock gate for each stored level, because a gate for a whole bank made its branch
    // the deepest of the engine's clock tree. As with the tables, the registers load on the
    // gate's enable too.
    for (genvar b = 0; b < 2; b++) begin : g_store
      for (genvar l = 0; l < Passed; l++) begin : g_level
        logic level_clk;
        hx_prior_lvl_t store_q;

        hx_clkgate u_gate (
            .clk    (clk),
            .en     (store_write[b]),
            .test_en(test_en_i),
            .gclk   (level_clk)
        );

        always_ff @(posedge level_clk) begin
          if (store_write[b]) begin
            store_q <= prior_i[Position+1+l];
          end
        end

        assign stored[b][l] = store_q;
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        out_bank_q <= 1'b0;
      end else if (start_i) begin
        out_bank_q <= start_bank_i;
      end
    end

    assign prior_o = {stored[out_bank_q], {(Position + 1) * $bits(hx_prior_lvl_t) {1'b0}}};
  end else begin : g_no_pass
    assign prior_o = '0;
  end

  // ASSERTIONS
  a_table_sum :
  assert property (@(posedge clk) disable iff (!rst_ni) table_i |-> table_d[Symbols-1] == symbol_penalty(
      level_q, hx_sym_t'(Symbols - 1)
  ) && table_d[5] == symbol_penalty(
      level_q, hx_sym_t'(5)
  ))
  else $error("hx_lvl_prior %0d: penalty table entry differs from the label sum", Position);

  a_table_after_arrival :
  assert property (@(posedge clk) disable iff (!rst_ni) table_i |-> $past(
      arrive_i
  ) && $past(
      arrive_bank_i
  ) == table_bank_i)
  else $error("hx_lvl_prior %0d: table written without the bundle's weights", Position);

  // Checked on the free-running clock, so that a gate held open by test_en is covered too.
  for (genvar b = 0; b < 2; b++) begin : g_table_check
    a_table_held :
    assert property (@(posedge clk) disable iff (!rst_ni) !table_write[b] |=> $stable(
        g_table[b].table_q
    ))
    else $error("hx_lvl_prior %0d: table of bank %0d changed without a write", Position, b);
  end

  if (Passed > 0) begin : g_store_check
    for (genvar b = 0; b < 2; b++) begin : g_bank
      a_store_held :
      assert property (@(posedge clk) disable iff (!rst_ni) !g_pass.store_write[b] |=> $stable(
          g_pass.stored[b]
      ))
      else $error("hx_lvl_prior %0d: priors of bank %0d changed without an arrival", Position, b);
    end
  end

`ifndef SYNTHESIS
  if (Passed > 0) begin : g_pass_check
    // banks whose priors have not yet left with their bundle's first record
    logic [1:0] held_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= '0;
      end else begin
        if (start_i) begin
          held_q[start_bank_i] <= 1'b0;
        end
        if (arrive_i) begin
          held_q[arrive_bank_i] <= 1'b1;
        end
      end
    end

    a_store_kept :
    assert property (@(posedge clk) disable iff (!rst_ni) arrive_i |-> !held_q[arrive_bank_i])
    else $error("hx_lvl_prior %0d: priors overwritten before their first record left", Position);
  end
`endif

endmodule
