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
  env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
  randomize_ovr(env, 16);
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

  // RESUME
  cal.check_store("two commits around the end of a hold");
  cal.wait_updates(1);
  cal.check_store("first update after the hold");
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
