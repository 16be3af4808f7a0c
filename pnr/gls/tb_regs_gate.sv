// Gate-level test of the register block netlist, started from unknown register values.
`timescale 1ns / 1ps

module tb_regs_gate;
  import hx_pkg::*;

  localparam real Period = 2.5;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SettleCycles = 8;

  // register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrCntJobs = 12'h040;
  localparam logic [11:0] AddrCntErrors = 12'h048;
  localparam logic [11:0] AddrLogStatus = 12'h060;
  localparam logic [11:0] AddrLogPop = 12'h064;
  localparam logic [11:0] AddrUnmapped = 12'h080;

  logic                           clk;
  // the register block reads its reset in the disable clauses of its assertions too
  /* verilator lint_off SYNCASYNCNET */
  logic                           rst_ni;
  /* verilator lint_on SYNCASYNCNET */
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic        [ApbAddrWidth-1:0] paddr;
  logic        [ApbDataWidth-1:0] pwdata;
  logic        [             3:0] pstrb;
  logic        [             2:0] pprot;
  logic        [ApbDataWidth-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;
  logic                           in_en;
  logic                           hdr_evt;
  hx_done_t                       done;
  logic                           report_evt;
  logic                           vec_evt;
  hx_stat_t                       stat;
  // only the request strobes are checked, because the sets are not in the bench
  /* verilator lint_off UNUSEDSIGNAL */
  hx_cfg_req_t                    cfg_req;
  /* verilator lint_on UNUSEDSIGNAL */
  hx_cfg_rsp_t                    cfg_rsp;

  int unsigned                    errors = 0;

  hx_regs u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq_o       (irq),
      .in_en_o     (in_en),
      .hdr_evt_i   (hdr_evt),
      .done_i      (done),
      .report_evt_i(report_evt),
      .vec_evt_i   (vec_evt),
      .stat_i      (stat),
      .cfg_req_o   (cfg_req),
      .cfg_rsp_i   (cfg_rsp)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = !clk;
  end

  // CHECKS
  function automatic void fail(input string what);
    errors++;
    $error("tb_regs_gate: %s", what);
  endfunction

  // The outputs that qualify the others: the APB response, the interrupt, the
  // input enable and the two request strobes to the configuration sets.
  function automatic logic [6:0] control_outputs();
    return {pready, pslverr, irq, in_en, cfg_req.stg_write, cfg_req.commit, cfg_req.rd_set};
  endfunction

  task automatic check_known(input string phase);
    if ($isunknown(control_outputs())) begin
      fail($sformatf(
           "%s: control outputs unknown (pready %b pslverr %b irq %b in_en %b stg_write %b commit %b rd_set %b)",
           phase,
           pready,
           pslverr,
           irq,
           in_en,
           cfg_req.stg_write,
           cfg_req.commit,
           cfg_req.rd_set
           ));
    end
  endtask

  // APB
  // Inputs change on the falling edge and outputs are sampled just before the
  // rising edge that completes the access.
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      #(Period / 2 - 0.1);
      if ($isunknown(pready)) fail($sformatf("pready unknown in the access to 0x%03h", addr));
      if (pready === 1'b1) break;
      @(negedge clk);
    end
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input logic slverr_expected);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b0, addr, '0, '0, rdata, slverr);
    if (rdata !== value || slverr !== slverr_expected) begin
      fail($sformatf(
           "read 0x%03h gave 0x%08h pslverr %b, expected 0x%08h pslverr %b",
           addr,
           rdata,
           slverr,
           value,
           slverr_expected
           ));
    end
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] value,
                              input logic [3:0] strb, input logic slverr_expected);
    // a write returns no read data
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic slverr;
    apb(1'b1, addr, value, strb, rdata, slverr);
    if (slverr !== slverr_expected) begin
      fail($sformatf("write 0x%03h gave pslverr %b, expected %b", addr, slverr, slverr_expected));
    end
  endtask

  // One accepted header and, two cycles later, its status beat.
  task automatic job(input hx_status_e status, input logic [7:0] tag);
    @(negedge clk);
    hdr_evt = 1'b1;
    @(negedge clk);
    hdr_evt = 1'b0;
    @(negedge clk);
    done.valid = 1'b1;
    done.eoj.status = status;
    done.eoj.tag = hx_tag_t'(tag);
    @(negedge clk);
    done = '0;
  endtask

  // SEQUENCE
  initial begin
    // every register of the netlist starts unknown, and reset comes two cycles later
    rst_ni = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    hdr_evt = 1'b0;
    done = '0;
    report_evt = 1'b0;
    vec_evt = 1'b0;
    stat = '0;
    cfg_rsp = '0;

    // before reset
    repeat (2) @(negedge clk);
    if (!$isunknown(control_outputs())) fail("the netlist did not start from unknown values");

    // in reset
    rst_ni = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check_known("in reset");
    if (pready !== 1'b0 || irq !== 1'b0) fail("pready or irq is not low in reset");

    // out of reset, idle
    rst_ni = 1'b1;
    repeat (SettleCycles) begin
      @(negedge clk);
      check_known("after reset");
    end
    if (pready !== 1'b1) fail("pready is not high after reset");
    if (in_en !== 1'b1) fail("CTRL.IN_EN does not reset to 1");
    if (irq !== 1'b0) fail("irq is not low after reset");

    // reset values
    expect_read(AddrId, 32'h4858_0102, 1'b0);
    expect_read(AddrCtrl, 32'h0000_0001, 1'b0);
    expect_read(AddrStatus, 32'h0000_0000, 1'b0);
    expect_read(AddrIrqStatus, 32'h0000_0000, 1'b0);
    expect_read(AddrIrqEnable, 32'h0000_0000, 1'b0);
    expect_read(AddrCntJobs, 32'h0000_0000, 1'b0);

    // slave errors
    expect_read(AddrUnmapped, 32'h0000_0000, 1'b1);
    expect_write(AddrId, 32'h1234_5678, 4'b1111, 1'b1);
    expect_write(AddrIrqEnable, 32'h0000_000F, 4'b0011, 1'b1);
    expect_read(AddrIrqEnable, 32'h0000_0000, 1'b0);

    // read and write
    expect_write(AddrIrqEnable, 32'h0000_000F, 4'b1111, 1'b0);
    expect_read(AddrIrqEnable, 32'h0000_000F, 1'b0);
    expect_write(AddrCtrl, 32'h0000_0000, 4'b1111, 1'b0);
    @(negedge clk);
    if (in_en !== 1'b0) fail("in_en_o does not follow CTRL.IN_EN written 0");
    expect_write(AddrCtrl, 32'h0000_0001, 4'b1111, 1'b0);
    @(negedge clk);
    if (in_en !== 1'b1) fail("in_en_o does not follow CTRL.IN_EN written 1");

    // a good job and a failed one
    job(StOk, 8'h21);
    @(negedge clk);
    if (irq !== 1'b1) fail("irq does not rise on DONE with IRQ_ENABLE set");
    expect_read(AddrIrqStatus, 32'h0000_0008, 1'b0);
    expect_read(AddrCntJobs, 32'h0000_0001, 1'b0);
    expect_write(AddrIrqStatus, 32'h0000_0008, 4'b1111, 1'b0);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq does not fall once DONE is cleared");

    job(StShort, 8'h5A);
    @(negedge clk);
    expect_read(AddrIrqStatus, 32'h0000_0009, 1'b0);
    expect_read(AddrCntErrors, 32'h0000_0001, 1'b0);
    expect_read(AddrLogStatus, 32'h0000_0001, 1'b0);
    expect_read(AddrLogPop, {16'h0000, 3'd0, 8'h5A, 4'(StShort), 1'b1}, 1'b0);
    expect_read(AddrLogStatus, 32'h0000_0000, 1'b0);

    repeat (SettleCycles) begin
      @(negedge clk);
      check_known("end");
    end

    if (errors == 0) begin
      $display("tb_regs_gate: pass");
    end else begin
      $display("tb_regs_gate: %0d errors", errors);
    end
    $finish;
  end

  // TIME-OUT
  initial begin
    #(Period * 2000);
    $error("tb_regs_gate: time-out");
    $finish;
  end

endmodule
