// Top-level testbench of the synthesized tic_top, reaching the design through its ports only.
`timescale 1ps / 1ps
module tic_gate_tb;

  import tic_pkg::*;
  import tic_tb_pkg::*;
  import tic_tests_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #(1042ps) clk = ~clk;

  tic_dut_if dut_if (.clk(clk));

  initial begin
    dut_if.cycle = 0;
    dut_if.stream_8way = 1'b0;
  end
  always @(posedge clk) dut_if.cycle <= dut_if.cycle + 1;

  // DESIGN
  tic_top u_dut (
      .clk_i          (clk),
      .rst_ni         (dut_if.rst_n),
      .presetn_i      (dut_if.presetn),
      .test_mode_i    (dut_if.test_mode),
      .adc_valid_i    (dut_if.adc_valid),
      .adc_code_i     (dut_if.adc_code),
      .adc_ovr_i      (dut_if.adc_ovr),
      .osc_phase_i    (dut_if.osc_phase),
      .ext_interf_i   (dut_if.ext_interf),
      .m_axis_tvalid_o(dut_if.tvalid),
      .m_axis_tdata_o (dut_if.tdata),
      .m_axis_tuser_o (dut_if.tuser),
      .psel_i         (dut_if.psel),
      .penable_i      (dut_if.penable),
      .pwrite_i       (dut_if.pwrite),
      .paddr_i        (dut_if.paddr),
      .pwdata_i       (dut_if.pwdata),
      .pstrb_i        (dut_if.pstrb),
      .pprot_i        (dut_if.pprot),
      .prdata_o       (dut_if.prdata),
      .pready_o       (dut_if.pready),
      .pslverr_o      (dut_if.pslverr),
      .irq_o          (dut_if.irq)
  );

  // NO PROBES
  // The netlist keeps no unit ports that a testbench may rely on, so the scoreboard runs
  // without the design's swap and framer events and checks the stream and the APB alone.
  initial begin
    dut_if.coef_swap = 1'b0;
    dut_if.coef_bank_sel = 1'b0;
    dut_if.coef_epoch = '0;
    dut_if.coef_store = '0;
    dut_if.coef_bank_a = '0;
    dut_if.coef_bank_b = '0;
    dut_if.guard_start = 1'b0;
    dut_if.framer_abort = 1'b0;
    dut_if.framer_hold = 1'b0;
    dut_if.framer_last = 1'b0;
  end

  // PORT PROTOCOL
  bit started;

  a_tvalid_low_in_reset :
  assert property (@(posedge clk) disable iff (!started) !dut_if.rst_n [* 4] |-> !dut_if.tvalid)
  else tb_fail("tvalid high during core reset");

  a_tvalid_low_after_reset :
  assert property (@(posedge clk) disable iff (!started) $rose(
      dut_if.rst_n
  ) |-> !dut_if.tvalid [* LATENCY])
  else tb_fail("tvalid high within the latency after a core reset");

  a_8way_alternate :
  assert property (@(posedge clk) disable iff (!started)
      dut_if.tvalid && dut_if.stream_8way |=> !dut_if.tvalid)
  else tb_fail("8-way beats in consecutive clocks");

  a_pready_low_in_apb_reset :
  assert property (@(posedge clk) disable iff (!started) !dut_if.presetn [* 4] |-> !dut_if.pready)
  else tb_fail("pready high during register file reset");

  // WATCHDOG
  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", tb_watchdog_cycles));
    wait (dut_if.cycle >= tb_watchdog_cycles);
    $fatal(1, "watchdog: test still running after %0d cycles", tb_watchdog_cycles);
  end

  // TEST
  initial begin
    string name;
    static int unsigned seed = 1;
    tic_env env;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name>");
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    env = new(dut_if, seed);
    env.sb.design_probes = 1'b0;
    started = 1'b1;
    run_test(name, env);
    env.sb.finish();
    $display("%s: %0d beats checked, %0d qualified, %0d segments, %0d swaps, %0d cycles", name,
             env.sb.beats_checked, env.sb.beats_qualified, env.sb.segments, env.sb.swaps_seen,
             dut_if.cycle);
    if (tb_errors == 0) $display("PASS %s", name);
    else $fatal(1, "FAIL %s: %0d errors", name, tb_errors);
    $finish;
  end

endmodule
