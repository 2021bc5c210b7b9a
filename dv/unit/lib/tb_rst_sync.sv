// Unit test of tic_rst_sync: edge timing, isolation and start from unknown flop states.
module tb_rst_sync;

  logic clk = 1'b0;
  logic pin = 1'b1;
  logic rst_n;
  logic iso;
  logic ahead;  // iso_o high while the reset is still off

  int   passed = 0;
  int   failed = 0;

  tic_rst_sync dut (
      .clk_i (clk),
      .rst_ni(pin),
      .rst_no(rst_n),
      .iso_o (iso)
  );

  always #1 clk = ~clk;

  task automatic check(string what, logic actual, logic expected);
    if (actual === expected) begin
      passed++;
    end else begin
      failed++;
      $display("%0t %s: got %b, expected %b", $time, what, actual, expected);
    end
  endtask

  // change the pin between edges, then follow the outputs edge by edge
  task automatic drive_pin(logic value);
    @(posedge clk);
    #0.3 pin = value;
  endtask

  task automatic expect_edges(string what, logic [3:0] rst_seq, logic [3:0] iso_seq);
    for (int edge_count = 0; edge_count < 4; edge_count++) begin
      @(posedge clk);
      #0.1;
      check($sformatf("%s rst_no after edge %0d", what, edge_count + 1), rst_n,
            rst_seq[edge_count]);
      check($sformatf("%s iso_o after edge %0d", what, edge_count + 1), iso, iso_seq[edge_count]);
    end
  endtask

  initial begin
    // POWER-UP: flops start random, a four-clock pulse must settle them
    pin = 1'b0;
    repeat (4) @(posedge clk);
    #0.1;
    check("power-up rst_no", rst_n, 1'b0);
    check("power-up iso_o", iso, 1'b1);
    check("power-up flops", dut.stage_q == '0, 1'b1);

    // RELEASE: both outputs change on the third edge
    drive_pin(1'b1);
    expect_edges("release", 4'b1100, 4'b0011);

    // ASSERTION: isolation one edge ahead of the reset
    repeat (3) @(posedge clk);
    drive_pin(1'b0);
    expect_edges("assert", 4'b0011, 4'b1110);

    // SHORTEST PULSE
    drive_pin(1'b1);
    expect_edges("release again", 4'b1100, 4'b0011);
    drive_pin(1'b0);
    repeat (3) @(posedge clk);
    drive_pin(1'b1);
    expect_edges("four-clock pulse", 4'b1100, 4'b0011);

    // ISOLATION IS THE RESET AND THE CLOCK AHEAD OF IT
    for (int step = 0; step < 2000; step++) begin
      ahead = iso && rst_n;
      @(posedge clk);
      #0.3 pin = ($urandom % 4) != 0;
      #0.1;
      if (!rst_n) check("iso_o during reset", iso, 1'b1);
      if (ahead) check("reset in the clock after iso_o rises", rst_n, 1'b0);
    end

    $display("tb_rst_sync: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rst_sync failed");
    $finish;
  end

endmodule
