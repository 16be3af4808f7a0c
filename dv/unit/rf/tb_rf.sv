// Testbench of the register-file wrapper at every shape the detector instantiates.
module tb_rf;
  import hx_pkg::*;
  import hx_lvl_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned TimeoutCycles = 2 * Cycles;
  localparam int unsigned Shapes = 9;

  // SHAPES
  // level engine parent and passenger arrays, rotation's Q1^H table, and the raw vector
  // buffer's tag file, which stays in flops in both builds
  localparam int unsigned ParentWords = 2 * MaxK;
  localparam int unsigned ParentWidth = $bits(hx_parent_t);
  localparam int unsigned PassWords = 2 * MaxK;
  localparam int unsigned PassWidth = $bits(hx_pass_t);
  localparam int unsigned QhWords = NumSlots * MaxStreams;
  localparam int unsigned QhWidth = MaxAntennas * $bits(hx_cplx16_t);
  localparam int unsigned SideWords = RawDepth / 2;
  localparam int unsigned SideWidth = $bits(hx_tag_t) + 1;
  // the last engine's parent array, forced onto macros below the flop limit
  localparam int unsigned LastParentWidth = $bits(hx_parent_t) - MaxLevels * ResWidth;
  // the LLR generator's L_A FIFO, ten macro tiles side by side
  localparam int unsigned PriorWords = 64;
  localparam int unsigned PriorWidth = $bits(hx_la_t);
  // the quality unit's y FIFO (six 64x64 tiles) and the two parts of its R store, of which
  // the low part stays in flops and the high part takes eight 32x46 tiles
  localparam int unsigned YFifoWords = 64;
  localparam int unsigned YFifoSideWidth = $bits(hx_slot_t) + $bits(hx_tag_t) + $bits(hx_vidx_t);
  localparam int unsigned YFifoWidth = MaxLevels * ResWidth + YFifoSideWidth;
  localparam int unsigned RqWidth = 23;  // rq = 32 t + 2 x - 15
  localparam int unsigned RStoreWidth = 16 * RqWidth;
  localparam int unsigned RStoreLowWords = NumSlots;
  localparam int unsigned RStoreHighWords = 3 * NumSlots;

  // CLOCK
  logic clk = 1'b0;
  int unsigned cycle = 0;
  logic [Shapes-1:0] finished;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TimeoutCycles) begin
      $fatal(1, "tb_rf: time-out after %0d cycles", cycle);
    end
    if (&finished) begin
      $display("PASS tb_rf");
      $finish;
    end
  end

  // PORTS
  tb_rf_port #(
      .Name       ("parent"),
      .Words      (ParentWords),
      .Width      (ParentWidth),
      .Cycles     (Cycles),
      .CollidePort(1'b1)
  ) u_parent (
      .clk       (clk),
      .finished_o(finished[0])
  );

  tb_rf_port #(
      .Name  ("pass"),
      .Words (PassWords),
      .Width (PassWidth),
      .Cycles(Cycles)
  ) u_pass (
      .clk       (clk),
      .finished_o(finished[1])
  );

  tb_rf_port #(
      .Name  ("qh"),
      .Words (QhWords),
      .Width (QhWidth),
      .Cycles(Cycles)
  ) u_qh (
      .clk       (clk),
      .finished_o(finished[2])
  );

  tb_rf_port #(
      .Name  ("side"),
      .Words (SideWords),
      .Width (SideWidth),
      .Cycles(Cycles)
  ) u_side (
      .clk       (clk),
      .finished_o(finished[3])
  );

  tb_rf_port #(
      .Name      ("last_parent"),
      .Words     (ParentWords),
      .Width     (LastParentWidth),
      .Cycles    (Cycles),
      .ForceMacro(1'b1)
  ) u_last_parent (
      .clk       (clk),
      .finished_o(finished[4])
  );

  tb_rf_port #(
      .Name  ("prior"),
      .Words (PriorWords),
      .Width (PriorWidth),
      .Cycles(Cycles)
  ) u_prior (
      .clk       (clk),
      .finished_o(finished[5])
  );

  tb_rf_port #(
      .Name  ("y_fifo"),
      .Words (YFifoWords),
      .Width (YFifoWidth),
      .Cycles(Cycles)
  ) u_y_fifo (
      .clk       (clk),
      .finished_o(finished[6])
  );

  tb_rf_port #(
      .Name  ("r_store_low"),
      .Words (RStoreLowWords),
      .Width (RStoreWidth),
      .Cycles(Cycles)
  ) u_r_store_low (
      .clk       (clk),
      .finished_o(finished[7])
  );

  tb_rf_port #(
      .Name  ("r_store_high"),
      .Words (RStoreHighWords),
      .Width (RStoreWidth),
      .Cycles(Cycles)
  ) u_r_store_high (
      .clk       (clk),
      .finished_o(finished[8])
  );

endmodule
