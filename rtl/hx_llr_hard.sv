// Hard decision of every bundle member: the path of its candidate of least corrected metric.
module hx_llr_hard
  import hx_pkg::*;
#(
    localparam int unsigned Members = MaxStreams,
    localparam int unsigned Pairs = MaxStreams,
    localparam int unsigned MetricWidth = 21
) (
    input logic clk,
    input logic rst_ni,
    input logic rec_valid_i,
    input logic rec_first_i,
    input logic rec_last_i,
    input hx_sym_t [MaxLevels-1:0] path_i,
    // verilator lint_off UNUSEDSIGNAL
    // the prior bit plays no part in the decisions
    input hx_bnd_t bnd_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [Pairs-1:0][2:0] pair_member_i,
    input logic report_i,
    input logic [Members-1:0] present_i,  // two cycles later
    input logic [Members-1:0][MetricWidth-1:0] metric_i,  // two cycles later
    output logic hard_valid_o,
    output hx_hard_t hard_o,
    output logic [Members-1:0] replace_o  // record of metric_i is the new decision
);

  typedef logic signed [MetricWidth-1:0] metric_t;

  // bundle fields of the hard decisions
  typedef struct packed {
    hx_slot_t slot;
    hx_tag_t tag;
    hx_vidx_t first_index;
    logic [3:0] members;
    logic [4:0] levels;
    logic job_end;
    logic report;
  } meta_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } flags_t;

  // RECORD DELAY
  // The path waits two cycles for the metrics of its record. Positions of
  // members past the bundle's count are cleared on the way in, so they read
  // zero in every decision.
  hx_sym_t [MaxLevels-1:0] path_d;
  meta_t meta_d;

  always_comb begin
    for (int unsigned position = 0; position < MaxLevels; position++) begin
      if ({1'b0, pair_member_i[position/2]} < bnd_i.members) begin
        path_d[position] = path_i[position];
      end else begin
        path_d[position] = '0;
      end
    end
    meta_d.slot = bnd_i.slot;
    meta_d.tag = bnd_i.tag;
    meta_d.first_index = bnd_i.first_index;
    meta_d.members = bnd_i.members;
    meta_d.levels = bnd_i.levels;
    meta_d.job_end = bnd_i.job_end;
    meta_d.report = report_i;
  end

  flags_t [1:0] flags_q;
  hx_sym_t [1:0][MaxLevels-1:0] path_q;
  logic [1:0][Pairs-1:0][2:0] member_q;
  meta_t [1:0] meta_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q[0] <= '{valid: rec_valid_i, first: rec_first_i, last: rec_last_i};
      flags_q[1] <= flags_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid_i) begin
      path_q[0]   <= path_d;
      member_q[0] <= pair_member_i;
      meta_q[0]   <= meta_d;
    end
    if (flags_q[0].valid) begin
      path_q[1]   <= path_q[0];
      member_q[1] <= member_q[0];
      meta_q[1]   <= meta_q[0];
    end
  end

  // LEAST METRIC
  // A later record replaces a member's decision only with a strictly smaller
  // metric, so the lower record index wins a tie as in the LLR minima.
  metric_t [Members-1:0] best_q;
  hx_sym_t [MaxLevels-1:0] decision_q;
  meta_t decision_meta_q;
  logic [Members-1:0] better;
  logic [MaxLevels-1:0] replace;

  always_comb begin
    for (int unsigned member = 0; member < Members; member++) begin
      better[member] = flags_q[1].first ||
          (present_i[member] && ($signed(metric_i[member]) < $signed(best_q[member])));
    end
    for (int unsigned position = 0; position < MaxLevels; position++) begin
      replace[position] = flags_q[1].valid && better[member_q[1][position/2]];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned member = 0; member < Members; member++) begin
      if (flags_q[1].valid && better[member]) begin
        best_q[member] <= metric_i[member];
      end
    end
    for (int unsigned position = 0; position < MaxLevels; position++) begin
      if (replace[position]) begin
        decision_q[position] <= path_q[1][position];
      end
    end
    if (flags_q[1].valid && flags_q[1].last) begin
      decision_meta_q <= meta_q[1];
    end
  end

  assign replace_o = flags_q[1].valid ? better : '0;

  // HANDOFF
  logic done_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= flags_q[1].valid && flags_q[1].last;
    end
  end

  assign hard_valid_o = done_q;

  always_comb begin
    hard_o.slot = decision_meta_q.slot;
    hard_o.tag = decision_meta_q.tag;
    hard_o.first_index = decision_meta_q.first_index;
    hard_o.members = decision_meta_q.members;
    hard_o.levels = decision_meta_q.levels;
    hard_o.job_end = decision_meta_q.job_end;
    hard_o.report = decision_meta_q.report;
    hard_o.path = decision_q;
  end

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_ni)
      hard_valid_o |-> (hard_o.path >> (SymWidth * 32'(hard_o.members) * 32'(hard_o.levels))) == '0)
  else $error("hx_llr_hard: decision beyond the bundle's members");

  // verilator lint_on SYNCASYNCNET

endmodule
