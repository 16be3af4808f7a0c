// First-child pipeline of a level engine: slicer, squares and slot start values.
module hx_lvl_fc
  import hx_pkg::*;
  import hx_lvl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_ni,
    input  logic          valid_i,  // a parent at the slicer
    input  hx_res_t       res_i,    // the parent's level residual
    input  hx_ped_t       ped_i,    // the parent's PED
    // The pipeline reads the slicer, step and residual fields of the slot record.
    // verilator lint_off UNUSEDSIGNAL
    input  hx_lvl_slot_t  param_i,
    // verilator lint_on UNUSEDSIGNAL
    input  hx_res_t       next_i,   // the parent's next-level residual, two cycles after valid_i
    input  hx_prior_lvl_t prior_i,  // the level's weights, a cycle after valid_i
    output hx_slot_load_t load_o    // two cycles after valid_i
);

  localparam int unsigned GridSize = MaxMult + 1;  // odd values -31 to 31
  localparam int unsigned Midpoints = GridSize - 1;
  localparam int unsigned Reach = 5;  // the first child and two symbols on each side
  localparam int unsigned Beyond = 2;  // symbols a cycle's step looks past each side head
  localparam int unsigned NextLowWidth = 12;  // low half of a next-level residual

  typedef logic signed [DistWidth-1:0] dist_t;

  // SLICER
  logic [Midpoints-1:0] above;
  logic [5:0] offset;  // grid index of the constellation's lowest point
  logic [5:0] top;  // index of its highest midpoint
  logic [SymWidth-1:0] sym_flip;
  logic [SymWidth-1:0] sym_mask;
  logic [Midpoints-1:0] force_above;
  logic [Midpoints-1:0] force_below;
  logic [Midpoints-1:0] clamped;
  logic [GridSize-1:0] grid_hot;
  logic [4:0] grid0;
  hx_sym_t sym0;
  dist_t distance[GridSize];

  // midpoint g sits at rr * (2g - 30)
  always_comb begin
    for (int g = 0; g < int'(Midpoints); g++) begin
      dist_t point;
      if (g > 15) begin
        point = DistWidth'(param_i.mult[2*g-30]);
      end else if (g < 15) begin
        point = -DistWidth'(param_i.mult[30-2*g]);
      end else begin
        point = '0;
      end
      above[g] = DistWidth'(res_i) > point;
    end
  end

  // slot constants of the PAM size
  assign offset   = 6'd16 - (param_i.pam >> 1);
  assign top      = 6'd15 + (param_i.pam >> 1);
  assign sym_flip = SymWidth'(6'd16 ^ (param_i.pam >> 1));
  assign sym_mask = SymWidth'(param_i.pam - 6'd1);

  always_comb begin
    for (int g = 0; g < int'(Midpoints); g++) begin
      force_above[g] = 6'(g) < offset;
      force_below[g] = 6'(g) >= top;
    end
  end

  // The midpoints outside the constellation are forced, so that the edge of the
  // thermometer code is already the clamped grid index of s0.
  assign clamped = force_above | (above & ~force_below);

  always_comb begin
    for (int k = 0; k < int'(GridSize); k++) begin
      grid_hot[k] = (k == 0 || clamped[k-1]) && (k == int'(Midpoints) || !clamped[k]);
    end
  end

  always_comb begin
    grid0 = '0;
    for (int k = 0; k < int'(GridSize); k++) begin
      if (grid_hot[k]) begin
        grid0 = grid0 | 5'(k);
      end
    end
  end

  // s0 is grid0 - offset, and the constellation is centred on a grid of 32, so the
  // subtraction modulo P is an inversion of two bits.
  assign sym0 = (grid0 ^ sym_flip) & sym_mask;

  // subtractor bank over the 32 odd values, grid index k holds 2k - 31
  always_comb begin
    for (int k = 0; k < int'(GridSize); k++) begin
      if (k >= 16) begin
        distance[k] = DistWidth'(res_i) - DistWidth'(param_i.mult[2*k-31]);
      end else begin
        distance[k] = DistWidth'(res_i) + DistWidth'(param_i.mult[31-2*k]);
      end
    end
  end

  // distances of s0 - 4, s0 - 2, s0, s0 + 2 and s0 + 4, with their existence
  dist_t near[Reach];
  logic [Reach-1:0] near_exists;

  // selected by the one-hot grid index, zero beyond the grid
  always_comb begin
    for (int n = 0; n < int'(Reach); n++) begin
      near[n] = '0;
      for (int k = 0; k < int'(GridSize); k++) begin
        if (k + n >= 2 && k + n < int'(GridSize) + 2) begin
          near[n] = near[n] | ({DistWidth{grid_hot[k]}} & distance[k+n-2]);
        end
      end
    end
  end

  // s0 - 2 and s0 - 1 exist above the first two midpoints of the constellation,
  // s0 + 1 and s0 + 2 below its last two
  always_comb begin
    near_exists = '0;
    near_exists[2] = 1'b1;
    for (int g = 0; g < int'(Midpoints); g++) begin
      if (6'(g) == offset + 6'd1) begin
        near_exists[0] = clamped[g];
      end
      if (6'(g) == offset) begin
        near_exists[1] = clamped[g];
      end
      if (6'(g) == top - 6'd1) begin
        near_exists[3] = !clamped[g];
      end
      if (6'(g) == top - 6'd2) begin
        near_exists[4] = !clamped[g];
      end
    end
  end

  logic f1_valid_q;
  dist_t near_q[Reach];
  logic [Reach-1:0] near_exists_q;
  hx_sym_t sym0_q;
  hx_ped_t ped_f1_q;
  logic [5:0] pam_f1_q;
  hx_rr_t rnext_f1_q;
  logic [StepWidth-1:0] step_f1_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      near_q        <= near;
      near_exists_q <= near_exists;
      sym0_q        <= sym0;
      ped_f1_q      <= ped_i;
      pam_f1_q      <= param_i.pam;
      rnext_f1_q    <= param_i.rnext;
      step_f1_q     <= param_i.step;
    end
  end

  // SQUARES
  // Each square carries the rounding bias 2^7, which the multiplier adds for free.
  typedef struct packed {
    logic big;  // |d| of 2^16 or more
    logic [SqWidth-1:0] square;
  } square_t;

  function automatic square_t square_of(input dist_t dist_in);
    square_t result;
    logic [DistWidth-1:0] magnitude;
    magnitude = dist_in[DistWidth-1] ? DistWidth'(-dist_in) : DistWidth'(dist_in);
    result.big = magnitude >= DistWidth'(2 ** SquareIn);
    result.square = SqWidth'(magnitude[SquareIn-1:0] * magnitude[SquareIn-1:0]) + SqWidth'(128);
    return result;
  endfunction

  // symbol values of s0 - 4 to s0 + 4, whose products with R(j-1,j) are registered
  // apart, so that each next-level residual of a slot takes one subtraction
  logic signed [SymWidth+1:0] value0;
  logic signed [SymWidth+1:0] value  [Reach];

  assign value0 = (SymWidth + 2)'({sym0_q, 1'b0}) - (SymWidth + 2)'(pam_f1_q - 6'd1);

  always_comb begin
    for (int n = 0; n < int'(Reach); n++) begin
      value[n] = value0 + (SymWidth + 2)'(2 * n - 4);
    end
  end

  // penalties of the symbols from s0 - 6 to s0 + 6, beside the squares
  hx_ped_t near_penalty[Reach+2];

  always_comb begin
    for (int n = 0; n < int'(Reach) + 2; n++) begin
      near_penalty[n] = symbol_penalty(prior_i, sym0_q + hx_sym_t'(n) - hx_sym_t'(3));
    end
  end

  square_t square[Reach];

  always_comb begin
    for (int n = 0; n < int'(Reach); n++) begin
      square[n] = square_of(near_q[n]);
    end
  end

  square_t square_q[Reach];
  logic [PenSqWidth-1:0] total_q[Reach];  // biased square plus the penalty times 2^8
  logic [DiffWidth-1:0] reach_q[2*Beyond];  // 8 rr^2 plus the penalty times 2^8, s0 -6 to s0 + 6
  hx_next_t prod_q[Reach];
  logic [Reach-1:0] exists_f2_q;
  hx_sym_t sym0_f2_q;
  hx_ped_t ped_f2_q;
  logic [StepWidth-1:0] step_f2_q;

  always_ff @(posedge clk) begin
    if (f1_valid_q) begin
      for (int n = 0; n < int'(Reach); n++) begin
        square_q[n] <= square[n];
        total_q[n]  <= PenSqWidth'(square[n].square) + (PenSqWidth'(near_penalty[n+1]) << 8);
        prod_q[n]   <= NextWidth'(rnext_f1_q * value[n]);
      end
      reach_q[0]  <= DiffWidth'(step_f1_q) + (DiffWidth'(near_penalty[0]) << 8);
      reach_q[1]  <= DiffWidth'(step_f1_q) + (DiffWidth'(near_penalty[1]) << 8);
      reach_q[2]  <= DiffWidth'(step_f1_q) + (DiffWidth'(near_penalty[5]) << 8);
      reach_q[3]  <= DiffWidth'(step_f1_q) + (DiffWidth'(near_penalty[6]) << 8);
      exists_f2_q <= near_exists_q;
      sym0_f2_q   <= sym0_q;
      ped_f2_q    <= ped_f1_q;
      step_f2_q   <= step_f1_q;
    end
  end

  // SLOT START VALUES
  // side head at offset n from the first child, with the square step to the one beyond it
  function automatic hx_side_t side_at(input logic [2:0] n, input logic [2:0] inner,
                                       input logic [DiffWidth-1:0] reach, input hx_next_t next);
    hx_side_t side;
    logic [DiffWidth:0] ahead_wide;
    ahead_wide = (DiffWidth + 1)'(square_q[n].square) - (DiffWidth + 1)'(square_q[inner].square)
                 + (DiffWidth + 1)'(reach);
    side.exists = exists_f2_q[n];
    side.big = square_q[n].big;
    side.square = square_q[n].square;
    side.ped = child_ped(ped_f2_q, square_q[n].big, total_q[n]);
    side.diff = square_q[n].big ? '0
              : DiffWidth'(square_q[n].square) - DiffWidth'(square_q[inner].square)
                + DiffWidth'(step_f2_q);
    side.ahead = square_q[n].big ? '0 : ahead_wide[DiffWidth] ? '1 : ahead_wide[DiffWidth-1:0];
    side.sym = sym0_f2_q + hx_sym_t'(n) - hx_sym_t'(2);
    side.next = next;
    return side;
  endfunction

  hx_next_t child_next [Reach];
  hx_cand_t cur;
  hx_side_t up_head;
  hx_side_t up_after;
  hx_side_t down_head;
  hx_side_t down_after;

  // The parent's next-level residual arrives late in the cycle, so each difference is a carry
  // select of two halves, with the high half formed for both carries out of the low.
  always_comb begin
    for (int n = 0; n < int'(Reach); n++) begin
      hx_next_t next_wide;
      hx_next_t addend;
      logic [NextLowWidth:0] low;
      logic [NextWidth-NextLowWidth-1:0] high;
      logic [NextWidth-NextLowWidth-1:0] high_carried;
      next_wide = NextWidth'(next_i);
      addend = ~prod_q[n];
      low = {1'b0, next_wide[NextLowWidth-1:0]} + {1'b0, addend[NextLowWidth-1:0]}
            + (NextLowWidth + 1)'(1);
      high = next_wide[NextWidth-1:NextLowWidth] + addend[NextWidth-1:NextLowWidth];
      high_carried = next_wide[NextWidth-1:NextLowWidth] + addend[NextWidth-1:NextLowWidth]
                     + (NextWidth - NextLowWidth)'(1);
      child_next[n] = {low[NextLowWidth] ? high_carried : high, low[NextLowWidth-1:0]};
    end
  end

  always_comb begin
    cur.valid = 1'b1;
    cur.ped = child_ped(ped_f2_q, square_q[2].big, total_q[2]);
    cur.sym = sym0_f2_q;
    cur.next = child_next[2];
    up_head = side_at(3, 2, reach_q[2], child_next[3]);
    up_after = side_at(4, 3, reach_q[3], child_next[4]);
    down_head = side_at(1, 2, reach_q[1], child_next[1]);
    down_after = side_at(0, 1, reach_q[0], child_next[0]);
  end

  // The two heads share the parent PED, so the side that steps on is chosen by their
  // increments with penalties, which keeps the PED adders off its select. The up head is lower
  // when its own PED does not saturate and its increment is below the down head's.
  logic [PedWidth:0] up_increment;
  logic [PedWidth:0] down_increment;
  logic up_saturates;
  logic down_saturates;
  logic take_up;

  assign up_increment = (PedWidth + 1)'(total_q[3] >> 8);
  assign down_increment = (PedWidth + 1)'(total_q[1] >> 8);
  assign up_saturates = square_q[3].big || total_q[3] >= SqBig || up_increment >= {1'b0, ~ped_f2_q};
  assign down_saturates = square_q[1].big || total_q[1] >= SqBig;
  assign take_up = up_head.exists
                   && (!down_head.exists
                       || (!up_saturates && (down_saturates || up_increment < down_increment)));

  // the lookahead contender comes from the better side, which then steps on
  always_comb begin
    load_o.base = ped_f2_q;
    load_o.cur  = cur;
    load_o.up   = up_head;
    load_o.down = down_head;
    if (take_up) begin
      load_o.nxt = side_cand(up_head);
      load_o.up  = up_after;
    end else begin
      load_o.nxt = side_cand(down_head);
      if (down_head.exists) begin
        load_o.down = down_after;
      end
    end
  end

  // ASSERTIONS
  // The forced midpoints rely on a PAM size of 2 to 32 and on midpoints that rise with g.
  a_pam_size :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i |-> $onehot(
      param_i.pam[5:1]
  ) && !param_i.pam[0])
  else $error("hx_lvl_fc: a parent arrived with no PAM size of 2 to 32");

  a_grid_hot :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_i |-> $onehot(grid_hot))
  else $error("hx_lvl_fc: the slicer's grid index is not one-hot");

  logic take_up_by_ped;

  assign take_up_by_ped = pick_up(up_head, down_head);

  a_take_up :
  assert property (@(posedge clk) disable iff (!rst_ni) $past(
      f1_valid_q
  ) |-> take_up == take_up_by_ped)
  else $error("hx_lvl_fc: lookahead side differs from the PED comparison");

endmodule
