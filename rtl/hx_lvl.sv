// Distributed K-best level engine for one engine position of the tree.
module hx_lvl
  import hx_pkg::*;
  import hx_lvl_pkg::*;
#(
    parameter int unsigned Position = 0
) (
    input  logic            clk,
    // Concurrent assertions sample the reset for disable iff.
    // verilator lint_off SYNCASYNCNET
    input  logic            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic            test_en_i,
    input  hx_bcast_t       bcast_i,
    // records from the previous engine
    input  logic            in_valid_i,
    input  logic            in_first_i,
    input  logic            in_last_i,
    input  hx_rec_t         in_rec_i,
    input  hx_bnd_t         in_bnd_i,
    input  hx_prior_t       in_pri_i,          // valid with the bundle's first record
    // The last position keeps no residual of the record.
    // verilator lint_off UNUSEDSIGNAL
    input  hx_resv_t        in_res_i,          // residuals of the record two cycles earlier
    // verilator lint_on UNUSEDSIGNAL
    input  logic            in_next_valid_i,   // a record arrives in the next cycle
    input  hx_slot_t        in_next_slot_i,    // its slot
    output hx_free_t        in_free_o,
    // records to the next engine
    output logic            out_valid_o,
    output logic            out_first_o,
    output logic            out_last_o,
    output hx_rec_t         out_rec_o,
    output hx_bnd_t         out_bnd_o,
    output hx_prior_t       out_pri_o,         // valid with the bundle's first record
    output hx_resv_t        out_res_o,         // residuals of the record two cycles earlier
    output logic            out_next_valid_o,
    output hx_slot_t        out_next_slot_o,
    input  hx_free_t        out_free_i,
    // statistics
    output logic      [1:0] stat_nodes_o,
    output logic            stat_decision_o,
    output hx_cnt_t         stat_k_o
);

  localparam int unsigned NextPosition = Position + 1;
  localparam int unsigned PassWidth = $bits(hx_pass_t) - (MaxLevels - Position) * SymWidth;
  localparam int unsigned DoneResWidth = NextPosition * ResWidth;  // this level and those above
  localparam int unsigned ParentWidth = $bits(hx_parent_t) - DoneResWidth;
  localparam int unsigned BankSlots = (Position == 0) ? 1 : MaxK;  // a root bundle has one parent
  localparam int unsigned BankWords = (Position == 0) ? 1 : MaxK;  // and no other record
  localparam int unsigned ArrayAddrWidth = $clog2(2 * BankWords);

  typedef struct packed {  // bundle facts kept per bank from its first record
    hx_slot_t slot;
    hx_bnd_t bnd;
    logic through;  // pass-through bundle
    hx_cnt_t count;  // records loaded, the passenger count
    hx_cnt_t kin;  // parents loaded
  } bank_info_t;

  // SLOT PARAMETERS
  hx_slot_t load_slot_q;
  hx_slot_t emit_slot;
  hx_slot_t update_slot;
  hx_lvl_slot_t load_param;
  hx_lvl_slot_t emit_param;
  // Each read port of the slot table serves one stage, which uses part of the record.
  // verilator lint_off UNUSEDSIGNAL
  hx_lvl_slot_t update_param;
  // verilator lint_on UNUSEDSIGNAL

  hx_lvl_param #(
      .Position(Position)
  ) u_param (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .bcast_i      (bcast_i),
      .load_slot_i  (load_slot_q),
      .load_o       (load_param),
      .emit_slot_i  (emit_slot),
      .emit_o       (emit_param),
      .update_slot_i(update_slot),
      .update_o     (update_param)
  );

  // The previous engine names a record's slot a cycle before the record, so the slicer
  // reads the slot table from a register rather than from the input port.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_slot_q <= '0;
    end else if (in_next_valid_i) begin
      load_slot_q <= in_next_slot_i;
    end
  end

  // ARRIVAL
  logic arrive_bank_q;
  logic in_bundle_q;
  hx_sidx_t in_index_q;
  hx_sidx_t in_index;
  logic in_through;
  logic in_parent;

  assign in_index = in_first_i ? '0 : in_index_q;
  assign in_through = {1'b0, load_param.member} >= in_bnd_i.members;
  assign in_parent = in_valid_i && !in_through
                     && (load_param.first ? (in_index == '0) : in_rec_i.live);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_bank_q <= 1'b0;
      in_bundle_q   <= 1'b0;
      in_index_q    <= '0;
    end else if (in_valid_i) begin
      in_index_q  <= in_index + 1'b1;
      in_bundle_q <= !in_last_i;
      if (in_last_i) begin
        arrive_bank_q <= !arrive_bank_q;
      end
    end
  end

  // FIRST-CHILD PIPELINE
  hx_slot_load_t fc_load;
  hx_res_t load_next;
  hx_prior_lvl_t prior_level;

  hx_lvl_fc u_fc (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(in_parent),
      .res_i  (in_rec_i.res[Position]),
      .ped_i  (load_param.first ? '0 : in_rec_i.ped),
      .param_i(load_param),
      .next_i (load_next),
      .prior_i(prior_level),
      .load_o (fc_load)
  );

  typedef struct packed {  // the record without its residuals, which arrive on in_res_i
    logic live;
    hx_sym_t [MaxLevels-1:0] path;
    hx_ped_t ped;
    logic [MaxStreams-1:0] pass_live;
    hx_ped_t [MaxStreams-1:0] pass_ped;
  } arrival_rec_t;

  arrival_rec_t arrival_rec;

  always_comb begin
    arrival_rec.live      = in_rec_i.live;
    arrival_rec.path      = in_rec_i.path;
    arrival_rec.ped       = in_rec_i.ped;
    arrival_rec.pass_live = in_rec_i.pass_live;
    arrival_rec.pass_ped  = in_rec_i.pass_ped;
  end

  typedef struct packed {
    logic first;
    logic last;
    logic parent;
    logic through;
    logic fold;  // member's first engine folds the previous member into passengers
    logic has_next;  // the member has a level below this one
    logic [2:0] member;
    hx_sidx_t index;
    logic bank;
    hx_slot_t slot;
    hx_bnd_t bnd;
    arrival_rec_t rec;
  } stage_t;

  stage_t stage1_d;
  stage_t stage1_q;
  stage_t stage2_q;
  logic   stage1_valid_q;
  logic   stage2_valid_q;

  always_comb begin
    stage1_d.first    = in_first_i;
    stage1_d.last     = in_last_i;
    stage1_d.parent   = in_parent;
    stage1_d.through  = in_through;
    stage1_d.fold     = load_param.first && (load_param.member != '0) && !in_through;
    stage1_d.has_next = load_param.level != '0;
    stage1_d.member   = load_param.member;
    stage1_d.index    = in_index;
    stage1_d.bank     = arrive_bank_q;
    stage1_d.slot     = in_bnd_i.slot;
    stage1_d.bnd      = in_bnd_i;
    stage1_d.rec      = arrival_rec;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= in_valid_i;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      stage1_q <= stage1_d;
    end
    if (stage1_valid_q) begin
      stage2_q <= stage1_q;
    end
  end

  // PRIORS
  hx_pen_t bank_penalty[2];
  logic start;
  logic emit_bank_q;

  hx_lvl_prior #(
      .Position(Position)
  ) u_prior (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .arrive_i      (in_valid_i && in_first_i),
      .arrive_bank_i (arrive_bank_q),
      .arrive_prior_i(in_bnd_i.prior),
      .pam_i         (load_param.pam),
      .prior_i       (in_pri_i),
      .table_i       (stage1_valid_q && stage1_q.first && !stage1_q.through),
      .table_bank_i  (stage1_q.bank),
      .level_o       (prior_level),
      .penalty_o     (bank_penalty),
      .start_i       (start),
      .start_bank_i  (emit_bank_q),
      .prior_o       (out_pri_o)
  );

  // the next-level residual arrives with the deeper ones
  hx_res_t next_res;

  if (NextPosition < MaxLevels) begin : g_next
    assign next_res = in_res_i[NextPosition];
  end else begin : g_no_next
    assign next_res = '0;
  end

  assign load_next = stage2_q.has_next ? next_res : '0;

  // BANK LOADING
  logic load_valid;
  logic load_bank;
  logic [1:0] bank_load;
  bank_info_t info_q[2];
  logic [1:0] full_q;

  assign load_valid = stage2_valid_q;
  assign load_bank  = stage2_q.bank;
  assign bank_load  = {2{stage2_valid_q && stage2_q.parent}} & {load_bank, !load_bank};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q[0] <= '0;
      info_q[1] <= '0;
    end else if (load_valid) begin
      if (stage2_q.first) begin
        info_q[load_bank].slot    <= stage2_q.slot;
        info_q[load_bank].bnd     <= stage2_q.bnd;
        info_q[load_bank].through <= stage2_q.through;
        info_q[load_bank].kin     <= hx_cnt_t'(stage2_q.parent);
      end else begin
        info_q[load_bank].kin <= info_q[load_bank].kin + hx_cnt_t'(stage2_q.parent);
      end
      info_q[load_bank].count <= hx_cnt_t'(stage2_q.index) + 1'b1;
    end
  end

  // parent and passenger arrays, both banks in one register file each
  // The parent array keeps the residuals of the later positions only, and the passenger
  // array the path of the earlier ones only.
  logic [ParentWidth-1:0] parent_wdata;
  logic [PassWidth-1:0] pass_wdata;
  logic [MaxStreams-1:0] pass_live;
  hx_ped_t [MaxStreams-1:0] pass_ped;
  logic parent_we;

  assign parent_we = load_valid && (stage2_q.through || stage2_q.parent);

  if (NextPosition < MaxLevels) begin : g_parent_res
    assign parent_wdata = {
      stage2_q.rec.live, stage2_q.rec.ped, stage2_q.rec.path, in_res_i[MaxLevels-1:NextPosition]
    };
  end else begin : g_no_parent_res
    assign parent_wdata = {stage2_q.rec.live, stage2_q.rec.ped, stage2_q.rec.path};
  end

  always_comb begin
    pass_live = stage2_q.rec.pass_live;
    pass_ped  = stage2_q.rec.pass_ped;
    if (stage2_q.fold) begin
      pass_live[stage2_q.member-1'b1] = stage2_q.rec.live;
      pass_ped[stage2_q.member-1'b1]  = stage2_q.rec.ped;
    end
  end

  if (Position > 0) begin : g_pass_path
    assign pass_wdata = {stage2_q.rec.path[Position-1:0], pass_ped, pass_live};
  end else begin : g_no_pass_path
    assign pass_wdata = {pass_ped, pass_live};
  end

  logic parent_re;
  logic pass_re;
  logic [ArrayAddrWidth-1:0] array_waddr;
  logic [ArrayAddrWidth-1:0] parent_raddr;
  logic [ArrayAddrWidth-1:0] pass_raddr;
  hx_parent_t parent_rdata;
  hx_pass_t pass_rdata;

  // The parent arrays of the last positions fall under the flop limit of the wrapper and are
  // kept on macros, which take less area than 32 words of flops. Engine 0 keeps its two words
  // in flops, because a macro tile would leave 30 of its 32 words empty.
  hx_rf_1r1w #(
      .Words     (2 * BankWords),
      .Width     (ParentWidth),
      .ForceMacro(BankWords > 1)
  ) u_parent_rf (
      .clk  (clk),
      .we   (parent_we),
      .waddr(array_waddr),
      .wdata(parent_wdata),
      .re   (parent_re),
      .raddr(parent_raddr),
      .rdata(parent_rdata[$bits(hx_parent_t)-1:DoneResWidth])
  );

  hx_rf_1r1w #(
      .Words(2 * BankWords),
      .Width(PassWidth)
  ) u_pass_rf (
      .clk  (clk),
      .we   (load_valid),
      .waddr(array_waddr),
      .wdata(pass_wdata),
      .re   (pass_re),
      .raddr(pass_raddr),
      .rdata(pass_rdata[PassWidth-1:0])
  );

  // EMISSION CONTROL
  logic emitting_q;
  hx_sidx_t emit_index_q;
  bank_info_t emit_info;
  logic active;
  hx_sidx_t emit_index;
  logic emit_through;
  hx_cnt_t kout;
  logic kout_known;
  hx_cnt_t kout_held;
  logic kout_held_known;
  logic sic;
  logic win;
  logic second;
  hx_cnt_t total;
  logic emit_last;

  assign emit_info = info_q[emit_bank_q];
  assign emit_slot = emit_info.slot;
  assign emit_through = emit_info.through;
  assign start = !emitting_q && full_q[emit_bank_q] && (out_free_i <= StartLead);
  assign active = start || emitting_q;
  assign emit_index = start ? '0 : emit_index_q;

  always_comb begin
    win = 1'b0;
    if (active && !emit_through) begin
      if (emit_index == '0) begin
        win = 1'b1;
      end else if (kout_held_known) begin
        win = hx_cnt_t'(emit_index) < kout_held;
      end else begin
        win = emit_index == hx_sidx_t'(1);
      end
    end
  end

  assign second = win && (emit_index == hx_sidx_t'(1));

  always_comb begin
    if (emit_through) begin
      total = emit_info.count;
    end else begin
      total = (kout > emit_info.count) ? kout : emit_info.count;
    end
  end

  assign emit_last = (emit_through || kout_known) && (hx_cnt_t'(emit_index) + 1'b1 == total);

  // BANKS
  hx_cand_t bank_win_cand[2];
  logic [1:0] bank_win_more;
  hx_cnt_t bank_sic_count[2];
  logic [1:0] bank_win;
  logic [1:0] bank_clk;
  logic win_clk;
  // Engine 0 addresses its arrays by the bank alone, so its winning slot is not read.
  // verilator lint_off UNUSEDSIGNAL
  hx_sidx_t bank_win_slot[2];
  hx_sidx_t win_slot;
  // verilator lint_on UNUSEDSIGNAL
  hx_cand_t win_cand;

  assign bank_win = {2{win}} & {emit_bank_q, !emit_bank_q};
  assign win_slot = bank_win_slot[emit_bank_q];
  assign win_cand = bank_win_cand[emit_bank_q];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hx_lvl_bank #(
        .Slots(BankSlots)
    ) u_bank (
        .clk        (bank_clk[b]),
        .rst_ni     (rst_ni),
        .load_i     (bank_load[b]),
        .load_slot_i(stage2_q.index),
        .load_data_i(fc_load),
        .win_i      (bank_win[b]),
        .refill_i   (!sic),
        .step_i     (emit_param.step),
        .rnext_i    (emit_param.rnext),
        .pam_i      (emit_param.pam),
        .penalty_i  (bank_penalty[b]),
        .win_slot_o (bank_win_slot[b]),
        .win_cand_o (bank_win_cand[b]),
        .win_more_o (bank_win_more[b]),
        .sic_count_o(bank_sic_count[b])
    );
  end

  // K CONTROLLER
  logic decision;
  hx_cnt_t decision_k;
  logic win_en;

  hx_kctl u_kctl (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .start_i     (start && !emit_through),
      .second_i    (second),
      .param_i     (emit_param),
      .kin_i       (emit_info.kin),
      .sic_count_i (bank_sic_count[emit_bank_q]),
      .win_ped_i   (win_cand.ped),
      .kout_o      (kout),
      .kout_known_o(kout_known),
      .kout_q_o    (kout_held),
      .known_q_o   (kout_held_known),
      .sic_o       (sic),
      .decision_o  (decision),
      .decision_k_o(decision_k),
      .bank_en_i   (bank_load | bank_win),
      .bank_clk_o  (bank_clk),
      .win_en_i    (win_en),
      .win_clk_o   (win_clk)
  );

  assign win_en = win;

  // bank state
  logic emit_bank_d;
  logic emitting_d;
  hx_sidx_t emit_index_d;
  logic [1:0] full_d;

  always_comb begin
    emit_bank_d  = emit_bank_q;
    emitting_d   = emitting_q;
    emit_index_d = emit_index_q;
    full_d       = full_q;
    if (start) begin
      full_d[emit_bank_q] = 1'b0;
    end
    if (active) begin
      emitting_d   = !emit_last;
      emit_index_d = emit_index + 1'b1;
      if (emit_last) begin
        emit_bank_d = !emit_bank_q;
      end
    end
    if (load_valid && stage2_q.last) begin
      full_d[load_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_bank_q  <= 1'b0;
      emitting_q   <= 1'b0;
      emit_index_q <= '0;
      full_q       <= '0;
    end else begin
      emit_bank_q  <= emit_bank_d;
      emitting_q   <= emitting_d;
      emit_index_q <= emit_index_d;
      full_q       <= full_d;
    end
  end

  // BANK-FREE COUNT TO THE PREVIOUS ENGINE
  hx_lvl_free u_free (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_last_i      (in_last_i),
      .in_next_valid_i(in_next_valid_i),
      .arrive_bank_i  (arrive_bank_q),
      .in_bundle_i    (in_bundle_q),
      .stage1_valid_i (stage1_valid_q),
      .stage1_bank_i  (stage1_q.bank),
      .full_i         (full_d),
      .emitting_i     (emitting_d),
      .emit_bank_i    (emit_bank_d),
      .emit_index_i   (emit_index_d),
      .through_i      (emit_through),
      .start_i        (start),
      .count_i        (emit_info.count),
      .kout_i         (kout_held),
      .kout_known_i   (kout_held_known),
      .free_o         (in_free_o)
  );

  // READS
  assign parent_re = active && (emit_through || win);
  assign pass_re   = active;

  // Engine 0 reads its one word for every record of a bundle. The records past the first
  // take no passenger field, and every survivor has the root as its parent.
  if (BankWords > 1) begin : g_record_addr
    assign array_waddr  = {load_bank, stage2_q.index};
    assign parent_raddr = {emit_bank_q, emit_through ? emit_index : win_slot};
    assign pass_raddr   = {emit_bank_q, emit_index};
  end else begin : g_bank_addr
    assign array_waddr  = load_bank;
    assign parent_raddr = emit_bank_q;
    assign pass_raddr   = emit_bank_q;
  end

  // No later engine reads the residuals of this position or earlier ones, and a passenger's
  // path is read only at positions before its member's first engine. Both read as zero.
  assign parent_rdata[DoneResWidth-1:0] = '0;
  assign pass_rdata[$bits(hx_pass_t)-1:PassWidth] = '0;

  // OUTPUT STAGE
  hx_out_ctl_t out_ctl_q;
  // The survivor is valid by construction, so its valid bit is not read.
  // verilator lint_off UNUSEDSIGNAL
  hx_cand_t out_cand_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ctl_q <= '0;
    end else if (active || out_ctl_q.valid) begin
      out_ctl_q.valid     <= active;
      out_ctl_q.first     <= emit_index == '0;
      out_ctl_q.last      <= emit_last;
      out_ctl_q.live      <= win;
      out_ctl_q.through   <= emit_through;
      out_ctl_q.passenger <= hx_cnt_t'(emit_index) < emit_info.count;
      out_ctl_q.slot      <= emit_info.slot;
      out_ctl_q.bnd       <= emit_info.bnd;
    end
  end

  // The register loads on the gate's enable too, so that a gate held open in test mode keeps
  // the survivor.
  always_ff @(posedge win_clk) begin
    if (win_en) begin
      out_cand_q <= win_cand;
    end
  end

  assign update_slot = out_ctl_q.slot;

  hx_lvl_out #(
      .Position(Position)
  ) u_out (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .ctl_i   (out_ctl_q),
      .cand_i  (out_cand_q),
      .parent_i(parent_rdata),
      .pass_i  (pass_rdata),
      .param_i (update_param),
      .rec_o   (out_rec_o),
      .res_o   (out_res_o)
  );

  assign out_valid_o      = out_ctl_q.valid;
  assign out_first_o      = out_ctl_q.first;
  assign out_last_o       = out_ctl_q.last;
  assign out_bnd_o        = out_ctl_q.bnd;
  assign out_next_valid_o = active;
  assign out_next_slot_o  = emit_info.slot;

  // STATISTICS
  // Registered here, because the K decision sits behind the minimum finder.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_nodes_o    <= '0;
      stat_decision_o <= 1'b0;
      stat_k_o        <= '0;
    end else begin
      stat_nodes_o    <= 2'(|bank_load) + 2'(win && !sic && bank_win_more[emit_bank_q]);
      stat_decision_o <= decision;
      stat_k_o        <= decision_k;
    end
  end

  // ASSERTIONS
  hx_ped_t last_ped_q;
  hx_cnt_t out_count_q;
  hx_cnt_t out_live_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ped_q  <= '0;
      out_count_q <= '0;
      out_live_q  <= '0;
    end else if (out_valid_o) begin
      last_ped_q  <= out_rec_o.ped;
      out_count_q <= out_last_o ? '0 : out_count_q + 1'b1;
      out_live_q  <= out_last_o ? '0 : out_live_q + hx_cnt_t'(out_rec_o.live);
    end
  end

  // With priors a parent's later child can cost less than the survivor before it.
  a_ped_ascending :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && !out_first_o && out_rec_o.live && !out_ctl_q.through && !out_bnd_o.prior
      |-> out_rec_o.ped >= last_ped_q)
  else $error("hx_lvl %0d: survivors leave out of PED order", Position);

  a_ped_along_path :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && out_ctl_q.live && !update_param.first |-> out_rec_o.ped >= parent_rdata.ped)
  else $error("hx_lvl %0d: PED decreased along a path", Position);

  a_live_prefix :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && !out_first_o && out_rec_o.live && !out_ctl_q.through
      |-> out_live_q == out_count_q)
  else $error("hx_lvl %0d: a live record follows a passenger-only one", Position);

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_ni)
      active && emit_last && !emit_through
      |-> hx_cnt_t'(emit_index) + 1'b1 == ((kout > emit_info.count) ? kout : emit_info.count)
          && kout_known)
  else $error("hx_lvl %0d: bundle length is not max(K_out, passengers)", Position);

  a_survivor_count :
  assert property (@(posedge clk) disable iff (!rst_ni)
      active && !emit_through && kout_known && hx_cnt_t'(emit_index) >= kout |-> !win)
  else $error("hx_lvl %0d: more survivors than K_out", Position);

  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && !out_last_o |=> out_valid_o && !out_first_o)
  else $error("hx_lvl %0d: emission stalled inside a bundle", Position);

  a_bank_free_on_load :
  assert property (@(posedge clk) disable iff (!rst_ni)
      load_valid |-> !(active && emit_bank_q == load_bank))
  else $error("hx_lvl %0d: bank written while it emits", Position);

  a_bank_not_full_on_load :
  assert property (@(posedge clk) disable iff (!rst_ni)
      load_valid && stage2_q.first |-> !full_q[load_bank])
  else $error("hx_lvl %0d: loaded bank overwritten before emission", Position);

  a_k_plus_three :
  assert property (@(posedge clk) disable iff (!rst_ni)
      (in_valid_i && in_last_i && !in_through)
      ##3 (!emitting_q && emit_bank_q == $past(
      arrive_bank_q, 3
  ) && out_free_i <= StartLead) |-> start)
  else $error("hx_lvl %0d: first survivor later than three cycles after the last parent", Position);

  a_in_consecutive :
  assert property (@(posedge clk) disable iff (!rst_ni)
      in_valid_i && !in_last_i |=> in_valid_i && !in_first_i)
  else $error("hx_lvl %0d: input bundle interrupted", Position);

  a_in_announced :
  assert property (@(posedge clk) disable iff (!rst_ni) in_valid_i |-> $past(in_next_valid_i))
  else $error("hx_lvl %0d: record arrived without its announcement", Position);

  a_in_slot_early :
  assert property (@(posedge clk) disable iff (!rst_ni) in_valid_i |-> in_bnd_i.slot == load_slot_q)
  else $error("hx_lvl %0d: record of another slot than the one announced", Position);

  a_out_slot_early :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_next_valid_o |=> out_valid_o && out_bnd_o.slot == $past(
      out_next_slot_o
  ))
  else $error("hx_lvl %0d: announced slot differs from the record's", Position);

  // Under the macro guard the arrays return defined data only in the cycle after a read,
  // so every record field taken from them must have been read in the cycle before.
  a_parent_read_before_use :
  assert property (@(posedge clk) disable iff (!rst_ni)
      out_valid_o && (out_ctl_q.live || out_ctl_q.through) |-> $past(
      parent_re
  ))
  else $error("hx_lvl %0d: parent entry used without a read", Position);

  a_pass_read_before_use :
  assert property (@(posedge clk) disable iff (!rst_ni) out_valid_o |-> $past(pass_re))
  else $error("hx_lvl %0d: passenger entry used without a read", Position);

  // Checked on the free-running clock, so that a gate held open by test_en is covered too.
  a_survivor_held :
  assert property (@(posedge clk) disable iff (!rst_ni) !win_en |=> $stable(out_cand_q))
  else $error("hx_lvl %0d: survivor register changed without a win", Position);

  if (BankWords == 1) begin : g_one_record
    a_one_record :
    assert property (@(posedge clk) disable iff (!rst_ni) in_valid_i |-> in_first_i && in_last_i)
    else $error("hx_lvl %0d: bundle of more than one record at a one-word bank", Position);
  end

endmodule
