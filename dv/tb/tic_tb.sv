`timescale 1ps / 1ps
module tic_tb;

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

  // PROBES
  // A gate-level run (TIC_GATE_LEVEL) has no unit ports to probe, so the scoreboard checks the
  // stream and the APB alone there.
`ifndef TIC_GATE_LEVEL
  assign dut_if.coef_swap = u_dut.u_coef.swap_o;
  assign dut_if.coef_bank_sel = u_dut.u_coef.bank_sel_o;
  assign dut_if.coef_epoch = u_dut.u_coef.epoch_o;
  assign dut_if.coef_store = u_dut.u_coef.store_o;
  assign dut_if.coef_bank_a = u_dut.u_coef.bank_a_o;
  assign dut_if.coef_bank_b = u_dut.u_coef.bank_b_o;
  assign dut_if.guard_start = u_dut.u_ingest.guard_start_o;
  assign dut_if.framer_abort = u_dut.u_ingest.abort_i;
  assign dut_if.framer_hold = u_dut.u_ingest.hold_i;
  assign dut_if.framer_last = u_dut.u_ingest.beat_o.side.valid && u_dut.u_ingest.beat_o.side.batch_last;
`else
  assign dut_if.coef_swap = 1'b0;
  assign dut_if.coef_bank_sel = 1'b0;
  assign dut_if.coef_epoch = '0;
  assign dut_if.coef_store = '0;
  assign dut_if.coef_bank_a = '0;
  assign dut_if.coef_bank_b = '0;
  assign dut_if.guard_start = 1'b0;
  assign dut_if.framer_abort = 1'b0;
  assign dut_if.framer_hold = 1'b0;
  assign dut_if.framer_last = 1'b0;
`endif

  // PORT PROTOCOL
  bit started;  // resets have been driven

  // the core domain is in reset from three clocks after the pin falls
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) disable iff (!started) !dut_if.rst_n [* 4] |-> !dut_if.tvalid)
  else tb_fail("tvalid high during core reset");

  // after the release nothing valid can reach the output before the latency has passed
  a_tvalid_low_after_reset :
  assert property (@(posedge clk) disable iff (!started) $rose(
      dut_if.rst_n
  ) |-> !dut_if.tvalid [* LATENCY])
  else tb_fail("tvalid high within the latency after a core reset");

  // 8-way beats come every other clock
  a_8way_alternate :
  assert property (@(posedge clk) disable iff (!started)
      dut_if.tvalid && dut_if.stream_8way |=> !dut_if.tvalid)
  else tb_fail("8-way beats in consecutive clocks");

  a_pready_low_in_apb_reset :
  assert property (@(posedge clk) disable iff (!started) !dut_if.presetn [* 4] |-> !dut_if.pready)
  else tb_fail("pready high during register file reset");

  // DESIGN ASSERTIONS FROM RESET
  // Flops start random and the synchronized resets assert three clocks after the pins fall, so
  // the design's assertions are armed only once both pins have been low for four clocks. This
  // holds in the gate-level run as well, where it also reaches the libraries of the RTL units.
  initial begin
    int low_clocks = 0;
    $assertoff(0, u_dut);
    while (low_clocks < 4) begin
      @(posedge clk);
      low_clocks = (dut_if.rst_n === 1'b0 && dut_if.presetn === 1'b0) ? low_clocks + 1 : 0;
    end
    $asserton(0, u_dut);
  end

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
    void'($value$plusargs("ERROR_PRINT=%d", tb_error_print_limit));
    void'($urandom(seed));
    env = new(dut_if, seed);
`ifdef TIC_GATE_LEVEL
    env.sb.design_probes = 1'b0;
`endif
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
