// Contenders, zigzag sides and comparison matrix of one parent bank.
module hx_lvl_bank
  import hx_pkg::*;
  import hx_lvl_pkg::*;
#(
    parameter int unsigned Slots = MaxK  // parents a bundle can load
) (
    input  logic                          clk,          // gated by the K controller
    input  logic                          rst_ni,
    input  logic                          load_i,
    input  hx_sidx_t                      load_slot_i,
    input  hx_slot_load_t                 load_data_i,
    input  logic                          win_i,
    input  logic                          refill_i,     // low under SIC
    input  logic          [StepWidth-1:0] step_i,
    input  hx_rr_t                        rnext_i,
    input  logic          [          5:0] pam_i,
    input  hx_pen_t                       penalty_i,    // the bundle's penalty of each symbol
    output hx_sidx_t                      win_slot_o,
    output hx_cand_t                      win_cand_o,
    output logic                          win_more_o,   // the winner has another child
    output hx_cnt_t                       sic_count_o   // first children with the best symbol
);

  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;

  typedef logic [SlotWidth-1:0] slot_t;

  hx_cand_t cur_q[Slots];
  hx_cand_t nxt_q[Slots];
  hx_side_t up_q[Slots];
  hx_side_t down_q[Slots];
  hx_ped_t base_q[Slots];
  logic [Slots-1:0] before_q[Slots];  // before_q[a][b]: slot a leaves ahead of slot b

  slot_t load_slot;

  assign load_slot = load_slot_i[SlotWidth-1:0];

  // WINNER
  logic [Slots-1:0] win_hot;
  slot_t win_slot;

  always_comb begin
    win_slot = '0;
    for (int a = 0; a < int'(Slots); a++) begin
      logic row;
      row = 1'b1;
      for (int b = 0; b < int'(Slots); b++) begin
        if (b != a) begin
          row = row & before_q[a][b];
        end
      end
      win_hot[a] = row;
      if (row) begin
        win_slot = win_slot | slot_t'(a);
      end
    end
  end

  // WINNING SLOT'S ENTRY
  hx_cand_t win_cur;
  hx_cand_t win_nxt;
  hx_side_t win_up;
  hx_side_t win_down;
  hx_ped_t  win_base;

  // A one-slot bank reads its entry by a constant index, because its one-bit slot index
  // could otherwise point past the end of the arrays.
  if (Slots > 1) begin : g_win_slot
    assign win_cur  = cur_q[win_slot];
    assign win_nxt  = nxt_q[win_slot];
    assign win_up   = up_q[win_slot];
    assign win_down = down_q[win_slot];
    assign win_base = base_q[win_slot];
  end else begin : g_win_single
    assign win_cur  = cur_q[0];
    assign win_nxt  = nxt_q[0];
    assign win_up   = up_q[0];
    assign win_down = down_q[0];
    assign win_base = base_q[0];
  end

  assign win_slot_o = hx_sidx_t'(win_slot);
  assign win_cand_o = win_cur;
  assign win_more_o = win_nxt.valid;

  // REFILL OF THE WINNING SLOT
  hx_cand_t refill_cand;
  hx_cand_t refill_nxt;
  hx_side_t refill_up;
  hx_side_t refill_down;
  logic take_up;

  assign take_up = pick_up(win_up, win_down);

  always_comb begin
    refill_cand = win_nxt;
    refill_up   = win_up;
    refill_down = win_down;
    if (take_up) begin
      refill_nxt = side_cand(win_up);
      refill_up  = side_step(win_up, 1'b1, win_base, step_i, rnext_i, pam_i, penalty_i);
    end else begin
      refill_nxt = side_cand(win_down);
      if (win_down.exists) begin
        refill_down = side_step(win_down, 1'b0, win_base, step_i, rnext_i, pam_i, penalty_i);
      end
    end
    if (!refill_i) begin
      refill_cand.valid = 1'b0;
    end
  end

  // MATRIX ROW OF THE CHANGED SLOT
  slot_t change_slot;
  hx_cand_t change_cand;
  logic [Slots-1:0] change_before;

  assign change_slot = load_i ? load_slot : win_slot;
  assign change_cand = load_i ? load_data_i.cur : refill_cand;

  // slots above a loading slot are empty until they load themselves
  always_comb begin
    for (int b = 0; b < int'(Slots); b++) begin
      if (load_i && b > int'(load_slot)) begin
        change_before[b] = 1'b1;
      end else begin
        change_before[b] = cand_before(change_cand, cur_q[b], int'(change_slot) < b);
      end
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < int'(Slots); a++) begin
        cur_q[a].valid <= 1'b0;
        before_q[a]    <= '0;
      end
    end else if (load_i || win_i) begin
      if (load_i && load_slot == '0) begin
        for (int a = 1; a < int'(Slots); a++) begin
          cur_q[a].valid <= 1'b0;
        end
      end
      cur_q[change_slot] <= change_cand;
      for (int b = 0; b < int'(Slots); b++) begin
        if (b != int'(change_slot)) begin
          before_q[change_slot][b] <= change_before[b];
          before_q[b][change_slot] <= !change_before[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_i) begin
      base_q[load_slot] <= load_data_i.base;
      nxt_q[load_slot]  <= load_data_i.nxt;
      up_q[load_slot]   <= load_data_i.up;
      down_q[load_slot] <= load_data_i.down;
    end else if (win_i && refill_i) begin
      nxt_q[win_slot]  <= refill_nxt;
      up_q[win_slot]   <= refill_up;
      down_q[win_slot] <= refill_down;
    end
  end

  // FIRST-CHILD AGREEMENT FOR SIC
  if (Slots > 1) begin : g_hist
    hx_cnt_t hist_q[Symbols];
    // Only the best first child's PED and symbol are compared.
    // verilator lint_off UNUSEDSIGNAL
    hx_cand_t best_q;
    // verilator lint_on UNUSEDSIGNAL
    logic load_best;

    assign load_best = (load_slot == '0) || (load_data_i.cur.ped < best_q.ped);

    always_ff @(posedge clk) begin
      if (load_i) begin
        for (int s = 0; s < int'(Symbols); s++) begin
          if (load_slot == '0) begin
            hist_q[s] <= (s == int'(load_data_i.cur.sym)) ? hx_cnt_t'(1) : '0;
          end else if (s == int'(load_data_i.cur.sym)) begin
            hist_q[s] <= hist_q[s] + 1'b1;
          end
        end
        if (load_best) begin
          best_q <= load_data_i.cur;
        end
      end
    end

    assign sic_count_o = hist_q[best_q.sym];
  end else begin : g_no_hist
    // A single parent is its own best first child. SIC needs two parents, so the K
    // controller never reads this count.
    assign sic_count_o = hx_cnt_t'(1);
  end

  // ASSERTIONS
  a_load_slot :
  assert property (@(posedge clk) disable iff (!rst_ni) load_i |-> int'(load_slot_i) < int'(Slots))
  else $error("hx_lvl_bank: parent loaded beyond the bank's slots");

  a_load_or_win :
  assert property (@(posedge clk) disable iff (!rst_ni) !(load_i && win_i))
  else $error("hx_lvl_bank: load and win in one cycle");

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_ni) win_i |-> $onehot(win_hot))
  else $error("hx_lvl_bank: comparison matrix has no single winner");

  // With priors a later child can beat the one that just won, but never a contender of its pick.
  logic win_least;

  always_comb begin
    win_least = 1'b1;
    for (int b = 0; b < int'(Slots); b++) begin
      if (cur_q[b].valid && cand_before(cur_q[b], win_cur, b < int'(win_slot))) begin
        win_least = 1'b0;
      end
    end
  end

  a_least_contender :
  assert property (@(posedge clk) disable iff (!rst_ni) win_i |-> win_least)
  else $error("hx_lvl_bank: survivor is not the least contender of its pick");

  a_win_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) win_i |-> win_cur.valid)
  else $error("hx_lvl_bank: winner has no contender");

endmodule
