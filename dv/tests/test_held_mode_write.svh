// Commits that change the mode, written while an interference train holds the framer off and no
// update runs. Each takes its commit point at once, drains as usual and swaps within the idle
// commit bound and the drain ("Commits while held" in doc/calibration.rst), and sets MODE_DONE.
task automatic test_held_mode_write(tic_env env);
  localparam int DEPTH = 12;
  localparam int PULSES = 60;
  localparam int SPACING = 200;
  tic_cal_steps cal = new(env);
  tic_hold_steps steps = new(env, cal);
  mode_e modes[2] = '{MODE_8WAY, MODE_16WAY};
  logic [31:0] status;
  logic [31:0] irq;
  int unsigned at;
  int unsigned start;

  tb_watchdog_cycles = 120000;
  cal.setup(DEPTH, 0.6, 0.002, 0.0005, 0.001);
  env.release_core("core release with calibration");
  cal.wait_updates(3);

  // DISTURBANCE OVER THREE BATCH PERIODS
  at = steps.next_accum(1000);
  for (int k = 0; k < PULSES; k++) env.drv.pulse_interf(at + SPACING * k, 1);
  steps.wait_abort("interference train", at);
  tb_check(env.sb.held, "held_mode_write: model framer not held, stimulus is wrong");

  // MODE CHANGES WHILE HELD
  foreach (modes[i]) begin
    string what = $sformatf("commit to %s while held", modes[i].name());
    env.vif.wait_cycles(300);
    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);
    env.set_ctrl(1'b1, modes[i]);
    env.commit(what, 1'b0);
    start = env.apb.last_end_cycle;
    tb_check(env.vif.framer_hold === 1'b1, $sformatf(
             "held_mode_write: %s, the framer is not held at the write, stimulus is wrong", what));
    do
    env.apb.read(ADDR_STATUS, status);
    while (status[3] && env.vif.cycle < start + COMMIT_IDLE_CLOCKS + MODE_DRAIN_CLOCKS + 16);
    tb_check(!status[3] && status[2] == modes[i], $sformatf(
             "held_mode_write: %s, STATUS 0x%08h %0d clocks after the write, expected the mode applied and no commit pending",
             what,
             status,
             env.vif.cycle - start
             ));
    env.wait_swaps_seen(2000);
    env.vif.wait_cycles(LATENCY + 16);
    env.apb.read(ADDR_IRQ_STATUS, irq);
    tb_check(irq[IRQ_MODE_DONE], $sformatf("held_mode_write: %s, MODE_DONE not set", what));
    cal.check_store(what);
  end
  tb_check(env.vif.cycle < at + SPACING * PULSES, "the disturbance ended before the checks");

  // RESUME
  cal.wait_updates(1);
  cal.check_store("first update after the disturbance");
  cal.check_final("mode write while held end");
endtask
