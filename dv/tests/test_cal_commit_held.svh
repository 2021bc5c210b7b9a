// Commits and rollbacks while a disturbance holds the framer off for several batch periods
// take effect within the idle commit bound, and the loop resumes once the disturbance ends.
task automatic test_cal_commit_held(tic_env env);
  localparam int DEPTH = 12;
  localparam int PULSES = 60;
  localparam int SPACING = 200;
  tic_cal_steps cal = new(env);
  tic_hold_steps steps = new(env, cal);
  logic [31:0] status;
  int unsigned at;
  int unsigned write_cycle;
  int unsigned start;
  int epoch;

  tb_watchdog_cycles = 120000;
  cal.setup(DEPTH, 0.6, 0.002, 0.0005, 0.001);
  env.release_core("core release with calibration");
  cal.wait_updates(3);

  // DISTURBANCE OVER THREE BATCH PERIODS
  at = steps.next_accum(1000);
  for (int k = 0; k < PULSES; k++) env.drv.pulse_interf(at + SPACING * k, 1);
  steps.wait_abort("interference train", at);
  tb_check(env.sb.held, "model framer not held");

  // COMMIT WHILE HELD
  env.vif.wait_cycles(300);
  env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
  randomize_ovr(env, 16);
  env.commit("offset override while held", 1'b0);
  start = env.vif.cycle;
  do
    env.apb.read(ADDR_STATUS, status);
  while (status[3] && env.vif.cycle < start + COMMIT_IDLE_CLOCKS + 16);
  tb_check(!status[3], $sformatf(
           "COMMIT_PENDING still set %0d clocks after a commit while held", env.vif.cycle - start));
  env.wait_swaps_seen(2000);
  cal.check_store("commit while held");

  // ROLLBACK WHILE HELD
  env.vif.wait_cycles(300);
  epoch = int'(status[15:8]);
  env.rollback("rollback while held", 1'b0, write_cycle);
  do
    env.apb.read(ADDR_STATUS, status);
  while (int'(status[15:8]) == epoch && env.vif.cycle < write_cycle + COMMIT_IDLE_CLOCKS + 16);
  tb_check(int'(status[15:8]) == (epoch + 1) % 256, $sformatf(
           "epoch %0d %0d clocks after a rollback while held, expected %0d",
           status[15:8],
           env.vif.cycle - write_cycle,
           (epoch + 1) % 256
           ));
  env.wait_swaps_seen(2000);
  cal.check_store("rollback while held");
  tb_check(env.vif.cycle < at + SPACING * PULSES, "the disturbance ended before the checks");

  // RESUME
  cal.wait_updates(1);
  tb_check(cal.last().accum_first > at + SPACING * (PULSES - 1), "model batch overlaps the train");
  cal.check_store("first update after the disturbance");
  cal.check_final("commit while held end");
endtask
