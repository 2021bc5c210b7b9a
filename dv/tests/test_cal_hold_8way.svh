// One interference pulse in an 8-way batch. The abort, the hold end and the guard after it are
// computed by hand from the pairing and the sub-blocks, and the scoreboard compares its own
// prediction of each with the framer.
localparam int HOLD_8WAY_DEPTH = 12;
localparam int HOLD_8WAY_OFFSET = 1000;  // pin clock of the pulse after the accumulation starts
localparam int HOLD_8WAY_WAIT = 700;  // model clocks after the disturbed beat

task automatic test_cal_hold_8way(tic_env env);
  tic_cal_steps cal = new(env);
  int unsigned guard, pin, beat, abort_at, dirty_end, hold_end, restart;
  int unsigned aborts_before;
  logic [31:0] interf_aborts;

  tb_watchdog_cycles = 60000;
  cal.setup(HOLD_8WAY_DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.set_ctrl(1'b1, MODE_8WAY);
  env.release_core("core release with 8-way calibration");
  cal.wait_updates(1);

  // TIMING BY HAND
  // A pair starts at an even offset from the guard, so a pulse at an even offset flags the first
  // clock of a pair, and the beat is the pair's second clock. Sub-blocks of 128 beats end on the
  // second clock one before each multiple of 256 after the guard. The framer takes the hold in
  // the clock of the clean result and shows the next pair's beat 4 clocks after its first clock.
  guard = env.sb.next_guard(env.vif.cycle);
  pin = guard + GUARD_CLOCKS + HOLD_8WAY_OFFSET;
  beat = pin + 2 + 1;
  abort_at = beat + INGEST_LATENCY + GOCORR_LATENCY + 5;
  dirty_end = guard - 1 + GUARD_CLOCKS * ((beat - guard + GUARD_CLOCKS) / GUARD_CLOCKS);
  hold_end = dirty_end + GUARD_CLOCKS + INGEST_LATENCY + GOCORR_LATENCY + 11;
  restart = hold_end - INGEST_LATENCY;
  if ((restart - guard) % 2 != 0) restart++;
  aborts_before = env.sb.aborts_seen;
  env.drv.pulse_interf(pin, 1);

  while (env.sb.model_cycle < beat + 20) env.vif.wait_cycles(4);
  tb_check(env.sb.abort_expected.exists(abort_at), $sformatf(
           "8-way hold: no abort predicted in cycle %0d", abort_at));
  while (env.sb.model_cycle < beat + HOLD_8WAY_WAIT) env.vif.wait_cycles(16);
  tb_check(env.sb.aborts_seen == aborts_before + 1, $sformatf(
           "8-way hold: %0d aborts, expected 1", env.sb.aborts_seen - aborts_before));
  tb_check(env.sb.hold_end_at == hold_end, $sformatf(
           "8-way hold: the model ends the hold in cycle %0d, the rules give %0d",
           env.sb.hold_end_at,
           hold_end
           ));
  tb_check(env.sb.guard_at == restart, $sformatf(
           "8-way hold: the model starts the guard at input cycle %0d, the rules give %0d",
           env.sb.guard_at,
           restart
           ));
  env.read_counter(CNT_ABORT_INTERF, interf_aborts);
  tb_check(interf_aborts == 1, $sformatf("8-way hold: CNT_ABORT_INTERF %0d, expected 1",
                                         interf_aborts));

  // the retried batch returns the state
  cal.wait_updates(1);
  cal.check_state("after the 8-way hold");
  cal.check_store("after the 8-way hold");
endtask
