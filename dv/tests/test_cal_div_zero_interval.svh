// A stopped oscillator gives every channel the same phase word. With NOMINAL off and no
// reference every difference of 0 passes, so each batch ends ok with an interval sum S of 0 and
// every skew division overflows on its zero denominator. The gain divisions follow on the same
// divider and must still give their steps, so only the skew part is rejected.
task automatic check_skew_part_only(tic_env env, tic_cal_steps cal, int updates, string what);
  cal_record_t record;
  logic [31:0] value;
  store_t live;

  cal.wait_updates(updates);
  record = cal.last();
  tb_check(record.skew.ok && record.update.skew_ovf && !record.update.gain_ovf, $sformatf(
           "%s: model has skew ok %0d, skew overflow %0d, gain overflow %0d, stimulus is wrong",
           what,
           record.skew.ok,
           record.update.skew_ovf,
           record.update.gain_ovf
           ));
  tb_check(cal_moved(record, 0), $sformatf("%s: the model moved no gain, stimulus is weak", what));

  // skew never taken, gain still updated
  cal.read_live(live);
  cal.compare_store(live, what);
  foreach (live[m])
  tb_check(live[m].skew == SKEW_ZERO, $sformatf(
           "%s: LIVE_SKEW[%0d] = %0d after overflowing skew divisions", what, m, int'(live[m].skew)));

  env.apb.read(ADDR_IRQ_STATUS, value);
  tb_check(value[IRQ_DIV_OVF], $sformatf("%s: DIV_OVF not set", what));
  tb_check(value[IRQ_HOLD], $sformatf("%s: HOLD not set by the rejected skew part", what));
  env.apb.read_check(ADDR_STATUS, CAL_HOLD, 32'h3, $sformatf("%s: STATUS state", what));
  env.cal_checkpoint(what);
endtask

task automatic test_cal_div_zero_interval(tic_env env);
  localparam int DEPTH = 12;
  localparam int UPDATES = 3;
  tic_cal_steps cal = new(env);
  int unsigned guard;
  int restart_update;
  bit skew_moved = 1'b0;

  tb_watchdog_cycles = 150000;
  cal.setup(DEPTH, 0.6, 0.02, 0.004, 0.05);
  env.drv.conv.osc.retune(0.0);
  env.release_core("core release with the oscillator stopped");
  env.wait_swaps_seen(1000);
  env.cal_checkpoint("after the release");

  // 16-WAY
  check_skew_part_only(env, cal, UPDATES, "16-way, oscillator stopped");

  // 8-WAY
  env.set_ctrl(1'b1, MODE_8WAY);
  env.commit("to 8-way with the oscillator stopped");
  env.wait_swaps_seen(2 * env.sb.batch_period);
  check_skew_part_only(env, cal, UPDATES, "8-way, oscillator stopped");

  // OSCILLATOR RUNNING AGAIN
  // Restarted inside a guard, so the next batch holds no stopped clock and ends the hold.
  cal.wait_guard(guard);
  env.vif.wait_cycles(40);
  env.drv.conv.osc.retune(OSC_RESOLUTION);
  restart_update = env.sb.update_log.size();
  for (int k = 0; k < 8 && env.sb.state() != CAL_TRACK; k++) cal.wait_updates(1);
  tb_check(env.sb.state() == CAL_TRACK, $sformatf(
           "the model is in %s eight updates after the oscillator restarted", env.sb.state().name()));
  for (int i = restart_update; i < env.sb.update_log.size(); i++)
    skew_moved |= cal_moved(env.sb.update_log[i], 2);
  tb_check(skew_moved, "no skew update after the oscillator restarted");
  cal.check_store("oscillator running again");
  env.cal_checkpoint("oscillator running again");
endtask
