// Track only after two converged updates in a row: from reset, after a hold entered from
// acquire, and after a switch to 8-way mode and back to 16-way mode.
task automatic track_rule_update(tic_env env, tic_cal_steps cal, string what, cal_state_e expected,
                                 bit converged = 1'b1);
  cal_record_t record;
  cal.wait_updates(1);
  record = cal.last();
  tb_check(!converged || record.update.converged, $sformatf(
           "%s: model update not converged, stimulus is weak", what));
  tb_check(env.sb.state() == expected, $sformatf(
           "%s: model state %s, the rule gives %s", what, env.sb.state().name(), expected.name()));
  cal.check_state(what);
endtask

task automatic test_cal_track_rule(tic_env env);
  localparam int DEPTH = 12;
  tic_cal_steps cal = new(env);
  int unsigned  slip_at;
  int unsigned  aborts;

  tb_watchdog_cycles = 140000;
  // errors small enough that every update passes CONV
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");

  // FROM RESET, WITH A HOLD ENTERED FROM ACQUIRE
  // The first update from reset moves the skew from zero and is not converged.
  track_rule_update(env, cal, "first update after reset", CAL_ACQUIRE, 1'b0);
  track_rule_update(env, cal, "first converged update", CAL_ACQUIRE);
  slip_at = env.sb.guard_at + GUARD_CLOCKS + 2000;
  tb_check(slip_at > env.vif.cycle + 100, "the slip comes too late for the batch in progress");
  aborts = env.sb.aborts_seen;
  env.drv.glitch_phase(slip_at, 9, 2500);
  while (env.sb.aborts_seen == aborts && env.sb.model_cycle < slip_at + 2 * GUARD_CLOCKS)
    env.vif.wait_cycles(1);
  tb_check(env.sb.aborts_seen == aborts + 1, "slip in acquire: model took no abort");
  tb_check(env.sb.state() == CAL_HOLD, $sformatf(
           "slip in acquire: model state %s, the rule gives CAL_HOLD", env.sb.state().name()));
  cal.check_state("slip in acquire");
  track_rule_update(env, cal, "first update after the hold", CAL_ACQUIRE);
  track_rule_update(env, cal, "second update after the hold", CAL_TRACK);
  cal.check_store("track after reset");

  // 16 TO 8
  env.set_ctrl(1'b1, MODE_8WAY);
  env.commit("to 8-way");
  env.wait_swaps_seen(8000);
  cal.check_state("after the switch to 8-way");
  tb_check(env.sb.state() == CAL_ACQUIRE, "model not in acquire after the switch to 8-way");
  track_rule_update(env, cal, "first 8-way update", CAL_ACQUIRE);
  track_rule_update(env, cal, "second 8-way update", CAL_TRACK);

  // 8 TO 16
  env.set_ctrl(1'b1, MODE_16WAY);
  env.commit("to 16-way");
  env.wait_swaps_seen(8000);
  cal.check_state("after the switch to 16-way");
  tb_check(env.sb.state() == CAL_ACQUIRE, "model not in acquire after the switch to 16-way");
  track_rule_update(env, cal, "first 16-way update", CAL_ACQUIRE);
  track_rule_update(env, cal, "second 16-way update", CAL_TRACK);
  cal.check_store("track after the switches");
  cal.check_final("track rule end");
endtask
