// Automatic rollback of an aborted batch, with a committed offset override. The rollback
// restores only the automatic stages and swaps within the idle commit bound.
task automatic test_cal_rollback_abort(tic_env env);
  localparam int DEPTH = 12;
  tic_cal_steps cal = new(env);
  tic_hold_steps steps = new(env, cal);
  cal_record_t record;
  store_t held;
  store_t live;
  int unsigned at;
  int unsigned rollbacks;
  cal_state_e origin;

  tb_watchdog_cycles = 100000;
  cal.setup(DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.drv.conv.noise_rms = 0.5;
  env.drv.conv.osc.jitter_rms = 2.0;
  env.set_ctrl(1'b1, MODE_16WAY, 1'b1);
  env.release_core("core release with automatic rollback");
  cal.wait_updates(2);

  // HOST VALUES
  env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
  randomize_ovr(env, 16);
  env.commit("offset override");
  env.wait_swaps_seen(6000);
  cal.wait_updates(1);
  record = cal.last();
  tb_check(!record.update.rejected && record.store_after != record.last_good,
           "model store equals last-good, stimulus is weak");
  cal.read_live(held);
  cal.compare_store(held, "before the abort");

  // ABORTED BATCH
  rollbacks = env.sb.rollbacks_modelled;
  origin = env.sb.state();
  at = steps.next_accum(2000);
  env.drv.pulse_interf(at, 2);
  steps.wait_abort("interference with automatic rollback", at);
  tb_check(env.sb.rollbacks_modelled == rollbacks + 1, "model did not roll back the aborted batch");
  env.wait_swaps_seen(2000);
  cal.read_live(live);
  cal.compare_store(live, "rollback of the aborted batch");
  foreach (live[m]) begin
    tb_check(live[m].offset == held[m].offset, $sformatf(
             "channel %0d override offset moved from %0d to %0d",
             m,
             int'(held[m].offset),
             int'(live[m].offset)
             ));
    tb_check(live[m].gain == env.sb.last_good[m].gain && live[m].skew == env.sb.last_good[m].skew,
             $sformatf("channel %0d automatic stages not at last-good", m));
  end
  cal.check_final("after the abort");

  // RECOVERY
  steps.after_hold("update after the rollback", origin, 1'b0);
  cal.check_final("rollback after abort end");
endtask
