// Gate-level reset and register test of the detector netlist, started from unknown state.
`timescale 1ns / 1ps

module tb_top_gate;
  import hx_pkg::*;

  localparam real Period = 2.5;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SettleCycles = 16;

  // register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrStgShape = 12'h020;
  localparam logic [11:0] AddrStgK = 12'h028;
  localparam logic [11:0] AddrStgLlr = 12'h03C;
  localparam logic [11:0] AddrSet0Shape = 12'h100;
  localparam logic [11:0] AddrSet7Llr = 12'h1FC;

  logic                           clk;
  logic                           rst_ni;
  logic        [     InWidth-1:0] s_axis_tdata;
  logic                           s_axis_tvalid;
  logic                           s_axis_tready;
  logic                           s_axis_tlast;
  // the output data is not checked, because no job is sent
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    OutWidth-1:0] m_axis_tdata;
  logic        [  OutWidth/8-1:0] m_axis_tkeep;
  logic        [OutUserWidth-1:0] m_axis_tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           m_axis_tvalid;
  logic                           m_axis_tready;
  logic                           m_axis_tlast;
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

  int unsigned                    errors = 0;

  hx_detector u_dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .test_en      (1'b0),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = !clk;
  end

  // CHECKS
  function automatic void fail(input string what);
    errors++;
    $error("tb_top_gate: %s", what);
  endfunction

  function automatic logic [5:0] control_outputs();
    return {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};
  endfunction

  task automatic check_known(input string phase);
    if ($isunknown(control_outputs())) begin
      fail($sformatf(
           "%s: control outputs unknown (s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b pready %b pslverr %b irq %b)",
           phase,
           s_axis_tready,
           m_axis_tvalid,
           m_axis_tlast,
           pready,
           pslverr,
           irq
           ));
    end
  endtask

  // APB
  // Inputs change on the falling edge and outputs are sampled just before the
  // rising edge that completes the access.
  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pstrb = '0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      #(Period / 2 - 0.1);
      if ($isunknown(pready)) fail($sformatf("pready unknown in the read of 0x%03h", addr));
      if (pready === 1'b1) break;
      @(negedge clk);
    end
    if (prdata !== value || pslverr !== 1'b0) begin
      fail($sformatf(
           "read 0x%03h gave 0x%08h pslverr %b, expected 0x%08h pslverr 0",
           addr,
           prdata,
           pslverr,
           value
           ));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    // every register and macro word of the netlist starts unknown, and reset comes two
    // cycles later
    rst_ni = 1'b1;
    s_axis_tdata = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tlast = 1'b0;
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // before reset
    repeat (2) @(negedge clk);
    if (!$isunknown(control_outputs())) fail("the netlist did not start from unknown values");

    // in reset
    rst_ni = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check_known("in reset");
    if (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0) begin
      fail("s_axis_tready, m_axis_tvalid, pready or irq is not low in reset");
    end

    // out of reset, idle
    rst_ni = 1'b1;
    repeat (SettleCycles) begin
      @(negedge clk);
      check_known("after reset");
    end
    if (m_axis_tvalid !== 1'b0 || irq !== 1'b0) fail("m_axis_tvalid or irq is not low when idle");
    if (pready !== 1'b1) fail("pready is not high once the internal reset has ended");

    // reset values through the register block and the configuration sets
    expect_read(AddrId, 32'h4858_0102);
    expect_read(AddrCtrl, 32'h0000_0001);
    expect_read(AddrStatus, 32'h0000_0000);
    expect_read(AddrStgShape, 32'h0000_0880);
    expect_read(AddrStgK, 32'h000C_020A);
    expect_read(AddrStgLlr, 32'h0000_4020);
    expect_read(AddrSet0Shape, 32'h0000_0880);
    expect_read(AddrSet7Llr, 32'h0000_4020);

    repeat (SettleCycles) begin
      @(negedge clk);
      check_known("end");
    end

    if (errors == 0) begin
      $display("tb_top_gate: pass");
    end else begin
      $display("tb_top_gate: %0d errors", errors);
    end
    $finish;
  end

  // TIME-OUT
  initial begin
    #(Period * 2000);
    $error("tb_top_gate: time-out");
    $finish;
  end

endmodule
