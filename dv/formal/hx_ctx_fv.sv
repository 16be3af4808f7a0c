// Formal harness: context ring entries and detection slots have one owner, and dispatch keeps order.
module hx_ctx_fv
  import hx_pkg::*;
#(
    localparam int unsigned FillWidth = 64,
    localparam int unsigned StimWidth = 12 + FillWidth
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic [StimWidth-1:0] stim
);

  localparam int unsigned SeqWidth = 8;
  localparam int unsigned MaxAhead = 63;  // the store counts fewer than 64 early done pulses
  localparam int unsigned FillRepeat = ($bits(hx_ctx_t) + FillWidth - 1) / FillWidth;
  localparam int unsigned RingIndexWidth = $clog2(NumContexts);
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned MacroSelWidth = 2;  // contexts interleave over four macros
  localparam int unsigned WordIndexWidth = 4;  // sixteen words a context
  localparam int unsigned FracWord = 14;  // written from a holding register after the take

  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [RingIndexWidth-1:0] ring_index_t;

  // STIMULUS
  logic ctx_raw;
  logic reject_raw;
  logic done_raw;
  logic dispatch_ready;
  ring_index_t watch_in;
  logic [FillWidth-1:0] fill;

  assign ctx_raw = stim[0];
`ifdef HX_FV_ACCEPTED
  // The inductive proofs run on accepted jobs only. Rejected jobs would need the count of
  // accepted entries in the queue as a further invariant.
  assign reject_raw = 1'b0;
  assign done_raw   = stim[3];
`elsif FORMAL
  assign reject_raw = stim[1] && stim[2];
  assign done_raw   = stim[3];
`else
  // In simulation, done pulses come only in the last eighth of every 8,192 cycles and
  // rejected contexts only in the second half, so that the ring and the slots fill up.
  logic [12:0] phase_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign reject_raw = stim[1] && stim[2] && phase_q[12];
  assign done_raw   = stim[3] && phase_q[12:10] == '1;
`endif
  assign dispatch_ready = stim[4] || stim[5];
  assign watch_in = stim[6+:RingIndexWidth];
  assign fill = stim[12+:FillWidth];

  // WATCHED RING ENTRY
  // One ring entry, chosen freely in reset, is followed from the context written to it
  // until that job's done pulse.
  ring_index_t watch_q;

  // The free choice is sampled while reset is held, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      watch_q <= watch_in;
    end
  end
  // verilator lint_on SYNCASYNCNET

  // JOB ORDER
  // Jobs are numbered in context order. A done pulse names the oldest job without one. A
  // rejected job can finish before its context arrives, and its context must then arrive
  // rejected. At most MaxAhead jobs finish that way before their contexts. An accepted job
  // finishes only after its dispatch was taken.
  seq_t arrived_q;  // contexts taken
  seq_t finished_q;  // done pulses
  seq_t ring_seq_q;  // accepted contexts taken
  seq_t free_seq_q;  // done pulses of accepted jobs
  seq_t load_seq_q;  // slot loads finished
  seq_t dispatch_seq_q;  // dispatches taken
  seq_t done_lead;
  logic done_ahead;
  logic head_rejected;

  assign done_lead  = finished_q - arrived_q;
  assign done_ahead = done_lead != '0 && !done_lead[SeqWidth-1];

  // CONTEXT SOURCE
  logic ctx_valid;
  logic ctx_ready;
  logic ctx_hold_q;
  logic ctx_rejected;
  logic ctx_rejected_q;
  logic [FillWidth-1:0] fill_q;
  hx_ctx_t ctx;
  logic push;

  assign ctx_valid = ctx_hold_q || ctx_raw;
  assign ctx_rejected = ctx_hold_q ? ctx_rejected_q : (done_ahead || reject_raw);
  assign push = ctx_valid && ctx_ready;

  always_comb begin
    ctx = $bits(hx_ctx_t)'({FillRepeat{ctx_hold_q ? fill_q : fill}});
    ctx.job.status = ctx_rejected ? StShape : StOk;
    if (!ctx_rejected) begin
      ctx.job.tag = hx_tag_t'(ring_seq_q);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_hold_q <= 1'b0;
      ctx_rejected_q <= 1'b0;
      fill_q <= '0;
    end else begin
      ctx_hold_q <= ctx_valid && !ctx_ready;
      if (!ctx_hold_q) begin
        ctx_rejected_q <= ctx_rejected;
        fill_q <= fill;
      end
    end
  end

  // DONE SOURCE
  logic done_legal;
  logic done_rejected;
  hx_done_t done;

  always_comb begin
