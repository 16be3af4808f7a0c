// Formal harness: one status beat per job, in order, behind exactly its delivered packets, and
// a report beat directly behind the status beat of every report job.
module hx_out_fv
  import hx_pkg::*;
#(
    parameter int unsigned VecDepth = 4,  // the formatter's vector FIFO depth, for the helpers
    localparam int unsigned Jobs = 4,  // job pattern length
    localparam int unsigned CountWidth = 2,  // delivered counts 0 to 3
    localparam int unsigned PtrWidth = (VecDepth > 1) ? $clog2(VecDepth) : 1,
    localparam int unsigned FifoCountWidth = $clog2(VecDepth + 1),
    localparam int unsigned StimWidth = 12 + $bits(
        hx_eoj_t
    ) + (CountWidth + 1) * Jobs + $bits(
        hx_llr_vec_t
    ) + $bits(
        hx_report_t
    )
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic [StimWidth-1:0] stim
`ifdef FORMAL
    ,
    // probes of the formatter's state, connected by the proof script (see PROOF HELPERS)
    input logic dut_active,
    input logic dut_is_status,
    input logic dut_is_report,
    input logic dut_report_due,
    input logic dut_in_packet,
    input logic [2:0] dut_beat,
    input logic dut_closed,
    input hx_count_t dut_started,
    input logic [FifoCountWidth-1:0] dut_count,
    input logic [PtrWidth-1:0] dut_rd_ptr,
    input logic [PtrWidth-1:0] dut_wr_ptr,
    input hx_llr_vec_t [VecDepth-1:0] dut_mem
`endif
);

  localparam int unsigned JobWidth = 4;  // wide enough for the sources' lead in both directions

  typedef logic [CountWidth-1:0] count_t;

  // STIMULUS
  logic eoj_raw;
  logic vec_raw;
  logic ready_raw;
  logic [6:0] bytes_raw;
  hx_eoj_t eoj_fields;
  hx_llr_vec_t llr_fields;
  count_t [Jobs-1:0] pattern_in;
  logic [Jobs-1:0] report_in;
  logic rpt_raw;
  hx_report_t rpt_fields;

  assign eoj_raw = stim[0];
  assign vec_raw = stim[1];
  assign ready_raw = stim[2] || stim[3];
  assign bytes_raw = stim[10:4];
  assign rpt_raw = stim[11];
  assign eoj_fields = stim[12+:$bits(hx_eoj_t)];
  assign pattern_in = stim[12+$bits(hx_eoj_t)+:CountWidth*Jobs];
  assign report_in = stim[12+$bits(hx_eoj_t)+CountWidth*Jobs+:Jobs];
  assign llr_fields = stim[12+$bits(hx_eoj_t)+(CountWidth+1)*Jobs+:$bits(hx_llr_vec_t)];
  assign rpt_fields = stim[12+$bits(hx_eoj_t)+(CountWidth+1)*Jobs+$bits(hx_llr_vec_t)+:$bits(
      hx_report_t
  )];

  // JOB PATTERN
  // Job j delivers pattern[j mod Jobs] vectors and takes a report when report[j mod Jobs]
  // is set. Both are chosen freely in reset.
  count_t [Jobs-1:0] pattern_q;
  logic [Jobs-1:0] report_q;

  // The free choices are sampled while reset is held, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      pattern_q <= pattern_in;
      report_q  <= report_in;
    end
  end
  // verilator lint_on SYNCASYNCNET

  typedef logic [JobWidth-1:0] job_t;

  // the pattern repeats, so only the low job bits select it
  // verilator lint_off UNUSEDSIGNAL
  function automatic count_t delivered_of(input job_t job);
    return pattern_q[job[$clog2(Jobs)-1:0]];
  endfunction

  function automatic logic report_of(input job_t job);
    return report_q[job[$clog2(Jobs)-1:0]];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // END-OF-JOB SOURCE
  // Records are offered in job order and held stable until taken.
  logic eoj_valid;
  logic eoj_ready;
  logic eoj_hold_q;
  job_t eoj_job_q;
  hx_eoj_t eoj_free_q;
  hx_eoj_t eoj;

  assign eoj_valid = eoj_hold_q || eoj_raw;

  always_comb begin
    eoj = eoj_hold_q ? eoj_free_q : eoj_fields;
    eoj.tag = hx_tag_t'(eoj_job_q);
    eoj.delivered = hx_count_t'(delivered_of(eoj_job_q));
    eoj.report = report_of(eoj_job_q);
    if (eoj.report && hx_rejected(eoj.status)) begin
      eoj.status = StOk;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      eoj_hold_q <= 1'b0;
      eoj_job_q  <= '0;
      eoj_free_q <= '0;
    end else begin
      eoj_hold_q <= eoj_valid && !eoj_ready;
      if (!eoj_hold_q) begin
        eoj_free_q <= eoj_fields;
      end
      if (eoj_valid && eoj_ready) begin
        eoj_job_q <= eoj_job_q + 1'b1;
      end
    end
  end

  // VECTOR SOURCE
  // Vectors follow job order with consecutive indices and job_end on the last, and jobs
  // that deliver none are passed over. The front end pushes a job's record at its TLAST,
  // before any vector of the next job can be detected, so a vector of job j is offered
  // only once the record of job j - 1 has been offered.
  logic vec_valid;
  logic vec_ready;
  logic vec_hold_q;
  job_t vec_job_q;
  hx_vidx_t vec_index_q;
  hx_llr_vec_t vec_free_q;
  hx_llr_vec_t vec;
  logic vec_empty_job;
  logic vec_allowed;
  logic vec_skip;
  job_t vec_lead;
  logic [6:0] bytes;

  assign vec_empty_job = delivered_of(vec_job_q) == '0;
  assign vec_lead = vec_job_q - eoj_job_q;
  assign vec_allowed = vec_lead == '0 || vec_lead[JobWidth-1]
      || (vec_lead == job_t'(1) && eoj_valid);
  assign vec_skip = vec_empty_job && (vec_lead == '0 || vec_lead[JobWidth-1]);
  assign vec_valid = vec_hold_q || (vec_raw && vec_allowed && !vec_empty_job);

  always_comb begin
    if (bytes_raw == '0) begin
      bytes = 7'd1;
    end else if (bytes_raw > 7'(MaxBits)) begin
      bytes = bytes_raw - 7'd48;
    end else begin
      bytes = bytes_raw;
    end
  end

  always_comb begin
    vec = vec_hold_q ? vec_free_q : llr_fields;
    if (!vec_hold_q) begin
      vec.bytes = bytes;
    end
    vec.tag = hx_tag_t'(vec_job_q);
    vec.index = vec_index_q;
    vec.job_end = 32'(vec_index_q) + 1 == 32'(delivered_of(vec_job_q));
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_hold_q  <= 1'b0;
      vec_job_q   <= '0;
      vec_index_q <= '0;
      vec_free_q  <= '0;
    end else begin
      vec_hold_q <= vec_valid && !vec_ready;
      if (!vec_hold_q) begin
        vec_free_q <= vec;
      end
      if (vec_skip || (vec_valid && vec_ready && vec.job_end)) begin
        vec_job_q   <= vec_job_q + 1'b1;
        vec_index_q <= '0;
      end else if (vec_valid && vec_ready) begin
        vec_index_q <= vec_index_q + 1'b1;
      end
    end
  end

  // REPORT SOURCE
  // The quality unit's report queue: reports of the report jobs in job order, each held
  // until it is popped. Jobs without a report are passed over. The queue can run up to
  // two jobs ahead of the end-of-job queue, as the quality unit may finish a job while the
  // vectors of earlier jobs still wait.
  logic rpt_valid;
  logic rpt_ready;
  logic rpt_hold_q;
  job_t rpt_job_q;
  hx_report_t rpt_free_q;
  hx_report_t rpt;
  job_t rpt_lead;
  logic rpt_skip;
  logic rpt_pop;

  assign rpt_lead = rpt_job_q - eoj_job_q;
  assign rpt_skip = !report_of(rpt_job_q) && (rpt_lead == '0 || rpt_lead == job_t'(1));
  assign rpt_valid = rpt_hold_q || (rpt_raw && report_of(rpt_job_q)
      && (rpt_lead == '0 || rpt_lead == job_t'(1) || rpt_lead == job_t'(2)));
  assign rpt_pop = rpt_valid && rpt_ready;

  always_comb begin
    rpt = rpt_hold_q ? rpt_free_q : rpt_fields;
    rpt.tag = hx_tag_t'(rpt_job_q);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_hold_q <= 1'b0;
      rpt_job_q  <= '0;
      rpt_free_q <= '0;
    end else begin
      rpt_hold_q <= rpt_valid && !rpt_ready;
      if (!rpt_hold_q) begin
        rpt_free_q <= rpt;
      end
      if (rpt_skip || rpt_pop) begin
        rpt_job_q <= rpt_job_q + 1'b1;
      end
    end
  end

  // DUT
  logic [OutWidth-1:0] tdata;
  logic tvalid;
  logic tready;
  logic tlast;
  logic [OutWidth/8-1:0] tkeep;
  logic [OutUserWidth-1:0] tuser;
  hx_done_t done;
  logic vec_event;
  logic report_event;
  // Room feeds the top level only.
  // verilator lint_off UNUSEDSIGNAL
  logic out_room;
  // verilator lint_on UNUSEDSIGNAL

  assign tready = ready_raw;

  hx_out u_dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .eoj_valid_i   (eoj_valid),
      .eoj_ready_o   (eoj_ready),
      .eoj_i         (eoj),
      .llr_valid_i   (vec_valid),
      .llr_ready_o   (vec_ready),
      .llr_i         (vec),
      .out_room_o    (out_room),
      .m_axis_tdata  (tdata),
      .m_axis_tvalid (tvalid),
      .m_axis_tready (tready),
      .m_axis_tlast  (tlast),
      .m_axis_tkeep  (tkeep),
      .m_axis_tuser  (tuser),
      .done_o        (done),
      .vec_evt_o     (vec_event),
      .report_valid_i(rpt_valid),
      .report_ready_o(rpt_ready),
      .report_i      (rpt),
      .report_evt_o  (report_event)
  );

  // OUTPUT CHECKER
  logic beat;
  logic beat_status;
  logic beat_report;
  hx_tag_t beat_tag;
  hx_vidx_t beat_index;
  hx_count_t beat_delivered;
  job_t out_job_q;
  hx_count_t out_packets_q;  // vector packets finished for out_job_q
  logic in_packet_q;
  hx_count_t expected;

  assign beat = tvalid && tready;
  assign beat_tag = tuser[7:0];
  assign beat_index = tuser[13:8];
  assign beat_status = tuser[14];
  assign beat_report = tuser[15];
  assign beat_delivered = tdata[22:16];
  assign expected = hx_count_t'(delivered_of(out_job_q));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_job_q <= '0;
      out_packets_q <= '0;
      in_packet_q <= 1'b0;
    end else if (beat) begin
      if (beat_status) begin
        out_job_q <= out_job_q + 1'b1;
        out_packets_q <= '0;
      end else if (!beat_report) begin
        in_packet_q <= !tlast;
        if (tlast) begin
          out_packets_q <= out_packets_q + 1'b1;
        end
      end
    end
  end

  // A report is due as the next beat after the status beat of a report job, and the report
  // popped with that status beat is the one the report beat must carry.
  logic report_next_q;
  hx_report_t popped_q;
  job_t report_job;

  assign report_job = out_job_q - 1'b1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      report_next_q <= 1'b0;
    end else if (beat) begin
      report_next_q <= beat_status && report_of(out_job_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rpt_pop) begin
      popped_q <= rpt;
    end
  end

  logic status_ok;
  logic vector_ok;
  logic report_ok;
  logic pop_ok;
  logic done_ok;
  logic events_ok;

  assign status_ok = !in_packet_q && beat_tag == hx_tag_t'(out_job_q) && out_packets_q == expected
      && beat_delivered == expected && tlast && !beat_report;
  assign vector_ok = beat_tag == hx_tag_t'(out_job_q) && beat_index == hx_vidx_t'(out_packets_q)
      && out_packets_q < expected && !beat_report;
  assign report_ok = !beat_status && tuser == {2'b10, 6'd0, hx_tag_t'(report_job)} && tlast
      && tkeep == '1 && tdata == {popped_q.evm, popped_q.snr} && popped_q.tag == beat_tag;
  assign pop_ok = beat && beat_status && report_of(out_job_q) && rpt.tag == beat_tag;
  assign done_ok = done.valid == (beat && beat_status)
      && (!done.valid || done.eoj.tag == hx_tag_t'(out_job_q));
  assign events_ok = report_event == (beat && beat_report)
      && vec_event == (beat && !beat_status && !beat_report && tlast);

  // PROOF HELPERS
  // Invariants that tie the formatter's state to the sources and to the checker. They are
  // proved with the properties above and make the order properties inductive. The proof
  // script connects the probes to the formatter's state; the simulator run reads it here.
  typedef logic [PtrWidth-1:0] ptr_t;

`ifndef FORMAL
  logic dut_active;
  logic dut_is_status;
  logic dut_is_report;
  logic dut_report_due;
  logic dut_in_packet;
  logic [2:0] dut_beat;
  logic dut_closed;
  hx_count_t dut_started;
  logic [FifoCountWidth-1:0] dut_count;
  ptr_t dut_rd_ptr;
  ptr_t dut_wr_ptr;
  hx_llr_vec_t [VecDepth-1:0] dut_mem;

  assign dut_active = u_dut.active_q;
  assign dut_is_status = u_dut.is_status_q;
  assign dut_is_report = u_dut.is_report_q;
  assign dut_report_due = u_dut.report_due_q;
  assign dut_in_packet = u_dut.in_packet_q;
  assign dut_beat = u_dut.beat_q;
  assign dut_closed = u_dut.closed_q;
  assign dut_started = u_dut.started_q;
  assign dut_count = u_dut.u_fifo.count_q;
  assign dut_rd_ptr = u_dut.u_fifo.rd_ptr_q;
  assign dut_wr_ptr = u_dut.u_fifo.wr_ptr_q;
  for (genvar k = 0; k < VecDepth; k++) begin : g_mem
    assign dut_mem[k] = u_dut.u_fifo.mem_q[k];
  end
`endif

  // The helpers read only the order fields of the vectors, not the LLRs.
  // verilator lint_off UNUSEDSIGNAL

  // vector of the job after the given one, or of the same job with the next index
  function automatic logic follows(input hx_llr_vec_t a, input hx_llr_vec_t b);
    job_t next_job;
    next_job = job_t'(a.tag) + 1'b1;
    return a.job_end ? b.tag == hx_tag_t'(next_job) && b.index == '0
        : b.tag == a.tag && b.index == a.index + 1'b1;
  endfunction

  job_t eoj_next;
  hx_count_t eoj_delivered;
  logic status_held;  // a status beat waits in the output register
  logic vector_held;  // a vector beat waits in the output register
  logic report_held;  // a report beat waits in the output register
  hx_llr_vec_t fifo_entry[VecDepth];  // in order from the head
  hx_llr_vec_t fifo_head;
  hx_llr_vec_t fifo_tail;
  // verilator lint_on UNUSEDSIGNAL

  assign eoj_next = eoj_job_q + 1'b1;
  assign eoj_delivered = hx_count_t'(delivered_of(eoj_job_q));
  assign status_held = tvalid && dut_is_status;
  assign vector_held = tvalid && !dut_is_status && !dut_is_report;
  assign report_held = tvalid && dut_is_report;

  always_comb begin
    for (int unsigned k = 0; k < VecDepth; k++) begin
      fifo_entry[k] = dut_mem[ptr_t'((32'(dut_rd_ptr) + k) % VecDepth)];
    end
    fifo_head = fifo_entry[0];
    fifo_tail = fifo_entry[0];
    for (int unsigned k = 1; k < VecDepth; k++) begin
      if (32'(dut_count) == k + 1) begin
        fifo_tail = fifo_entry[k];
      end
    end
  end

  // the sources: the vector source is level with the end-of-job source or up to two jobs
  // ahead, and one job ahead it holds a vector only behind an offered record
  logic inv_sources;
  assign inv_sources = (vec_job_q == eoj_job_q || vec_job_q == eoj_next
      || vec_job_q == eoj_next + 1'b1)
      && (vec_index_q == '0 || 32'(vec_index_q) < 32'(delivered_of(vec_job_q)))
      && (!vec_hold_q || (delivered_of(vec_job_q) != '0
      && vec_free_q.bytes >= 7'd1 && vec_free_q.bytes <= 7'(MaxBits)
      && (vec_job_q == eoj_job_q || (vec_job_q == eoj_next && eoj_hold_q))));

  // the output register against the checker and the formatter's count of started packets
  logic inv_output;
  assign inv_output = (status_held
      ? beat_status && beat_tag == hx_tag_t'(out_job_q) && tlast && beat_delivered == expected
        && done.eoj.tag == hx_tag_t'(out_job_q)
        && eoj_job_q == out_job_q + 1'b1 && !in_packet_q && out_packets_q == expected
        && dut_started == '0 && !dut_in_packet && !dut_closed
      : out_job_q == eoj_job_q)
      && (!vector_held || (!beat_status && beat_tag == hx_tag_t'(out_job_q)
        && beat_index == hx_vidx_t'(out_packets_q) && out_packets_q < expected
        && tlast == !dut_in_packet && dut_started == out_packets_q + 7'd1))
      && (tvalid || (!dut_in_packet && !in_packet_q && dut_started == out_packets_q))
      && (!in_packet_q || vector_held)
      && dut_started <= eoj_delivered
      && dut_closed == (dut_started != '0 && dut_started == eoj_delivered)
      && (dut_active || (!tvalid && dut_started == '0 && !dut_closed && dut_count == '0
        && eoj_job_q == '0 && out_packets_q == '0));

  // the report beat against the checker, and the report source against the end-of-job
  // source: the jobs that the report source has passed and the end-of-job source has not
  // take no report
  logic inv_report;
  assign inv_report = !(dut_is_status && dut_is_report)
      && dut_report_due == (status_held && report_of(out_job_q))
      && dut_report_due == (rpt_lead == '1)
      && (!dut_report_due || rpt_hold_q)
      && report_next_q == report_held
      && (!report_held || (report_ok && report_of(report_job) && out_job_q == eoj_job_q
        && dut_started == '0 && !dut_in_packet && !dut_closed && !in_packet_q
        && out_packets_q == '0))
      && (!tvalid || report_held || !beat_report)
      && (rpt_lead == '1 || rpt_lead == '0 || rpt_lead == job_t'(1) || rpt_lead == job_t'(2))
      && (!rpt_hold_q || (report_of(rpt_job_q) && rpt_free_q.tag == hx_tag_t'(rpt_job_q)))
      && (!(rpt_lead == job_t'(1) || rpt_lead == job_t'(2)) || !report_of(eoj_job_q))
      && (rpt_lead != job_t'(2) || !report_of(eoj_next));

  // the FIFO holds the vectors that follow the started ones, in order, up to the source
  logic inv_fifo;
  always_comb begin
    inv_fifo = 32'(dut_count) <= VecDepth
        && dut_wr_ptr == ptr_t'((32'(dut_rd_ptr) + 32'(dut_count)) % VecDepth);
    for (int unsigned k = 0; k < VecDepth; k++) begin
      if (k < 32'(dut_count)) begin
        inv_fifo &= (fifo_entry[k].tag == hx_tag_t'(eoj_job_q)
            || (fifo_entry[k].tag == hx_tag_t'(eoj_next) && eoj_hold_q))
            && 32'(fifo_entry[k].index) < 32'(delivered_of(job_t'(fifo_entry[k].tag)))
            && fifo_entry[k].job_end
            == (32'(fifo_entry[k].index) + 1 == 32'(delivered_of(job_t'(fifo_entry[k].tag))))
            && fifo_entry[k].bytes >= 7'd1 && fifo_entry[k].bytes <= 7'(MaxBits);
      end
    end
    for (int unsigned k = 0; k + 1 < VecDepth; k++) begin
      if (k + 1 < 32'(dut_count)) begin
        inv_fifo &= follows(fifo_entry[k], fifo_entry[k+1]);
      end
    end
    if (dut_count == '0) begin
      inv_fifo &= !dut_in_packet && (dut_started == eoj_delivered
          ? vec_index_q == '0
            && (vec_job_q == eoj_next || (vec_job_q == eoj_job_q && eoj_delivered == '0))
          : vec_job_q == eoj_job_q && 32'(vec_index_q) == 32'(dut_started));
    end else begin
      if (fifo_head.tag == hx_tag_t'(eoj_job_q)) begin
        inv_fifo &= dut_in_packet ? 32'(fifo_head.index) + 1 == 32'(dut_started)
            && dut_beat != '0 && 7'(dut_beat) <= (fifo_head.bytes - 7'd1) >> 4
            : 32'(fifo_head.index) == 32'(dut_started);
      end else begin
        inv_fifo &= !dut_in_packet && fifo_head.index == '0 && dut_started == eoj_delivered;
      end
      if (fifo_tail.job_end) begin
        inv_fifo &= vec_job_q == job_t'(fifo_tail.tag) + 1'b1 && vec_index_q == '0;
      end else begin
        inv_fifo &= vec_job_q == job_t'(fifo_tail.tag) && vec_index_q == fifo_tail.index + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // PAST VALUES
  logic stall_q;
  logic [OutWidth-1:0] tdata_q;
  logic tlast_q;
  logic [OutWidth/8-1:0] tkeep_q;
  logic [OutUserWidth-1:0] tuser_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= tvalid && !tready;
    end
  end

  always_ff @(posedge clk) begin
    tdata_q <= tdata;
    tlast_q <= tlast;
    tkeep_q <= tkeep;
    tuser_q <= tuser;
  end

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (!init_q || !rst_ni);
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      assert (!beat || !beat_status || status_ok);
      assert (!beat || beat_status || beat_report || vector_ok);
      assert (!beat || beat_report == report_next_q);
      assert (!beat || !beat_report || report_ok);
      assert (!rpt_pop || pop_ok);
      assert (done_ok);
      assert (events_ok);
      assert (!stall_q || tvalid);
      assert (!stall_q || (tdata == tdata_q && tlast == tlast_q && tkeep == tkeep_q
          && tuser == tuser_q));
      assert (inv_sources);
      assert (inv_output);
      assert (inv_fifo);
      assert (inv_report);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      cover (beat && beat_status && expected == hx_count_t'(3) && out_job_q == job_t'(2));
      cover (beat && !beat_status && tlast && stall_q);
      cover (beat && beat_report && stall_q && out_job_q == job_t'(3));
    end
  end
`else
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  // PROPERTIES
  a_status_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni) beat && beat_status |-> status_ok)
  else $error("hx_out_fv: status beat of tag %0d out of order or early", beat_tag);

  a_vector_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
      beat && !beat_status && !beat_report |-> vector_ok)
  else $error("hx_out_fv: vector packet of tag %0d out of order or extra", beat_tag);

  a_report_in_order :
  assert property (@(posedge clk) disable iff (!rst_ni) beat |-> beat_report == report_next_q)
  else $error("hx_out_fv: report beat missing after a report job's status beat, or extra");

  a_report_content :
  assert property (@(posedge clk) disable iff (!rst_ni) beat && beat_report |-> report_ok)
  else $error("hx_out_fv: report beat of tag %0d differs from the report popped", beat_tag);

  a_report_pop :
  assert property (@(posedge clk) disable iff (!rst_ni) rpt_pop |-> pop_ok)
  else $error("hx_out_fv: report of tag %0d popped away from its job's status beat", rpt.tag);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) done_ok)
  else $error("hx_out_fv: done pulse differs from the status beat");

  a_events :
  assert property (@(posedge clk) disable iff (!rst_ni) events_ok)
  else $error("hx_out_fv: report or vector event differs from the beats");

  a_axis_held :
  assert property (@(posedge clk) disable iff (!rst_ni) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tkeep
  ) && $stable(
      tuser
  ))
  else $error("hx_out_fv: m_axis beat changed before it was accepted");

  a_helpers :
  assert property (@(posedge clk) disable iff (!rst_ni)
      inv_sources && inv_output && inv_fifo && inv_report)
  else $error("hx_out_fv: proof helper failed (sources %0d output %0d fifo %0d report %0d)",
      inv_sources, inv_output, inv_fifo, inv_report);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
