// APB4 register block with status, counters, error log and interrupt.
module hx_regs
  import hx_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic        [ApbAddrWidth-1:0] paddr,
    input  logic        [ApbDataWidth-1:0] pwdata,
    input  logic        [             3:0] pstrb,
    input  logic        [             2:0] pprot,
    output logic        [ApbDataWidth-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           irq_o,
    output logic                           in_en_o,
    input  logic                           hdr_evt_i,
    input  hx_done_t                       done_i,
    input  logic                           report_evt_i,
    input  logic                           vec_evt_i,
    input  hx_stat_t                       stat_i,
    output hx_cfg_req_t                    cfg_req_o,
    input  hx_cfg_rsp_t                    cfg_rsp_i
);

  // identifier "HX" above the release number 1.1
  localparam logic [15:0] BlockName = 16'h4858;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd2;
  localparam logic [ApbDataWidth-1:0] BlockId = {BlockName, VersionMajor, VersionMinor};
  localparam int unsigned WordAddrWidth = ApbAddrWidth - 2;
  localparam int unsigned NumIrq = 4;
  localparam int unsigned InFlightWidth = 8;
  localparam int unsigned LogCountWidth = $clog2(ErrLogDepth + 1);

  typedef logic [WordAddrWidth-1:0] waddr_t;
  typedef logic [ApbDataWidth-1:0] word_t;

  // word addresses
  localparam waddr_t AddrId = waddr_t'(12'h000 >> 2);
  localparam waddr_t AddrCtrl = waddr_t'(12'h004 >> 2);
  localparam waddr_t AddrStatus = waddr_t'(12'h008 >> 2);
  localparam waddr_t AddrIrqStatus = waddr_t'(12'h00C >> 2);
  localparam waddr_t AddrIrqEnable = waddr_t'(12'h010 >> 2);
  localparam waddr_t AddrSetLock = waddr_t'(12'h014 >> 2);
  localparam waddr_t AddrRefused = waddr_t'(12'h018 >> 2);
  localparam waddr_t AddrCommit = waddr_t'(12'h01C >> 2);
  localparam waddr_t AddrJobs = waddr_t'(12'h040 >> 2);
  localparam waddr_t AddrVectors = waddr_t'(12'h044 >> 2);
  localparam waddr_t AddrErrors = waddr_t'(12'h048 >> 2);
  localparam waddr_t AddrNodesLo = waddr_t'(12'h04C >> 2);
  localparam waddr_t AddrNodesHi = waddr_t'(12'h050 >> 2);
  localparam waddr_t AddrKsumLo = waddr_t'(12'h054 >> 2);
  localparam waddr_t AddrKsumHi = waddr_t'(12'h058 >> 2);
  localparam waddr_t AddrKdec = waddr_t'(12'h05C >> 2);
  localparam waddr_t AddrLogStatus = waddr_t'(12'h060 >> 2);
  localparam waddr_t AddrLogPop = waddr_t'(12'h064 >> 2);

  // interrupt source bits
  localparam int unsigned IrqErr = 0;
  localparam int unsigned IrqRefused = 1;
  localparam int unsigned IrqLogOvf = 2;
  localparam int unsigned IrqDone = 3;

  // ACCESS DECODE
  logic   ready_q;
  logic   access;
  logic   write;
  logic   read;
  logic   strobe_ok;
  waddr_t word_addr;
  logic   staging_hit;  // 0x020 to 0x03C
  logic   set_hit;  // 0x100 to 0x1FC
  logic   read_only_hit;
  logic   writable_hit;
  logic   error;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q;
  assign access = psel && penable && ready_q;
  assign write = access && pwrite;
  assign read = access && !pwrite;
  assign strobe_ok = (pstrb == 4'b1111);
  assign word_addr = paddr[ApbAddrWidth-1:2];
  assign staging_hit = (word_addr[WordAddrWidth-1:3] == 7'h01);
  assign set_hit = (word_addr[WordAddrWidth-1:6] == 4'h1);

  always_comb begin
    unique case (word_addr)
      AddrId, AddrStatus, AddrSetLock, AddrJobs, AddrVectors, AddrErrors, AddrNodesLo,
          AddrNodesHi, AddrKsumLo, AddrKsumHi, AddrKdec, AddrLogStatus, AddrLogPop:
      read_only_hit = 1'b1;
      default: read_only_hit = set_hit;
    endcase
    unique case (word_addr)
      AddrCtrl, AddrIrqStatus, AddrIrqEnable, AddrRefused, AddrCommit: writable_hit = 1'b1;
      default: writable_hit = staging_hit;
    endcase
  end

  // SETUP PHASE DECODE
  // The address, direction and strobes are decoded in the setup phase and
  // held for the access phase, which takes the decode off the paths from the
  // APB inputs to prdata and pslverr. APB keeps them stable across the two
  // phases.
  waddr_t access_addr_q;
  logic   access_bad_q;  // slave error whatever the set state
  logic   access_commit_q;  // a well-formed write to COMMIT
  logic   access_read_q;  // the cycle before was the setup phase of a read
  word_t  access_wdata_q;  // pwdata as held since the setup phase

  always_comb begin
    if (pwrite) begin
      error = !strobe_ok || !writable_hit;
    end else begin
      error = !(read_only_hit || writable_hit);
    end
  end

  // A setup phase is always followed by the access phase, so prdata can be
  // gated by flops alone and no APB input reaches it.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      access_read_q <= 1'b0;
    end else begin
      access_read_q <= psel && !access && !pwrite;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      access_addr_q <= '0;
      access_bad_q <= 1'b0;
      access_commit_q <= 1'b0;
      access_wdata_q <= '0;
    end else if (psel && !access) begin
      access_addr_q <= word_addr;
      access_wdata_q <= pwdata;
      access_bad_q <= error;
      access_commit_q <= pwrite && strobe_ok && (word_addr == AddrCommit);
    end
  end

  // A refused commit also returns pslverr.
  assign pslverr = access && (access_bad_q || cfg_rsp_i.refused);

  logic write_ok;
  assign write_ok = write && strobe_ok && writable_hit;

  // CONFIGURATION SET REQUESTS
  always_comb begin
    cfg_req_o = '0;
    cfg_req_o.stg_write = write_ok && staging_hit;
    cfg_req_o.commit = access && access_commit_q;
    cfg_req_o.word = word_addr[2:0];
    cfg_req_o.wdata = access_wdata_q;
    cfg_req_o.rd_set = set_hit;
    cfg_req_o.rd_index = word_addr[5:3];
    cfg_req_o.rd_word = word_addr[2:0];
  end

  // CONTROL
  logic in_en_q;
  logic count_clear;
  logic [NumIrq-1:0] irq_enable_q;

  assign count_clear = write_ok && (word_addr == AddrCtrl) && pwdata[1];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_en_q <= 1'b1;
      irq_enable_q <= '0;
    end else begin
      if (write_ok && (word_addr == AddrCtrl)) begin
        in_en_q <= pwdata[0];
      end
      if (write_ok && (word_addr == AddrIrqEnable)) begin
        irq_enable_q <= pwdata[NumIrq-1:0];
      end
    end
  end

  assign in_en_o = in_en_q;

  // JOBS IN FLIGHT
  // A job that takes a report leaves the count at its report beat, not at its status beat.
  logic [InFlightWidth-1:0] in_flight_q;
  logic job_leaves;

  assign job_leaves = (done_i.valid && !done_i.eoj.report) || report_evt_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightWidth'(hdr_evt_i) - InFlightWidth'(job_leaves);
    end
  end

  // COUNTERS
  // A read returns the value before this cycle's increment. A clear wins
  // over an increment in the same cycle.
  logic job_error;
  logic [31:0] jobs_q;
  logic [31:0] vectors_q;
  logic [31:0] errors_q;
  logic [63:0] nodes_q;
  logic [31:0] nodes_hi_q;
  logic [63:0] ksum_q;
  logic [31:0] ksum_hi_q;
  logic [31:0] kdec_q;

  assign job_error = done_i.valid && (done_i.eoj.status != StOk);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
      vectors_q <= '0;
      errors_q <= '0;
      nodes_q <= '0;
      nodes_hi_q <= '0;
      ksum_q <= '0;
      ksum_hi_q <= '0;
      kdec_q <= '0;
    end else if (count_clear) begin
      jobs_q <= '0;
      vectors_q <= '0;
      errors_q <= '0;
      nodes_q <= '0;
      nodes_hi_q <= '0;
      ksum_q <= '0;
      ksum_hi_q <= '0;
      kdec_q <= '0;
    end else begin
      // the events only enable the counters, so that no carry chain starts at an output handshake
      if (done_i.valid) begin
        jobs_q <= jobs_q + 1'b1;
      end
      if (vec_evt_i) begin
        vectors_q <= vectors_q + 1'b1;
      end
      if (job_error) begin
        errors_q <= errors_q + 1'b1;
      end
      if (stat_i.valid) begin
        nodes_q <= nodes_q + 64'(stat_i.nodes);
        ksum_q  <= ksum_q + 64'(stat_i.k_sum);
        kdec_q  <= kdec_q + 32'(stat_i.decisions);
      end
      if (read && (word_addr == AddrNodesLo)) begin
        nodes_hi_q <= nodes_q[63:32];
      end
      if (read && (word_addr == AddrKsumLo)) begin
        ksum_hi_q <= ksum_q[63:32];
      end
    end
  end

  // ERROR LOG
  hx_err_t log_in;
  hx_err_t log_head;
  logic log_full;
  logic log_empty;
  logic log_push;
  logic log_pop;
  logic log_drop;
  logic [LogCountWidth-1:0] log_count;

  assign log_in.status = done_i.eoj.status;
  assign log_in.tag = done_i.eoj.tag;
  assign log_in.set = done_i.eoj.set;
  assign log_in.group = done_i.eoj.group;

  // the pop of a same-cycle read makes room for the push
  assign log_pop = read && (word_addr == AddrLogPop) && !log_empty;
  assign log_push = job_error && (!log_full || log_pop);
  assign log_drop = job_error && !log_push;

  hx_fifo #(
      .T(hx_err_t),
      .Depth(ErrLogDepth)
  ) u_log (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push  (log_push),
      .wdata (log_in),
      .full  (log_full),
      .pop   (log_pop),
      .rdata (log_head),
      .empty (log_empty),
      .count (log_count)
  );

  // INTERRUPTS
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_event;
  logic [NumIrq-1:0] irq_clear;
  logic [NumIrq-1:0] irq_status_next;
  logic [NumSets-1:0] refused_q;
  logic [NumSets-1:0] refused_event;
  logic [NumSets-1:0] refused_clear;
  logic [NumIrq-1:0] irq_enable_next;
  logic irq_q;

  always_comb begin
    irq_event = '0;
    irq_event[IrqErr] = job_error;
    irq_event[IrqRefused] = cfg_rsp_i.refused;
    irq_event[IrqLogOvf] = log_drop;
    irq_event[IrqDone] = done_i.valid;

    irq_clear = (write_ok && (word_addr == AddrIrqStatus)) ? pwdata[NumIrq-1:0] : '0;
    irq_status_next = (irq_status_q & ~irq_clear) | irq_event;

    refused_event = '0;
    refused_event[cfg_req_o.wdata[2:0]] = cfg_rsp_i.refused;
    refused_clear = (write_ok && (word_addr == AddrRefused)) ? pwdata[NumSets-1:0] : '0;

    irq_enable_next = (write_ok && (word_addr == AddrIrqEnable)) ? pwdata[NumIrq-1:0]
        : irq_enable_q;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      refused_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      refused_q <= (refused_q & ~refused_clear) | refused_event;
      irq_q <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq_o = irq_q;

  // READ DATA
  // Words that only an APB write can change are selected in the setup phase
  // and held until the access completes, which takes the set read-back mux
  // off the paddr to prdata path. No write can land between the two phases.
  word_t held_word;
  word_t held_word_q;
  word_t read_word;

  always_comb begin
    held_word = '0;
    unique case (word_addr)
      AddrId: held_word = BlockId;
      AddrCtrl: held_word[0] = in_en_q;
      AddrIrqEnable: held_word[NumIrq-1:0] = irq_enable_q;
      default: begin
        if (staging_hit || set_hit) begin
          held_word = cfg_rsp_i.rdata;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_word_q <= '0;
    end else if (psel && !access) begin
      held_word_q <= held_word;
    end
  end

  always_comb begin
    read_word = '0;
    unique case (access_addr_q)
      AddrStatus: begin
        read_word[0] = (in_flight_q != '0);
        read_word[15:8] = in_flight_q;
      end
      AddrIrqStatus: read_word[NumIrq-1:0] = irq_status_q;
      AddrSetLock: read_word[NumSets-1:0] = cfg_rsp_i.locked;
      AddrRefused: read_word[NumSets-1:0] = refused_q;
      AddrJobs: read_word = jobs_q;
      AddrVectors: read_word = vectors_q;
      AddrErrors: read_word = errors_q;
      AddrNodesLo: read_word = nodes_q[31:0];
      AddrNodesHi: read_word = nodes_hi_q;
      AddrKsumLo: read_word = ksum_q[31:0];
      AddrKsumHi: read_word = ksum_hi_q;
      AddrKdec: read_word = kdec_q;
      AddrLogStatus: read_word[LogCountWidth-1:0] = log_count;
      AddrLogPop: begin
        if (!log_empty) begin
          read_word = {log_head.group, log_head.set, log_head.tag, log_head.status, 1'b1};
        end
      end
      default: read_word = held_word_q;
    endcase
  end

  assign prdata = (access_read_q && ready_q) ? read_word : '0;

  // ASSERTIONS
  a_not_ready_in_reset :
  assert property (@(posedge clk) !ready_q |-> !pready)
  else $error("hx_regs: pready high before reset ended");

  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_ni) psel && !penable |=> psel && penable)
  else $error("hx_regs: APB setup phase not followed by access phase");

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) psel && (!penable || !pready) |=> $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("hx_regs: APB request changed before it completed");

  a_in_flight_range :
  assert property (@(posedge clk) disable iff (!rst_ni) !(job_leaves && !hdr_evt_i && in_flight_q == '0))
  else $error("hx_regs: job done with none in flight");

  a_status_or_report :
  assert property (@(posedge clk) disable iff (!rst_ni) !(done_i.valid && report_evt_i))
  else $error("hx_regs: status beat and report beat accepted in one cycle");

  a_held_word :
  assert property (@(posedge clk) disable iff (!rst_ni) read |-> held_word_q == held_word)
  else $error("hx_regs: held read word changed between setup and access");

  a_read_gate :
  assert property (@(posedge clk) disable iff (!rst_ni) (access_read_q && ready_q) == read)
  else $error("hx_regs: read data gate differs from the read access");

  a_setup_decode :
  assert property (@(posedge clk) disable iff (!rst_ni)
      access |-> access_addr_q == word_addr && access_wdata_q == pwdata)
  else $error("hx_regs: address or write data changed between setup and access");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q))
  else $error("hx_regs: interrupt does not follow status and enable");

`ifndef SYNTHESIS
  // status beats of report jobs whose report beat has not been accepted yet
  logic [InFlightWidth-1:0] reports_due_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reports_due_q <= '0;
    end else begin
      reports_due_q <= reports_due_q + InFlightWidth'(done_i.valid && done_i.eoj.report)
          - InFlightWidth'(report_evt_i);
    end
  end

  a_report_due :
  assert property (@(posedge clk) disable iff (!rst_ni) report_evt_i |-> reports_due_q != '0)
  else $error("hx_regs: report beat without the status beat of a report job before it");
`endif

  // pprot is accepted and ignored
  logic unused_prot;
  assign unused_prot = ^pprot;

endmodule
