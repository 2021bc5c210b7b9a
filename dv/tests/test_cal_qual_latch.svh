// A power floor written in the middle of a batch. The batch runs with the floor off that it took
// at its guard start, so its last sub-block, whose result comes 11 clocks into the next guard,
// must pass. The next guard takes the floor, and its own first sub-block is the first to fail.
localparam int QUAL_LATCH_DEPTH = 12;
localparam int QUAL_LATCH_FLOOR = 24'hFF_FFFF;  // far above the quiet tone's mean square
localparam real QUAL_LATCH_AMPLITUDE = 0.05;

task automatic test_cal_qual_latch(tic_env env);
  tic_cal_steps cal = new(env);
  int unsigned guard, abort_at, aborts_before;
  logic [31:0] power_aborts;

  tb_watchdog_cycles = 60000;
  cal.setup(QUAL_LATCH_DEPTH, QUAL_LATCH_AMPLITUDE, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");
  cal.wait_updates(1, GUARD_CLOCKS + 1000);

  // FLOOR IN THE MIDDLE OF A BATCH
  // The first failing sub-block is the guard's, whose result comes 11 clocks after its last
  // beat reaches tic_qual.
  guard = env.sb.next_guard(env.vif.cycle);
  abort_at = guard + GUARD_CLOCKS - 1 + INGEST_LATENCY + GOCORR_LATENCY + 11;
  aborts_before = env.sb.aborts_seen;
  env.write_reg(ADDR_QUAL_FLOOR, QUAL_LATCH_FLOOR);
  while (env.sb.model_cycle < guard + GUARD_CLOCKS + 64) env.vif.wait_cycles(16);
  tb_check(env.sb.aborts_seen == aborts_before + 1, $sformatf(
           "qual latch: %0d aborts by the guard's first sub-block, expected 1",
           env.sb.aborts_seen - aborts_before));
  tb_check(env.sb.abort_expected.exists(abort_at), $sformatf(
           "qual latch: no abort predicted in cycle %0d", abort_at));
  env.read_counter(CNT_ABORT_POWER, power_aborts);
  tb_check(power_aborts == 1, $sformatf("qual latch: CNT_ABORT_POWER %0d, expected 1",
                                        power_aborts));

  // the floor off again ends the hold, and the retried batch returns the state
  env.write_reg(ADDR_QUAL_FLOOR, 32'h0);
  cal.wait_updates(1);
  cal.check_state("after the floor");
  cal.check_store("after the floor");
endtask
