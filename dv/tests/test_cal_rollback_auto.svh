// Automatic rollback on a slip abort with the gain stage frozen and the offset stage in
// override. Only the automatic skew stage takes last-good, and the host values survive.
task automatic test_cal_rollback_auto(tic_env env);
  localparam int DEPTH = 12;
  tic_cal_steps cal = new(env);
  cal_record_t record;
  store_t held;
  store_t live;
  int unsigned slip_at;
  int unsigned aborts;
  int updates;

  tb_watchdog_cycles = 120000;
  cal.setup(DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.drv.conv.noise_rms = 0.5;
  env.drv.conv.osc.jitter_rms = 2.0;
  env.set_ctrl(1'b1, MODE_16WAY, 1'b1);
  env.release_core("core release with automatic rollback");
  cal.wait_updates(2);
  cal.check_store("two accepted batches");

  // HOST VALUES
  env.set_stages(STAGE_FREEZE, STAGE_OVERRIDE, STAGE_AUTO);
  randomize_ovr(env, 16);
  env.commit("gain frozen, offset override");
  env.wait_swaps_seen(6000);
  cal.wait_updates(1);
  record = cal.last();
  tb_check(!record.update.rejected && cal_moved(record, 2),
           "model skew did not move, stimulus is weak");
  cal.read_live(held);
  cal.compare_store(held, "before the slip");

  // ABORTED BATCH
  // The batch in progress gives its update at the next guard, and the slip aborts the batch
  // after it. The rollback takes last-good, the store that corrected the batch before.
  env.wait_quiet(200);
  slip_at = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + 1500;
  updates = env.sb.update_log.size() + 1;
  aborts  = env.sb.aborts_seen;
  env.drv.glitch_phase(slip_at, 6, 3000);
  while (env.sb.aborts_seen == aborts && env.sb.model_cycle < slip_at + 2 * GUARD_CLOCKS)
    env.vif.wait_cycles(1);
  tb_check(env.sb.aborts_seen == aborts + 1, $sformatf(
           "model took no abort after the slip in input cycle %0d", slip_at));
  tb_check(env.sb.update_log.size() == updates, $sformatf(
           "model applied %0d updates by the abort, expected %0d", env.sb.update_log.size(), updates
           ));
  record = cal.last();
  tb_check(record.accum_last < slip_at && !record.update.rejected, $sformatf(
           "the accepted batch before the slip ends in input cycle %0d, the slip is in %0d",
           record.accum_last,
           slip_at
           ));
  tb_check(record.store_after != record.last_good, "last-good equals the store, stimulus is weak");
  tb_check(env.sb.state() == CAL_HOLD, "model did not enter hold");
  env.wait_swaps_seen(2000);
  cal.read_live(live);
  cal.compare_store(live, "automatic rollback");
  foreach (live[m]) begin
    tb_check(
        live[m].gain == held[m].gain, $sformatf(
        "channel %0d frozen gain moved from %0d to %0d", m, int'(held[m].gain), int'(live[m].gain)
        ));
    tb_check(live[m].offset == held[m].offset, $sformatf(
             "channel %0d override offset moved from %0d to %0d",
             m,
             int'(held[m].offset),
             int'(live[m].offset)
             ));
    tb_check(
        live[m].skew == record.last_good[m].skew, $sformatf(
        "channel %0d skew %0d, last-good %0d", m, int'(live[m].skew), int'(record.last_good[m].skew)
        ));
  end
  cal.check_state("after the rollback");
  cal.check_final("after the rollback");

  // RECOVERY
  cal.wait_updates(1);
  record = cal.last();
  tb_check(!record.update.rejected && !record.rolled_back, "model rejected the clean batch");
  tb_check(env.sb.state() != CAL_HOLD, "model stayed in hold");
  cal.check_store("clean batch");
  cal.check_state("clean batch");
  cal.check_final("automatic rollback end");
endtask
