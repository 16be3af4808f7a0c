// K controller of one level engine: survivor count, SIC and emit-side clock gates.
module hx_kctl
  import hx_pkg::*;
  import hx_lvl_pkg::*;
(
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               test_en_i,
    input  logic               start_i,       // first win of a detected bundle
    input  logic               second_i,      // second win of that bundle
    // The controller reads the K policy fields of the slot record.
    // verilator lint_off UNUSEDSIGNAL
    input  hx_lvl_slot_t       param_i,       // the emitting bundle's slot
    // verilator lint_on UNUSEDSIGNAL
    input  hx_cnt_t            kin_i,         // parents of the emitting bundle
    input  hx_cnt_t            sic_count_i,
    input  hx_ped_t            win_ped_i,
    output hx_cnt_t            kout_o,        // valid while kout_known_o
    output logic               kout_known_o,
    output hx_cnt_t            kout_q_o,      // as decided before this cycle
    output logic               known_q_o,
    output logic               sic_o,         // no refill for this bundle
    output logic               decision_o,
    output hx_cnt_t            decision_k_o,
    input  logic         [1:0] bank_en_i,
    output logic         [1:0] bank_clk_o,
    input  logic               win_en_i,
    output logic               win_clk_o
);

  // REQUEST AT THE FIRST WIN
  logic [ChildWidth-1:0] children;
  hx_k_t chan_k;
  logic gamma_used;
  logic sic_now;
  hx_k_t fixed_request;

  assign children = ChildWidth'(kin_i) * ChildWidth'(param_i.pam);
  assign chan_k = clamp_k(param_i.chan_k);
  assign gamma_used = (param_i.k_policy == KpolGamma)
                      || (param_i.k_policy == KpolMin && chan_k > hx_k_t'(2));
  assign sic_now = param_i.sic_en && (kin_i >= hx_cnt_t'(2))
                   && ({sic_count_i, 1'b0} > {1'b0, kin_i});

  always_comb begin
    unique case (param_i.k_policy)
      KpolFixed: fixed_request = clamp_k(param_i.k_fixed);
      default:   fixed_request = chan_k;
    endcase
  end

  function automatic hx_cnt_t cap(input hx_k_t request, input logic [ChildWidth-1:0] limit);
    return (ChildWidth'(request) > limit) ? hx_cnt_t'(limit) : hx_cnt_t'(request);
  endfunction

  // GAMMA AT THE SECOND WIN
  logic [ChildWidth-1:0] children_q;
  logic [PedWidth:0] low_bound_q;
  logic [PedWidth:0] high_bound_q;
  hx_k_t chan_k_q;
  logic min_policy_q;
  hx_k_t gamma_low_q;
  hx_k_t gamma_mid_q;
  hx_k_t gamma_high_q;
  hx_k_t gamma_k;
  hx_k_t gamma_request;

  always_comb begin
    if ({1'b0, win_ped_i} <= low_bound_q) begin
      gamma_k = gamma_low_q;
    end else if ({1'b0, win_ped_i} <= high_bound_q) begin
      gamma_k = gamma_mid_q;
    end else begin
      gamma_k = gamma_high_q;
    end
    gamma_k = clamp_k(gamma_k);
    if (gamma_k < hx_k_t'(2)) begin
      gamma_k = hx_k_t'(2);
    end
    gamma_request = (min_policy_q && chan_k_q < gamma_k) ? chan_k_q : gamma_k;
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      children_q   <= children;
      low_bound_q  <= {1'b0, win_ped_i} + {1'b0, param_i.ltv};
      high_bound_q <= {1'b0, win_ped_i} + {1'b0, param_i.htv};
      chan_k_q     <= chan_k;
      min_policy_q <= param_i.k_policy == KpolMin;
      gamma_low_q  <= param_i.k_gamma_low;
      gamma_mid_q  <= param_i.k_gamma_mid;
      gamma_high_q <= param_i.k_gamma_high;
    end
  end

  // DECISION
  hx_cnt_t kout_q;
  logic kout_known_q;
  logic sic_q;
  hx_cnt_t start_k;
  hx_cnt_t gamma_kout;

  assign start_k = sic_now ? kin_i : cap(fixed_request, children);
  assign gamma_kout = cap(gamma_request, children_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kout_q       <= '0;
      kout_known_q <= 1'b0;
      sic_q        <= 1'b0;
    end else if (start_i) begin
      kout_q       <= start_k;
      kout_known_q <= sic_now || !gamma_used;
      sic_q        <= sic_now;
    end else if (second_i && !kout_known_q) begin
      kout_q       <= gamma_kout;
      kout_known_q <= 1'b1;
    end
  end

  assign kout_q_o  = kout_q;
  assign known_q_o = kout_known_q;

  always_comb begin
    kout_o       = kout_q;
    kout_known_o = kout_known_q;
    sic_o        = sic_q;
    decision_o   = 1'b0;
    decision_k_o = start_k;
    if (start_i) begin
      kout_o       = start_k;
      kout_known_o = sic_now || !gamma_used;
      sic_o        = sic_now;
      decision_o   = sic_now || !gamma_used;
    end else if (second_i && !kout_known_q) begin
      kout_o       = gamma_kout;
      kout_known_o = 1'b1;
      decision_o   = 1'b1;
      decision_k_o = gamma_kout;
    end
  end

  // EMIT-SIDE CLOCK GATES
  for (genvar b = 0; b < 2; b++) begin : g_bank_gate
    hx_clkgate u_bank_gate (
        .clk    (clk),
        .en     (bank_en_i[b]),
        .test_en(test_en_i),
        .gclk   (bank_clk_o[b])
    );
  end

  hx_clkgate u_win_gate (
      .clk    (clk),
      .en     (win_en_i),
      .test_en(test_en_i),
      .gclk   (win_clk_o)
  );

  // ASSERTIONS
  a_kout_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      kout_known_o && (start_i || second_i) |-> kout_o >= hx_cnt_t'(1) && kout_o <= hx_cnt_t'(MaxK))
  else $error("hx_kctl: K out of range");

  a_gamma_two :
  assert property (@(posedge clk) disable iff (!rst_ni)
      second_i && !kout_known_q |-> gamma_kout >= hx_cnt_t'(2))
  else $error("hx_kctl: gamma decision below two survivors");

endmodule
