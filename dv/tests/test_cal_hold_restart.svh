// A cause from a beat just before the guard that follows a hold. The beat lies in the partial
// sub-block that the guard drops, so its abort holds again, and the guard's own first sub-block
// is clean and must end the new hold.
localparam int HOLD_RESTART_DEPTH = 12;
localparam int HOLD_RESTART_SECOND = 268;  // second disturbed beat after the dirty sub-block
localparam int HOLD_RESTART_WAIT = 900;  // model clocks after the dirty sub-block

task automatic test_cal_hold_restart(tic_env env);
  tic_cal_steps cal = new(env);
  int unsigned guard, first, dirty_end, second;
  int unsigned first_end, restart, second_end;
  int unsigned aborts_before, ends_before;
  logic [31:0] interf_aborts;

  tb_watchdog_cycles = 60000;
  cal.setup(HOLD_RESTART_DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");
  cal.wait_updates(1);

  // TIMING BY HAND
  // Sub-blocks end one clock before each multiple of 256 after the guard start, and a pulse at
  // the pin flags the beat two clocks later. The clean sub-block after the dirty one ends the
  // hold 19 clocks after its last beat, the framer starts a guard with the beat of two clocks
  // before that, and the second beat is 5 clocks before the guard, so its cause comes 6 clocks
  // after the hold has fallen.
  guard = env.sb.next_guard(env.vif.cycle);
  first = guard + GUARD_CLOCKS + 1000;
  dirty_end = guard - 1 + GUARD_CLOCKS * ((first - guard + GUARD_CLOCKS) / GUARD_CLOCKS);
  second = dirty_end + HOLD_RESTART_SECOND;
  first_end = dirty_end + GUARD_CLOCKS + INGEST_LATENCY + GOCORR_LATENCY + 11;
  restart = first_end - INGEST_LATENCY + 1;
  second_end = restart + GUARD_CLOCKS - 1 + INGEST_LATENCY + GOCORR_LATENCY + 11;
  aborts_before = env.sb.aborts_seen;
  ends_before = env.sb.hold_ends_predicted;
  env.drv.pulse_interf(first - 2, 1);
  env.drv.pulse_interf(second - 2, 1);
  while (env.sb.model_cycle < dirty_end + HOLD_RESTART_WAIT) env.vif.wait_cycles(16);

  // The model must place both aborts and both hold ends where the rules put them, and the
  // scoreboard compares each with the framer.
  tb_check(env.sb.aborts_seen == aborts_before + 2, $sformatf(
           "hold restart: %0d aborts, expected 2", env.sb.aborts_seen - aborts_before));
  tb_check(env.sb.hold_ends_predicted == ends_before + 2, $sformatf(
           "hold restart: %0d hold ends, expected 2", env.sb.hold_ends_predicted - ends_before));
  tb_check(env.sb.hold_end_at == second_end, $sformatf(
           "hold restart: the model ends the second hold in cycle %0d, the rules give %0d",
           env.sb.hold_end_at,
           second_end
           ));
  env.read_counter(CNT_ABORT_INTERF, interf_aborts);
  tb_check(interf_aborts == 2, $sformatf("hold restart: CNT_ABORT_INTERF %0d, expected 2",
                                         interf_aborts));

  // the retried batch returns the state
  cal.wait_updates(1);
  cal.check_state("after the second hold");
  cal.check_store("after the second hold");
endtask
