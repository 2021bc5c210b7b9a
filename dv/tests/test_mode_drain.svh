// MODE DRAIN TO THE CLOCK
// A mode change at a guard start while tracking, 16-to-8 and then 8-to-16. From the commit point
// C the input gives 128 clocks of bubbles, so the last beat of the old mode is the input of
// clock C - 1 and the first of the new mode the input of clock C + 128 (the first clock of a
// pair in 8-way mode). m_axis_tvalid_o follows at the latency. MODE_DONE is an event of the
// clock in which the input resumes, so like any register event it reads 1 from the next clock,
// and irq_o with only MODE_DONE enabled rises one clock after that.
localparam int DRAIN_LAST_INPUT = -1;  // last input clock of the old mode, from C
localparam int DRAIN_RESUME_INPUT = MODE_DRAIN_CLOCKS;  // first input clock of the new mode
localparam int DRAIN_IRQ_AFTER_RESUME = 2;  // irq_o after the input resumes
localparam int DRAIN_TRACK_UPDATES = 6;

class tic_drain_steps;

  tic_env env;
  tic_cal_steps cal;
  tic_collide_steps collide;
  string name;

  function new(tic_env env, string name);
    this.env = env;
    this.name = name;
    cal = new(env);
    collide = new(env, cal);
  endfunction

  // CLOCKS
  // The commit point is the clock in which the first guard beat leaves the framer, one clock
  // later in 8-way mode, where the guard starts with the first clock of a pair.
  function int unsigned next_point();
    int unsigned guard = env.sb.next_guard(env.vif.cycle);
    return guard + INGEST_LATENCY + ((env.sb.seg_mode == MODE_8WAY) ? 1 : 0);
  endfunction

  // output clock of the last old beat and of the first new one, as the drain rule gives them
  function int unsigned last_old_out(int unsigned point);
    return point + DRAIN_LAST_INPUT + LATENCY;
  endfunction

  function int unsigned first_new_out(int unsigned point, mode_e mode);
    return point + DRAIN_RESUME_INPUT + LATENCY + ((mode == MODE_8WAY) ? 1 : 0);
  endfunction

  // mid-batch with nothing in flight, far from either guard start
  task automatic settle();
    collide.settle();
    while (!env.sb.sched_on || cal.offset() < GUARD_CLOCKS + 300 ||
           cal.offset() > env.sb.batch_period - 1200 || env.sb.pending.size() != 0 ||
           env.sb.requests.size() != 0)
      env.vif.wait_cycles(1);
  endtask

  // calibration at depth 2^12 with every update converged, released in the given mode
  task automatic start(mode_e mode);
    cal.setup(12, 0.6, 0.01, 0.002, 0.03);
    env.drv.conv.noise_rms = 0.5;
    env.drv.conv.osc.jitter_rms = 2.0;
    env.write_reg(ADDR_CONV, 32'hFFFF);
    collide.set_ctrl(1'b1, mode, 1'b0);
    env.release_core("core release with calibration");
  endtask

  task automatic reach_track(string what);
    int updates = 0;
    while (env.sb.state() != CAL_TRACK && updates < DRAIN_TRACK_UPDATES) begin
      cal.wait_updates(1);
      updates++;
    end
    tb_check(env.sb.state() == CAL_TRACK, $sformatf(
             "%s: %s, model not in track after %0d updates, stimulus is wrong", name, what, updates
             ));
    settle();
    cal.check_state(what);
  endtask

  // Commits the mode at the next guard start and returns its commit point.
  task automatic commit_mode(mode_e mode, string what, output int unsigned point);
    settle();
    point = next_point();
    collide.set_ctrl(1'b1, mode, 1'b0);
    collide.apply(what);
    tb_check(point > env.vif.cycle + 100, $sformatf(
             "%s: %s, commit point %0d too close to the write", name, what, point));
  endtask

  // the model took the commit at the clock the test computed
  task automatic check_point(int unsigned point, string what);
    while (env.sb.model_cycle < point + 8) env.vif.wait_cycles(1);
    tb_check(env.sb.last_point == point && env.sb.last_point_restart, $sformatf(
             "%s: %s, the model took the mode commit at clock %0d, the test computed %0d",
             name,
             what,
             env.sb.last_point,
             point
             ));
  endtask

  // TVALID AROUND THE DRAIN
  // Every clock from 20 clocks before the last old beat to 20 after the first new one, each
  // against the beat slots of its mode. Returns the beats seen on either side of the gap.
  task automatic check_tvalid(int unsigned point, mode_e old_mode, mode_e mode, string what,
                              output int unsigned last_seen, output int unsigned first_seen);
    int unsigned last_old = last_old_out(point);
    int unsigned first_new = first_new_out(point, mode);
    int unsigned from = last_old - 20;
    int unsigned last_clock = first_new + 20;
    int errors = 0;
    while (env.vif.cycle < last_clock + 2) env.vif.wait_cycles(1);
    last_seen  = 0;
    first_seen = 0;
    for (int unsigned t = from; t <= last_clock; t++) begin
      bit expected;
      bit seen;
      if (!env.mon.tvalid_at.exists(t)) begin
        tb_fail($sformatf("%s: %s, output clock %0d no longer kept", name, what, t));
        return;
      end
      seen = env.mon.tvalid_at[t];
      if (t <= last_old) expected = (old_mode == MODE_16WAY) || ((last_old - t) % 2 == 0);
      else if (t < first_new) expected = 1'b0;
      else expected = (mode == MODE_16WAY) || ((t - first_new) % 2 == 0);
      if (seen && t <= point + MODE_DRAIN_CLOCKS) last_seen = t;
      if (seen && first_seen == 0 && t > point + MODE_DRAIN_CLOCKS) first_seen = t;
      if (seen != expected && errors < 4) begin
        tb_fail($sformatf(
                "%s: %s, m_axis_tvalid_o %0d in clock C + %0d, expected %0d (commit point C = %0d)",
                name,
                what,
                seen,
                int'(t) - int'(point),
                expected,
                point
                ));
        errors++;
      end
    end
    $display(
        "%s: %s, commit point C = %0d, last old beat C + %0d, tvalid low C + %0d to C + %0d, first new beat C + %0d (spec: C + %0d, C + %0d to C + %0d, C + %0d)",
        name, what, point, int'(last_seen) - int'(point), int'(last_seen) - int'(point) + 1,
        int'(first_seen) - int'(point) - 1, int'(first_seen) - int'(point), int'(last_old) - int'(
        point), int'(last_old) - int'(point) + 1, int'(first_new) - int'(point) - 1, int'(
        first_new) - int'(point));
    // the first slot after the last old beat holds the input of the clock after that beat's
    $display("%s: %s, first bubble at input clock C + %0d, spec C + %0d", name, what,
             int'(last_seen) + 1 - LATENCY - int'(point), DRAIN_LAST_INPUT + 1);
  endtask

  // MODE_DONE
  // irq_o with only MODE_DONE enabled and the bit cleared before the commit rises two clocks
  // after the first input clock of the new mode. That clock is taken from the first new beat
  // seen, so the check holds whatever the drain's length.
  function void check_mode_done(int unsigned point, mode_e mode, int unsigned first_seen,
                                string what);
    int unsigned resume = first_seen - LATENCY - ((mode == MODE_8WAY) ? 1 : 0);
    int unsigned expected = resume + DRAIN_IRQ_AFTER_RESUME;
    int unsigned rise = 0;
    if (first_seen == 0) begin
      tb_fail($sformatf("%s: %s, no beat after the drain", name, what));
      return;
    end
    for (int unsigned t = point; t <= first_seen + 20; t++) begin
      if (!env.mon.irq_at.exists(t)) begin
        tb_fail($sformatf("%s: %s, irq_o of clock %0d no longer kept", name, what, t));
        return;
      end
      if (env.mon.irq_at[t] === 1'b1) begin
        rise = t;
        break;
      end
    end
    $display("%s: %s, input resumes in clock C + %0d, irq_o rises in C + %0d, expected C + %0d",
             name, what, int'(resume) - int'(point), int'(rise) - int'(point), int'(expected) - int'(
             point));
    tb_check(rise == expected, $sformatf(
             "%s: %s, irq_o for MODE_DONE rises in clock C + %0d, expected C + %0d (input resumes in C + %0d)",
             name,
             what,
             int'(rise) - int'(point),
             int'(expected) - int'(point),
             int'(resume) - int'(point)
             ));
  endfunction

  // One switch while tracking, with every clock of the gap and MODE_DONE checked.
  task automatic switch_mode(mode_e mode, string what);
    mode_e old_mode = (mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY;
    int unsigned point;
    int unsigned last_seen;
    int unsigned first_seen;
    logic [31:0] status;
    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);
    commit_mode(mode, what, point);
    check_point(point, what);
    check_tvalid(point, old_mode, mode, what, last_seen, first_seen);
    check_mode_done(point, mode, first_seen, what);
    env.apb.read(ADDR_STATUS, status);
    tb_check(status[2] == mode, $sformatf("%s: %s, STATUS applied mode %0d", name, what, status[2]));
    env.wait_swaps_seen(4000);
  endtask

endclass

task automatic test_mode_drain(tic_env env);
  tic_drain_steps steps = new(env, "mode_drain");
  tb_watchdog_cycles = 200000;
  steps.start(MODE_16WAY);
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);
  steps.reach_track("16-way from reset");
  env.cal_checkpoint("track from reset");

  steps.switch_mode(MODE_8WAY, "16 to 8 while tracking");
  steps.reach_track("8-way");
  steps.switch_mode(MODE_16WAY, "8 to 16 while tracking");
  steps.reach_track("16-way after 8-way");
  steps.collide.check_all("mode drain end");
endtask
