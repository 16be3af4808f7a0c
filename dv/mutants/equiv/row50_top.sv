// First-child pipeline of a level engine driving both bank sizes, as the proof top of row 50.
module row50_top
  import hx_pkg::*;
  import hx_lvl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_ni,
    input  logic                               valid_i,
    input  hx_res_t                            res_i,
    input  hx_ped_t                            ped_i,
    input  hx_lvl_slot_t                       param_i,
    input  hx_res_t                            next_i,
    input  hx_prior_lvl_t                      prior_i,
    input  logic          [1:0]                load_i,
    input  hx_sidx_t      [1:0]                load_slot_i,
    input  logic          [1:0]                win_i,
    input  logic          [1:0]                refill_i,
    input  logic          [1:0][StepWidth-1:0] step_i,
    input  hx_rr_t        [1:0]                rnext_i,
    input  logic          [1:0][          5:0] pam_i,
    input  hx_pen_t       [1:0]                penalty_i,
    output hx_sidx_t      [1:0]                win_slot_o,
    output hx_cand_t      [1:0]                win_cand_o,
    output logic          [1:0]                win_more_o,
    output hx_cnt_t       [1:0]                sic_count_o
);

  // Bank 0 has the one slot of engine position 0 and bank 1 the full K of the others. Every
  // bank input but the load is free, and the clock is not gated, because a bank holds every
  // register in a cycle with neither a load nor a win.
  localparam int unsigned SlotCounts[2] = '{1, MaxK};

  hx_slot_load_t load;

  hx_lvl_fc u_fc (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .res_i  (res_i),
      .ped_i  (ped_i),
      .param_i(param_i),
      .next_i (next_i),
      .prior_i(prior_i),
      .load_o (load)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hx_lvl_bank #(
        .Slots(SlotCounts[b])
    ) u_bank (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .load_i     (load_i[b]),
        .load_slot_i(load_slot_i[b]),
        .load_data_i(load),
        .win_i      (win_i[b]),
        .refill_i   (refill_i[b]),
        .step_i     (step_i[b]),
        .rnext_i    (rnext_i[b]),
        .pam_i      (pam_i[b]),
        .penalty_i  (penalty_i[b]),
        .win_slot_o (win_slot_o[b]),
        .win_cand_o (win_cand_o[b]),
        .win_more_o (win_more_o[b]),
        .sic_count_o(sic_count_o[b])
    );
  end

endmodule
