// MODE DRAIN TO THE CLOCK
// Mode changes at guard starts while tracking, 16-to-8 and 8-to-16, then with calibration off.
// Every output clock around each drain is checked against its row of the output table in "Mode
// drain" of doc/interface.rst, and MODE_DONE on irq_o and in IRQ_STATUS. At a guard start the
// commit point C is known, and in 8-way mode it is the first clock of a pair. With calibration
// off C is given only within 128 clocks of the write, so it is taken from the first beat of the
// new mode and every other clock of the row must agree with it. Writes one clock apart reach
// both 8-to-16 rows there.
localparam int DRAIN_LOAD_CLOCK = 53;  // new mode and store load
localparam int DRAIN_MODE_DONE_READ = 130;  // IRQ_STATUS.MODE_DONE reads 1 from here
localparam int DRAIN_IRQ_RISE = 131;  // irq_o with only MODE_DONE enabled
localparam int DRAIN_TRACK_UPDATES = 6;
localparam int DRAIN_IDLE_PASSES = 2;

// one row of the output table, in clocks from C
typedef struct {
  int last_old;
  int low_first;
  int low_last;
  int first_new;
} drain_row_t;

// pair_cut: C is the first clock of an 8-way pair, whose samples the drain drops
function automatic drain_row_t drain_row(mode_e old_mode, bit pair_cut);
  drain_row_t row;
  if (old_mode == MODE_16WAY) row = '{53, 54, 182, 183};
  else if (pair_cut) row = '{52, 53, 181, 182};
  else row = '{53, 54, 181, 182};
  return row;
endfunction

