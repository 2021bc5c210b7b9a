// The framer sends a few beats between the fall of a hold and its next guard, and none of them
// is accumulated. A clip on one of them must not abort, even when it would bring the clips of
// the batch that the hold abandoned to QUAL_CLIP.LIMIT.
task automatic clip_after_hold(tic_env env);
  localparam int DEPTH = 12;
  localparam int LIMIT = 16;
  localparam int SUBBLOCK = 256;
  localparam int FALL_AFTER = 430;  // clean sub-block test after an interference at offset 100
  localparam int CLIP_LEAD = 8;  // clip this many input clocks ahead of that fall
  localparam int TO_QUAL = 12;  // input clock to the event stage of tic_qual
  localparam int GUARD_REACH = 10;  // hold fall to the guard's first beat at that stage
  localparam int WATCH_CLOCKS = 600;
  tic_cal_steps  cal = new(env);
  tic_hold_steps steps = new(env, cal);
  int unsigned   accum;
  int unsigned   at;
  int unsigned   clip;
  int unsigned   fell;
  int unsigned   limit;
  int unsigned   aborts;

  tb_watchdog_cycles = 20000;
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.write_reg(ADDR_QUAL_CLIP, LIMIT);
  env.release_core("core release with calibration and a clip limit");
  cal.wait_updates(1);

  // CLIPS OF THE BATCH, DISTURBANCE AND LATE CLIP
  accum = steps.next_accum(0);
  at = accum + 3 * SUBBLOCK + 100;
  tb_check(at > env.vif.cycle + 200, "the disturbance comes too late for the next batch");
  env.drv.force_ovr(at - 50, 16'h7FFF);
  env.drv.pulse_interf(at, 1);
  clip = at + FALL_AFTER - CLIP_LEAD;
  env.drv.force_ovr(clip, 16'h0001);

  // HOLD
  limit = at + 4 * GUARD_CLOCKS;
  while (env.vif.framer_hold !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  if (env.vif.framer_hold !== 1'b1) begin
    tb_fail($sformatf("no hold after the interference at input cycle %0d", at));
    return;
  end
  limit = at + 4 * SUBBLOCK;
  while (env.vif.framer_hold !== 1'b0 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  fell = env.vif.cycle;
  if (env.vif.framer_hold !== 1'b0 || clip + TO_QUAL < fell ||
      clip + TO_QUAL >= fell + GUARD_REACH) begin
    tb_fail($sformatf(
            "stimulus missed: hold fell in cycle %0d, the clip at input cycle %0d is not between",
            fell,
            clip
            ));
    return;
  end

  // NO ABORT
  aborts = 0;
  while (env.vif.cycle < fell + WATCH_CLOCKS) begin
    if (env.vif.framer_abort === 1'b1) aborts++;
    env.vif.wait_cycles(1);
  end
  tb_check(aborts == 0, $sformatf(
           "%0d aborts after a clip at input cycle %0d between the hold's fall and the guard",
           aborts,
           clip
           ));
endtask
