// 8-TO-16 SWITCH WRITTEN AS A BATCH ENDS
// In 8-way mode the last accumulated beat of a batch leaves the framer in clock P - 2 and the
// first guard beat in P, the commit point. A COMMIT.APPLY that changes the mode is written with
// its access clock in P - 2, P - 1 and P. The first two drain from P, and drop the update of the
// batch that has just ended. The write in P is left pending, so that update swaps on its own and
// the drain starts at the commit point of the next guard, one batch period later. Each switch is
// checked against the output table of "Mode drain", MODE_DONE and the model's store and state,
// and the loop is switched back to 8-way mode at a guard start before the next offset. Last, MU
// written in a drain is latched by the first batch after it.
localparam int BATCH_END_FIRST = -2;
localparam int BATCH_END_LAST = 0;
localparam logic [31:0] BATCH_END_DRAIN_MU = 32'h0000_0322;
localparam logic [31:0] BATCH_END_BATCH_MU = 32'h0000_0233;

class tic_batch_end_steps extends tic_drain_steps;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  task automatic switch_at(int offset, string what);
    int unsigned point;
    int unsigned drain_point;
    int unsigned updates;
    int unsigned swaps;
    int unsigned origin;
    bit pair_cut;

    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);
    settle();
    point = next_point();
    origin = env.sb.segment_first_clock;
    collide.set_ctrl(1'b1, MODE_16WAY, 1'b0);
    updates = env.sb.update_log.size();
    swaps = env.sb.swaps_expected;
    collide.apply(what, point + offset);
    $display("%s: %s, APPLY in P %0s%0d, P = %0d", name, what, (offset < 0) ? "- " : "+ ",
             (offset < 0) ? -offset : offset, point);

    // COMMIT POINT
    // The model takes the update of the batch that ended, or drops it, at its guard start.
    while (env.sb.model_cycle < point + 8) env.vif.wait_cycles(1);
    collide.expect_model(collide.apply_waiting(), offset >= 0, {what, ", APPLY left pending at P"});
    tb_check(env.sb.update_log.size() == updates + ((offset >= 0) ? 1 : 0) &&
                 env.sb.swaps_expected == swaps + 1, $sformatf(
             "%s: %s, the model has %0d updates and %0d swaps at P", name, what,
             env.sb.update_log.size() - updates, env.sb.swaps_expected - swaps));
    drain_point = point;
    if (offset >= 0) begin
      collide.after_point(point);
      drain_point = next_point();
      tb_check(drain_point > point + GUARD_CLOCKS, $sformatf(
               "%s: %s, next commit point %0d after P = %0d", name, what, drain_point, point));
    end
    check_point(drain_point, what);
    tb_check(env.sb.update_log.size() == updates + ((offset >= 0) ? 1 : 0), $sformatf(
             "%s: %s, the model has %0d updates by the drain", name, what,
             env.sb.update_log.size() - updates));

    // DRAIN
    pair_cut = pair_cut_at(drain_point, origin);
    read_mode_done(drain_point, DRAIN_MODE_DONE_READ - 1, what);
    read_mode_done(drain_point, DRAIN_MODE_DONE_READ + 1, what);
    check_tvalid(drain_point, MODE_8WAY, MODE_16WAY, drain_row(MODE_8WAY, pair_cut), what);
    check_irq(drain_point, what);
    check_mode(MODE_16WAY, what);
    env.wait_swaps_seen(4000);
    cal.check_store({what, ", after the drain"});
    collide.check_all({what, ", after the drain"});
  endtask

  // MU written in C + 60 of a 16-to-8 drain is latched by the first batch after the drain, and
  // MU written in the middle of that batch by the next one.
  task automatic mu_in_drain(string what);
    int unsigned point;
    int first_record;
    cal_record_t record;
    settle();
    point = next_point();
    collide.set_ctrl(1'b1, MODE_8WAY, 1'b0);
    collide.apply(what);
    while (env.vif.cycle + 1 < point + 60) env.vif.wait_cycles(1);
    env.write_reg(ADDR_MU, BATCH_END_DRAIN_MU);
    check_point(point, what);
    first_record = env.sb.update_log.size();
    while (!env.sb.sched_on || env.sb.guard_at < point || cal.offset() < GUARD_CLOCKS + 1000)
      env.vif.wait_cycles(1);
    env.write_reg(ADDR_MU, BATCH_END_BATCH_MU);
    cal.wait_updates(first_record + 2 - env.sb.update_log.size());
    for (int k = 0; k < 2; k++) begin
      logic [31:0] mu = (k == 0) ? BATCH_END_DRAIN_MU : BATCH_END_BATCH_MU;
      record = env.sb.update_log[first_record+k];
      tb_check(record.cfg.mu_gain == mu[3:0] && record.cfg.mu_offset == mu[7:4] &&
                   record.cfg.mu_skew == mu[11:8], $sformatf(
               "%s: %s, batch %0d after the drain latched MU gain %0d offset %0d skew %0d, expected 0x%03h",
               name, what, k, record.cfg.mu_gain, record.cfg.mu_offset, record.cfg.mu_skew,
               mu[11:0]));
    end
    collide.check_all({what, ", end"});
  endtask

endclass

task automatic test_mode_batch_end(tic_env env);
  tic_batch_end_steps steps = new(env, "mode_batch_end");
  tb_watchdog_cycles = 400000;
  steps.start(MODE_8WAY);
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);
  env.drv.scramble_odd = 1'b1;
  steps.reach_track("8-way from reset");
  env.cal_checkpoint("track from reset");
  for (int offset = BATCH_END_FIRST; offset <= BATCH_END_LAST; offset++) begin
    string what = $sformatf("8 to 16 written in P %0s%0d", (offset < 0) ? "- " : "+ ",
                            (offset < 0) ? -offset : offset);
    steps.switch_at(offset, what);
    steps.reach_track({what, ", 16-way"});
    if (offset < BATCH_END_LAST) begin
      steps.switch_mode(MODE_8WAY, 1'b0, {what, ", back to 8-way"});
      steps.reach_track({what, ", 8-way again"});
    end
  end
  steps.mu_in_drain("16 to 8, MU written in the drain");
endtask
