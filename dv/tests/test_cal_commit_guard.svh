// A commit that is pending at a guard start while an earlier commit is still building keeps its
// commit point in that guard.

// Case with the framer held: the hold falls while the first commit builds, so the guard after the
// hold starts before its swap, and the second commit swaps within the idle commit bound.
task automatic test_cal_commit_held_guard(tic_env env);
  localparam int DEPTH = 12;
  localparam int BLOCK = 4;  // sub-block of the accumulation that the pulse hits
  localparam int PULSE_OFFSET = 10;
  // Access clocks of the two commit writes before the hold falls. A build takes more than 36
  // clocks, so the first swap lands after the guard start.
  localparam int FIRST_LEAD = 36;
  localparam int SECOND_LEAD = 26;
  localparam int SWEEP_END = 40;  // last OFFSET_MAX write, in clocks after the hold falls
  tic_cal_steps cal = new(env);
  tic_hold_steps steps = new(env, cal);
  logic [31:0] status;
  int unsigned at;
  int unsigned ends;
  int unsigned hold_delay;
  int unsigned fall;
  int unsigned first_write;
  int unsigned second_write;
  int unsigned guard;
  int unsigned point;
  int unsigned access[$];
  int window_writes = 0;
  int later_writes = 0;
  bounds_t wide;
  longint step;
  int epoch;

  tb_watchdog_cycles = 60000;
  cal.setup(DEPTH, 0.6, 0.002, 0.0005, 0.001);
  env.release_core("core release with calibration");
  cal.wait_updates(2);

  // HOLD LENGTH
  // The hold falls with the first clean sub-block, so its length from the pulse depends only on
  // where the pulse falls in the accumulation.
  at   = env.sb.accum_at + BLOCK * SUBBLOCK_SAMPLES + PULSE_OFFSET;
  ends = env.sb.hold_ends_predicted;
  env.drv.pulse_interf(at, 1);
  steps.wait_abort("first pulse", at);
  while (env.sb.hold_ends_predicted == ends && env.vif.cycle < at + 4 * SUBBLOCK_SAMPLES)
    env.vif.wait_cycles(1);
  tb_check(env.sb.hold_ends_predicted != ends, "model hold does not end after the first pulse");
  hold_delay = env.sb.hold_end_at - at;
  $display("[%0d] test: the hold falls %0d clocks after the pulse", env.vif.cycle, hold_delay);
  cal.wait_updates(1);

  // COMMITS AROUND THE END OF THE HOLD
  at   = env.sb.accum_at + BLOCK * SUBBLOCK_SAMPLES + PULSE_OFFSET;
  fall = at + hold_delay;
  env.drv.pulse_interf(at, 1);
  steps.wait_abort("second pulse", at);
  tb_check(env.sb.held, "model framer not held after the second pulse");
  wide = env.requested().bounds;
  step = wide.offset_max / (NUM_CHANNELS + 1);
  env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
  randomize_ovr(env, 16);
  for (int m = 0; m < NUM_CHANNELS; m++)
    env.write_reg(ADDR_OVR_OFFSET + 4 * m, 32'($signed(offset_t'((m + 1) * step))));
  env.apb.read(ADDR_STATUS, status);
  epoch = int'(status[15:8]);
  tb_check(!status[3], "COMMIT_PENDING set before the first write");
  tb_check(env.vif.cycle + 4 < fall - FIRST_LEAD, "override writes ran past the first commit");

  env.vif.wait_cycles(fall - FIRST_LEAD - 1 - env.vif.cycle);
  env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
  first_write = env.apb.last_end_cycle;
  env.commit_expect("offset override while held", first_write);
  env.vif.wait_cycles(fall - SECOND_LEAD - 3 - env.vif.cycle);
  env.set_stages(STAGE_AUTO, STAGE_FREEZE, STAGE_AUTO);
  env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
  second_write = env.apb.last_end_cycle;
  env.commit_expect("offset freeze while held", second_write);
  $display("[%0d] test: commits written in cycles %0d and %0d, hold falls in cycle %0d",
           env.vif.cycle, first_write, second_write, fall);

  // OFFSET_MAX across the commit point, which is the clock after the first swap. The offsets
  // are a ramp of NUM_CHANNELS steps and every bound sits just below one of them, so the re-clamp
  // of the frozen offsets tells any two bounds of the last NUM_CHANNELS writes apart.
  while (env.vif.cycle < fall + SWEEP_END) begin
    env.write_reg(ADDR_OFFSET_MAX,
                  32'($signed(offset_t'((access.size() % NUM_CHANNELS + 1) * step - 1))));
    access.push_back(env.apb.last_end_cycle);
    env.sb.image_write(env.apb.last_end_cycle, env.requested(), env.ovr_values());
  end

  do
    env.apb.read(ADDR_STATUS, status);
  while (status[3] && env.vif.cycle < second_write + COMMIT_IDLE_CLOCKS + 16);
  tb_check(!status[3], $sformatf(
           "COMMIT_PENDING still set %0d clocks after the second commit while held",
           env.vif.cycle - second_write
           ));
  tb_check(int'(status[15:8]) == (epoch + 2) % 256, $sformatf(
           "epoch %0d after two commits from epoch %0d", status[15:8], epoch));
  env.wait_swaps_seen(2000);

  // STIMULUS
  tb_check(
      env.sb.hold_end_at == fall, $sformatf(
      "model hold fell in cycle %0d, predicted %0d, stimulus is wrong", env.sb.hold_end_at, fall));
  while (!(env.sb.sched_on && env.sb.guard_at > at)) env.vif.wait_cycles(1);
  guard = env.sb.guard_at;
  tb_check(env.sb.epoch_first_cycle.exists((epoch + 1) % 256
           ) && env.sb.epoch_first_cycle[(epoch+1)%256] - LATENCY > guard, $sformatf(
           "first commit swapped before the guard start at input cycle %0d, stimulus is weak", guard
           ));

  point = env.sb.last_point;
  tb_check(point > guard + INGEST_LATENCY, $sformatf(
           "commit point %0d not behind the guard start at input cycle %0d, stimulus is weak",
           point, guard));
  foreach (access[k])
  if (access[k] >= guard + INGEST_LATENCY) begin
    if (access[k] < point) window_writes++;
    else later_writes++;
  end
  $display("[%0d] test: guard %0d, commit point %0d, OFFSET_MAX writes %0d before it, %0d after",
           env.vif.cycle, guard, point, window_writes, later_writes);
  tb_check(window_writes > 0 && later_writes > 0,
           "OFFSET_MAX not written on both sides of the commit point, stimulus is weak");

  // RESUME
  cal.check_store("two commits around the end of a hold");
  env.check_live("two commits around the end of a hold");
  cal.wait_updates(1);
  cal.check_store("first update after the hold");
  env.commit("bound written from the commit point on");
  env.wait_commit_done("bound written from the commit point on", GUARD_CLOCKS + 4400);
  env.wait_swaps_seen(2000);
  env.check_live("bound written from the commit point on");
  cal.check_final("commit held guard end");
