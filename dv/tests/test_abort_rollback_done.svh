// With ROLLBACK_AUTO applied, an update with a rejected part rolls back in the clock in which
// tic_lms reports it done, and that rollback also serves an abort that arrives while the update
// runs. An abort in exactly that clock must therefore give one rollback and one swap as well.
// Every update here is rejected by a tight QUAL_SPREAD.GAIN on a converter with gain errors.
task automatic abort_rollback_done(tic_env env);
  localparam int DEPTH = 12;
  localparam int PERIOD = GUARD_CLOCKS + (1 << DEPTH);
  localparam int BUILD_TO_SWAP = 46;  // update done to the swap pulse of tic_coef, no other build
  localparam int WATCH_CLOCKS = 700;
  tic_cal_steps cal = new(env);
  tic_hold_steps steps = new(env, cal);
  int unsigned at;
  int unsigned reach;
  int unsigned last;
  int unsigned done_delay;
  int unsigned limit;
  int unsigned swaps;
  logic [31:0] rollbacks_before;
  logic [31:0] rollbacks_after;

  tb_watchdog_cycles = 60000;
  cal.setup(DEPTH, 0.6, 0.01, 0.0, 0.0002);
  env.set_ctrl(1'b1, MODE_16WAY, 1'b1);
  env.write_reg(ADDR_QUAL_SPREAD, 32'h1);
  env.release_core("core release with calibration and automatic rollback");
  cal.wait_updates(1);
  tb_check(cal.last().update.rejected, "model update not rejected, the gain spread is too small");

  // ABORT LATENCY
  at = steps.next_accum(1000);
  env.drv.pulse_interf(at, 1);
  limit = at + 4 * GUARD_CLOCKS;
  while (env.vif.framer_abort !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  if (env.vif.framer_abort !== 1'b1) begin
    tb_fail("no abort at the framer after the first interference pulse");
    return;
  end
  reach = env.vif.cycle - at;

  // UPDATE TIME OF A CLEAN BATCH
  // from the batch's last beat at the framer to the swap of its update and rollback
  limit = env.vif.cycle + 2 * PERIOD;
  while (env.vif.framer_last !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  last = env.vif.cycle;
  while (env.vif.coef_swap !== 1'b1 && env.vif.cycle < last + WATCH_CLOCKS) env.vif.wait_cycles(1);
  if (env.vif.coef_swap !== 1'b1) begin
    tb_fail("no swap after a batch's last beat");
    return;
  end
  done_delay = env.vif.cycle - last - BUILD_TO_SWAP;

  // ABORT IN THE CLOCK OF THE NEXT UPDATE'S DONE
  last += PERIOD;
  env.vif.wait_cycles(8);
  env.read_counter(CNT_ROLLBACK, rollbacks_before);
  tb_check(env.vif.cycle + 50 < last + done_delay - reach, "too late for the next batch");
  env.drv.pulse_interf(last + done_delay - reach, 1);
  while (env.vif.cycle < last) env.vif.wait_cycles(1);
  tb_check(env.vif.framer_last === 1'b1, $sformatf("no last beat at clock %0d", last));
  swaps = 0;
  while (env.vif.cycle < last + WATCH_CLOCKS) begin
    env.vif.wait_cycles(1);
    if (env.vif.coef_swap === 1'b1) swaps++;
  end
  env.read_counter(CNT_ROLLBACK, rollbacks_after);
  tb_check(rollbacks_after - rollbacks_before == 1, $sformatf(
           "CNT_ROLLBACK stepped by %0d for a rejected update and an abort in its done clock",
           rollbacks_after - rollbacks_before
           ));
  tb_check(swaps == 1, $sformatf(
           "%0d swaps for a rejected update and an abort in its done clock, expected 1", swaps));
endtask