`ifdef HX_FV_ACCEPTED
    done_rejected = 1'b0;
`ifdef HX_FV_RING
    // the ring proof lets a job finish at any time after its context arrived
    done_legal = finished_q != arrived_q && !done_ahead;
`else
    done_legal = finished_q != arrived_q && !done_ahead && free_seq_q != dispatch_seq_q;
`endif
`else
    if (finished_q == arrived_q) begin
      // the job's context may be on offer already, and then its kind is fixed
      done_rejected = !(ctx_valid && !ctx_rejected);
      done_legal = done_rejected;
    end else if (done_ahead) begin
      done_rejected = 1'b1;
      done_legal = 32'(done_lead) < MaxAhead;
    end else begin
      done_rejected = head_rejected;
      done_legal = head_rejected || free_seq_q != dispatch_seq_q;
    end
`endif
  end

  always_comb begin
    done = '0;
    done.valid = done_raw && done_legal;
    done.eoj.status = done_rejected ? StShape : StOk;
    done.eoj.tag = hx_tag_t'(finished_q);
  end

  // DUT
  logic ctx_ready_unit;
  // only the valid, slot and last fields of the broadcast are followed
  // verilator lint_off UNUSEDSIGNAL
  hx_bcast_t bcast;
  // verilator lint_on UNUSEDSIGNAL
  logic dispatch_valid;
  hx_dispatch_t dispatch;
  logic dispatch_take;

  hx_ctx u_dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .ctx_valid_i     (ctx_valid),
      .ctx_ready_o     (ctx_ready_unit),
      .ctx_i           (ctx),
      .bcast_o         (bcast),
      .dispatch_valid_o(dispatch_valid),
      .dispatch_ready_i(dispatch_ready),
      .dispatch_o      (dispatch),
      .done_i          (done)
  );

  assign ctx_ready = ctx_ready_unit;
  assign dispatch_take = dispatch_valid && dispatch_ready;

`ifdef FORMAL
  // The kind of an arrived job is read from the store's own queue head, which is where
  // the prover would otherwise need a second record of every queued job.
  assign head_rejected = u_dut.rejected_q[u_dut.head_q[RingIndexWidth-1:0]];
`else
  // KIND RECORD
  logic [2**SeqWidth-1:0] kind_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= '0;
    end else if (push) begin
      kind_q[arrived_q] <= ctx_rejected;
    end
  end

  assign head_rejected = kind_q[finished_q];
