// A hold that outlasts the 256-clock tail of the estimator clock stops the estimators inside the
// aborted batch. A mode change taken in that hold drains the pipeline while their clock stands,
// so the first clocks after the gate reopens at the next guard must still find every estimator
// window closed. The design assertions of tic_gain_est check that no beat is accumulated without
// a predecessor of its own mode.
task automatic held_mode_change_gated(tic_env env);
  localparam int DEPTH = 12;
  localparam int SUBBLOCK = 256;
  localparam int LINGER = 256;  // estimator clock tail after a period ends
  localparam int MARGIN = 40;  // clocks past that tail before the commit is written
  tic_cal_steps  cal = new(env);
  tic_hold_steps steps = new(env, cal);
  int unsigned   accum;
  int unsigned   at;
  int unsigned   rose;
  int unsigned   limit;

  tb_watchdog_cycles = 30000;
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");
  cal.wait_updates(1);

  // ABORT EARLY IN A SUB-BLOCK
  accum = steps.next_accum(0);
  at = accum + 3 * SUBBLOCK + 10;
  tb_check(at > env.vif.cycle + 200, "the disturbance comes too late for the next batch");
  env.drv.pulse_interf(at, 1);
  limit = at + 4 * GUARD_CLOCKS;
  while (env.vif.framer_hold !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  if (env.vif.framer_hold !== 1'b1) begin
    tb_fail($sformatf("no hold after the interference at input cycle %0d", at));
    return;
  end
  rose = env.vif.cycle;

  // MODE CHANGE AFTER THE ESTIMATOR CLOCK HAS STOPPED
  while (env.vif.cycle < rose + LINGER + MARGIN) env.vif.wait_cycles(1);
  tb_check(env.vif.framer_hold === 1'b1, $sformatf(
           "the hold fell before clock %0d, stimulus missed", rose + LINGER + MARGIN));
  env.set_ctrl(1'b1, MODE_8WAY);
  env.commit("mode change while held", 1'b0);
  tb_check(env.vif.framer_hold === 1'b1, "the mode change was written after the hold fell");

  // GUARD AND UPDATE IN 8-WAY MODE
  limit = env.vif.cycle + 4 * SUBBLOCK;
  while (env.vif.framer_hold !== 1'b0 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  tb_check(env.vif.framer_hold === 1'b0, "the hold did not fall after the mode change");
  limit = env.vif.cycle + MODE_DRAIN_CLOCKS + 64;
  while (env.vif.guard_start !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  tb_check(env.vif.guard_start === 1'b1, "no guard start after the hold fell");
  cal.wait_updates(1);
  cal.check_state("first update in 8-way mode");
endtask
