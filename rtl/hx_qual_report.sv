// Job sums of the quality unit, the SNR and EVM codes, and the queue of finished reports.
module hx_qual_report
  import hx_pkg::*;
#(
    localparam int unsigned DiagWidth = RWidth + 5,  // rq, 16 fraction bits
    localparam int unsigned PowerWidth = 40,
    localparam int unsigned SumWidth = 46,
    localparam int unsigned ReportDepth = 4,
    localparam int unsigned ErrLatency = 5,
    localparam int unsigned CodeLatency = 3
) (
    input logic clk,
    input logic rst_ni,
    input logic load_valid_i,
    input hx_slot_t load_slot_i,
    input logic [3:0] load_streams_i,
    input hx_mod_e [MaxStreams-1:0] load_mod_i,
    input logic [MaxStreams-1:0][2:0] load_perm_i,
    input hx_sigma2_t load_sigma2_i,
    input logic [MaxStreams-1:0][DiagWidth-1:0] load_diag_i,
    output logic [NumSlots-1:0] slot_ready_o,
    input logic close_i,  // a job's last member issues
    input hx_slot_t slot_i,  // slot of the member issued
    input hx_tag_t tag_i,  // tag of the member issued
    output logic place_o,  // a report place is free
    input logic err_valid_i,
    input logic [MaxStreams-1:0][PowerWidth-1:0] err_w_i,
    output logic end_valid_o,  // a job's sums are closed
    output hx_slot_t end_slot_o,
    output logic report_valid_o,
    input logic report_ready_i,
    output hx_report_t report_o
);

  typedef logic [MaxStreams-1:0][SumWidth-1:0] sums_t;

  // ERROR LATENCY
  logic [ErrLatency-1:0] pipe_close_q;
  hx_slot_t [ErrLatency-1:0] pipe_slot_q;
  hx_tag_t [ErrLatency-1:0] pipe_tag_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_close_q <= '0;
    end else begin
      pipe_close_q <= {pipe_close_q[ErrLatency-2:0], close_i};
    end
  end

  always_ff @(posedge clk) begin
    pipe_slot_q <= {pipe_slot_q[ErrLatency-2:0], slot_i};
    pipe_tag_q  <= {pipe_tag_q[ErrLatency-2:0], tag_i};
  end

  // JOB SUMS
  // The sums of a closed job are offered to the code unit for one cycle, and the next
  // job's first w is added onto zero in that same cycle.
  logic close_q;
  sums_t sum_q;
  hx_count_t count_q;
  hx_slot_t end_slot_q;
  hx_tag_t end_tag_q;
  logic close_in;

  assign close_in = err_valid_i && pipe_close_q[ErrLatency-1];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
      sum_q   <= '0;
      count_q <= '0;
    end else begin
      close_q <= close_in;
      if (err_valid_i) begin
        for (int unsigned row = 0; row < MaxStreams; row++) begin
          sum_q[row] <= (close_q ? '0 : sum_q[row]) + SumWidth'(err_w_i[row]);
        end
        count_q <= (close_q ? '0 : count_q) + 1'b1;
      end else if (close_q) begin
        sum_q   <= '0;
        count_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_in) begin
      end_slot_q <= pipe_slot_q[ErrLatency-1];
      end_tag_q  <= pipe_tag_q[ErrLatency-1];
    end
  end

  assign end_valid_o = close_q;
  assign end_slot_o  = end_slot_q;

  // SNR, EVM AND THE REPORT
  logic code_valid;
  hx_report_t code_report;

  hx_qual_code u_code (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .load_valid_i  (load_valid_i),
      .load_slot_i   (load_slot_i),
      .load_streams_i(load_streams_i),
      .load_mod_i    (load_mod_i),
      .load_perm_i   (load_perm_i),
      .load_sigma2_i (load_sigma2_i),
      .load_diag_i   (load_diag_i),
      .slot_ready_o  (slot_ready_o),
      .end_valid_i   (close_q),
      .end_slot_i    (end_slot_q),
      .end_tag_i     (end_tag_q),
      .end_count_i   (count_q),
      .end_sum_i     (sum_q),
      .report_valid_o(code_valid),
      .report_o      (code_report)
  );

  // REPORT QUEUE
  // A report that finds the queue empty is offered in the cycle it leaves the code unit,
  // and enters the queue only if it is not taken in that cycle.
  logic report_full;
  logic report_empty;
  logic report_push;
  logic report_pop;
  logic report_take;
  hx_report_t report_head;
  logic [$clog2(ReportDepth+1)-1:0] report_count;
  logic [2:0] owed_q;  // reports promised to the report queue and not yet popped

  hx_fifo #(
      .T    (hx_report_t),
      .Depth(ReportDepth)
  ) u_reports (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push  (report_push),
      .wdata (code_report),
      .full  (report_full),
      .pop   (report_pop),
      .rdata (report_head),
      .empty (report_empty),
      .count (report_count)
  );

  assign report_valid_o = !report_empty || code_valid;
  assign report_o = report_empty ? code_report : report_head;
  assign report_take = report_valid_o && report_ready_i;
  assign report_pop = report_take && !report_empty;
  assign report_push = code_valid && !(report_take && report_empty);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + 3'(close_i) - 3'(report_take);
    end
  end

  assign place_o = owed_q < 3'(ReportDepth);

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  logic [CodeLatency-1:0] launch_q;
  logic [2:0] in_code_q;
  logic [4:0] reports_ahead;  // closing members, launch, code stage and queue

  always_comb begin
    reports_ahead = 5'(close_q) + 5'(in_code_q) + 5'(report_count);
    for (int unsigned stage = 0; stage < ErrLatency; stage++) begin
      reports_ahead = reports_ahead + 5'(pipe_close_q[stage]);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q  <= '0;
      in_code_q <= '0;
    end else begin
      launch_q  <= {launch_q[CodeLatency-2:0], close_q};
      in_code_q <= in_code_q + 3'(close_q) - 3'(code_valid);
    end
  end

  a_code_latency :
  assert property (@(posedge clk) disable iff (!rst_ni) code_valid == launch_q[CodeLatency-1])
  else $error("hx_qual_report: report not %0d cycles after its launch", CodeLatency);

  a_launch_room :
  assert property (@(posedge clk) disable iff (!rst_ni)
      close_q |-> 32'(report_count) + 32'(in_code_q) < ReportDepth)
  else $error("hx_qual_report: EVM launched without room in the report queue");

  a_report_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_ni) code_valid |-> !report_full)
  else $error("hx_qual_report: report queue overflow");

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) owed_q <= 3'(ReportDepth))
  else $error("hx_qual_report: more reports promised than the queue holds");

  a_owed_count :
  assert property (@(posedge clk) disable iff (!rst_ni) 5'(owed_q) == reports_ahead)
  else $error("hx_qual_report: promised report places differ from the reports on their way");

  a_report_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
      report_valid_o && !report_ready_i |=> report_valid_o && $stable(
      report_o
  ))
  else $error("hx_qual_report: report withdrawn or changed while offered");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      close_q |-> count_q >= 7'd1 && count_q <= 7'(MaxVectors))
  else $error("hx_qual_report: job member count out of range");

  // verilator lint_on SYNCASYNCNET

endmodule
