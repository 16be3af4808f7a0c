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
    output hx_slot_load_t load_o    // two cycles after valid_i
);

  localparam int unsigned GridSize = MaxMult + 1;  // odd values -31 to 31
  localparam int unsigned Midpoints = GridSize - 1;
  localparam int unsigned SquareIn = SqWidth / 2;

  // SLICER
  logic signed [ResWidth:0] res_round;
  logic signed [RoundWidth-1:0] zr;
  logic [Midpoints-1:0] above;
  logic [5:0] thermo;
  logic [5:0] offset;
  logic [5:0] index_wide;
  hx_sym_t sym0;
  logic [4:0] grid0;
  logic signed [DistWidth-1:0] distance[GridSize];

  assign res_round = (ResWidth + 1)'(res_i) + (ResWidth + 1)'(8);
  assign zr = RoundWidth'(res_round >>> 4);

  // midpoint g sits at rr * (2g - 30)
  always_comb begin
    for (int g = 0; g < int'(Midpoints); g++) begin
      logic signed [MultWidth+1:0] point;
      if (g > 15) begin
        point = (MultWidth + 2)'(param_i.mult[2*g-30]);
      end else if (g < 15) begin
        point = -(MultWidth + 2)'(param_i.mult[30-2*g]);
      end else begin
        point = '0;
      end
      above[g] = (MultWidth + 2)'(zr) > point;
    end
  end

  // the comparisons form a thermometer code; its edge gives the grid index
  always_comb begin
    thermo = '0;
    for (int g = 0; g < int'(Midpoints); g++) begin
      if (above[g] && (g == int'(Midpoints) - 1 || !above[g+1])) begin
        thermo = thermo | 6'(g + 1);
      end
    end
  end

  assign offset = 6'd16 - (param_i.pam >> 1);
  always_comb begin
    if (thermo <= offset) begin
      index_wide = '0;
    end else if (thermo - offset > param_i.pam - 6'd1) begin
      index_wide = param_i.pam - 6'd1;
    end else begin
      index_wide = thermo - offset;
    end
  end
  assign sym0  = index_wide[SymWidth-1:0];
  assign grid0 = 5'(index_wide + offset);

  // subtractor bank over the 32 odd values, grid index k holds 2k - 31
  always_comb begin
    for (int k = 0; k < int'(GridSize); k++) begin
      if (k >= 16) begin
        distance[k] = DistWidth'(zr) - DistWidth'(param_i.mult[2*k-31]);
      end else begin
        distance[k] = DistWidth'(zr) + DistWidth'(param_i.mult[31-2*k]);
      end
    end
  end

  logic f1_valid_q;
  logic signed [DistWidth-1:0] d0_q;
  logic signed [DistWidth-1:0] dup_q;
  logic signed [DistWidth-1:0] ddown_q;
  logic up_exists_q;
  logic down_exists_q;
  hx_sym_t sym0_q;
  hx_ped_t ped_f1_q;
  logic [5:0] pam_f1_q;
  hx_rr_t rnext_f1_q;
  logic [DiffWidth-1:0] step_f1_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      d0_q          <= distance[grid0];
      dup_q         <= (grid0 == 5'd31) ? '0 : distance[grid0+5'd1];
      ddown_q       <= (grid0 == 5'd0) ? '0 : distance[grid0-5'd1];
      up_exists_q   <= 6'(sym0) < param_i.pam - 6'd1;
      down_exists_q <= sym0 != '0;
      sym0_q        <= sym0;
      ped_f1_q      <= ped_i;
      pam_f1_q      <= param_i.pam;
      rnext_f1_q    <= param_i.rnext;
      step_f1_q     <= param_i.step;
    end
  end

  // SQUARES
  function automatic logic [SqWidth:0] square(input logic signed [DistWidth-1:0] dist_in);
    logic [DistWidth-1:0] magnitude;
    magnitude = dist_in[DistWidth-1] ? DistWidth'(-dist_in) : DistWidth'(dist_in);
    if (magnitude >= DistWidth'(2 ** SquareIn)) begin
      return {1'b1, SqWidth'(0)};
    end
    return {1'b0, SqWidth'(magnitude[SquareIn-1:0] * magnitude[SquareIn-1:0])};
  endfunction

  logic signed [SymWidth+1:0] value0;
  assign value0 = (SymWidth + 2)'({sym0_q, 1'b0}) - (SymWidth + 2)'(pam_f1_q - 6'd1);

  logic [SqWidth:0] inc0_q;  // {saturated, square}
  logic [SqWidth:0] incup_q;
  logic [SqWidth:0] incdown_q;
  hx_next_t prod0_q;
  logic up_exists_f2_q;
  logic down_exists_f2_q;
  hx_sym_t sym0_f2_q;
  hx_ped_t ped_f2_q;
  logic [5:0] pam_f2_q;
  hx_rr_t rnext_f2_q;
  logic [DiffWidth-1:0] step_f2_q;

  always_ff @(posedge clk) begin
    if (f1_valid_q) begin
      inc0_q           <= square(d0_q);
      incup_q          <= square(dup_q);
      incdown_q        <= square(ddown_q);
      prod0_q          <= NextWidth'(rnext_f1_q * value0);
      up_exists_f2_q   <= up_exists_q;
      down_exists_f2_q <= down_exists_q;
      sym0_f2_q        <= sym0_q;
      ped_f2_q         <= ped_f1_q;
      pam_f2_q         <= pam_f1_q;
      rnext_f2_q       <= rnext_f1_q;
      step_f2_q        <= step_f1_q;
    end
  end

  // SLOT START VALUES
  // The first child's square is only subtracted, its saturation flag is handled by the caller.
  // verilator lint_off UNUSEDSIGNAL
  function automatic hx_side_t side_head(input logic exists, input logic [SqWidth:0] inc,
                                         input logic [SqWidth:0] inc0, input hx_ped_t ped,
                                         input logic [DiffWidth-1:0] step, input hx_sym_t sym,
                                         input hx_next_t next);
    hx_side_t side;
    logic [PedWidth:0] sum_wide;
    sum_wide = {1'b0, ped} + {1'b0, inc[SqWidth-1:0]};
    side.exists = exists;
    side.big = inc[SqWidth] || (sum_wide >= (PedWidth + 1)'(PedMax));
    side.sum = side.big ? PedMax : sum_wide[PedWidth-1:0];
    side.diff = side.big ? '0 : DiffWidth'(inc[SqWidth-1:0]) - DiffWidth'(inc0[SqWidth-1:0]) + step;
    side.sym = sym;
    side.next = next;
    return side;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  hx_next_t next0;
  hx_next_t twice_r;
  hx_cand_t cur;
  hx_side_t up_head;
  hx_side_t down_head;
  logic [PedWidth:0] ped0_wide;

  assign next0 = NextWidth'(next_i) - prod0_q;
  assign twice_r = NextWidth'(rnext_f2_q) <<< 1;
  assign ped0_wide = {1'b0, ped_f2_q} + {1'b0, inc0_q[SqWidth-1:0]};

  always_comb begin
    cur.valid = 1'b1;
    cur.ped = (inc0_q[SqWidth] || ped0_wide >= (PedWidth + 1)'(PedMax)) ? PedMax
            : ped0_wide[PedWidth-1:0];
    cur.sym = sym0_f2_q;
    cur.next = next0;
    up_head = side_head(up_exists_f2_q, incup_q, inc0_q, ped_f2_q, step_f2_q, sym0_f2_q + 1'b1,
                        next0 - twice_r);
    down_head = side_head(down_exists_f2_q, incdown_q, inc0_q, ped_f2_q, step_f2_q,
                          sym0_f2_q - 1'b1, next0 + twice_r);
  end

  // the lookahead contender comes from the better side, which then steps on
  always_comb begin
    load_o.cur  = cur;
    load_o.up   = up_head;
    load_o.down = down_head;
    if (pick_up(up_head, down_head)) begin
      load_o.nxt = side_cand(up_head);
      load_o.up  = side_step(up_head, 1'b1, step_f2_q, rnext_f2_q, pam_f2_q);
    end else begin
      load_o.nxt = side_cand(down_head);
      if (down_head.exists) begin
        load_o.down = side_step(down_head, 1'b0, step_f2_q, rnext_f2_q, pam_f2_q);
      end
    end
  end

endmodule
