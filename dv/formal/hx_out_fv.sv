// Formal harness: one status beat per job, in order, behind exactly its delivered packets.
module hx_out_fv
  import hx_pkg::*;
#(
    localparam int unsigned Jobs = 4,  // job pattern length
    localparam int unsigned CountWidth = 2,  // delivered counts 0 to 3
    localparam int unsigned StimWidth = 11 + $bits(
        hx_eoj_t
    ) + CountWidth * Jobs + $bits(
        hx_llr_vec_t
    )
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic [StimWidth-1:0] stim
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

  assign eoj_raw = stim[0];
  assign vec_raw = stim[1];
  assign ready_raw = stim[2] || stim[3];
  assign bytes_raw = stim[10:4];
  assign eoj_fields = stim[11+:$bits(hx_eoj_t)];
  assign pattern_in = stim[11+$bits(hx_eoj_t)+:CountWidth*Jobs];
  assign llr_fields = stim[11+$bits(hx_eoj_t)+CountWidth*Jobs+:$bits(hx_llr_vec_t)];

  // JOB PATTERN
  // Job j delivers pattern[j mod Jobs] vectors. The pattern is chosen freely in reset.
  count_t [Jobs-1:0] pattern_q;

  // The free choices are sampled while reset is held, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      pattern_q <= pattern_in;
    end
  end
  // verilator lint_on SYNCASYNCNET

  typedef logic [JobWidth-1:0] job_t;

  // the pattern repeats, so only the low job bits select it
  // verilator lint_off UNUSEDSIGNAL
  function automatic count_t delivered_of(input job_t job);
    return pattern_q[job[$clog2(Jobs)-1:0]];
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

  // DUT
  logic [OutWidth-1:0] tdata;
  logic tvalid;
  logic tready;
  logic tlast;
  logic [OutWidth/8-1:0] tkeep;
  logic [OutUserWidth-1:0] tuser;
  hx_done_t done;
  // Room and the vector event feed the top level only.
  // verilator lint_off UNUSEDSIGNAL
  logic out_room;
  logic vec_event;
  // verilator lint_on UNUSEDSIGNAL

  assign tready = ready_raw;

  hx_out u_dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .eoj_valid_i  (eoj_valid),
      .eoj_ready_o  (eoj_ready),
      .eoj_i        (eoj),
      .llr_valid_i  (vec_valid),
      .llr_ready_o  (vec_ready),
      .llr_i        (vec),
      .out_room_o   (out_room),
      .m_axis_tdata (tdata),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tlast (tlast),
      .m_axis_tkeep (tkeep),
      .m_axis_tuser (tuser),
      .done_o       (done),
      .vec_evt_o    (vec_event)
  );

  // OUTPUT CHECKER
  logic beat;
  logic beat_status;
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
      end else begin
        in_packet_q <= !tlast;
        if (tlast) begin
          out_packets_q <= out_packets_q + 1'b1;
        end
      end
    end
  end

  logic status_ok;
  logic vector_ok;
  logic done_ok;

  assign status_ok = !in_packet_q && beat_tag == hx_tag_t'(out_job_q) && out_packets_q == expected
      && beat_delivered == expected && tlast;
  assign vector_ok = beat_tag == hx_tag_t'(out_job_q) && beat_index == hx_vidx_t'(out_packets_q)
      && out_packets_q < expected;
  assign done_ok = done.valid == (beat && beat_status)
      && (!done.valid || done.eoj.tag == hx_tag_t'(out_job_q));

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
      assert (!beat || beat_status || vector_ok);
      assert (done_ok);
      assert (!stall_q || tvalid);
      assert (!stall_q || (tdata == tdata_q && tlast == tlast_q && tkeep == tkeep_q
          && tuser == tuser_q));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      cover (beat && beat_status && expected == hx_count_t'(3) && out_job_q == job_t'(2));
      cover (beat && !beat_status && tlast && stall_q);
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
  assert property (@(posedge clk) disable iff (!rst_ni) beat && !beat_status |-> vector_ok)
  else $error("hx_out_fv: vector packet of tag %0d out of order or extra", beat_tag);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_ni) done_ok)
  else $error("hx_out_fv: done pulse differs from the status beat");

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
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
