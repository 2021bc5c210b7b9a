// A clip abort with the impulse test off and the abort capture it triggers, slips in two
// framed batches in a row, which drop the skew estimator's reference, and calibration turned off
// while the loop holds.
task automatic test_cal_clip(tic_env env);
  localparam int DEPTH = 12;
  localparam int CLIP_LIMIT = 4;
  localparam logic [15:0] CLIPPED_LANES = 16'h00F8;  // five samples of one beat
  localparam int CAPTURE_CLOCKS = 2000;  // 256 beats and the corrected delay, with margin
  localparam int JUMP = 6000;  // three quarters of an interval
  localparam int PERIOD = GUARD_CLOCKS + (1 << DEPTH);
  tic_cal_steps  cal = new(env);
  tic_hold_steps steps = new(env, cal);
  int unsigned   at;
  int unsigned   start;
  cal_state_e    origin;
  logic [31:0]   irq;
  logic [31:0]   cap;
  logic [31:0]   count;
  longint        least, most;

  tb_watchdog_cycles = 80000;
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.write_reg(ADDR_QUAL_CLIP, CLIP_LIMIT);
  env.apb.write(ADDR_CAP_CTRL, 32'h1 << 1);  // batch abort trigger only
  env.release_core("core release with calibration");
  cal.wait_updates(2);

  // CLIPPED BEAT IN THE ACCUMULATION
  // Five codes at full scale in one beat reach the limit of four. QUAL_IMPULSE is 0, so the
  // step they make in the highpass is no second cause.
  at = steps.next_accum(1500);
  env.drv.force_clip_code(at, CLIPPED_LANES);
  steps.wait_abort("clipped beat", at);
  cal.check_counter(CNT_ABORT_CLIP, "after the clip abort");
  cal.check_counter(CNT_ABORT_IMPULSE, "after the clip abort");
  // the tone of 0.6 of full scale never reaches a code limit, so only the forced codes count
  env.read_counter(CNT_CLIP, count);
  tb_check(count == $countones(CLIPPED_LANES), $sformatf(
           "CNT_CLIP %0d after the clipped beat, expected %0d", count, $countones(CLIPPED_LANES)));
  env.sb.event_total(tic_scoreboard::EV_ABORT_CLIP, env.vif.cycle, least, most);
  tb_check(least == 1 && most == 1, $sformatf(
           "model counted %s clip aborts in the run, expected 1", range_text(least, most)));
  env.sb.event_total(tic_scoreboard::EV_ABORT, env.vif.cycle, least, most);
  tb_check(least == 1 && most == 1, $sformatf(
           "model counted %s aborts in the run, expected 1", range_text(least, most)));

  // ABORT CAPTURE
  start = env.vif.cycle;
  do begin
    env.apb.read(ADDR_CAP_STATUS, cap);
    if (env.vif.cycle - start > CAPTURE_CLOCKS) begin
      tb_fail($sformatf("CAP_STATUS 0x%04h, no capture done %0d clocks after the clip abort",
                        cap, CAPTURE_CLOCKS));
      break;
    end
  end while (!cap[1]);
  tb_check(cap[5:0] == 6'b010_010, $sformatf(
           "CAP_STATUS 0x%04h after the clip abort, expected DONE and SOURCE abort alone", cap));
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(irq[IRQ_ABORT] && irq[IRQ_HOLD] && irq[IRQ_CAPTURE_DONE], $sformatf(
           "IRQ_STATUS 0x%03h after the clip abort, expected ABORT, HOLD and CAPTURE_DONE", irq));

  origin = env.sb.abort_origin;
  steps.after_hold("update after the clip hold", origin, 1'b0);

  // SLIPS IN TWO BATCHES IN A ROW
  // Each phase step slips one clock and aborts the batch in progress, the second in the first
  // batch after the hold. The second slipped batch drops the reference interval, and the
  // NOMINAL window is off, so the batch after it runs clean.
  for (int k = 0; k < 2; k++) begin
    while (!env.sb.sched_on) env.vif.wait_cycles(1);
    at = env.sb.guard_at + GUARD_CLOCKS + 2000;
    tb_check(at > env.vif.cycle + 100, $sformatf("slip %0d comes too late for its batch", k + 1));
    fork
      cal_phase_jump(env, at, 7, JUMP);
    join_none
    steps.wait_abort($sformatf("slip %0d", k + 1), at);
  end
  cal.check_counter(CNT_SLIP, "after two slipped batches");
  cal.check_counter(CNT_ABORT_SLIP, "after two slipped batches");
  env.sb.event_total(tic_scoreboard::EV_ABORT_SLIP, env.vif.cycle, least, most);
  tb_check(least == 2 && most == 2, $sformatf(
           "model counted %s slip aborts in the run, expected 2", range_text(least, most)));

  // CALIBRATION OFF IN HOLD
  tb_check(env.sb.state() == CAL_HOLD, $sformatf(
           "model in %s before the disable, stimulus is wrong", env.sb.state().name()));
  env.set_ctrl(1'b0, MODE_16WAY);
  env.commit("calibration off in hold");
  // The framer runs again one sub-block after the abort, so the commit waits for a guard.
  env.wait_commit_done("calibration off in hold", 2 * PERIOD);
  env.wait_swaps_seen(2 * PERIOD);
  tb_check(env.sb.state() == CAL_OFF, $sformatf(
           "model in %s after the disable in hold", env.sb.state().name()));
  cal.check_state("calibration off after the hold");
  cal.check_final("clip end");
endtask
