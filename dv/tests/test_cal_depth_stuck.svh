// STUCK CHANNEL AT DEPTH 2^18
// Over the whole batch the stuck channel's power sum reaches 2^48, which a 48-bit sum would
// wrap to 0. The tone test works on sub-blocks, so it must abort in the first one.
task automatic test_cal_depth_stuck(tic_env env);
  localparam int DEPTH_SHORT = 12;
  localparam int DEPTH_LONG = 18;
  localparam int TONE_SHIFT = 4;
  localparam int TONE_FRACTION = 1;
  // the guard's sub-block result, the abort's way back to the framer and the latency
  localparam int ABORT_REACH = GUARD_CLOCKS + 64 + LATENCY;
  tic_cal_steps cal = new(env);
  int stuck = $urandom_range(0, 15);
  tic_channel_error_t kept;
  int unsigned guard;
  int unsigned aborts;
  int unsigned release_at;
  store_t stuck_store;
  store_t live;
  logic [31:0] count;

  cal.setup(DEPTH_SHORT, 0.5, 0.01, 0.002, 0.05);
  env.write_reg(ADDR_QUAL_TONE, {20'h0, 4'(TONE_SHIFT), 4'h0, 4'(TONE_FRACTION)});
  env.release_core("core release with calibration");
  for (int k = 0; k < 2; k++) begin
    cal.wait_updates(1);
    cal.check_store($sformatf("depth 2^12 update %0d", k));
  end

  // STUCK FROM THE GUARD OF A 2^18 BATCH
  cal.wait_offset(GUARD_CLOCKS + 1000);
  env.write_reg(ADDR_BATCH, DEPTH_LONG);
  cal.wait_guard(guard);
  kept = env.drv.conv.channel[stuck];
  env.drv.conv.set_channel(stuck, -1.0, -1.0, 0.0);
  aborts = env.sb.aborts_seen;
  cal.wait_model(guard);
  tb_check(env.sb.guard_at == guard && env.sb.batch_period == GUARD_CLOCKS + (1 << DEPTH_LONG),
           $sformatf(
           "model batch from input cycle %0d with period %0d, expected 2^18 from %0d",
           env.sb.guard_at,
           env.sb.batch_period,
           guard
           ));
  while (env.sb.aborts_seen == aborts && env.sb.model_cycle < guard + 2 * ABORT_REACH)
    env.vif.wait_cycles(1);
  tb_check(env.sb.aborts_seen == aborts + 1, $sformatf(
           "stuck channel %0d: model took %0d aborts in the first %0d clocks of the 2^18 batch",
           stuck,
           env.sb.aborts_seen - aborts,
           2 * ABORT_REACH
           ));
  tb_check(env.sb.hold_from <= guard + ABORT_REACH, $sformatf(
           "stuck channel %0d: abort in input cycle %0d, after the first sub-block of guard %0d",
           stuck,
           env.sb.hold_from,
           guard
           ));
  tb_check(env.sb.state() == CAL_HOLD, $sformatf(
           "stuck channel %0d: model in %s after the abort", stuck, env.sb.state().name()));
  cal.check_state("after the tone abort");
  cal.check_counter(CNT_ABORT_TONE, "after the tone abort");
  env.read_counter(CNT_ABORT_TONE, count);
  tb_check(count == 1, $sformatf("CNT_ABORT_TONE %0d after the stuck channel, expected 1", count));
  cal.read_live(stuck_store);
  cal.compare_store(stuck_store, "after the tone abort");

  // NOTHING LEARNED WHILE STUCK
  env.vif.wait_cycles(4 * GUARD_CLOCKS + 1000);
  tb_check(env.sb.held, "model framer not held while the channel is stuck");
  cal.read_live(live);
  cal.compare_store(live, "held with the channel stuck");
  tb_check(live == stuck_store, "the store moved while the channel was stuck");
  env.read_counter(CNT_ABORT_TONE, count);
  tb_check(count == 1, $sformatf("CNT_ABORT_TONE %0d while held, expected 1", count));

  // RELEASE, THE HOLD ENDS AND A 2^18 BATCH STARTS
  release_at = env.vif.cycle;
  env.drv.conv.channel[stuck] = kept;
  while (env.sb.held && env.sb.model_cycle < release_at + 4 * GUARD_CLOCKS) env.vif.wait_cycles(1);
  tb_check(!env.sb.held, "model hold did not end after the stuck channel was released");
  while (env.sb.guard_at == guard && env.sb.model_cycle < release_at + 8 * GUARD_CLOCKS)
    env.vif.wait_cycles(1);
  tb_check(env.sb.guard_at != guard && env.sb.batch_period == GUARD_CLOCKS + (1 << DEPTH_LONG),
           "model started no 2^18 batch after the hold");
  cal.wait_model(env.sb.guard_at + 2 * GUARD_CLOCKS);
  cal.check_final("stuck channel end");
endtask