endtask

// Case with calibration off: an enabling commit and a second commit written back to back, so the
// first guard starts before the enabling commit swaps.
task automatic test_cal_commit_enable_guard(tic_env env);
  localparam int DEPTH = 12;
  tic_cal_steps cal = new(env);
  logic [31:0] status;
  int unsigned first_write;
  int unsigned second_write;
  int unsigned guard;
  int epoch;

  tb_watchdog_cycles = 40000;
  cal.setup(DEPTH, 0.6, 0.002, 0.0005, 0.001);
  env.set_ctrl(1'b0, MODE_16WAY);
  env.release_core("core release with calibration off");
  env.wait_swaps_seen(2000);
  env.vif.wait_cycles(200);

  // ENABLE AND SECOND COMMIT
  env.set_ctrl(1'b1, MODE_16WAY);
  env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
  randomize_ovr(env, 16);
  env.apb.read(ADDR_STATUS, status);
  epoch = int'(status[15:8]);
  tb_check(!status[3], "COMMIT_PENDING set before the enabling commit");
  while (env.vif.cycle < env.last_settings_write + 12) env.vif.wait_cycles(1);
  env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
  first_write = env.apb.last_end_cycle;
  env.commit_expect("enabling commit", first_write);
  env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
  second_write = env.apb.last_end_cycle;
  env.commit_expect("commit after the enabling commit", second_write);
  tb_check(second_write == first_write + 2, $sformatf(
           "commit writes in cycles %0d and %0d are not back to back", first_write, second_write));

  // The second commit takes its commit point in the first guard, so it swaps before the first
  // accumulated beat.
  do
    env.apb.read(ADDR_STATUS, status);
  while (status[3] && env.vif.cycle < second_write + GUARD_CLOCKS + 8);
  tb_check(!status[3], $sformatf(
           "COMMIT_PENDING still set %0d clocks after the commit that follows the enable",
           env.vif.cycle - second_write
           ));
  tb_check(int'(status[15:8]) == (epoch + 2) % 256, $sformatf(
           "epoch %0d after two commits from epoch %0d", status[15:8], epoch));
  env.wait_swaps_seen(2000);

  // STIMULUS
  while (!env.sb.sched_on) env.vif.wait_cycles(1);
  guard = env.sb.guard_at;
  tb_check(
      env.sb.epoch_first_cycle.exists((epoch + 1) % 256
      ) && env.sb.epoch_first_cycle[(epoch+1)%256] - LATENCY > guard, $sformatf(
      "enabling commit swapped before the guard start at input cycle %0d, stimulus is weak", guard
      ));

  cal.check_store("two commits at the enable");
  cal.wait_updates(2);
  cal.check_store("second update after the enable");
  cal.check_final("commit enable guard end");
endtask

// Case with writes in the window: after an enabling commit and a second commit, OVR_OFFSET and the
// offset bound are written on every transfer from the guard start until well after the enabling
// swap. The second commit takes the image of the clock after that swap, and a third commit takes
// the writes from that clock on.
task automatic test_cal_commit_guard_window(tic_env env);
  localparam int DEPTH = 12;
  localparam int SWEEP_WRITES = 64;
  localparam int SETTING_EVERY = 4;  // every fourth write is OFFSET_MAX, the others OVR_OFFSET
  tic_cal_steps cal = new(env);
  logic [31:0] status;
  bounds_t wide;
  int unsigned first_write;
  int unsigned second_write;
  int unsigned access[SWEEP_WRITES];
  bit setting[SWEEP_WRITES];
  int unsigned guard;
  int unsigned point;
  int counts[4] = '{default: 0};
  int unsigned last_before = 0;
  int unsigned first_after = 0;
  int epoch;

  tb_watchdog_cycles = 40000;
  cal.setup(DEPTH, 0.6, 0.002, 0.0005, 0.001);
  env.set_ctrl(1'b0, MODE_16WAY);
  env.release_core("core release with calibration off");
  env.wait_swaps_seen(2000);
  env.vif.wait_cycles(200);

  // ENABLE AND SECOND COMMIT
  wide = env.requested().bounds;
  env.set_ctrl(1'b1, MODE_16WAY);
  env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
  randomize_ovr(env, 16);
  env.sb.image_write(env.vif.cycle, env.requested(), env.ovr_values());
  env.apb.read(ADDR_STATUS, status);
  epoch = int'(status[15:8]);
  tb_check(!status[3], "COMMIT_PENDING set before the enabling commit");
  while (env.vif.cycle < env.last_settings_write + 12) env.vif.wait_cycles(1);
  env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
  first_write = env.apb.last_end_cycle;
  env.commit_expect("enabling commit", first_write);
  env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
  second_write = env.apb.last_end_cycle;
  env.commit_expect("commit behind the enabling swap", second_write);

  // WRITES ACROSS THE COMMIT POINT
  // The offset bound moves between the lower half of the range and its full width, so that a
  // clamp of the override values shows which bound the commit took.
  for (int k = 0; k < SWEEP_WRITES; k++) begin
    setting[k] = (k % SETTING_EVERY == SETTING_EVERY - 1);
    if (setting[k])
      env.write_reg(ADDR_OFFSET_MAX, ((k / SETTING_EVERY) % 2 == 0) ?
                    32'($signed(wide.offset_max / 2)) : 32'($signed(wide.offset_max)));
    else
      env.write_reg(ADDR_OVR_OFFSET + 4 * (k % NUM_CHANNELS),
                    32'($signed(env.random_param(wide).offset)));
    access[k] = env.apb.last_end_cycle;
    env.sb.image_write(access[k], env.requested(), env.ovr_values());
  end

  do
    env.apb.read(ADDR_STATUS, status);
  while (status[3] && env.vif.cycle < second_write + GUARD_CLOCKS + 8);
  tb_check(!status[3], $sformatf(
           "COMMIT_PENDING still set %0d clocks after the commit that follows the enable",
           env.vif.cycle - second_write
           ));
  tb_check(int'(status[15:8]) == (epoch + 2) % 256, $sformatf(
           "epoch %0d after two commits from epoch %0d", status[15:8], epoch));
  env.wait_swaps_seen(2000);

  // STIMULUS
  // Writes between the guard start's own commit point and the clock after the enabling swap, and
  // from that clock on, of both kinds.
  guard = env.sb.guard_at;
  point = env.sb.last_point;
  tb_check(point > guard + INGEST_LATENCY, $sformatf(
           "commit point %0d not behind the guard start at input cycle %0d, stimulus is weak",
           point, guard));
  foreach (access[k]) begin
    if (access[k] >= guard + INGEST_LATENCY)
      counts[2*int'(access[k] >= point)+int'(setting[k])]++;
    if (access[k] < point) last_before = access[k];
    else if (first_after == 0) first_after = access[k];
  end
  $display(
      "[%0d] test: guard %0d, commit point %0d, writes in clocks %0d and %0d next to it, window writes %0d + %0d, later %0d + %0d",
      env.vif.cycle, guard, point, last_before, first_after, counts[0], counts[1], counts[2],
      counts[3]);
  foreach (counts[i])
  tb_check(counts[i] > 0, $sformatf("no %s write %s the commit point, stimulus is weak",
                                    (i % 2 == 1) ? "OFFSET_MAX" : "OVR_OFFSET",
                                    (i >= 2) ? "at or after" : "before"));
  tb_check(access[SWEEP_WRITES-1] > point + 8, "the sweep ends at the commit point, stimulus is weak");
  env.check_live("commit behind the enabling swap");

  // NEXT COMMIT
  env.commit("writes from the commit point on");
  env.wait_commit_done("writes from the commit point on", GUARD_CLOCKS + 4400);
  env.wait_swaps_seen(2000);
  env.check_live("writes from the commit point on");
  cal.wait_updates(1);
  cal.check_final("commit guard window end");
endtask
