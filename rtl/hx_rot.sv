// Vector dispatch, bundling and rotation by Q1^H into the tree's root records.
module hx_rot
  import hx_pkg::*;
(
    input  logic         clk,
    input  logic         rst_ni,
    input  logic         dispatch_valid_i,
    output logic         dispatch_ready_o,
    input  hx_dispatch_t dispatch_i,
    input  logic         vec_valid_i,
    output logic         vec_ready_o,
    input  hx_vec_t      vec_i,
    input  hx_bcast_t    bcast_i,
    output logic         root_valid_o,
    input  logic         root_ready_i,
    output hx_rec_t      root_rec_o,
    output hx_bnd_t      root_bnd_o,
    output hx_prior_t    root_pri_o,
    output hx_la_t       root_la_o
);

  localparam int unsigned RowWidth = MaxAntennas * $bits(hx_cplx16_t);
  localparam int unsigned RowIndexWidth = $clog2(MaxStreams);
  localparam int unsigned QhWords = NumSlots * MaxStreams;
  localparam int unsigned QhAddrWidth = $clog2(QhWords);
  localparam int unsigned DescBits = $bits(hx_slot_desc_t);
  localparam int unsigned PositionWidth = $clog2(MaxLevels);
  localparam int unsigned RowCountWidth = $clog2(MaxStreams + 1);
  localparam int unsigned PairWidth = $clog2(MaxBits / 2 + 1);
  localparam int unsigned ColumnWidth = PairWidth + 3;
  localparam int unsigned SharedLlrs = MaxBits / 2;  // LLRs of a vector that shares a bundle
  localparam int unsigned Buffers = 3;

  typedef logic [PairWidth-1:0] pairs_t;  // LLR count or position in pairs
  typedef logic [2:0] label_bits_t;
  typedef logic [16:0] recip_t;
  typedef logic [4:0] exponent_t;

  typedef struct packed {
    pairs_t offset;  // first LLR of the detection column
    label_bits_t bits;  // label bits per axis
  } column_t;

  typedef logic [3:0] streams_t;
  typedef logic [3:0] members_t;
  typedef logic [RowCountWidth-1:0] row_count_t;
  typedef logic [PositionWidth-1:0] position_t;
  typedef hx_cplx16_t [MaxAntennas-1:0] row_t;
  typedef logic [$clog2(Buffers)-1:0] buffer_t;

  typedef enum logic [1:0] {
    BufFree,
    BufFilling,
    BufClosed
  } buf_state_e;

  typedef struct packed {
    buffer_t   buffer;
    position_t position;  // engine position of the imaginary part
  } row_tag_t;

  function automatic members_t bundle_limit(input streams_t streams);
    case (streams)
      4'd1: return 4'd8;
      4'd2: return 4'd4;
      4'd3, 4'd4: return 4'd2;
      default: return 4'd1;
    endcase
  endfunction

  function automatic buffer_t next_buffer(input buffer_t index);
    return index == buffer_t'(Buffers - 1) ? '0 : index + 1'b1;
  endfunction

  logic active_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // SLOT CAPTURE
  // Rotation keeps the shape, tag and prior factor of a load, and needs no last flag.
  // verilator lint_off UNUSEDSIGNAL
  hx_slot_desc_t bcast_desc;
  logic bcast_last_unused;
  // verilator lint_on UNUSEDSIGNAL
  logic desc_beat;
  logic qh_beat;
  streams_t [NumSlots-1:0] slot_streams_q;
  hx_tag_t [NumSlots-1:0] slot_tag_q;
  logic [3:0] load_antennas_q;
  streams_t load_streams_q;
  hx_mod_e [MaxStreams-1:0] load_mod_q;
  logic [MaxStreams-1:0][2:0] load_perm_q;
  logic [NumSlots-1:0] slot_prior_q;
  pairs_t [NumSlots-1:0] slot_pairs_q;
  logic [NumSlots-1:0] slot_zero_q;
  exponent_t [NumSlots-1:0] slot_exponent_q;
  recip_t [NumSlots-1:0] slot_recip_q;
  row_t qh_wdata;

  assign bcast_desc = hx_slot_desc_t'(bcast_i.payload[DescBits-1:0]);
  assign bcast_last_unused = bcast_i.last;
  assign desc_beat  = bcast_i.valid && bcast_i.kind == BcDesc;
  assign qh_beat    = bcast_i.valid && bcast_i.kind == BcQh;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_streams_q  <= '0;
      slot_tag_q      <= '0;
      slot_prior_q    <= '0;
      load_antennas_q <= '0;
      load_streams_q  <= '0;
      load_mod_q      <= '0;
      load_perm_q     <= '0;
    end else if (desc_beat) begin
      slot_streams_q[bcast_i.slot] <= bcast_desc.streams;
      slot_tag_q[bcast_i.slot]     <= bcast_desc.tag;
      slot_prior_q[bcast_i.slot]   <= bcast_desc.prior;
      load_antennas_q              <= bcast_desc.antennas;
      load_streams_q               <= bcast_desc.streams;
      load_mod_q                   <= bcast_desc.mod_det;
      load_perm_q                  <= bcast_desc.perm;
    end
  end

  // Unused antennas are zeroed here, because the raw vector buffer passes their samples on.
  always_comb begin
    qh_wdata = row_t'(bcast_i.payload[RowWidth-1:0]);
    for (int a = 0; a < MaxAntennas; a++) begin
      if (4'(a) >= load_antennas_q) begin
        qh_wdata[a] = '0;
      end
    end
  end

  // OUTPUT LAYOUT
  // Each Q1^H row beat also writes its detection column's place in the LLR vector, so that
  // the column table is read beside the row.
  column_t column_wdata;
  pairs_t  load_pairs;

  always_comb begin
    column_wdata.bits   = hx_mod_bits(load_mod_q[bcast_i.index]);
    column_wdata.offset = '0;
    load_pairs          = '0;
    for (int k = 0; k < MaxStreams; k++) begin
      if (4'(k) < load_streams_q) begin
        load_pairs = load_pairs + pairs_t'(hx_mod_bits(load_mod_q[k]));
        if (load_perm_q[k] < load_perm_q[bcast_i.index]) begin
          column_wdata.offset = column_wdata.offset + pairs_t'(hx_mod_bits(load_mod_q[k]));
        end
      end
    end
  end

  // PRIOR FACTOR
  logic recip_done;
  hx_slot_t recip_slot;
  logic recip_zero;
  exponent_t recip_exponent;
  recip_t recip_value;

  hx_rot_recip u_recip (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .start_i     (desc_beat),
      .slot_i      (bcast_i.slot),
      .inv_sigma2_i(bcast_desc.inv_sigma2),
      .llr_scale_i (bcast_desc.llr_scale),
      .done_o      (recip_done),
      .slot_o      (recip_slot),
      .zero_o      (recip_zero),
      .exponent_o  (recip_exponent),
      .recip_o     (recip_value)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_pairs_q    <= '0;
      slot_zero_q     <= '0;
      slot_exponent_q <= '0;
      slot_recip_q    <= '0;
    end else begin
      if (qh_beat) begin
        slot_pairs_q[bcast_i.slot] <= load_pairs;
      end
      if (recip_done) begin
        slot_zero_q[recip_slot]     <= recip_zero;
        slot_exponent_q[recip_slot] <= recip_exponent;
        slot_recip_q[recip_slot]    <= recip_value;
      end
    end
  end

  logic qh_re;
  logic [QhAddrWidth-1:0] qh_raddr;
  logic [RowWidth-1:0] qh_rdata;
  column_t column_rdata;

  // JOB REGISTER
  logic job_valid_q;
  hx_slot_t job_slot_q;
  hx_tag_t job_tag_q;
  streams_t job_streams_q;
  hx_vidx_t job_index_q;
  hx_slot_t job_slot_d;
  streams_t job_streams_d;
  logic pop;
  logic pop_end;
  logic take;

  assign pop = vec_valid_i && vec_ready_o;
  assign pop_end = pop && vec_i.job_end;
  assign dispatch_ready_o = active_q && (!job_valid_q || pop_end);
  assign take = dispatch_valid_i && dispatch_ready_o;
  assign job_slot_d = take ? dispatch_i.slot : job_slot_q;
  assign job_streams_d = take ? slot_streams_q[dispatch_i.slot] : job_streams_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q   <= 1'b0;
      job_slot_q    <= '0;
      job_tag_q     <= '0;
      job_streams_q <= '0;
      job_index_q   <= '0;
    end else begin
      if (take) begin
        job_valid_q <= 1'b1;
        job_tag_q   <= dispatch_i.tag;
        job_index_q <= '0;
      end else if (pop) begin
        job_valid_q <= !vec_i.job_end;
        job_index_q <= job_index_q + 1'b1;
      end
      job_slot_q    <= job_slot_d;
      job_streams_q <= job_streams_d;
    end
  end

  // BUNDLE BUFFERS, STATE
  buf_state_e [Buffers-1:0] buf_state_q;
  hx_bnd_t [Buffers-1:0] buf_bnd_q;
  row_count_t [Buffers-1:0] buf_rows_q;  // rows not yet written
  buffer_t fill_q;
  buffer_t out_q;
  buf_state_e fill_state;
  members_t fill_members;
  members_t limit;
  logic can_open;
  logic can_extend;
  logic opening;
  logic close_full;
  logic close_idle;
  logic accept;
  logic older_waiting;
  logic continuing;
  members_t members_after;

  assign limit = bundle_limit(job_streams_q);

  // The buffers are read by compare rather than by index, because the ring never holds index 3
  // and a read there would be undefined.
  always_comb begin
    fill_state   = BufFree;
    fill_members = '0;
    for (int b = 0; b < Buffers; b++) begin
      if (fill_q == buffer_t'(b)) begin
        fill_state   = buf_state_q[b];
        fill_members = buf_bnd_q[b].members;
      end
    end
  end

  // A buffer is reused in the cycle the tree takes its bundle, so short bundles leave no gap.
  assign can_open = fill_state == BufFree || (accept && out_q == fill_q);
  assign can_extend = fill_state == BufFilling && fill_members < limit;
  assign vec_ready_o = active_q && job_valid_q && !continuing && (can_open || can_extend);
  assign opening = pop && can_open;
  assign members_after = opening ? members_t'(1) : fill_members + 1'b1;
  assign close_full = pop && (members_after == limit || vec_i.job_end);
  assign accept = root_valid_o && root_ready_i;

  // Buffers are used in ring order, so the closed bundles ahead of a filling one sit from
  // out_q up to fill_q.
  assign older_waiting = out_q != fill_q && !(accept && next_buffer(out_q) == fill_q);

  // A part-filled bundle closes only when the tree could take it now and no vector is waiting.
  assign close_idle = fill_state == BufFilling && !continuing && !vec_valid_i
      && root_ready_i && !older_waiting;

  // ISSUE
  row_count_t rows_left_q;  // rows of the current member still to issue
  row_count_t rows_left_d;
  hx_slot_t issue_slot_q;
  hx_slot_t issue_slot_d;
  buffer_t issue_buffer_q;
  position_t issue_position_q;
  row_t y_q;
  logic issue_valid;
  row_tag_t issue_tag;
  row_t issue_y;

  assign continuing = rows_left_q != '0;
  assign issue_valid = pop || continuing;
  assign issue_tag.buffer = pop ? fill_q : issue_buffer_q;
  assign issue_tag.position = opening ? '0 : issue_position_q;
  assign issue_y = pop ? vec_i.y : y_q;
  assign issue_slot_d = pop ? job_slot_q : issue_slot_q;

  always_comb begin
    rows_left_d = '0;
    if (pop) begin
      rows_left_d = row_count_t'(job_streams_q - 1'b1);
    end else if (continuing) begin
      rows_left_d = rows_left_q - 1'b1;
    end
  end

  // Only held slots are read. With no row pending the held job's top row is read for a pop.
  assign qh_re = rows_left_d != '0 || take || (job_valid_q && !pop_end);

  always_comb begin
    if (rows_left_d != '0) begin
      qh_raddr = {issue_slot_d, RowIndexWidth'(rows_left_d - 1'b1)};
    end else begin
      qh_raddr = {job_slot_d, RowIndexWidth'(job_streams_d - 1'b1)};
    end
  end

  hx_rf_1r1w #(
      .Words(QhWords),
      .Width(RowWidth)
  ) u_qh (
      .clk  (clk),
      .we   (qh_beat),
      .waddr({bcast_i.slot, bcast_i.index}),
      .wdata(qh_wdata),
      .re   (qh_re),
      .raddr(qh_raddr),
      .rdata(qh_rdata)
  );

  hx_rf_1r1w #(
      .Words(QhWords),
      .Width(ColumnWidth)
  ) u_columns (
      .clk  (clk),
      .we   (qh_beat),
      .waddr({bcast_i.slot, bcast_i.index}),
      .wdata(column_wdata),
      .re   (qh_re),
      .raddr(qh_raddr),
      .rdata(column_rdata)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_left_q      <= '0;
      issue_slot_q     <= '0;
      issue_buffer_q   <= '0;
      issue_position_q <= '0;
    end else begin
      rows_left_q  <= rows_left_d;
      issue_slot_q <= issue_slot_d;
      if (issue_valid) begin
        issue_buffer_q   <= issue_tag.buffer;
        issue_position_q <= issue_tag.position + position_t'(2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      y_q <= vec_i.y;
    end
  end

  // ROTATION PIPELINE
  logic land_valid;
  row_tag_t land_tag;
  hx_res_t land_re;
  hx_res_t land_im;

  hx_rot_row #(
      .tag_t(row_tag_t)
  ) u_row (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_valid),
      .in_tag_i   (issue_tag),
      .q_i        (row_t'(qh_rdata)),
      .y_i        (issue_y),
      .out_valid_o(land_valid),
      .out_tag_o  (land_tag),
      .out_re_o   (land_re),
      .out_im_o   (land_im)
  );

  // PRIOR CONVERSION
  // The conversion takes the issued row's detection column and lands with the row. Its
  // selects follow continuing rather than pop, to keep root_ready_i off these paths.
  hx_slot_t convert_slot;
  hx_la_t la_q;
  logic land_prior_valid;
  hx_prior_lvl_t land_prior_re;
  hx_prior_lvl_t land_prior_im;

  assign convert_slot = continuing ? issue_slot_q : job_slot_q;

  always_ff @(posedge clk) begin
    if (vec_valid_i && !continuing) begin
      la_q <= vec_i.la;
    end
  end

  hx_rot_prior u_prior (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .load_i     (continuing || vec_valid_i),
      .in_valid_i (issue_valid),
      .enable_i   (slot_prior_q[convert_slot]),
      .la_i       (continuing ? la_q : vec_i.la),
      .offset_i   (column_rdata.offset),
      .bits_i     (column_rdata.bits),
      .zero_i     (slot_zero_q[convert_slot]),
      .exponent_i (slot_exponent_q[convert_slot]),
      .recip_i    (slot_recip_q[convert_slot]),
      .out_valid_o(land_prior_valid),
      .out_re_o   (land_prior_re),
      .out_im_o   (land_prior_im)
  );

  // RAW PRIORS
  // A member's raw LLRs are placed one cycle after its pop, from la_q, so that the wide
  // buffer write hangs off registered controls. The first row lands a cycle later still.
  logic placed_valid_q;
  logic placed_open_q;
  buffer_t placed_buffer_q;
  logic placed_prior_q;
  pairs_t placed_base_q;
  pairs_t fill_pairs_q;  // LLR pairs already in the filling buffer
  hx_la_t placed_la;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_valid_q <= 1'b0;
      placed_open_q <= 1'b0;
      placed_buffer_q <= '0;
      placed_prior_q <= 1'b0;
      placed_base_q <= '0;
      fill_pairs_q <= '0;
    end else begin
      placed_valid_q <= pop;
      if (pop) begin
        placed_open_q   <= opening;
        placed_buffer_q <= fill_q;
        placed_prior_q  <= slot_prior_q[job_slot_q];
        placed_base_q   <= opening ? '0 : fill_pairs_q;
        fill_pairs_q    <= (opening ? '0 : fill_pairs_q) + slot_pairs_q[job_slot_q];
      end
    end
  end

  // Only members after the first are shifted. They belong to jobs of at most four streams,
  // whose vectors hold at most 40 LLRs, so the shifter takes the low half of la_q.
  always_comb begin
    placed_la = '0;
    if (placed_prior_q) begin
      if (placed_base_q == '0) begin
        placed_la = la_q;
      end else begin
        placed_la = hx_la_t'(la_q[SharedLlrs-1:0]) << {placed_base_q, 4'b0000};
      end
    end
  end

  // BUNDLE BUFFERS, UPDATE
  hx_res_t [Buffers-1:0][MaxLevels-1:0] buf_res_q;
  hx_prior_t [Buffers-1:0] buf_pri_q;
  hx_la_t [Buffers-1:0] buf_la_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_state_q <= {Buffers{BufFree}};
      buf_bnd_q   <= '0;
      buf_rows_q  <= '0;
      fill_q      <= '0;
      out_q       <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (accept && out_q == buffer_t'(b)) begin
          buf_state_q[b] <= BufFree;
        end
        if (pop && fill_q == buffer_t'(b)) begin
          if (opening) begin
            buf_state_q[b]           <= BufFilling;
            buf_bnd_q[b].prior       <= slot_prior_q[job_slot_q];
            buf_bnd_q[b].slot        <= job_slot_q;
            buf_bnd_q[b].tag         <= job_tag_q;
            buf_bnd_q[b].first_index <= job_index_q;
            buf_bnd_q[b].levels      <= {job_streams_q, 1'b0};
          end
          buf_bnd_q[b].members <= members_after;
          buf_bnd_q[b].job_end <= vec_i.job_end;
        end
        if ((close_full || close_idle) && fill_q == buffer_t'(b)) begin
          buf_state_q[b] <= BufClosed;
        end
        buf_rows_q[b] <= buf_rows_q[b]
            + ((pop && fill_q == buffer_t'(b)) ? row_count_t'(job_streams_q) : '0)
            - row_count_t'(land_valid && land_tag.buffer == buffer_t'(b));
      end
      if (close_full || close_idle) begin
        fill_q <= next_buffer(fill_q);
      end
      if (accept) begin
        out_q <= next_buffer(out_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Buffers; b++) begin
      if (opening && fill_q == buffer_t'(b)) begin
        buf_res_q[b] <= '0;
      end
    end
    if (land_valid) begin
      buf_res_q[land_tag.buffer][land_tag.position]      <= land_im;
      buf_res_q[land_tag.buffer][land_tag.position+1'b1] <= land_re;
    end
  end

  // The priors are cleared a cycle after the opening, still a cycle ahead of the first land.
  always_ff @(posedge clk) begin
    for (int b = 0; b < Buffers; b++) begin
      if (placed_valid_q && placed_buffer_q == buffer_t'(b)) begin
        if (placed_open_q) begin
          buf_pri_q[b] <= '0;
          buf_la_q[b]  <= placed_la;
        end else begin
          buf_la_q[b] <= buf_la_q[b] | placed_la;
        end
      end
    end
    if (land_prior_valid) begin
      buf_pri_q[land_tag.buffer][land_tag.position]      <= land_prior_im;
      buf_pri_q[land_tag.buffer][land_tag.position+1'b1] <= land_prior_re;
    end
  end

  // ROOT RECORD
  always_comb begin
    root_valid_o    = 1'b0;
    root_bnd_o      = '0;
    root_pri_o      = '0;
    root_la_o       = '0;
    root_rec_o      = '0;
    root_rec_o.live = 1'b1;
    for (int b = 0; b < Buffers; b++) begin
      if (out_q == buffer_t'(b)) begin
        root_valid_o   = buf_state_q[b] == BufClosed && buf_rows_q[b] == '0;
        root_bnd_o     = buf_bnd_q[b];
        root_pri_o     = buf_pri_q[b];
        root_la_o      = buf_la_q[b];
        root_rec_o.res = buf_res_q[b];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic la_in_range(input hx_la_t la, input pairs_t pairs);
    for (int k = 0; k < MaxBits; k++) begin
      if (la[k] == hx_llr_t'(-128) || (32'(k) >= 2 * 32'(pairs) && la[k] != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_vec_tag :
  assert property (@(posedge clk) disable iff (!rst_ni) pop |-> vec_i.tag == job_tag_q)
  else $error("hx_rot: vector tag %0h under job tag %0h", vec_i.tag, job_tag_q);

  a_pop_held_job :
  assert property (@(posedge clk) disable iff (!rst_ni) pop |-> job_valid_q)
  else $error("hx_rot: vector popped with no job held");

  a_dispatch_loaded :
  assert property (@(posedge clk) disable iff (!rst_ni)
      take |-> slot_tag_q[dispatch_i.slot] == dispatch_i.tag)
  else $error("hx_rot: job dispatched to a slot loaded for another tag");

  // the issue stage multiplies the word read in the cycle before, so that read must have been made
  a_issue_read :
  assert property (@(posedge clk) disable iff (!rst_ni) issue_valid |-> $past(qh_re))
  else $error("hx_rot: row issued with no Q1^H read in the cycle before");

  a_root_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      root_valid_o && !root_ready_i |=> root_valid_o && $stable(
      root_rec_o
  ) && $stable(
      root_bnd_o
  ) && $stable(
      root_pri_o
  ) && $stable(
      root_la_o
  ))
  else $error("hx_rot: root record changed before it was taken");

  a_plain_bundle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      root_valid_o && !root_bnd_o.prior |-> root_pri_o == '0 && root_la_o == '0)
  else $error("hx_rot: priors in a bundle of slot %0d, which has none", root_bnd_o.slot);

  // The conversion takes magnitudes of 0 to 127, and the raw LLRs are merged by OR.
  a_la_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pop && slot_prior_q[job_slot_q] |-> la_in_range(
      vec_i.la, slot_pairs_q[job_slot_q]
  ))
  else $error("hx_rot: a priori LLR of -128, or one past the vector's LLR count");

  a_bundle_fits :
  assert property (@(posedge clk) disable iff (!rst_ni)
      root_valid_o |-> root_bnd_o.members <= bundle_limit(
      streams_t'(root_bnd_o.levels >> 1)
  ) && 32'(root_bnd_o.members) * 32'(root_bnd_o.levels) <= MaxLevels)
  else $error("hx_rot: bundle of %0d members at %0d levels", root_bnd_o.members, root_bnd_o.levels);

  a_open_empty :
  assert property (@(posedge clk) disable iff (!rst_ni) opening |-> buf_rows_q[fill_q] == '0)
  else $error("hx_rot: bundle opened in buffer %0d with rows still to land", fill_q);

  a_ring_index :
  assert property (@(posedge clk) disable iff (!rst_ni)
      32'(fill_q) < Buffers && 32'(out_q) < Buffers)
  else $error("hx_rot: buffer index out of the ring");

  a_land_expected :
  assert property (@(posedge clk) disable iff (!rst_ni)
      land_valid |-> buf_rows_q[land_tag.buffer] != '0)
  else $error("hx_rot: row written to a buffer that expects none");

  a_vec_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
      vec_i
  ))
  else $error("hx_rot: vector withdrawn or changed before it was popped");

  a_dispatch_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      dispatch_valid_i && !dispatch_ready_o |=> dispatch_valid_i && $stable(
      dispatch_i
  ))
  else $error("hx_rot: dispatch withdrawn or changed before it was taken");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
