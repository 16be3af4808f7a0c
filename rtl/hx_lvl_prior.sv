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
    // first record of an emitted bundle, unused at the last position, which passes nothing on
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
  hx_pen_t table_d;
  logic [1:0] table_clk;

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

  for (genvar b = 0; b < 2; b++) begin : g_table
    hx_pen_t table_q;

    hx_clkgate u_gate (
        .clk    (clk),
        .en     (table_i && table_bank_i == 1'(b)),
        .test_en(test_en_i),
        .gclk   (table_clk[b])
    );

    always_ff @(posedge table_clk[b]) begin
      table_q <= table_d;
    end

    assign penalty_o[b] = table_q;
  end

  // PRIORS OF LATER POSITIONS
  // Three bundles can be alive at once: one leaving, one waiting in the other bank and one
  // arriving for the bank that is still emitting. The arriving one is kept per bank and the
  // leaving one in the output register, which is loaded when its first record is chosen.
  if (Passed > 0) begin : g_pass
    typedef hx_prior_lvl_t [Passed-1:0] passed_t;

    passed_t stored[2];
    passed_t out_q;
    logic [1:0] store_clk;
    logic out_clk;

    for (genvar b = 0; b < 2; b++) begin : g_store
      passed_t store_q;

      hx_clkgate u_gate (
          .clk    (clk),
          .en     (arrive_i && arrive_bank_i == 1'(b)),
          .test_en(test_en_i),
          .gclk   (store_clk[b])
      );

      always_ff @(posedge store_clk[b]) begin
        store_q <= prior_i[MaxLevels-1:Position+1];
      end

      assign stored[b] = store_q;
    end

    hx_clkgate u_out_gate (
        .clk    (clk),
        .en     (start_i),
        .test_en(test_en_i),
        .gclk   (out_clk)
    );

    always_ff @(posedge out_clk) begin
      out_q <= stored[start_bank_i];
    end

    assign prior_o = {out_q, {(Position + 1) * $bits(hx_prior_lvl_t) {1'b0}}};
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

endmodule