`endif

  // SCOREBOARD
  logic watch_held_q;
  logic [NumSlots-1:0] slot_held_q;
  logic [NumSlots-1:0][SlotWidth-1:0] slot_of_q;  // slot of each load, by load number
  logic load_done;
  logic free;

  assign load_done = bcast.valid && bcast.last;
  assign free = done.valid && !done_rejected;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      finished_q <= '0;
      ring_seq_q <= '0;
      free_seq_q <= '0;
      load_seq_q <= '0;
      dispatch_seq_q <= '0;
      watch_held_q <= 1'b0;
      slot_held_q <= '0;
      slot_of_q <= '0;
    end else begin
      if (push) begin
        arrived_q <= arrived_q + 1'b1;
      end
      if (done.valid) begin
        finished_q <= finished_q + 1'b1;
      end
      if (push && !ctx_rejected) begin
        ring_seq_q <= ring_seq_q + 1'b1;
      end
      if (free) begin
        free_seq_q <= free_seq_q + 1'b1;
      end
      if (dispatch_take) begin
        dispatch_seq_q <= dispatch_seq_q + 1'b1;
      end

      if (push && !ctx_rejected && ring_index_t'(ring_seq_q) == watch_q) begin
        watch_held_q <= 1'b1;
      end else if (free && ring_index_t'(free_seq_q) == watch_q) begin
        watch_held_q <= 1'b0;
      end

      if (load_done) begin
        load_seq_q <= load_seq_q + 1'b1;
        slot_of_q[SlotWidth'(load_seq_q)] <= bcast.slot;
      end
      for (int s = 0; s < NumSlots; s++) begin
        if (load_done && bcast.slot == SlotWidth'(s)) begin
          slot_held_q[s] <= 1'b1;
        end else if (free && slot_of_q[SlotWidth'(free_seq_q)] == SlotWidth'(s)) begin
          slot_held_q[s] <= 1'b0;
        end
      end
    end
  end

  // RING WRITES
  // A context is held from its take, and only its own fraction word may be written after
  // that, once, before the next accepted context is taken.
  logic [3:0] watch_written;
  logic [3:0] watch_frac;
  logic frac_open_q;  // the watched entry was the last taken and its fraction word is due
  logic frac_written;
  logic frac_ok;

  for (genvar m = 0; m < 4; m++) begin : g_macro
    assign watch_written[m] = u_dut.g_ram[m].ram_write
        && MacroSelWidth'(m) == watch_q[MacroSelWidth-1:0]
        && u_dut.g_ram[m].ram_addr[WordIndexWidth+:RingIndexWidth-MacroSelWidth]
            == watch_q[RingIndexWidth-1:MacroSelWidth];
    assign watch_frac[m] = watch_written[m] && frac_open_q
        && u_dut.g_ram[m].ram_addr[WordIndexWidth-1:0] == WordIndexWidth'(FracWord);
  end

  assign frac_written = watch_frac != '0;
  assign frac_ok = !(push && !ctx_rejected && frac_open_q && !frac_written);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_open_q <= 1'b0;
    end else if (push && !ctx_rejected) begin
      frac_open_q <= ring_index_t'(ring_seq_q) == watch_q;
    end else if (frac_written) begin
      frac_open_q <= 1'b0;
    end
  end

  logic ring_ok;
  logic slot_ok;
  logic dispatch_ok;
  logic loads_ok;
  seq_t loads_open;

  assign ring_ok = !(watch_held_q && (watch_written & ~watch_frac) != '0);
  assign slot_ok = !(bcast.valid && slot_held_q[bcast.slot]);
  // A dispatch is offered from the cycle of its load's last beat.
  assign dispatch_ok = dispatch.ctx == ring_index_t'(dispatch_seq_q)
      && (dispatch_seq_q != load_seq_q ? dispatch.slot == slot_of_q[SlotWidth'(dispatch_seq_q)]
                                       : load_done && dispatch.slot == bcast.slot);
  assign loads_open = load_seq_q - free_seq_q;
  assign loads_ok = 32'(loads_open) <= NumSlots;

`ifdef FORMAL
  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (!init_q || !rst_ni);
  end

  // INDUCTIVE STRENGTHENING
  // These tie the harness counters to the store's pointers, so that k-induction closes.
  logic [RingIndexWidth:0] watch_offset;
  logic queue_matches;

  assign watch_offset = {1'b0, watch_q - u_dut.free_ctx_q[RingIndexWidth-1:0]};
  assign queue_matches = done_lead[SeqWidth-1] || done_lead == '0
      ? 32'(u_dut.queue_count) == 32'(seq_t'(arrived_q - finished_q)) && u_dut.ahead_q == '0
      : u_dut.queue_count == '0 && 32'(u_dut.ahead_q) == 32'(done_lead);

`ifdef HX_FV_ACCEPTED
  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      assert (32'(u_dut.write_ctx_q) == 32'(ring_seq_q[RingIndexWidth:0]));
      assert (32'(u_dut.free_ctx_q) == 32'(free_seq_q[RingIndexWidth:0]));
      assert (queue_matches);
      assert (32'(u_dut.ring_count) <= NumContexts);
      assert (32'(u_dut.queue_count) <= 64);
      assert (watch_held_q == (watch_offset < u_dut.ring_count));
      assert (!(ctx_hold_q && !ctx_rejected_q && done_ahead));
      assert (u_dut.rejected_q == '0 && !ctx_rejected_q);
      assert (u_dut.queue_count == u_dut.ring_count);
      assert (32'(done_lead) <= MaxAhead || done_lead[SeqWidth-1]);
      assert (frac_open_q == (u_dut.frac_pending_q && u_dut.frac_ctx_q == watch_q));
      assert (!u_dut.frac_pending_q
          || 32'(u_dut.frac_ctx_q) == 32'(ring_index_t'(ring_seq_q - 1'b1)));
    end
  end
`endif

`ifdef HX_FV_RING
  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      assert (ring_ok);
    end
  end
`elsif HX_FV_SLOT
  // SLOT STRENGTHENING
  logic [RingIndexWidth:0] loads_started;
  logic [RingIndexWidth:0] slots_open;
  logic [RingIndexWidth:0] held_open;
  logic [SlotWidth:0] dispatch_count;
  logic [NumSlots-1:0] busy_expected;
  logic [NumSlots-1:0] held_expected;
  logic [NumSlots-1:0] slot_of_ok;
  logic [NumSlots-1:0] entry_ok;
  logic beat_expected;

  logic started_q;  // a load has started since reset
  logic finish_q;  // the loader finished a load in the cycle before, whose last beat is out now
  logic [SlotWidth-1:0] beat_slot;
  seq_t pushed_seq;  // loads pushed into the dispatch FIFO

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      finish_q  <= 1'b0;
    end else begin
      if (u_dut.start) begin
        started_q <= 1'b1;
      end
      finish_q <= u_dut.finish;
    end
  end

  assign beat_slot = finish_q && u_dut.load_busy_q ? u_dut.current_slot_q - 1'b1
                                                   : u_dut.current_slot_q;
  assign pushed_seq = load_seq_q + seq_t'(finish_q);

  assign loads_started = u_dut.load_ctx_q;
  assign slots_open = loads_started - free_seq_q[RingIndexWidth:0];
  assign held_open = load_seq_q[RingIndexWidth:0] - free_seq_q[RingIndexWidth:0];
  assign dispatch_count = (SlotWidth + 1)'(pushed_seq - dispatch_seq_q);
  assign beat_expected = (u_dut.load_busy_q && u_dut.load_step_q >= 5'd3) || finish_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      busy_expected[s] = 32'(SlotWidth'(SlotWidth'(s) - u_dut.free_slot_q)) < 32'(slots_open);
      held_expected[s] = 32'(SlotWidth'(SlotWidth'(s) - SlotWidth'(free_seq_q))) < 32'(held_open);
      slot_of_ok[s] = slot_of_q[s] == SlotWidth'(s) || !held_expected[s];
      entry_ok[s] = s >= 32'(dispatch_count)
          || (u_dut.u_dispatch.mem_q[SlotWidth'(dispatch_seq_q+seq_t'(s))].slot
              == SlotWidth'(dispatch_seq_q + seq_t'(s))
          && u_dut.u_dispatch.mem_q[SlotWidth'(dispatch_seq_q+seq_t'(s))].ctx
              == ring_index_t'(dispatch_seq_q + seq_t'(s)));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      assert (slot_ok);
      assert (!dispatch_take || dispatch_ok);
      assert (loads_ok);
      assert (u_dut.load_slot_q == SlotWidth'(loads_started));
      assert (u_dut.free_slot_q == SlotWidth'(free_seq_q));
      assert (loads_started == load_seq_q[RingIndexWidth:0] + 7'(u_dut.load_busy_q) + 7'(finish_q));
      assert (!u_dut.load_busy_q || u_dut.load_step_q <= 5'd19);
      assert (!finish_q || !u_dut.load_busy_q || u_dut.load_step_q == 5'd0);
      assert (bcast.valid == beat_expected);
      assert (!bcast.valid || (bcast.slot == beat_slot && bcast.last == finish_q));
      assert (!started_q || (u_dut.current_slot_q == SlotWidth'(loads_started - 1'b1)
          && u_dut.current_ctx_q == ring_index_t'(loads_started - 1'b1)));
      assert (32'(slots_open) <= NumSlots);
      assert (started_q || (loads_started == '0 && !u_dut.load_busy_q && !finish_q));
      assert (u_dut.slot_busy_q == busy_expected);
      assert (slot_held_q == held_expected);
      assert (slot_of_ok == '1);
      assert (u_dut.u_dispatch.count_q == dispatch_count);
      assert (u_dut.u_dispatch.rd_ptr_q == SlotWidth'(dispatch_seq_q));
      assert (u_dut.u_dispatch.wr_ptr_q == SlotWidth'(pushed_seq));
      assert (seq_t'(dispatch_seq_q - free_seq_q) <= seq_t'(pushed_seq - free_seq_q));
      assert (entry_ok == '1);
      assert (u_dut.load_ptr_q - u_dut.head_q == slots_open);
      assert (u_dut.load_ctx_q - u_dut.free_ctx_q == slots_open);
      assert (32'(slots_open) <= 32'(u_dut.ring_count));
    end
  end
`else
  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      assert (slot_ok);
      assert (!dispatch_take || dispatch_ok);
      assert (loads_ok);
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      cover (dispatch_take && done.valid && done_rejected);
    end
  end
`else
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  // PROPERTIES
  a_ring_owner :
  assert property (@(posedge clk) disable iff (!rst_ni) watch_written != '0 |-> ring_ok)
  else $error("hx_ctx_fv: ring entry %0d written while referenced", watch_q);

  a_frac_in_time :
  assert property (@(posedge clk) disable iff (!rst_ni) frac_ok)
  else $error("hx_ctx_fv: fraction word of entry %0d not written before the next take", watch_q);

  a_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_ni) bcast.valid |-> slot_ok)
  else $error("hx_ctx_fv: slot %0d loaded while held", bcast.slot);

  a_dispatch_order :
  assert property (@(posedge clk) disable iff (!rst_ni) dispatch_take |-> dispatch_ok)
  else $error("hx_ctx_fv: dispatch %0d out of order", dispatch_seq_q);

  a_dispatch_tag :
  assert property (@(posedge clk) disable iff (!rst_ni)
      dispatch_take |-> dispatch.tag == hx_tag_t'(dispatch_seq_q))
  else $error("hx_ctx_fv: dispatch %0d carries another job's tag", dispatch_seq_q);

  a_loads_open :
  assert property (@(posedge clk) disable iff (!rst_ni) loads_ok)
  else $error("hx_ctx_fv: more slot loads open than slots");

  a_kind_record :
  assert property (@(posedge clk) disable iff (!rst_ni)
      u_dut.head_q != u_dut.tail_q |->
      u_dut.rejected_q[u_dut.head_q[RingIndexWidth-1:0]] == head_rejected)
  else $error("hx_ctx_fv: queue head kind differs from the job record");

  // FILL REACHED
  int unsigned ring_peak;
  int unsigned dispatches;
  int unsigned watch_writes;

  always_ff @(posedge clk) begin
    if (rst_ni) begin
      if (32'(u_dut.ring_count) > ring_peak) begin
        ring_peak <= 32'(u_dut.ring_count);
      end
      dispatches   <= dispatches + 32'(dispatch_take);
      watch_writes <= watch_writes + 32'(watch_written != '0);
    end
  end

  final begin
    $display("hx_ctx_fv: %0d dispatches, ring peak %0d of %0d, %0d writes to entry %0d",
             dispatches, ring_peak, NumContexts, watch_writes, watch_q);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
