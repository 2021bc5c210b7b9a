// Unit test of tic_clock_gate: glitch-free gating with enables that change at any time.
module tb_clock_gate;

  localparam realtime HALF_PERIOD = 1.0;

  logic clk = 1'b0;
  logic en = 1'b0;
  logic test_mode = 1'b0;
  logic gated_clk;

  realtime clk_changed = 0.0;
  logic enable_at_edge;
  int passed = 0;
  int failed = 0;
  int pulses = 0;
  int pulses_test_mode = 0;

  tic_clock_gate dut (
      .clk_i      (clk),
      .en_i       (en),
      .test_mode_i(test_mode),
      .clk_o      (gated_clk)
  );

  always #(HALF_PERIOD) begin
    clk_changed = $realtime;
    clk = ~clk;
  end

  task automatic check(string what, logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("%0t %s", $time, what);
    end
  endtask

  // GLITCHES: the gated clock moves only with the clock, and only in its direction
  always @(gated_clk) begin
    #0;
    check("gated clock moved without the clock", clk_changed == $realtime);
    check("gated clock moved against the clock", gated_clk == clk);
  end

  // PULSES: a rising edge passes exactly when the enable was high just before it
  always @(posedge clk) begin
    enable_at_edge = en | test_mode;
    #(HALF_PERIOD / 2);
    check("gated pulse does not match the enable", gated_clk == enable_at_edge);
    if (gated_clk) begin
      pulses++;
      if (test_mode && !en) pulses_test_mode++;
    end
  end

  // high phase fully passed or fully blocked
  always @(negedge clk) begin
    check("gated pulse cut short", gated_clk == 1'b0);
  end

  initial begin
    // enables change off the clock edges, in both phases
    for (int step = 0; step < 20000; step++) begin
      @(clk);
      #((($urandom % 9) + 0.5) * HALF_PERIOD / 10);
      case ($urandom % 4)
        0: en = ~en;
        1: test_mode = ($urandom % 3) == 0;
        default: ;
      endcase
    end

    check("too few pulses", pulses > 1000);
    check("too few pulses in test mode", pulses_test_mode > 100);
    $display("pulses %0d, by test mode %0d", pulses, pulses_test_mode);
    $display("tb_clock_gate: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_clock_gate failed");
    $finish;
  end

endmodule
