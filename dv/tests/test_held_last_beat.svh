// A commit pending in a batch meets an abort that reaches the framer in the clock of the batch's
// last beat. The hold makes the framer idle, so the commit may not wait for a guard, but the
// update of that batch has started in the same clock. The commit, which disables calibration or
// changes the mode, must end in the last swap, and the state must follow it.
task automatic held_last_beat(tic_env env, bit change_mode);
  localparam int DEPTH = 12;
  localparam int WATCH_CLOCKS = 700;  // after the last beat, covers an update and its swap
  tic_cal_steps cal = new(env);
  tic_hold_steps steps = new(env, cal);
  int unsigned at;
  int unsigned reach;
  int unsigned guard;
  int unsigned last;
  int unsigned write_cycle;
  int unsigned limit;
  int commit_epoch;
  int unsigned commit_cycle;
  bit last_seen;
  bit abort_seen;
  logic [31:0] status;
  string what;

  what = change_mode ? "mode change" : "disable";
  tb_watchdog_cycles = 60000;
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");
  cal.wait_updates(2);

  // ABORT LATENCY
  // clocks from an interference pulse at the pins to the abort at the framer
  at = steps.next_accum(1000);
  env.drv.pulse_interf(at, 1);
  limit = at + 4 * GUARD_CLOCKS;
  while (env.vif.framer_abort !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  if (env.vif.framer_abort !== 1'b1) begin
    tb_fail("no abort at the framer after the first interference pulse");
    return;
  end
  reach = env.vif.cycle - at;

  // NEXT BATCH
  limit = env.vif.cycle + 8 * GUARD_CLOCKS;
  while (env.vif.guard_start !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  if (env.vif.guard_start !== 1'b1) begin
    tb_fail("no guard after the hold of the first pulse");
    return;
  end
  guard = env.vif.cycle;
  last  = guard + GUARD_CLOCKS + (1 << DEPTH) - 1;
  env.vif.wait_cycles(GUARD_CLOCKS + 100);

  // COMMIT PENDING IN THE BATCH
  if (change_mode) env.set_ctrl(1'b1, MODE_8WAY);
  else env.set_ctrl(1'b0, MODE_16WAY);
  env.commit_write(write_cycle);
  env.commit_expect($sformatf("%s pending at the last beat", what), write_cycle);
  env.apb.read(ADDR_STATUS, status);
  tb_check(status[3], $sformatf("%s: COMMIT_PENDING clear in the batch", what));
  tb_check(
      env.vif.cycle + 50 < last - reach, $sformatf(
      "%s: commit write at %0d too late for the pulse at %0d", what, env.vif.cycle, last - reach));

  // ABORT ON THE LAST BEAT
  env.drv.pulse_interf(last - reach, 1);
  while (env.vif.cycle < last) env.vif.wait_cycles(1);
  last_seen  = env.vif.framer_last === 1'b1;
  abort_seen = env.vif.framer_abort === 1'b1;
  tb_check(last_seen && abort_seen, $sformatf(
           "%s: stimulus missed, at clock %0d the framer shows last %0d abort %0d",
           what,
           last,
           last_seen,
           abort_seen
           ));

  // THE COMMIT SWAPS LAST
  // Whether the update of the batch counts as running in the clock of its last beat or not,
  // no swap may follow the commit's own. Either the update swaps before the commit point or the
  // commit drops it.
  commit_epoch = -1;
  while (env.vif.cycle < last + WATCH_CLOCKS) begin
    env.apb.read(ADDR_STATUS, status);
    if (commit_epoch < 0 && !status[3]) begin
      commit_epoch = int'(status[15:8]);
      commit_cycle = env.apb.last_end_cycle;
    end
  end
  env.apb.read(ADDR_STATUS, status);
  tb_check(commit_epoch >= 0, $sformatf("%s: COMMIT_PENDING still set", what));
  tb_check(int'(status[15:8]) == commit_epoch, $sformatf(
           "%s: epoch %0d at the commit's swap (read in cycle %0d), %0d at cycle %0d",
           what,
           commit_epoch,
           commit_cycle,
           status[15:8],
           env.apb.last_end_cycle
           ));
  tb_check(cal_state_e'(status[1:0]) == (change_mode ? CAL_ACQUIRE : CAL_OFF), $sformatf(
           "%s: STATUS state %0d after the commit, expected %0d",
           what,
           status[1:0],
           change_mode ? CAL_ACQUIRE : CAL_OFF
           ));
endtask
