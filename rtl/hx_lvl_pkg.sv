// Types and helpers shared by the level engine, its K controller and the tree.
package hx_lvl_pkg;

  import hx_pkg::*;

  // SIZES
  localparam int unsigned SlotIdxWidth = $clog2(MaxK);  // parent slot and record index
  localparam int unsigned CountWidth = $clog2(MaxK + 1);  // 0 to 16 records
  localparam int unsigned MaxMult = 31;  // largest odd symbol value
  localparam int unsigned RrWidth = RWidth - 1;  // diagonal, negative values cut to zero
  localparam int unsigned MultWidth = RrWidth + 5;  // rr times 1 to 31
  localparam int unsigned DistWidth = MultWidth + 2;  // z - rr * s
  localparam int unsigned SquareIn = 16;  // |d| below 2^16 keeps the increment below 2^24
  localparam int unsigned SqWidth = 2 * SquareIn + 1;  // d^2 + 2^7, units of 2^-22
  localparam int unsigned StepWidth = 2 * RrWidth + 3;  // 8 rr^2
  localparam int unsigned DiffWidth = StepWidth + 1;  // first difference of a side's square
  localparam logic [SqWidth:0] SqBig = (SqWidth + 1)'(2 ** 32 + 128);  // d^2 = 2^32, biased
  localparam int unsigned NextWidth = 25;  // unsaturated next-level residual
  localparam int unsigned RealRWidth = RWidth + 1;  // real R entry, -Im included
  localparam int unsigned FreeWidth = 3;  // bank-free count, 7 also unknown
  localparam int unsigned ChildWidth = 10;  // K_in times P, up to 512
  localparam int unsigned Symbols = 2 ** SymWidth;  // symbol indices of the largest PAM size
  localparam int unsigned PenWidth = PedWidth + 3;  // five weights before saturation
  localparam int unsigned PenSqWidth = SqWidth + 1;  // biased square plus penalty times 2^8

  localparam hx_ped_t PedMax = '1;
  localparam logic [FreeWidth-1:0] FreeUnknown = '1;
  localparam logic [FreeWidth-1:0] StartLead = 3'd3;  // start when next bank is free within

  typedef logic [SlotIdxWidth-1:0] hx_sidx_t;
  typedef logic [CountWidth-1:0] hx_cnt_t;
  typedef logic signed [RealRWidth-1:0] hx_rr_t;
  typedef logic signed [NextWidth-1:0] hx_next_t;
  typedef logic [FreeWidth-1:0] hx_free_t;
  typedef hx_res_t [MaxLevels-1:0] hx_resv_t;
  typedef hx_ped_t [Symbols-1:0] hx_pen_t;  // penalty of each symbol index of one level

  // PER-SLOT LEVEL PARAMETERS
  typedef struct packed {
    logic [3:0] streams;
    logic [2:0] member;  // member whose level this position works on
    logic [3:0] level;  // real level j, counted from the bottom
    logic first;  // member's root level
    logic [3:0] base;  // member's first engine position
    logic [5:0] pam;  // PAM size P
    logic [RrWidth-1:0] rr;  // R(j,j), zero when negative
    logic [MaxMult:1][MultWidth-1:0] mult;  // rr * k
    logic [StepWidth-1:0] step;  // 8 rr^2
    hx_rr_t rnext;  // R(j-1,j)
    hx_rr_t [MaxLevels-1:1] rcol;  // R(j-d,j) for d = 1 .. j, zero beyond
    hx_kpol_e k_policy;
    hx_k_t k_fixed;
    hx_k_t chan_k;
    hx_k_t k_gamma_low;
    hx_k_t k_gamma_mid;
    hx_k_t k_gamma_high;
    logic sic_en;
    hx_ped_t ltv;
    hx_ped_t htv;
  } hx_lvl_slot_t;

  // BANK ENTRIES
  typedef struct packed {
    logic live;
    hx_ped_t ped;
    hx_sym_t [MaxLevels-1:0] path;
    hx_resv_t res;
  } hx_parent_t;

  // The path is the top field, so that an engine can keep the low positions alone.
  typedef struct packed {
    hx_sym_t [MaxLevels-1:0] path;
    hx_ped_t [MaxStreams-1:0] pass_ped;
    logic [MaxStreams-1:0] pass_live;
  } hx_pass_t;

  // EMITTED RECORD CONTROL
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic live;
    logic through;
    logic passenger;  // a passenger sits at this record index
    hx_slot_t slot;
    hx_bnd_t bnd;
  } hx_out_ctl_t;

  // CONTENDERS AND SIDES
  typedef struct packed {
    logic valid;
    hx_ped_t ped;
    hx_sym_t sym;
    hx_next_t next;  // next-level residual, unsaturated
  } hx_cand_t;

  typedef struct packed {
    logic exists;
    logic big;  // |d| has reached 2^16, the increment is saturated
    hx_ped_t ped;
    logic [SqWidth-1:0] square;  // d^2 + 2^7 of the head, while not big
    logic [DiffWidth-1:0] diff;  // the square's step to the following symbol
    logic [DiffWidth-1:0] ahead;  // that step plus the following symbol's penalty times 2^8
    hx_sym_t sym;
    hx_next_t next;
  } hx_side_t;

  // everything a loaded parent slot starts with
  typedef struct packed {
    hx_ped_t  base;  // the parent's PED
    hx_cand_t cur;
    hx_cand_t nxt;
    hx_side_t up;
    hx_side_t down;
  } hx_slot_load_t;

  // HELPERS
  // Helpers take whole contenders and sides and read only the fields they need.
  // verilator lint_off UNUSEDSIGNAL
  function automatic hx_ped_t side_ped(input hx_side_t side);
    return side.ped;
  endfunction

  // parent PED plus the rounded increment of a biased square, saturated
  function automatic hx_ped_t child_ped(input hx_ped_t base, input logic big,
                                        input logic [SqWidth:0] square);
    logic [PedWidth:0] sum;
    sum = {1'b0, base} + (PedWidth + 1)'(square >> 8);
    if (big || square >= SqBig || sum >= (PedWidth + 1)'(PedMax)) begin
      return PedMax;
    end
    return sum[PedWidth-1:0];
  endfunction

  function automatic hx_cand_t side_cand(input hx_side_t side);
    hx_cand_t cand;
    cand.valid = side.exists;
    cand.ped   = side_ped(side);
    cand.sym   = side.sym;
    cand.next  = side.next;
    return cand;
  endfunction

  // the up side wins only on a strictly lower PED
  function automatic logic pick_up(input hx_side_t up, input hx_side_t down);
    return up.exists && (!down.exists || side_ped(up) < side_ped(down));
  endfunction

  // one step outward along a side
  function automatic hx_side_t side_step(input hx_side_t side, input logic up, input hx_ped_t base,
                                         input logic [StepWidth-1:0] step, input hx_rr_t rnext,
                                         input logic [5:0] pam, input hx_pen_t penalty);
    hx_side_t next;
    hx_ped_t beyond;
    logic [DiffWidth:0] square_wide;
    logic [DiffWidth:0] total_wide;
    logic [DiffWidth:0] diff_wide;
    logic [DiffWidth+1:0] ahead_wide;
    logic total_big;
    hx_next_t twice_r;

    square_wide = (DiffWidth + 1)'(side.square) + (DiffWidth + 1)'(side.diff);
    total_wide  = (DiffWidth + 1)'(side.square) + (DiffWidth + 1)'(side.ahead);
    diff_wide   = (DiffWidth + 1)'(side.diff) + (DiffWidth + 1)'(step);
    twice_r     = NextWidth'(rnext) <<< 1;

    // The new head's own penalty is already in its ahead sum. The lookup for the symbol past it
    // runs beside the side choice, from the old head's symbol.
    beyond      = up ? penalty[side.sym+hx_sym_t'(2)] : penalty[side.sym-hx_sym_t'(2)];
    ahead_wide  = (DiffWidth + 2)'(diff_wide) + ((DiffWidth + 2)'(beyond) << 8);

    // The penalty has no bits below 2^8, so the shift of the total is the increment plus it.
    total_big   = side.big || (total_wide >= (DiffWidth + 1)'(SqBig));
    next.big    = side.big || (square_wide >= (DiffWidth + 1)'(SqBig));
    next.square = square_wide[SqWidth-1:0];
    next.ped    = child_ped(base, total_big, total_wide[SqWidth:0]);
    next.diff   = diff_wide[DiffWidth] ? '1 : diff_wide[DiffWidth-1:0];
    next.ahead  = (ahead_wide[DiffWidth+1:DiffWidth] != '0) ? '1 : ahead_wide[DiffWidth-1:0];
    if (up) begin
      next.sym = side.sym + 1'b1;
      next.exists = side.exists && ({1'b0, side.sym} + 6'd1 < pam);
      next.next = side.next - twice_r;
    end else begin
      next.sym = side.sym - 1'b1;
      next.exists = side.exists && (side.sym != '0);
      next.next = side.next + twice_r;
    end
    return next;
  endfunction

  // order of two contenders; on equal keys the caller's lower slot goes first
  function automatic logic cand_before(input hx_cand_t first, input hx_cand_t second,
                                       input logic first_lower);
    if (first.valid != second.valid) begin
      return first.valid;
    end
    if (first.ped != second.ped) begin
      return first.ped < second.ped;
    end
    return first_lower;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Binary-reflected label of a symbol index, bit k counted from the least significant.
  function automatic logic [SymWidth-1:0] gray_label(input hx_sym_t sym);
    return sym ^ (sym >> 1);
  endfunction

  // Weights and signs ordered from the label's least significant bit, zero above the level's bits.
  // penalty of one symbol: the weights of the label bits that disagree with their signs
  function automatic hx_ped_t symbol_penalty(input hx_prior_lvl_t prior, input hx_sym_t sym);
    logic [SymWidth-1:0] label;
    logic [PenWidth-1:0] sum;
    label = gray_label(sym);
    sum   = '0;
    for (int k = 0; k < int'(MaxLevelBits); k++) begin
      if (label[k] != prior.neg[k]) begin
        sum = sum + PenWidth'(prior.weight[k]);
      end
    end
    return (sum >= PenWidth'(PedMax)) ? PedMax : sum[PedWidth-1:0];
  endfunction

  localparam hx_next_t ResMaxWide = hx_next_t'(2 ** (ResWidth - 1) - 1);
  localparam hx_next_t ResMinWide = -hx_next_t'(2 ** (ResWidth - 1));

  function automatic hx_res_t sat_res(input hx_next_t value);
    if (value > ResMaxWide) begin
      return hx_res_t'(ResMaxWide);
    end
    if (value < ResMinWide) begin
      return hx_res_t'(ResMinWide);
    end
    return value[ResWidth-1:0];
  endfunction

  function automatic hx_k_t clamp_k(input hx_k_t k);
    if (k == '0) begin
      return hx_k_t'(1);
    end
    if (k > hx_k_t'(MaxK)) begin
      return hx_k_t'(MaxK);
    end
    return k;
  endfunction

endpackage
