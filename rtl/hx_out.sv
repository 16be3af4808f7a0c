// Output formatter: LLR vector packets and job status beats on m_axis.
module hx_out
  import hx_pkg::*;
#(
    parameter int unsigned VecDepth = 4
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           eoj_valid_i,
    output logic                           eoj_ready_o,
    input  hx_eoj_t                        eoj_i,
    input  logic                           llr_valid_i,
    output logic                           llr_ready_o,
    input  hx_llr_vec_t                    llr_i,
    output logic                           out_room_o,
    output logic        [    OutWidth-1:0] m_axis_tdata,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,
    output logic                           m_axis_tlast,
    output logic        [  OutWidth/8-1:0] m_axis_tkeep,
    output logic        [OutUserWidth-1:0] m_axis_tuser,
    output hx_done_t                       done_o,
    output logic                           vec_evt_o,
    input  logic                           report_valid_i,
    output logic                           report_ready_o,
    input  hx_report_t                     report_i,
    output logic                           report_evt_o
);

  localparam int unsigned BeatBytes = OutWidth / 8;
  localparam int unsigned BeatWidth = 3;  // up to five beats a vector
  localparam int unsigned CountWidth = $clog2(VecDepth + 1);

  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [BeatBytes-1:0] keep_t;

  // status beat payload, bits 127:51 zero
  typedef struct packed {
    logic [76:0] reserved;
    hx_set_t set;
    hx_group_t group;
    logic pad_31;
    hx_count_t declared;
    logic pad_23;
    hx_count_t delivered;
    logic [1:0] pad_15_14;
    logic prior_cut;
    logic clamped;
    logic [3:0] status;
    hx_tag_t tag;
  } status_word_t;

  typedef struct packed {
    logic report;
    logic status;
    hx_vidx_t index;
    hx_tag_t tag;
  } user_t;

  logic active_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // VECTOR FIFO
  logic push;
  logic pop;
  logic full;
  logic empty;
  logic [CountWidth-1:0] count;
  hx_llr_vec_t head;

  hx_fifo #(
      .T    (hx_llr_vec_t),
      .Depth(VecDepth)
  ) u_fifo (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push  (push),
      .wdata (llr_i),
      .full  (full),
      .pop   (pop),
      .rdata (head),
      .empty (empty),
      .count (count)
  );

  assign llr_ready_o = active_q && !full;
  assign push = llr_valid_i && llr_ready_o;
  // hx_llr keeps every started bundle in its own buffers, so no room is reserved here
  assign out_room_o = active_q && !full;

  // PACKET CHOICE
  // The status beat of a report job waits for its report, and the report
  // beat is the next one loaded, so nothing can come between the two. A
  // vector of the next job waits behind a due status beat even while the
  // report is missing.
  logic load;
  logic in_packet_q;  // a vector packet has beats left
  logic report_due_q;  // a report job's status beat is loaded, its report beat not yet
  beat_t beat_q;
  hx_count_t started_q;  // vector packets started for the head job
  logic closed_q;  // the head job's job_end vector has been started
  logic status_due;  // every delivered vector of the head job has started
  logic send_status;
  logic send_vector;
  logic send_report;
  beat_t beat;
  beat_t last_beat;
  logic [6:0] bytes_left;

  assign load = active_q && (!m_axis_tvalid || m_axis_tready);
  assign status_due = !in_packet_q && eoj_valid_i && (started_q == eoj_i.delivered);
  assign send_report = load && report_due_q;
  assign send_status = load && !report_due_q && status_due && (!eoj_i.report || report_valid_i);
  assign send_vector = load && !report_due_q && !status_due
      && (in_packet_q || (!empty && !closed_q));
  assign beat = in_packet_q ? beat_q : '0;
  assign last_beat = beat_t'((head.bytes - 7'd1) >> 4);
  assign bytes_left = head.bytes - {beat, 4'b0000};
  assign pop = send_vector && (beat == last_beat);
  assign eoj_ready_o = send_status;
  assign report_ready_o = send_report;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      report_due_q <= 1'b0;
      beat_q <= '0;
      started_q <= '0;
      closed_q <= 1'b0;
    end else begin
      if (load) begin
        report_due_q <= send_status && eoj_i.report;
      end
      if (send_status) begin
        started_q <= '0;
        closed_q  <= 1'b0;
      end else if (send_vector && !in_packet_q) begin
        started_q <= started_q + 7'd1;
        closed_q  <= head.job_end;
      end
      if (send_vector) begin
        in_packet_q <= !pop;
        beat_q <= beat + beat_t'(1);
      end
    end
  end

  // OUTPUT REGISTER
  status_word_t status_word;
  user_t user;
  keep_t keep;
  logic [OutWidth-1:0] vector_data;
  logic is_status_q;
  logic is_report_q;
  hx_eoj_t status_eoj_q;

  always_comb begin
    status_word = '0;
    status_word.tag = eoj_i.tag;
    status_word.status = eoj_i.status;
    status_word.clamped = eoj_i.sigma2_clamped;
    status_word.prior_cut = eoj_i.prior_cut;
    status_word.delivered = eoj_i.delivered;
    status_word.declared = eoj_i.declared;
    status_word.group = eoj_i.group;
    status_word.set = eoj_i.set;

    user = '0;
    if (send_report) begin
      user.report = 1'b1;
      user.tag = status_eoj_q.tag;
    end else if (send_status) begin
      user.status = 1'b1;
      user.tag = eoj_i.tag;
    end else begin
      user.index = head.index;
      user.tag   = head.tag;
    end

    if (bytes_left >= 7'(BeatBytes)) begin
      keep = '1;
    end else begin
      keep = ~(keep_t'('1) << bytes_left);
    end

    case (beat)
      3'd0: vector_data = head.llr[0*BeatBytes+:BeatBytes];
      3'd1: vector_data = head.llr[1*BeatBytes+:BeatBytes];
      3'd2: vector_data = head.llr[2*BeatBytes+:BeatBytes];
      3'd3: vector_data = head.llr[3*BeatBytes+:BeatBytes];
      3'd4: vector_data = head.llr[4*BeatBytes+:BeatBytes];
      default: vector_data = '0;
    endcase
    for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
      if (!keep[lane]) begin
        vector_data[lane*8+:8] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axis_tvalid <= 1'b0;
      is_status_q   <= 1'b0;
      is_report_q   <= 1'b0;
    end else if (load) begin
      m_axis_tvalid <= send_status || send_vector || send_report;
      is_status_q   <= send_status;
      is_report_q   <= send_report;
    end
  end

  // side-band signals are reset, so every control output is known out of reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axis_tlast <= 1'b0;
      m_axis_tkeep <= '0;
      m_axis_tuser <= '0;
    end else if (send_status || send_report) begin
      m_axis_tlast <= 1'b1;
      m_axis_tkeep <= '1;
      m_axis_tuser <= user;
    end else if (send_vector) begin
      m_axis_tlast <= pop;
      m_axis_tkeep <= keep;
      m_axis_tuser <= user;
    end
  end

  always_ff @(posedge clk) begin
    if (send_report) begin
      m_axis_tdata <= {report_i.evm, report_i.snr};
    end else if (send_status) begin
      m_axis_tdata <= status_word;
      status_eoj_q <= eoj_i;
    end else if (send_vector) begin
      m_axis_tdata <= vector_data;
    end
  end

  // EVENTS
  assign done_o.valid = m_axis_tvalid && m_axis_tready && is_status_q;
  assign done_o.eoj = status_eoj_q;
  assign vec_evt_o = m_axis_tvalid && m_axis_tready && m_axis_tlast && !is_status_q && !is_report_q;
  assign report_evt_o = m_axis_tvalid && m_axis_tready && is_report_q;

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tuser
  ))
  else $error("hx_out: m_axis beat changed before it was accepted");

  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      llr_valid_i && !llr_ready_o |=> llr_valid_i && $stable(
      llr_i
  ))
  else $error("hx_out: LLR vector withdrawn or changed before it was taken");

  a_eoj_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      eoj_valid_i && !eoj_ready_o |=> eoj_valid_i && $stable(
      eoj_i
  ))
  else $error("hx_out: end-of-job record withdrawn or changed before it was taken");

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) count <= CountWidth'(VecDepth))
  else $error("hx_out: vector FIFO count out of range");

  a_vector_bytes :
  assert property (@(posedge clk) disable iff (!rst_ni)
      push |-> llr_i.bytes >= 7'd1 && llr_i.bytes <= 7'(MaxBits))
  else $error("hx_out: vector with an LLR count out of range");

  a_vector_tag :
  assert property (@(posedge clk) disable iff (!rst_ni)
      send_vector && !in_packet_q && eoj_valid_i |-> head.tag == eoj_i.tag)
  else $error("hx_out: vector of another job ahead of the head job's status");

  a_vector_count :
  assert property (@(posedge clk) disable iff (!rst_ni)
      send_vector && !in_packet_q && eoj_valid_i |-> started_q < eoj_i.delivered)
  else $error("hx_out: more vectors than the job delivered");

  a_job_end_last :
  assert property (@(posedge clk) disable iff (!rst_ni)
      send_vector && !in_packet_q && head.job_end && eoj_valid_i
      |-> started_q + 7'd1 == eoj_i.delivered)
  else $error("hx_out: job_end on a vector that is not the job's last");

  a_closed_job_complete :
  assert property (@(posedge clk) disable iff (!rst_ni)
      eoj_valid_i && closed_q && !in_packet_q |-> started_q == eoj_i.delivered)
  else $error("hx_out: job closed by job_end before its delivered count");

  a_report_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      report_valid_i && !report_ready_o |=> report_valid_i && $stable(
      report_i
  ))
  else $error("hx_out: report withdrawn or changed before it was taken");

  a_report_accepted_job :
  assert property (@(posedge clk) disable iff (!rst_ni)
      eoj_valid_i && eoj_i.report |-> !hx_rejected(
      eoj_i.status
  ))
  else $error("hx_out: report asked for a rejected job");

  a_report_tag :
  assert property (@(posedge clk) disable iff (!rst_ni)
      send_status && eoj_i.report |-> report_i.tag == eoj_i.tag)
  else $error("hx_out: report at the head belongs to another job");

  a_report_present :
  assert property (@(posedge clk) disable iff (!rst_ni) send_report |-> report_valid_i)
  else $error("hx_out: report beat loaded without a report");

  a_report_after_status :
  assert property (@(posedge clk) disable iff (!rst_ni)
      send_status && eoj_i.report |=> report_due_q && m_axis_tvalid && is_status_q)
  else $error("hx_out: status beat of a report job not followed by its report");

  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_ni |-> !m_axis_tvalid && !llr_ready_o && !eoj_ready_o && !report_ready_o)
  else $error("hx_out: a port is live in reset");
  // verilator lint_on SYNCASYNCNET

endmodule
