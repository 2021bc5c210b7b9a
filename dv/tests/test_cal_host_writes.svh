// HOST WRITES WHILE CALIBRATING
// CAP_CTRL.SLIP is written in the clock before and in the clock of a slip trigger, BATCH.DUTY is
// changed during runs of idle periods, and calibration is enabled and the mode changed under a
// DUTY of 3. A slip trigger acts in its trigger clock t, INGEST_LATENCY + 4 clocks after the
// glitched input clock, and starts a capture only when SLIP is enabled in that clock. A CAP_CTRL
// write takes effect at the end of its access clock, so a write in t - 1 decides the trigger and
// a write in t does not. Each round glitches one phase word in an accumulated clock, which the
// scoreboard's model must count as a slip, and places the write in t - 1 or t.
localparam int SLIP_EDGE_DEPTH = 12;
localparam int SLIP_EDGE_CHANNEL = 5;
localparam int SLIP_EDGE_STEP = 1500;

task automatic test_cal_host_writes(tic_env env);
  tic_capture_steps steps = new(env, "cal_host_writes");
  tic_end_steps edge_steps = new(env, "cal_host_writes");
  tic_cal_steps cal = new(env);
  cap_expect_t cap;
  cap_status_t before_status;
  cap_status_t after_status;
  logic [31:0] rdata;
  longint slips_before, slips_after, most;
  int unsigned glitch_at;
  int unsigned t;
  int unsigned last_busy;
  int unsigned first_done;
  int aborts;

  tb_watchdog_cycles = 400000;
  env.apb.wait_limit = CAP_READ_WAIT_MAX;
  cal.setup(SLIP_EDGE_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.release_core("core release with calibration");
  cal.wait_updates(2);

  for (int k = 0; k < 4; k++) begin
    bit enable_after = (k < 2);
    int d = (k % 2 == 0) ? -1 : 0;
    bit taken = (d < 0) ? enable_after : !enable_after;
    string what = $sformatf(
        "SLIP %s in t %s", pick_text(enable_after, "set", "cleared"), pick_text(d < 0, "- 1", "+ 0")
    );

    steps.set_ctrl(enable_after ? 32'h0 : CAP_SLIP);
    env.wait_quiet(200);
    aborts = env.sb.aborts_seen;
    glitch_at = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + 1500;
    env.drv.glitch_phase(glitch_at, SLIP_EDGE_CHANNEL, SLIP_EDGE_STEP);
    t = glitch_at + CAP_SLIP_DELAY;
    steps.status(before_status);
    env.sb.event_total(tic_scoreboard::EV_SLIP, env.vif.cycle, slips_before, most);
    edge_steps.access_at(t + d, 1'b1, ADDR_CAP_CTRL, enable_after ? CAP_SLIP : 32'h0, rdata, what);

    if (taken) begin
      steps.poll_end(t, MODE_16WAY, last_busy, first_done);
      steps.finish_capture(t, MODE_16WAY, cap, what);
      steps.check_end(cap, last_busy, first_done, 1'b0, what);
      steps.expect_status(1'b0, 1'b1, 1'b0, 3'b100, {what, ", after the capture"});
      steps.check_some_words(cap, what);
    end else begin
      env.vif.wait_cycles(CAP_TAP_DELAY + CAP_WORDS + 40);
      steps.status(after_status);
      tb_check(after_status == before_status, $sformatf(
               "cal_host_writes: %s, CAP_STATUS 0x%04h after the slip, 0x%04h before, no capture expected",
               what,
               after_status,
               before_status
               ));
    end

    // the model counts the slip, aborts and restarts after the hold
    while (env.sb.aborts_seen == aborts || !env.sb.sched_on) begin
      if (env.vif.cycle > glitch_at + 3 * env.sb.batch_period) begin
        tb_fail($sformatf("cal_host_writes: %s, no abort and restart after the glitch", what));
        return;
      end
      env.vif.wait_cycles(1);
    end
    env.sb.event_total(tic_scoreboard::EV_SLIP, env.vif.cycle, slips_after, most);
    tb_check(slips_after == slips_before + 1, $sformatf(
             "cal_host_writes: %s, the model has %0d slips for the glitch, stimulus is wrong",
             what,
             slips_after - slips_before
             ));
  end

  // DUTY CHANGES DURING RUNS OF IDLE PERIODS
  // A period is active when the idle periods counted since the last active batch reach the DUTY
  // latched at its guard start, so a DUTY lowered during a run of idle periods ends the run at
  // the next guard start, and one raised after an active batch lengthens the next run. Writes go
  // mid-period, and the model decides every period and checks every batch marker and update.
  begin
    int duties[] = '{3, 1, 0, 2, 3, 0};
    int idle_clocks = 0;
    env.cal_checkpoint("before the duty changes");
    foreach (duties[i]) begin
      int unsigned stop_at;
      env.wait_quiet(300);
      env.write_reg(ADDR_BATCH, {20'h0, 4'(duties[i]), 3'h0, 5'(SLIP_EDGE_DEPTH)});
      stop_at = env.vif.cycle + $urandom_range(1, 3) * env.sb.batch_period +
          $urandom_range(300, 2000);
      while (env.vif.cycle < stop_at) begin
        if (env.sb.sched_on && !env.sb.duty.active) idle_clocks++;
        env.vif.wait_cycles(1);
      end
      env.cal_checkpoint($sformatf("DUTY %0d", duties[i]));
    end

    // The first period after an enable and after a drain is active whatever the count, so an
    // enabling commit and a mode commit under DUTY 3 each give a batch in their first period.
    env.write_reg(ADDR_BATCH, {20'h0, 4'd3, 3'h0, 5'(SLIP_EDGE_DEPTH)});
    env.vif.wait_cycles(env.sb.batch_period + $urandom_range(300, 2000));
    env.set_ctrl(1'b0, MODE_16WAY);
    env.commit("disable under DUTY 3");
    env.wait_swaps_seen(2 * env.sb.batch_period);
    env.vif.wait_cycles($urandom_range(500, 3000));
    env.cal_checkpoint("disabled under DUTY 3");
    for (int k = 0; k < 2; k++) begin
      mode_e mode = (k == 0) ? MODE_16WAY : MODE_8WAY;
      string what = pick_text(k == 0, "enable under DUTY 3", "8-way commit under DUTY 3");
      int unsigned stop_at;
      env.set_ctrl(1'b1, mode);
      env.commit(what);
      env.wait_swaps_seen(2 * env.sb.batch_period);
      while (!env.sb.sched_on) env.vif.wait_cycles(1);
      tb_check(env.sb.duty.active, $sformatf(
               "cal_host_writes: %s, the model's first period is idle, stimulus is wrong", what));
      stop_at = env.vif.cycle + 3 * env.sb.batch_period;
      while (env.vif.cycle < stop_at) begin
        if (env.sb.sched_on && !env.sb.duty.active) idle_clocks++;
        env.vif.wait_cycles(1);
      end
      env.cal_checkpoint(what);
    end
    tb_check(idle_clocks > 3 * env.sb.batch_period, $sformatf(
             "cal_host_writes: only %0d clocks of idle periods, stimulus is wrong", idle_clocks));
  end
  env.vif.wait_cycles(200);
endtask
