// An abort under ROLLBACK_AUTO while a host commit waits for its guard. The hold gives the commit
// its commit point at once, and the abort's rollback has a swap of its own. It waits for the
// commit's swap, or for the end of its drain when it changes the mode, and must swap within the
// idle commit bound of that ("Commits" in doc/interface.rst).
localparam int HELD_ROLLBACK_DEPTH = 12;
localparam int HELD_ROLLBACK_WATCH = 600;  // clocks after the abort in which swaps are taken

task automatic test_held_rollback(tic_env env, string name);
  tic_cal_steps cal = new(env);
  tic_hold_steps steps = new(env, cal);
  bit cal_en = (name != "held_rollback_disable");
  mode_e mode = (name == "held_rollback_mode") ? MODE_8WAY : MODE_16WAY;
  int unsigned at;
  int unsigned abort_clock;
  int unsigned swap_clock[$];
  int unsigned rollbacks;
  int unsigned aborts;
  int unsigned swaps_before;

  tb_watchdog_cycles = 100000;
  cal.setup(HELD_ROLLBACK_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.set_ctrl(1'b1, MODE_16WAY, 1'b1);
  env.release_core("core release with automatic rollback");
  cal.wait_updates(2);

  // COMMIT WAITING FOR ITS GUARD
  cal.wait_updates(1, GUARD_CLOCKS + 600);
  env.set_ctrl(cal_en, mode, 1'b1);
  env.commit($sformatf("%s: commit pending at the abort", name));

  // ABORT IN THE SAME BATCH
  rollbacks = env.sb.rollbacks_modelled;
  aborts = env.sb.aborts_seen;
  swaps_before = env.sb.swaps_expected;
  at = env.vif.cycle + 300;
  tb_check(at + 200 < env.sb.next_guard(env.vif.cycle), $sformatf(
           "%s: pulse at input cycle %0d too close to the guard, stimulus is wrong", name, at));
  env.drv.pulse_interf(at, 2);
  while (env.vif.framer_abort !== 1'b1) begin
    if (env.vif.cycle > at + 2 * GUARD_CLOCKS) begin
      tb_fail($sformatf(
              "%s: no abort at the framer within %0d clocks of the pulse", name, 2 * GUARD_CLOCKS));
      return;
    end
    env.vif.wait_cycles(1);
  end
  abort_clock = env.vif.cycle;
  repeat (HELD_ROLLBACK_WATCH) begin
    env.vif.wait_cycles(1);
    if (env.vif.coef_swap === 1'b1) swap_clock.push_back(env.vif.cycle);
  end
  env.wait_swaps_seen(4000);

  // STIMULUS
  tb_check(env.sb.aborts_seen == aborts + 1, $sformatf(
           "%s: model took %0d aborts, stimulus is wrong", name, env.sb.aborts_seen - aborts));
  tb_check(env.sb.rollbacks_modelled == rollbacks + 1, $sformatf(
           "%s: model has %0d rollbacks after the abort, stimulus is wrong",
           name,
           env.sb.rollbacks_modelled - rollbacks
           ));
  tb_check(env.sb.swaps_expected == swaps_before + 2, $sformatf(
           "%s: model has %0d swaps after the abort, expected the commit and the rollback",
           name,
           env.sb.swaps_expected - swaps_before
           ));

  // SWAPS AFTER THE ABORT
  // The scoreboard checks each swap against its own bound on the output. Here the swap clocks of
  // u_coef are held to the bound of the rollback, counted from the abort at the framer.
  $display("%s: abort at the framer in clock %0d, u_coef swaps %p", name, abort_clock, swap_clock);
  tb_check(swap_clock.size() == 2, $sformatf(
           "%s: %0d swaps of u_coef within %0d clocks of the abort, expected 2",
           name,
           swap_clock.size(),
           HELD_ROLLBACK_WATCH
           ));
  // The commit point of the commit is the abort's clock, and its drain ends 128 clocks on.
  if (swap_clock.size() != 0) begin
    int unsigned from = (mode != MODE_16WAY) ? abort_clock + MODE_DRAIN_CLOCKS : swap_clock[0];
    tb_check(swap_clock[$] <= from + COMMIT_IDLE_CLOCKS + INGEST_LATENCY, $sformatf(
             "%s: the rollback swapped %0d clocks after the abort, the bound is %0d",
             name,
             swap_clock[$] - abort_clock,
             from + COMMIT_IDLE_CLOCKS - abort_clock
             ));
  end
  cal.check_store($sformatf("%s: store after the rollback", name));
  env.vif.wait_cycles(2 * GUARD_CLOCKS);
  cal.check_final($sformatf("%s end", name));
endtask
