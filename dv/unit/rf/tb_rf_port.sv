// Random traffic on one register file, checked against a plain array wherever the read data is defined.
module tb_rf_port #(
    parameter string Name = "rf",
    parameter int unsigned Words = 32,
    parameter int unsigned Width = 64,
    parameter int unsigned Cycles = 20000,
    parameter bit CollidePort = 1'b0,  // the port that +collide plants its collision on
    parameter bit ForceMacro = 1'b0,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic clk,
    output logic finished_o
);

  localparam int unsigned CollideCycle = 1000;
  localparam int unsigned MinCount = 200;  // least count of each read kind a run must reach
  localparam bit MacroMapped = ForceMacro || (Words * Width > 4096);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [Width-1:0] word_t;

  typedef enum logic [1:0] {
    PhaseIdle,    // sparse reads, so most reads follow an idle cycle
    PhaseStream,  // a read every cycle
    PhaseMixed,
    PhaseWrite    // mostly writes, reads of the words just written
  } phase_e;

  function automatic word_t random_word();
    word_t word = '0;
    for (int chunk = 0; chunk < Width; chunk += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic addr_t random_addr();
    return addr_t'($urandom_range(Words - 1));
  endfunction

  // DESIGN
  logic  we = 1'b0;
  addr_t waddr = '0;
  word_t wdata = '0;
  logic  re = 1'b0;
  addr_t raddr = '0;
  word_t rdata;

  hx_rf_1r1w #(
      .Words     (Words),
      .Width     (Width),
      .ForceMacro(ForceMacro)
  ) u_rf (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // A read and a write of one word at CollideCycle, which the wrapper's assertion must refuse.
  bit collide;

  initial begin
    collide = CollidePort && $test$plusargs("collide");
  end

  // REFERENCE
  word_t reference[Words];
  logic [Words-1:0] written = '0;

  // STIMULUS AND CHECK
  int unsigned cycle = 0;
  int unsigned phase_left = 0;
  phase_e phase = PhaseMixed;
  logic expect_valid = 1'b0;  // rdata is defined in this cycle
  word_t expected;
  logic previous_read = 1'b0;  // the cycle before the read had one too
  logic previous_write_hit = 1'b0;  // the read is of the word written one cycle before
  word_t last_rdata = '0;
  logic last_rdata_valid = 1'b0;
  int unsigned checked = 0;
  int unsigned after_idle = 0;
  int unsigned back_to_back = 0;
  int unsigned after_write = 0;
  int unsigned with_write = 0;
  int unsigned unchecked = 0;
  int unsigned undefined_changed = 0;
  int unsigned errors = 0;
  logic done = 1'b0;
  string mapping;

  initial begin
`ifdef HX_ASAP7_MACROS
    mapping = MacroMapped ? "on macros" : "in flops";
`else
    mapping = "in flops";
`endif
  end

  assign finished_o = done;

  always @(posedge clk) begin
    logic  next_we;
    logic  next_re;
    addr_t next_waddr;
    addr_t next_raddr;
    logic  read_defined;
    logic  idle_before;

    if (!done) begin
      // check the word read in the cycle before
      if (expect_valid) begin
        if (rdata !== expected) begin
          errors = errors + 1;
          if (errors <= 5) begin
            $display("tb_rf: %s cycle %0d: read %h, expected %h", Name, cycle, rdata, expected);
          end
        end
        checked = checked + 1;
        last_rdata = rdata;
        last_rdata_valid = 1'b1;
      end else if (!previous_read && last_rdata_valid && rdata !== last_rdata) begin
        undefined_changed = undefined_changed + 1;
      end

      // account for the read issued in the cycle now ending
      read_defined = re && !(we && waddr == raddr);
      idle_before  = !previous_read;
      if (read_defined && written[raddr]) begin
        if (idle_before) after_idle = after_idle + 1;
        else back_to_back = back_to_back + 1;
        if (previous_write_hit) after_write = after_write + 1;
        if (we) with_write = with_write + 1;
      end else if (read_defined) begin
        unchecked = unchecked + 1;
      end
      expect_valid = read_defined && written[raddr];
      expected = reference[raddr];
      previous_read = re;

      if (we) begin
        reference[waddr] = wdata;
        written[waddr]   = 1'b1;
      end

      // next phase
      if (phase_left == 0) begin
        phase = phase_e'($urandom_range(3));
        phase_left = $urandom_range(64, 8);
      end
      phase_left = phase_left - 1;

      // next cycle's accesses
      case (phase)
        PhaseIdle: begin
          next_re = chance(20);
          next_we = chance(30);
        end
        PhaseStream: begin
          next_re = 1'b1;
          next_we = chance(40);
        end
        PhaseMixed: begin
          next_re = chance(60);
          next_we = chance(50);
        end
        default: begin
          next_re = chance(40);
          next_we = chance(90);
        end
      endcase
      next_waddr = random_addr();
      next_raddr = random_addr();
      if (we && (phase == PhaseWrite || chance(25))) begin
        next_raddr = waddr;
      end else if (chance(20)) begin
        next_raddr = raddr;
      end

      // A read and a write never meet on one word, except in the planted collision.
      if (next_re && next_we && next_waddr == next_raddr) begin
        if (chance(50)) next_we = 1'b0;
        else next_waddr = next_waddr + addr_t'(1);
        if (next_we && 32'(next_waddr) >= Words) next_waddr = '0;
      end
      if (collide && cycle + 1 == CollideCycle) begin
        next_re    = 1'b1;
        next_we    = 1'b1;
        next_waddr = next_raddr;
      end

      previous_write_hit = we && next_re && waddr == next_raddr;
      we    <= next_we;
      waddr <= next_waddr;
      wdata <= random_word();
      re    <= next_re;
      raddr <= next_raddr;

      cycle = cycle + 1;
      if (cycle == Cycles) begin
        done = 1'b1;
        we <= 1'b0;
        re <= 1'b0;
        $display(
            "tb_rf: %s %0dx%0d %s: %0d reads checked (%0d after an idle cycle, %0d back to back, %0d of the word written the cycle before, %0d beside a write), %0d of unwritten words, undefined data changed in %0d cycles, %0d errors",
            Name, Words, Width, mapping, checked, after_idle, back_to_back, after_write,
            with_write, unchecked, undefined_changed, errors);
        if (errors != 0) begin
          $error("tb_rf: %s: %0d reads returned the wrong word", Name, errors);
        end
        if (after_idle < MinCount || back_to_back < MinCount || after_write < MinCount
            || with_write < MinCount) begin
          $error("tb_rf: %s: a kind of read was exercised fewer than %0d times", Name, MinCount);
        end
`ifdef HX_ASAP7_MACROS
        // the macro model must really drop undefined data, or the top-level macro build proves little
        if (MacroMapped && undefined_changed == 0) begin
          $error("tb_rf: %s: read data never changed outside the defined cycles", Name);
        end
`endif
      end
    end
  end

endmodule
