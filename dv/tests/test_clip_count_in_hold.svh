// No beat is accumulated while the framer is held, so clipped samples in a hold count only
// toward the limit of their own sub-block. Each round puts four clips into a batch before an
// interference abort. In the second round four more clips fall in the clean sub-block after the
// disturbed one, which reach QUAL_CLIP.LIMIT only together with the first four, so the hold must
// still end with the test of that sub-block, as it does in the first round.
task automatic clip_count_in_hold(tic_env env);
  localparam int DEPTH = 12;
  localparam int LIMIT = 8;
  localparam int SUBBLOCK = 256;
  localparam int HOLD_REACH = 522;  // last disturbed beat leaving gocorr to the fall of the hold
  localparam int INTERF_DELAY = 2;  // synchronizer of ext_interf_i
  tic_cal_steps  cal = new(env);
  tic_hold_steps steps = new(env, cal);
  int unsigned   accum;
  int unsigned   at;
  int unsigned   bound;
  int unsigned   limit;

  tb_watchdog_cycles = 40000;
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.write_reg(ADDR_QUAL_CLIP, LIMIT);
  env.release_core("core release with calibration and a clip limit");
  cal.wait_updates(1);

  for (int round = 0; round < 2; round++) begin
    string what = (round == 0) ? "clips in the batch only" : "clips in the batch and the hold";

    // CLIPS AROUND A DISTURBANCE IN SUB-BLOCK 3
    accum = steps.next_accum(0);
    at = accum + 3 * SUBBLOCK + 100;
    tb_check(at > env.vif.cycle + 200, $sformatf(
             "%s: the disturbance comes too late for the next batch", what));
    env.drv.force_ovr(at - 50, 16'h000F);
    env.drv.pulse_interf(at, 1);
    if (round == 1) env.drv.force_ovr(accum + 4 * SUBBLOCK + 100, 16'h00F0);
    bound = at + INTERF_DELAY + INGEST_LATENCY + GOCORR_LATENCY + HOLD_REACH;

    // HOLD
    limit = at + 4 * GUARD_CLOCKS;
    while (env.vif.framer_hold !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
    if (env.vif.framer_hold !== 1'b1) begin
      tb_fail($sformatf("%s: no hold after the interference at input cycle %0d", what, at));
      return;
    end
    limit = bound + 3 * SUBBLOCK;
    while (env.vif.framer_hold !== 1'b0 && env.vif.cycle < limit) env.vif.wait_cycles(1);
    tb_check(env.vif.framer_hold === 1'b0 && env.vif.cycle <= bound, $sformatf(
             "%s: the hold of an interference at input cycle %0d falls in cycle %0d, bound %0d",
             what,
             at,
             env.vif.cycle,
             bound
             ));
    if (round == 0) cal.wait_updates(1);
  end
endtask
