// Quality unit: per-stream SNR and EVM of every report job.
module hx_qual
  import hx_pkg::*;
(
    input  logic       clk,
    input  logic       rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // BcQh beats, the load's last flag and the tree's descriptor fields are not needed here
    input  hx_bcast_t  bcast_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       root_take_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the residuals and the bundle's identity are kept from the root
    input  hx_rec_t    root_rec_i,
    input  hx_bnd_t    root_bnd_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       y_room_o,
    input  logic       leaf_valid_i,
    input  logic       leaf_first_i,
    // verilator lint_off UNUSEDSIGNAL
    // the prior bit plays no part in the report
    input  hx_bnd_t    leaf_bnd_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       room_o,
    input  logic       hard_valid_i,
    input  hx_hard_t   hard_i,
    output logic       report_valid_o,
    input  logic       report_ready_i,
    output hx_report_t report_o
);

  localparam int unsigned RqWidth = RWidth + 5;  // R entry with 16 fraction bits
  localparam int unsigned RqEntries = MaxStreams * MaxStreams;
  localparam int unsigned LowColumns = MaxStreams / 2;  // every shape up to 4x4
  localparam int unsigned LowEntries = LowColumns * LowColumns;
  localparam int unsigned HighParts = (RqEntries - LowEntries) / LowEntries;
  localparam int unsigned PartWidth = LowEntries * RqWidth;
  localparam int unsigned PartIndexWidth = $clog2(HighParts);
  localparam int unsigned FractionWidth = RqEntries * RFracExtra;
  localparam int unsigned FractionHeldWidth = (HighParts - 1) * LowEntries * RFracExtra;
  localparam int unsigned PowerWidth = 40;
  localparam int unsigned DescBits = $bits(hx_slot_desc_t);
  localparam int unsigned YDepth = 64;
  localparam int unsigned YPtrWidth = $clog2(YDepth);
  localparam int unsigned DecDepth = 2;
  localparam int unsigned Pairs = MaxStreams;  // I and Q positions of one detection column
  localparam int unsigned SymbolWidth = 6;  // odd symbol, -31 to 31

  typedef logic [RqEntries-1:0][RqWidth-1:0] rword_t;
  typedef logic [LowEntries-1:0][RqWidth-1:0] rpart_t;
  typedef logic [MaxStreams-1:0][PowerWidth-1:0] powers_t;
  typedef logic signed [SymbolWidth-1:0] symbol_t;
  typedef hx_sym_t [Pairs-1:0][1:0] index_pairs_t;  // [pair][1] is the I position
  typedef symbol_t [Pairs-1:0][1:0] sym_pairs_t;
  typedef hx_res_t [Pairs-1:0][1:0] res_pairs_t;

  // one report bundle's root residuals
  typedef struct packed {
    hx_slot_t slot;
    hx_tag_t tag;
    hx_vidx_t first_index;
    hx_res_t [MaxLevels-1:0] res;
  } y_entry_t;

  // sideband of a report bundle, taken from its first leaf record
  typedef struct packed {
    hx_slot_t slot;
    hx_tag_t tag;
    hx_vidx_t first_index;
    logic [3:0] members;
    logic [4:0] levels;
    logic job_end;
  } dec_entry_t;

  // odd symbol 2*(u mod P) - (P - 1) of PAM index u
  function automatic symbol_t odd_symbol(input hx_sym_t index, input hx_mod_e mod);
    logic [SymWidth-1:0] masked;
    logic [SymbolWidth-1:0] pam;
    pam = SymbolWidth'(hx_pam_size(mod));
    masked = index & SymWidth'(pam - 1'b1);
    return symbol_t'({masked, 1'b1}) - symbol_t'(pam);
  endfunction

  logic active_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // SLOT TABLE
  logic desc_write;
  // verilator lint_off UNUSEDSIGNAL
  // the tree's and the LLR generator's fields of the descriptor are not needed here
  hx_slot_desc_t desc_in;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumSlots-1:0] slot_report_q;
  logic [NumSlots-1:0][3:0] slot_streams_q;
  hx_mod_e [NumSlots-1:0][MaxStreams-1:0] slot_mod_q;
  logic [NumSlots-1:0][MaxStreams-1:0][2:0] slot_perm_q;
  hx_sigma2_t [NumSlots-1:0] slot_sigma2_q;

  assign desc_write = bcast_i.valid && (bcast_i.kind == BcDesc);
  assign desc_in = hx_slot_desc_t'(bcast_i.payload[DescBits-1:0]);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_report_q <= '0;
    end else if (desc_write) begin
      slot_report_q[bcast_i.slot] <= desc_in.report;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_write) begin
      slot_streams_q[bcast_i.slot] <= desc_in.streams;
      slot_mod_q[bcast_i.slot] <= desc_in.mod_det;
      slot_perm_q[bcast_i.slot] <= desc_in.perm;
      slot_sigma2_q[bcast_i.slot] <= desc_in.sigma2;
    end
  end

  // R STAGING
  // The tree codes of the load in progress wait here for the extra fraction bits, which
  // come in the last beat of the load.
  logic [RqEntries-1:0][RWidth-1:0] staging_q;

  always_ff @(posedge clk) begin
    if (bcast_i.valid && (bcast_i.kind == BcRcol)) begin
      for (int unsigned column = 0; column < MaxStreams; column++) begin
        if (32'(bcast_i.index) == column) begin
          for (int unsigned field = 0; field < 2 * column + 1; field++) begin
            staging_q[column*column+field] <= bcast_i.payload[RWidth*field+:RWidth];
          end
        end
      end
    end
  end

  // R STORE
  // Columns 0 to 3 (the whole R of shapes up to 4x4) sit in flops and are read for every
  // member. Columns 4 to 7 are three words per slot in the macros, written in the beat of
  // the fraction bits and the two cycles after it, while the staging still holds the load.
  // rq = 32 t + 2 x - 15, the middle of the interval that t and x leave open
  logic r_write;
  logic [FractionWidth-1:0] fraction_bits;
  logic [FractionHeldWidth-1:0] fraction_held_q;
  rword_t r_wdata;
  logic next_read;
  hx_slot_t next_slot;
  rpart_t r_low_rdata;
  logic store_busy_q;
  logic [PartIndexWidth-1:0] store_part_q;
  hx_slot_t store_slot_q;
  logic high_write;
  logic [PartIndexWidth-1:0] high_write_part;
  hx_slot_t high_write_slot;
  rpart_t high_wdata;
  logic high_read;
  logic [PartIndexWidth-1:0] high_read_part;
  hx_slot_t high_read_slot;
  rpart_t r_high_rdata;

  assign r_write = bcast_i.valid && (bcast_i.kind == BcRfrac);

  always_comb begin
    fraction_bits = bcast_i.payload[FractionWidth-1:0];
    if (!r_write) begin
      fraction_bits[FractionWidth-1-:FractionHeldWidth] = fraction_held_q;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < RqEntries; entry++) begin
      r_wdata[entry] = {staging_q[entry], fraction_bits[RFracExtra*entry+:RFracExtra], 1'b1}
          - RqWidth'(16);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      store_busy_q <= 1'b0;
      store_part_q <= '0;
    end else if (r_write) begin
      store_busy_q <= 1'b1;
      store_part_q <= PartIndexWidth'(1);
    end else if (store_busy_q) begin
      store_busy_q <= (32'(store_part_q) != HighParts - 1);
      store_part_q <= store_part_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (r_write) begin
      store_slot_q <= bcast_i.slot;
      fraction_held_q <= bcast_i.payload[FractionWidth-1-:FractionHeldWidth];
    end
  end

  assign high_write = r_write || store_busy_q;
  assign high_write_part = r_write ? '0 : store_part_q;
  assign high_write_slot = r_write ? bcast_i.slot : store_slot_q;

  // part select by a mux, so that no index of r_wdata passes its end
  always_comb begin
    high_wdata = r_wdata[LowEntries+:LowEntries];
    for (int unsigned part = 1; part < HighParts; part++) begin
      if (32'(high_write_part) == part) begin
        high_wdata = r_wdata[LowEntries*(part+1)+:LowEntries];
      end
    end
  end

  hx_rf_1r1w #(
      .Words(NumSlots),
      .Width(PartWidth)
  ) u_r_low (
      .clk  (clk),
      .we   (r_write),
      .waddr(bcast_i.slot),
      .wdata(r_wdata[LowEntries-1:0]),
      .re   (next_read),
      .raddr(next_slot),
      .rdata(r_low_rdata)
  );

  hx_rf_1r1w #(
      .Words(HighParts * NumSlots),
      .Width(PartWidth)
  ) u_r_high (
      .clk  (clk),
      .we   (high_write),
      .waddr({high_write_part, high_write_slot}),
      .wdata(high_wdata),
      .re   (high_read),
      .raddr({high_read_part, high_read_slot}),
      .rdata(r_high_rdata)
  );

  // LOAD TO THE CODE UNIT
  logic load_valid_q;
  hx_slot_t load_slot_q;
  logic [MaxStreams-1:0][RqWidth-1:0] load_diag_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= r_write;
    end
  end

  always_ff @(posedge clk) begin
    if (r_write) begin
      load_slot_q <= bcast_i.slot;
      for (int unsigned column = 0; column < MaxStreams; column++) begin
        load_diag_q[column] <= r_wdata[column*column];
      end
    end
  end

  // Y FIFO
  logic y_push;
  logic y_pop;
  y_entry_t y_wdata;
  y_entry_t y_rdata;
  logic [YPtrWidth-1:0] y_wr_ptr_q;
  logic [YPtrWidth-1:0] y_rd_ptr_q;
  logic [YPtrWidth-1:0] y_raddr;
  logic [YPtrWidth:0] y_count_q;

  assign y_push = root_take_i && slot_report_q[root_bnd_i.slot];
  assign y_wdata.slot = root_bnd_i.slot;
  assign y_wdata.tag = root_bnd_i.tag;
  assign y_wdata.first_index = root_bnd_i.first_index;
  assign y_wdata.res = root_rec_i.res;
  assign y_raddr = y_rd_ptr_q + YPtrWidth'(y_pop);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      y_wr_ptr_q <= '0;
      y_rd_ptr_q <= '0;
      y_count_q  <= '0;
    end else begin
      if (y_push) begin
        y_wr_ptr_q <= y_wr_ptr_q + 1'b1;
      end
      if (y_pop) begin
        y_rd_ptr_q <= y_rd_ptr_q + 1'b1;
      end
      y_count_q <= y_count_q + (YPtrWidth + 1)'(y_push) - (YPtrWidth + 1)'(y_pop);
    end
  end

  hx_rf_1r1w #(
      .Words(YDepth),
      .Width($bits(y_entry_t))
  ) u_y_fifo (
      .clk  (clk),
      .we   (y_push),
      .waddr(y_wr_ptr_q),
      .wdata(y_wdata),
      .re   (next_read),
      .raddr(y_raddr),
      .rdata(y_rdata)
  );

  assign y_room_o = active_q && (y_count_q < (YPtrWidth + 1)'(YDepth));

  // DECISION QUEUE
  // A report bundle reserves an entry with its first leaf record and fills it with its
  // decisions. The head entry issues one member a cycle from the entry's registers, so
  // decisions that find the head empty issue their first member in the next cycle.
  logic start;
  logic fill;
  logic issue;
  logic closing;
  logic head_last;
  logic head_wide;  // five or more streams, columns 4 to 7 needed
  logic head_hit;  // the head's columns 4 to 7 are held
  logic release_entry;
  logic [1:0] held_q;
  logic [DecDepth-1:0] filled_q;
  logic res_ptr_q;
  logic fill_ptr_q;
  logic head_ptr_q;
  logic [2:0] member_q;
  dec_entry_t [DecDepth-1:0] dec_q;
  sym_pairs_t [DecDepth-1:0] dec_sym_q;
  dec_entry_t head;
  logic report_place;  // a place in the report queue can be promised

  assign head = dec_q[head_ptr_q];
  assign start = leaf_valid_i && leaf_first_i && slot_report_q[leaf_bnd_i.slot];
  assign fill = hard_valid_i && hard_i.report;
  assign head_last = ({1'b0, member_q} + 4'd1 == head.members);
  assign closing = head_last && head.job_end;

  // The last member of a job enters only with a place in the report queue promised, so the
  // EVM launch never waits and the sums never hold. A full report queue therefore stops the
  // datapath at its input, then the decision entries, then the room.
  assign issue = filled_q[head_ptr_q] && (!closing || report_place) && (!head_wide || head_hit);
  assign release_entry = issue && head_last;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      filled_q <= '0;
      res_ptr_q <= 1'b0;
      fill_ptr_q <= 1'b0;
      head_ptr_q <= 1'b0;
      member_q <= '0;
    end else begin
      held_q <= held_q + 2'(start) - 2'(release_entry);
      if (start) begin
        res_ptr_q <= !res_ptr_q;
      end
      if (fill) begin
        filled_q[fill_ptr_q] <= 1'b1;
        fill_ptr_q <= !fill_ptr_q;
      end
      if (release_entry) begin
        filled_q[head_ptr_q] <= 1'b0;
        head_ptr_q <= !head_ptr_q;
        member_q <= '0;
      end else if (issue) begin
        member_q <= member_q + 3'd1;
      end
    end
  end

  // DECISION DECODE
  // Decisions are decoded to odd symbols on their way into the entry, each pair with the
  // modulation of the column that it holds for the entry's stream count. Slot and shape
  // come from the entry's own registers, so the decode is the only logic after hard_i.
  logic [3:0] fill_streams;
  hx_mod_e [MaxStreams-1:0] fill_mod;
  index_pairs_t fill_index;
  sym_pairs_t fill_symbols;

  assign fill_streams = dec_q[fill_ptr_q].levels[4:1];
  assign fill_mod = slot_mod_q[dec_q[fill_ptr_q].slot];
  assign fill_index = hard_i.path;

  always_comb begin
    hx_mod_e [Pairs-1:0] pair_mod;
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      pair_mod[pair] = ModQpsk;
    end

    // pair m n + n - 1 - c holds column c
    for (int unsigned count = 1; count <= MaxStreams; count++) begin
      if (32'(fill_streams) == count) begin
        for (int unsigned pair = 0; pair < Pairs; pair++) begin
          pair_mod[pair] = fill_mod[count-1-(pair%count)];
        end
      end
    end

    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      for (int unsigned axis = 0; axis < 2; axis++) begin
        fill_symbols[pair][axis] = odd_symbol(fill_index[pair][axis], pair_mod[pair]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      dec_q[res_ptr_q].slot <= leaf_bnd_i.slot;
      dec_q[res_ptr_q].tag <= leaf_bnd_i.tag;
      dec_q[res_ptr_q].first_index <= leaf_bnd_i.first_index;
      dec_q[res_ptr_q].members <= leaf_bnd_i.members;
      dec_q[res_ptr_q].levels <= leaf_bnd_i.levels;
      dec_q[res_ptr_q].job_end <= leaf_bnd_i.job_end;
    end
    if (fill) begin
      dec_sym_q[fill_ptr_q] <= fill_symbols;
    end
  end

  assign room_o = active_q && ({1'b0, held_q} + 3'(start) < 3'(DecDepth) + 3'(release_entry));

  // Both register files are read in the cycle before each issue, for the entry that is
  // head in the next cycle, because their read data is defined for one cycle only. Its
  // residuals were pushed long before its first leaf record.
  assign next_read = (held_q > 2'(release_entry));
  assign next_slot = release_entry ? dec_q[!head_ptr_q].slot : head.slot;
  assign y_pop = release_entry;

  // HIGH COLUMNS
  // A bundle of five or more streams has one member and takes columns 4 to 7 from r_high_q,
  // which holds the three words of one slot. They are fetched for the head, or for the entry
  // behind a head of four or fewer streams, from the cycle after the first record, so they
  // are in place by the time the decisions of a one-record bundle can issue.
  logic other_wide;
  logic other_hit;
  logic fetch_start;
  hx_slot_t fetch_target;
  logic fetch_busy_q;
  logic [PartIndexWidth-1:0] fetch_part_q;
  hx_slot_t fetch_slot_q;
  logic capture_q;
  logic [PartIndexWidth-1:0] capture_part_q;
  logic r_high_valid_q;
  hx_slot_t r_high_slot_q;
  rpart_t [HighParts-1:0] r_high_q;

  assign head_wide = (held_q != '0) && (head.levels[4:1] > 4'(LowColumns));
  assign other_wide = (held_q == 2'(DecDepth)) && (dec_q[!head_ptr_q].levels[4:1] > 4'(LowColumns));
  assign head_hit = r_high_valid_q && (r_high_slot_q == head.slot);
  assign other_hit = r_high_valid_q && (r_high_slot_q == dec_q[!head_ptr_q].slot);
  assign fetch_start = !fetch_busy_q && !capture_q
      && ((head_wide && !head_hit) || (!head_wide && other_wide && !other_hit));
  assign fetch_target = head_wide ? head.slot : dec_q[!head_ptr_q].slot;

  assign high_read = fetch_start || fetch_busy_q;
  assign high_read_part = fetch_start ? '0 : fetch_part_q;
  assign high_read_slot = fetch_start ? fetch_target : fetch_slot_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_busy_q <= 1'b0;
      fetch_part_q <= '0;
      capture_q <= 1'b0;
      capture_part_q <= '0;
      r_high_valid_q <= 1'b0;
    end else begin
      if (fetch_start) begin
        fetch_busy_q <= 1'b1;
        fetch_part_q <= PartIndexWidth'(1);
      end else if (fetch_busy_q) begin
        fetch_busy_q <= (32'(fetch_part_q) != HighParts - 1);
        fetch_part_q <= fetch_part_q + 1'b1;
      end
      capture_q <= high_read;
      capture_part_q <= high_read_part;

      if (fetch_start) begin
        r_high_valid_q <= 1'b0;
      end else if (capture_q && (32'(capture_part_q) == HighParts - 1)) begin
        r_high_valid_q <= 1'b1;
      end
      // a new load on the slot leaves the held words stale
      if (r_write && (bcast_i.slot == r_high_slot_q)) begin
        r_high_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      fetch_slot_q  <= fetch_target;
      r_high_slot_q <= fetch_target;
    end
    if (capture_q) begin
      r_high_q[capture_part_q] <= r_high_rdata;
    end
  end

  // MEMBER ALIGNMENT
  // Member m of n streams holds pairs m n to m n + n - 1, column c at pair m n + n - 1 - c.
  // Shifting by 8 - (m + 1) n puts column c at pair 7 - c for every shape.
  logic [3:0] streams;
  logic [2:0] pair_shift;
  sym_pairs_t sym_pairs;
  res_pairs_t res_pairs;
  symbol_t [MaxStreams-1:0][1:0] err_sym;
  hx_res_t [MaxStreams-1:0][1:0] err_y;

  assign streams = head.levels[4:1];

  always_comb begin
    logic [3:0] span;
    span = 4'(({1'b0, member_q} + 4'd1) * streams);
    pair_shift = 3'(4'(Pairs) - span);

    sym_pairs = dec_sym_q[head_ptr_q];
    res_pairs = y_rdata.res;
    for (int unsigned level = 0; level < 3; level++) begin
      if (pair_shift[level]) begin
        sym_pairs = sym_pairs << ($bits(symbol_t) * 2 * (1 << level));
        res_pairs = res_pairs << ($bits(hx_res_t) * 2 * (1 << level));
      end
    end

    for (int unsigned column = 0; column < MaxStreams; column++) begin
      err_sym[column][0] = sym_pairs[Pairs-1-column][1];
      err_sym[column][1] = sym_pairs[Pairs-1-column][0];
      err_y[column][0]   = res_pairs[Pairs-1-column][1];
      err_y[column][1]   = res_pairs[Pairs-1-column][0];
    end
  end

  // ERROR DATAPATH
  logic err_valid;
  powers_t err_w;

  hx_qual_err u_err (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .valid_i  (issue),
      .streams_i(streams),
      .sym_i    (err_sym),
      .y_i      (err_y),
      .rq_i     ({r_high_q, r_low_rdata}),
      .valid_o  (err_valid),
      .w_o      (err_w)
  );

  // JOB SUMS, SNR, EVM AND THE REPORT
  logic [NumSlots-1:0] slot_ready;
  logic end_valid;
  hx_slot_t end_slot;

  hx_qual_report u_report (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .load_valid_i  (load_valid_q),
      .load_slot_i   (load_slot_q),
      .load_streams_i(slot_streams_q[load_slot_q]),
      .load_mod_i    (slot_mod_q[load_slot_q]),
      .load_perm_i   (slot_perm_q[load_slot_q]),
      .load_sigma2_i (slot_sigma2_q[load_slot_q]),
      .load_diag_i   (load_diag_q),
      .slot_ready_o  (slot_ready),
      .close_i       (issue && closing),
      .slot_i        (head.slot),
      .tag_i         (head.tag),
      .place_o       (report_place),
      .err_valid_i   (err_valid),
      .err_w_i       (err_w),
      .end_valid_o   (end_valid),
      .end_slot_o    (end_slot),
      .report_valid_o(report_valid_o),
      .report_ready_i(report_ready_i),
      .report_o      (report_o)
  );

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  logic room_q;
  logic [NumSlots-1:0] slot_busy_q;  // a report job on the slot has not launched its EVM
  hx_tag_t [NumSlots-1:0] slot_tag_q;

  always_ff @(posedge clk) begin
    if (desc_write) begin
      slot_tag_q[bcast_i.slot] <= desc_in.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
      slot_busy_q <= '0;
    end else begin
      room_q <= room_o;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (y_push && (32'(root_bnd_i.slot) == slot)) begin
          slot_busy_q[slot] <= 1'b1;
        end else if (end_valid && (32'(end_slot) == slot)) begin
          slot_busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  a_y_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni) y_push |-> 32'(y_count_q) < YDepth)
  else $error("hx_qual: residual FIFO pushed while full");

  a_y_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_ni) y_pop |-> y_count_q != 0)
  else $error("hx_qual: residual FIFO popped while empty");

  a_y_head_matches :
  assert property (@(posedge clk) disable iff (!rst_ni)
      issue |-> y_rdata.slot == head.slot && y_rdata.tag == head.tag
      && y_rdata.first_index == head.first_index)
  else $error("hx_qual: residual FIFO head is not the bundle being processed");

  a_y_entry_tag :
  assert property (@(posedge clk) disable iff (!rst_ni)
      y_push |-> root_bnd_i.tag == slot_tag_q[root_bnd_i.slot])
  else $error("hx_qual: root bundle tag differs from its slot's");

  a_decisions_held :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fill |-> !filled_q[fill_ptr_q]
      && (held_q == 2'(DecDepth) || (held_q == 2'd1 && fill_ptr_q == head_ptr_q)))
  else $error("hx_qual: report decisions without a held entry");

  a_decisions_match :
  assert property (@(posedge clk) disable iff (!rst_ni)
      fill |-> hard_i.slot == dec_q[fill_ptr_q].slot && hard_i.tag == dec_q[fill_ptr_q].tag
      && hard_i.first_index == dec_q[fill_ptr_q].first_index
      && hard_i.members == dec_q[fill_ptr_q].members
      && hard_i.levels == dec_q[fill_ptr_q].levels
      && hard_i.job_end == dec_q[fill_ptr_q].job_end)
  else $error("hx_qual: decisions differ from the bundle that reserved the entry");

  a_report_flag :
  assert property (@(posedge clk) disable iff (!rst_ni)
      hard_valid_i |-> hard_i.report == slot_report_q[hard_i.slot])
  else $error("hx_qual: decisions carry another report option than their slot");

  for (genvar column = 0; column < MaxStreams; column++) begin : g_mod_check
    a_mod_known :
    assert property (@(posedge clk) disable iff (!rst_ni)
        fill && (column < 32'(fill_streams)) |-> fill_mod[column] <= Mod1024)
    else $error("hx_qual: unknown modulation in column %0d", column);
  end

  a_slot_ready :
  assert property (@(posedge clk) disable iff (!rst_ni) fill |-> slot_ready[hard_i.slot])
  else $error("hx_qual: report bundle on a slot whose SNR entry is not formed");

  a_no_load_on_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_ni)
      bcast_i.valid |-> !slot_busy_q[bcast_i.slot])
  else $error("hx_qual: broadcast writes the slot of an unfinished report job");

  a_store_quiet :
  assert property (@(posedge clk) disable iff (!rst_ni)
      store_busy_q |-> !(bcast_i.valid && (bcast_i.kind inside {BcRcol, BcRfrac})))
  else $error("hx_qual: R staging changed before the high columns were written");

  a_fetch_not_loading :
  assert property (@(posedge clk) disable iff (!rst_ni)
      high_read && high_write |-> high_read_slot != high_write_slot)
  else $error("hx_qual: high columns fetched from the slot being loaded");

  a_wide_single_member :
  assert property (@(posedge clk) disable iff (!rst_ni)
      issue && head_wide |-> head.members == 4'd1 && head_hit)
  else $error("hx_qual: bundle of five or more streams issued without its high columns");

  a_room_taken :
  assert property (@(posedge clk) disable iff (!rst_ni) start |-> room_q)
  else $error("hx_qual: report bundle started after a cycle without room");

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) held_q <= 2'(DecDepth))
  else $error("hx_qual: more report bundles held than decision entries");

  a_bundle_fits :
  assert property (@(posedge clk) disable iff (!rst_ni)
      start |-> leaf_bnd_i.members >= 4'd1
      && 32'(leaf_bnd_i.members) * 32'(leaf_bnd_i.levels) <= MaxLevels
      && leaf_bnd_i.levels != 5'd0 && !leaf_bnd_i.levels[0])
  else $error("hx_qual: report bundle shape out of range");

  // verilator lint_on SYNCASYNCNET

endmodule
