// Testbench of the reset synchronizer with rst_ni moved between clock edges, in and out of test mode.
module tb_rst;

  localparam int unsigned Stages = 2;
  localparam int unsigned Trials = 400;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned MaxReported = 10;

  // CLOCK
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  logic test_en = 1'b0;
  logic rst_no;
  time last_rise = 0;
  logic monitoring = 1'b0;  // from the end of the power-on reset
  int unsigned held_edges;
  int unsigned errors = 0;
  int unsigned test_releases = 0;
  int unsigned functional_releases = 0;

  always #(HalfPeriod) clk = !clk;

  always @(posedge clk) last_rise = $time;

  hx_rst_sync #(
      .Stages(Stages)
  ) u_dut (
      .clk    (clk),
      .rst_ni (rst_ni),
      .test_en(test_en),
      .rst_no (rst_no)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= MaxReported) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  // STEPS
  // Every change of rst_ni lands strictly between two rising edges, and every check is made
  // one time unit after the change or after an edge, before the next edge.
  task automatic between_edges();
    @(posedge clk);
    repeat ($urandom_range(2 * HalfPeriod - 2, 1)) #1;
  endtask

  task automatic assert_reset();
    between_edges();
    rst_ni = 1'b0;
    #1;
    if (rst_no) fail($sformatf("reset not asserted at once with test_en %0b", test_en));
  endtask

  task automatic release_reset();
    between_edges();
    release_now();
  endtask

  // a reset that starts and ends between the same two edges
  task automatic pulse_reset();
    @(posedge clk);
    repeat ($urandom_range(2 * HalfPeriod - 4, 1)) #1;
    rst_ni = 1'b0;
    #1;
    if (rst_no) fail($sformatf("reset not asserted at once with test_en %0b", test_en));
    release_now();
  endtask

  task automatic release_now();
    rst_ni = 1'b1;
    #1;
    if (test_en) begin
      test_releases++;
      if (!rst_no) fail("reset did not follow rst_ni at its release in test mode");
    end else begin
      functional_releases++;
      if (rst_no) fail("reset released with rst_ni, before any clock edge");
      for (int unsigned edge_count = 1; edge_count <= Stages; edge_count++) begin
        @(posedge clk);
        #1;
        if (rst_no != (edge_count == Stages)) begin
          fail($sformatf("reset is %0b after rising edge %0d of the release", rst_no, edge_count));
        end
      end
    end
  endtask

  // MONITORS
  // Out of test mode the reset rises only on a clock edge, and in either mode it falls only
  // while rst_ni is low.
  always @(posedge rst_no) begin
    if (monitoring && !test_en && $time != last_rise) fail("reset released between clock edges");
  end

  always @(negedge rst_no) begin
    if (monitoring && rst_ni) fail("reset asserted while rst_ni is high");
  end

  // TRIALS
  initial begin
    // The plusarg plants a wrapper without the test-mode select, which the checks must refuse.
    if ($test$plusargs("no_bypass")) begin
      force u_dut.test_en = 1'b0;
    end

    // power-on reset, then settle
    #1;
    rst_ni = 1'b0;
    #1;
    rst_ni = 1'b1;
    repeat (Stages + 1) @(posedge clk);
    monitoring = 1'b1;

    for (int unsigned trial = 0; trial < Trials; trial++) begin
      // test_en changes only with the reset settled, where rst_no must not move
      if ($urandom_range(1) != 0) begin
        between_edges();
        test_en = !test_en;
        #1;
        if (!rst_no) fail("reset moved when test_en changed");
      end

      // some resets last no clock edge, some change test_en while rst_ni is low
      if ($urandom_range(3) == 0) begin
        pulse_reset();
      end else begin
        assert_reset();
        repeat ($urandom_range(3)) @(posedge clk);
        if ($urandom_range(3) == 0) begin
          between_edges();
          test_en = !test_en;
          #1;
          if (rst_no) fail("reset released when test_en changed while rst_ni is low");
        end
        release_reset();
      end

      held_edges = $urandom_range(3, 1);
      repeat (held_edges) begin
        @(posedge clk);
        #1;
        if (!rst_no) fail("reset asserted again after its release");
      end
    end

    if (test_releases == 0 || functional_releases == 0) begin
      fail("a mode had no release");
    end
    if (errors != 0) begin
      $fatal(1, "tb_rst: %0d errors", errors);
    end
    $display("PASS tb_rst: %0d releases in test mode, %0d out of it", test_releases,
             functional_releases);
    $finish;
  end

endmodule