class tic_drain_steps;

  tic_env env;
  tic_cal_steps cal;
  tic_collide_steps collide;
  string name;
  bit idle_rows[bit];  // 8-to-16 rows reached with calibration off, by pair_cut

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

  // In 8-way mode the pairs start with the first input clock of the segment.
  function bit pair_cut_at(int unsigned point, int unsigned origin);
    return env.sb.seg_mode == MODE_8WAY && (point - origin) % 2 == 0;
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
  // Every clock from 20 clocks before the last old beat to 20 after the first new one, the old
  // and the new beats each on the beat slots of their mode.
  task automatic check_tvalid(int unsigned point, mode_e old_mode, mode_e mode, drain_row_t row,
                              string what);
    int unsigned last_old = point + row.last_old;
    int unsigned first_new = point + row.first_new;
    int unsigned last_clock = first_new + 20;
    int unsigned last_seen = 0;
    int unsigned first_seen = 0;
    int errors = 0;
    while (env.vif.cycle < last_clock + 2) env.vif.wait_cycles(1);
    for (int unsigned t = last_old - 20; t <= last_clock; t++) begin
      bit expected;
      bit seen;
      if (!env.mon.tvalid_at.exists(t)) begin
        tb_fail($sformatf("%s: %s, output clock %0d no longer kept", name, what, t));
        return;
      end
      seen = env.mon.tvalid_at[t];
      if (t <= last_old) expected = (old_mode == MODE_16WAY) || ((last_old - t) % 2 == 0);
      else if (t >= first_new) expected = (mode == MODE_16WAY) || ((t - first_new) % 2 == 0);
      else if (t >= point + row.low_first && t <= point + row.low_last) expected = 1'b0;
      else begin
        tb_fail($sformatf("%s: %s, clock C + %0d is in no column of the row", name, what,
                          int'(t) - int'(point)));
        return;
      end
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
        int'(first_seen) - int'(point) - 1, int'(first_seen) - int'(point), row.last_old,
        row.low_first, row.low_last, row.first_new);
  endtask

  // MODE_DONE
  // With only MODE_DONE enabled and the bit cleared before the commit, irq_o is low from C and
  // rises in C + 131.
  task automatic check_irq(int unsigned point, string what);
    check_irq_span(point, point + DRAIN_IRQ_RISE, point + DRAIN_IRQ_RISE, what);
    $display("%s: %s, irq_o rises in C + %0d", name, what, DRAIN_IRQ_RISE);
  endtask

  // irq_o with only MODE_DONE enabled, low up to rise and high from it (never high for rise 0)
  task automatic check_irq_span(int unsigned first, int unsigned last, int unsigned rise,
                                string what);
    while (env.vif.cycle < last + 2) env.vif.wait_cycles(1);
    for (int unsigned t = first; t <= last; t++) begin
      bit expected = rise != 0 && t >= rise;
      if (!env.mon.irq_at.exists(t)) begin
        tb_fail($sformatf("%s: %s, irq_o of clock %0d no longer kept", name, what, t));
        return;
      end
      if (env.mon.irq_at[t] != expected) begin
        tb_fail($sformatf(
                "%s: %s, irq_o %0d in clock %0d, expected %0d (checked from %0d to %0d)",
                name,
                what,
                env.mon.irq_at[t],
                t,
                expected,
                first,
                last
                ));
        return;
      end
    end
  endtask

  // IRQ_STATUS read with its setup phase in clock C + offset
  task automatic read_mode_done(int unsigned point, int offset, string what);
    logic [31:0] value;
    bit expected = offset >= DRAIN_MODE_DONE_READ;
    string label = $sformatf("%s: %s, IRQ_STATUS read set up in C + %0d", name, what, offset);
    collide.idle_to(point + offset + 1, label);
    env.apb.read(ADDR_IRQ_STATUS, value);
    collide.check_clock(point + offset + 1, label);
    tb_check(value[IRQ_MODE_DONE] == expected, $sformatf(
             "%s, MODE_DONE %0d, expected %0d", label, value[IRQ_MODE_DONE], expected));
  endtask

  task automatic check_mode(mode_e mode, string what);
    logic [31:0] status;
    env.apb.read(ADDR_STATUS, status);
    tb_check(status[2] == mode, $sformatf("%s: %s, STATUS applied mode %0d", name, what, status[2]
             ));
  endtask

  // One switch at a guard start while tracking. The two IRQ_STATUS reads are set up one clock
  // earlier when early is set, so two switches read on both sides of C + 130.
  task automatic switch_mode(mode_e mode, bit early, string what);
    mode_e old_mode = (mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY;
    int unsigned point;
    bit pair_cut;
    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);
    commit_mode(mode, what, point);
    pair_cut = pair_cut_at(point, env.sb.segment_first_clock);
    tb_check(old_mode == MODE_16WAY || pair_cut, $sformatf(
             "%s: %s, commit point %0d is not the first clock of a pair", name, what, point));
    check_point(point, what);
    read_mode_done(point, DRAIN_MODE_DONE_READ - 1 - int'(early), what);
    read_mode_done(point, DRAIN_MODE_DONE_READ + 1 - int'(early), what);
    check_tvalid(point, old_mode, mode, drain_row(old_mode, pair_cut), what);
    check_irq(point, what);
    check_mode(mode, what);
    env.wait_swaps_seen(4000);
  endtask

  // One switch with calibration off, its write completing in clock at. The commit point is
  // found from the first beat after a gap of more than one beat slot.
  task automatic switch_idle(mode_e mode, int unsigned at, string what);
    mode_e old_mode = (mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY;
    int unsigned origin = env.sb.segment_first_clock;
    int unsigned last_clock = at + COMMIT_IDLE_CLOCKS + MODE_DRAIN_CLOCKS + LATENCY + 8;
    int unsigned first_seen = 0;
    int unsigned point;
    int gap = 0;
    bit pair_cut;
    drain_row_t row;
    string clock_text = "";
    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);
    collide.set_ctrl(1'b0, mode, 1'b0);
    collide.apply(what, at);
    while (env.vif.cycle < last_clock + 2) env.vif.wait_cycles(1);
    for (int unsigned t = at; t <= last_clock; t++) begin
      if (env.mon.tvalid_at[t] && gap > 2) begin
        first_seen = t;
        break;
      end
      gap = env.mon.tvalid_at[t] ? 0 : gap + 1;
    end
    if (first_seen == 0) begin
      tb_fail($sformatf("%s: %s, no drain within %0d clocks of the write", name, what,
                        last_clock - at));
      return;
    end
    point = first_seen - drain_row(old_mode, 1'b0).first_new;
    pair_cut = (old_mode == MODE_8WAY) && (point - origin) % 2 == 0;
    row = drain_row(old_mode, pair_cut);
    if (old_mode == MODE_8WAY) begin
      idle_rows[pair_cut] = 1'b1;
      clock_text = pair_cut ? ", the first clock of a pair" : ", the second clock of a pair";
    end
    $display("%s: %s, commit point C = write + %0d from the first new beat%s", name, what,
             int'(point) - int'(at), clock_text);
    // nothing is in flight, so the commit point is the clock after the write
    tb_check(point == at + 1, $sformatf(
             "%s: %s, commit point %0d clocks after the write, the rule gives 1",
             name,
             what,
             int'(point) - int'(at)
             ));
    check_tvalid(point, old_mode, mode, row, what);
    check_irq(point, what);
    check_mode(mode, what);
    env.wait_swaps_seen(4000);
  endtask

  // The write of an 8-to-16 switch with calibration off, one clock later on every second pass,
  // so that a commit point a fixed number of clocks after the write falls on both clocks of a
  // pair.
  task automatic idle_passes();
    for (int pass = 0; pass < DRAIN_IDLE_PASSES; pass++) begin
      int unsigned at;
      switch_idle(MODE_8WAY, env.vif.cycle + 20, $sformatf("16 to 8 with calibration off, pass %0d",
                                                           pass));
      at = env.vif.cycle + 20;
      if ((at - env.sb.segment_first_clock) % 2 != pass) at++;
      switch_idle(MODE_16WAY, at, $sformatf("8 to 16 with calibration off, pass %0d", pass));
    end
    tb_check(idle_rows.exists(1'b0) && idle_rows.exists(1'b1), $sformatf(
             "%s: with calibration off the 8-to-16 commit points fell on %s of a pair only",
             name,
             idle_rows.exists(1'b1) ? "the first clock" : "the second clock"
             ));
  endtask

endclass

task automatic test_mode_drain(tic_env env);
  tic_drain_steps steps = new(env, "mode_drain");
  tb_watchdog_cycles = 200000;
  steps.start(MODE_16WAY);
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);
  steps.reach_track("16-way from reset");
  env.cal_checkpoint("track from reset");

  steps.switch_mode(MODE_8WAY, 1'b0, "16 to 8 while tracking");
  steps.reach_track("8-way");
  steps.switch_mode(MODE_16WAY, 1'b1, "8 to 16 while tracking");
  steps.reach_track("16-way after 8-way");
  steps.collide.check_all("guard switches end");

  // CALIBRATION OFF
  steps.collide.set_ctrl(1'b0, MODE_16WAY, 1'b0);
  steps.collide.apply("calibration off");
  env.wait_swaps_seen(8000);
  steps.idle_passes();
  steps.collide.check_all("mode drain end");
endtask
