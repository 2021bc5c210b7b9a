// CALIBRATION ENABLED AND MODE CHANGED IN ONE COMMIT
// With calibration off, an APPLY that enables it and changes the mode has its commit point C in
// the clock after the write, and the first batch starts with the first beat after the drain,
// which the scoreboard holds the framer to. Before that, the framer starts a guard on the first
// old beat that leaves it in C + 2 or later, which the drain abandons. The scoreboard requires
// that guard and fails any other on an old beat.
// A second APPLY written in C + 1 waits for the commit point of the first guard after the drain.
// The same commit comes from a register file reset over C + 129 of a drain to 8-way mode with
// calibration off: the reset values enable calibration in 16-way mode, and their commit point is
// a few 8-way beats after the drain.
localparam int ENABLE_SWITCH_DEPTH = 12;

class tic_enable_switch_steps extends tic_drain_reset_steps;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  // A commit to 8-way mode that also disables calibration, at a guard start, and a register
  // file reset from C + 124 to C + 129, so that the domain is in reset in C + 129 and the
  // MODE_DONE event of that clock is lost. The commit of the reset values then has its commit
  // point C2 a few clocks into 8-way mode and drains back, and every output clock from C + 54 on
  // is checked against the rows of both drains.
  task automatic apb_reset_at_resume(string what);
    int unsigned point;
    int unsigned resume;
    int unsigned release_clock;
    int unsigned second;
    int unsigned seen = 0;
    int unsigned last_clock;
    int gap = 0;
    int errors = 0;
    bit pair_cut;
    drain_row_t row;
    logic [31:0] irq;

    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    settle();
    point = next_point();
    collide.set_ctrl(1'b0, MODE_8WAY, 1'b0);
    collide.apply(what);
    resume = point + MODE_DRAIN_CLOCKS + 1;
    while (env.vif.cycle + 1 < resume - DRAIN_RESET_LOW + 1) env.vif.wait_cycles(1);
    env.apb_reset_pulse(DRAIN_RESET_LOW);
    release_clock = env.vif.cycle;
    env.write_reg(ADDR_BATCH, ENABLE_SWITCH_DEPTH);
    env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);
    env.apb.read(ADDR_IRQ_STATUS, irq);
    $display("%s: %s, commit point C = %0d, presetn_i low in C + %0d to C + %0d", name, what,
             point, release_clock - DRAIN_RESET_LOW - point, release_clock - 1 - point);
    tb_check(!irq[IRQ_MODE_DONE], $sformatf(
             "%s: %s, MODE_DONE set after the register file reset, its event in C + 129 fell in the reset",
             name, what));

    // SECOND COMMIT POINT
    // The automatic commit acts as an APPLY with its access clock in the second clock after the
    // reset ends, r + 4, and with nothing in flight its commit point C2 is the clock after. C2 is
    // also found from the first 16-way beat, in C2 + 182.
    second = release_clock + DRAIN_RESET_SYNC + 2;
    pair_cut = (second - resume) % 2 == 0;
    row = drain_row(MODE_8WAY, pair_cut);
    read_mode_done(second, DRAIN_MODE_DONE_READ - 1, {what, ", second drain"});
    read_mode_done(second, DRAIN_MODE_DONE_READ + 1, {what, ", second drain"});
    last_clock = second + row.first_new + 40;
    while (env.vif.cycle < last_clock + 2) env.vif.wait_cycles(1);
    for (int unsigned t = resume + LATENCY; t <= last_clock; t++) begin
      if (env.mon.tvalid_at[t] && gap > 2) begin
        seen = t - row.first_new;
        break;
      end
      gap = env.mon.tvalid_at[t] ? 0 : gap + 1;
    end
    $display("%s: %s, second commit point C2 = r + %0d, C + %0d, %s, the first 16-way beat gives r + %0d",
             name, what, second - release_clock, second - point,
             pair_cut ? "the first clock of a pair" : "the second clock of a pair",
             int'(seen) - int'(release_clock));
    tb_check(seen == second, $sformatf(
             "%s: %s, the first 16-way beat gives the commit point of the reset values in r + %0d, expected r + %0d",
             name, what, int'(seen) - int'(release_clock), second - release_clock));

    // OUTPUT OF BOTH DRAINS
    for (int unsigned t = point + drain_row(MODE_16WAY, 1'b0).low_first;
         t <= second + row.first_new + 20; t++) begin
      bit expected;
      if (t <= point + drain_row(MODE_16WAY, 1'b0).low_last) expected = 1'b0;
      else if (t <= second + row.last_old)
        expected = (t - point - drain_row(MODE_16WAY, 1'b0).first_new) % 2 == 0;
      else expected = t >= second + row.first_new;
      if (env.mon.tvalid_at[t] != expected && errors < 4) begin
        tb_fail($sformatf(
                "%s: %s, m_axis_tvalid_o %0d in clock C + %0d, C2 + %0d, expected %0d",
                name, what, env.mon.tvalid_at[t], int'(t) - int'(point), int'(t) - int'(second),
                expected));
        errors++;
      end
    end
    env.wait_swaps_seen(4000);
    check_mode(MODE_16WAY, what);
    collide.check_all({what, ", after both drains"});
    cal.wait_updates(2);
    collide.check_all({what, ", two updates after the drains"});
  endtask

  // With calibration off, one APPLY that enables it and changes the mode. The commit point is
  // the clock after the write, and the first batch starts with the first beat after the drain,
  // which the scoreboard holds the framer to. A second APPLY written in C + 1 waits for the
  // commit point of that batch's guard, so the first beats of the new mode carry the epoch of
  // the mode commit.
  task automatic enable_with_switch(mode_e mode, string what);
    int unsigned point;
    bit pair_cut;
    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);
    settle();
    collide.set_ctrl(1'b0, (mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY, 1'b0);
    collide.apply({what, ", calibration off"});
    env.wait_swaps_seen(4000);
    env.vif.wait_cycles(200);
    collide.set_ctrl(1'b1, mode, 1'b0);
    collide.apply(what, env.vif.cycle + 20);
    point = env.apb.last_end_cycle + 1;
    pair_cut = pair_cut_at(point, env.sb.segment_first_clock);
    collide.apply({what, ", second APPLY in C + 1"}, point + 1);
    read_mode_done(point, DRAIN_MODE_DONE_READ - 1, what);
    read_mode_done(point, DRAIN_MODE_DONE_READ + 1, what);
    check_tvalid(point, (mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY, mode,
                 drain_row((mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY, pair_cut), what);
    check_irq(point, what);
    check_mode(mode, what);
    env.wait_swaps_seen(4000);
    collide.check_all({what, ", after the drain"});
    cal.wait_updates(2);
    collide.check_all({what, ", two updates after the drain"});
  endtask

endclass

task automatic test_mode_enable_switch(tic_env env);
  tic_enable_switch_steps steps = new(env, "mode_enable_switch");
  tb_watchdog_cycles = 300000;
  env.log_images = 1'b1;
  steps.start(MODE_16WAY);
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);
  steps.reach_track("16-way from reset");
  env.cal_checkpoint("track from reset");
  steps.enable_with_switch(MODE_8WAY, "calibration on and 16 to 8 in one APPLY");
  steps.enable_with_switch(MODE_16WAY, "calibration on and 8 to 16 in one APPLY");
  steps.apb_reset_at_resume("register file reset over C + 129 of a drain to 8-way mode");
  $display("mode_enable_switch: %0d guards on old beats after an enabling mode commit",
           env.sb.early_guards);
endtask
