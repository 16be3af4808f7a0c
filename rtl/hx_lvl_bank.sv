// Contenders, zigzag sides and comparison matrix of one parent bank.
module hx_lvl_bank
  import hx_pkg::*;
  import hx_lvl_pkg::*;
(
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
    output hx_sidx_t                      win_slot_o,
    output hx_cand_t                      win_cand_o,
    output logic                          win_more_o,   // the winner has another child
    output hx_cnt_t                       sic_count_o   // first children with the best symbol
);

  localparam int unsigned Symbols = 2 ** SymWidth;

  hx_cand_t cur_q[MaxK];
  hx_cand_t nxt_q[MaxK];
  hx_side_t up_q[MaxK];
  hx_side_t down_q[MaxK];
  hx_ped_t base_q[MaxK];
  logic [MaxK-1:0] before_q[MaxK];  // before_q[a][b]: slot a leaves ahead of slot b
  hx_cnt_t hist_q[Symbols];
  // Only the best first child's PED and symbol are compared.
  // verilator lint_off UNUSEDSIGNAL
  hx_cand_t best_q;
  // verilator lint_on UNUSEDSIGNAL

  // WINNER
  logic [MaxK-1:0] win_hot;
  hx_sidx_t win_slot;

  always_comb begin
    win_slot = '0;
    for (int a = 0; a < int'(MaxK); a++) begin
      logic row;
      row = 1'b1;
      for (int b = 0; b < int'(MaxK); b++) begin
        if (b != a) begin
          row = row & before_q[a][b];
        end
      end
      win_hot[a] = row;
      if (row) begin
        win_slot = win_slot | hx_sidx_t'(a);
      end
    end
  end

  assign win_slot_o = win_slot;
  assign win_cand_o = cur_q[win_slot];
  assign win_more_o = nxt_q[win_slot].valid;

  // REFILL OF THE WINNING SLOT
  hx_cand_t refill_cand;
  hx_cand_t refill_nxt;
  hx_side_t refill_up;
  hx_side_t refill_down;
  logic take_up;

  assign take_up = pick_up(up_q[win_slot], down_q[win_slot]);

  always_comb begin
    refill_cand = nxt_q[win_slot];
    refill_up   = up_q[win_slot];
    refill_down = down_q[win_slot];
    if (take_up) begin
      refill_nxt = side_cand(up_q[win_slot]);
      refill_up  = side_step(up_q[win_slot], 1'b1, base_q[win_slot], step_i, rnext_i, pam_i);
    end else begin
      refill_nxt = side_cand(down_q[win_slot]);
      if (down_q[win_slot].exists) begin
        refill_down = side_step(down_q[win_slot], 1'b0, base_q[win_slot], step_i, rnext_i, pam_i);
      end
    end
    if (!refill_i) begin
      refill_cand.valid = 1'b0;
    end
  end

  // MATRIX ROW OF THE CHANGED SLOT
  hx_sidx_t change_slot;
  hx_cand_t change_cand;
  logic [MaxK-1:0] change_before;

  assign change_slot = load_i ? load_slot_i : win_slot;
  assign change_cand = load_i ? load_data_i.cur : refill_cand;

  // slots above a loading slot are empty until they load themselves
  always_comb begin
    for (int b = 0; b < int'(MaxK); b++) begin
      if (load_i && b > int'(load_slot_i)) begin
        change_before[b] = 1'b1;
      end else begin
        change_before[b] = cand_before(change_cand, cur_q[b], int'(change_slot) < b);
      end
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < int'(MaxK); a++) begin
        cur_q[a].valid <= 1'b0;
        before_q[a]    <= '0;
      end
    end else if (load_i || win_i) begin
      if (load_i && load_slot_i == '0) begin
        for (int a = 1; a < int'(MaxK); a++) begin
          cur_q[a].valid <= 1'b0;
        end
      end
      cur_q[change_slot] <= change_cand;
      for (int b = 0; b < int'(MaxK); b++) begin
        if (b != int'(change_slot)) begin
          before_q[change_slot][b] <= change_before[b];
          before_q[b][change_slot] <= !change_before[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_i) begin
      base_q[load_slot_i] <= load_data_i.base;
      nxt_q[load_slot_i]  <= load_data_i.nxt;
      up_q[load_slot_i]   <= load_data_i.up;
      down_q[load_slot_i] <= load_data_i.down;
    end else if (win_i && refill_i) begin
      nxt_q[win_slot]  <= refill_nxt;
      up_q[win_slot]   <= refill_up;
      down_q[win_slot] <= refill_down;
    end
  end

  // FIRST-CHILD AGREEMENT FOR SIC
  logic load_best;

  assign load_best = (load_slot_i == '0) || (load_data_i.cur.ped < best_q.ped);

  always_ff @(posedge clk) begin
    if (load_i) begin
      for (int s = 0; s < int'(Symbols); s++) begin
        if (load_slot_i == '0) begin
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

  // ASSERTIONS
  a_load_or_win :
  assert property (@(posedge clk) disable iff (!rst_ni) !(load_i && win_i))
  else $error("hx_lvl_bank: load and win in one cycle");

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_ni) win_i |-> $onehot(win_hot))
  else $error("hx_lvl_bank: comparison matrix has no single winner");

  a_win_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) win_i |-> cur_q[win_slot].valid)
  else $error("hx_lvl_bank: winner has no contender");

endmodule
