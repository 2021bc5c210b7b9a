// RESETS IN A MODE DRAIN
// drain_core_reset pulls rst_ni low at a fixed clock of a drain while tracking, before the load
// in C + 53, after it, and so that the core enters reset in C + 129. The core must come out of
// reset in the requested mode with neutral banks, epoch 0 and a commit pending, reach acquire,
// and send as its first beat the one of input clock r + 3. A pass writes the old mode back in
// the reset, and two more hold the pin low for the shortest four clocks, entering reset in the
// clock of the load. drain_apb_reset resets the register file in a 16-to-8 drain with
// calibration off. The commit of its reset values waits for the end of the drain, so its commit
// point is C + 129, the first clock of the first 8-way pair, and it drains back to 16-way mode
// without a single 8-way beat. The same reset in a drain while tracking leaves calibration on,
// so the commit of the reset values takes the first guard after the drain.
localparam int DRAIN_RESET_DEPTH = 12;
localparam int DRAIN_RESET_LOW = 6;  // clocks with the pin low
localparam int DRAIN_RESET_SHORTEST = 4;
localparam int DRAIN_RESET_SYNC = 3;  // pin to domain, both edges
localparam int DRAIN_RESET_WATCH = 24;  // output clocks checked after the first beat
localparam int DRAIN_RESET_LIVE_READS = 4;

class tic_drain_reset_steps extends tic_drain_steps;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  // STATUS with its setup phase in the first clock after the core's reset, then every other
  // clock until it shows acquire. The specification gives no clock for the change of state at a
  // release, so the state may read off or acquire until the model's window ends in r + 8.
  task automatic first_status(int unsigned release_clock, mode_e mode, string what);
    logic [31:0] status;
    int unsigned setup;
    collide.idle_to(release_clock + DRAIN_RESET_SYNC + 1, what);
    env.apb.read(ADDR_STATUS, status);
    collide.check_clock(release_clock + DRAIN_RESET_SYNC + 1, what);
    tb_check(!status[16] && status[2] == mode && status[3] && status[15:8] == 8'h0, $sformatf(
             "%s: %s, STATUS 0x%05h set up in r + 3, expected CORE_RESET 0, mode %0d, COMMIT_PENDING 1, epoch 0",
             name,
             what,
             status[16:0],
             mode
             ));
    setup = env.apb.last_end_cycle - 1;
    $display("%s: %s, STATUS state %0d in a read set up in r + %0d", name, what, status[1:0],
             setup - release_clock);
    while (status[1:0] != 2'(CAL_ACQUIRE) && setup < release_clock + 16) begin
      tb_check(status[1:0] == 2'(CAL_OFF) && setup <= release_clock + 8, $sformatf(
               "%s: %s, STATUS state %0d set up in r + %0d, expected off or acquire by r + 8",
               name, what, status[1:0], setup - release_clock));
      env.apb.read(ADDR_STATUS, status);
      setup = env.apb.last_end_cycle - 1;
      $display("%s: %s, STATUS state %0d in a read set up in r + %0d", name, what, status[1:0],
               setup - release_clock);
    end
    tb_check(status[1:0] == 2'(CAL_ACQUIRE), $sformatf(
             "%s: %s, STATUS state %0d set up in r + %0d, expected acquire", name, what,
             status[1:0], setup - release_clock));
  endtask

  // tvalid from the fall of the pin to DRAIN_RESET_WATCH clocks after the first beat of input
  // clock r + 3, which in 8-way mode leaves with the second clock of its pair
  task automatic check_resume(int unsigned fall_clock, int unsigned release_clock, mode_e mode,
                              string what);
    int unsigned first = release_clock + DRAIN_RESET_SYNC + LATENCY + ((mode == MODE_8WAY) ? 1 : 0);
    int errors = 0;
    while (env.vif.cycle < first + DRAIN_RESET_WATCH + 2) env.vif.wait_cycles(1);
    for (int unsigned t = fall_clock + DRAIN_RESET_SYNC + 1; t <= first + DRAIN_RESET_WATCH; t++)
    begin
      bit expected = t >= first && (mode == MODE_16WAY || (t - first) % 2 == 0);
      if (env.mon.tvalid_at[t] != expected && errors < 4) begin
        tb_fail($sformatf(
                "%s: %s, m_axis_tvalid_o %0d in clock r + %0d, expected %0d (first beat in r + %0d)",
                name,
                what,
                env.mon.tvalid_at[t],
                int'(t) - int'(release_clock),
                expected,
                first - release_clock
                ));
        errors++;
      end
    end
    if (env.mon.tvalid_at[first])
      tb_check(env.mon.tuser_at[first][23:16] == 8'h0, $sformatf(
               "%s: %s, first beat after the reset carries epoch %0d", name, what,
               env.mon.tuser_at[first][23:16]));
  endtask

  // One mode commit at a guard start while tracking, with rst_ni falling in clock C + offset.
  // CTRL is written in the reset when the core is to leave it in another mode.
  task automatic reset_in_drain(mode_e mode, int offset, mode_e release_mode, string what,
                                int low = DRAIN_RESET_LOW);
    int unsigned point;
    int unsigned fall_clock;
    int unsigned release_clock;
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    commit_mode(mode, what, point);
    while (env.vif.cycle + 1 < point + offset) env.vif.wait_cycles(1);
    env.vif.drive_point();
    fall_clock = env.vif.cycle;
    env.vif.rst_n = 1'b0;
    env.sb.core_reset(fall_clock);
    if (release_mode != mode) collide.set_ctrl(1'b1, release_mode, 1'b0);
    while (env.vif.cycle < fall_clock + low - 1) env.vif.wait_cycles(1);
    env.release_core({what, ", release"});
    release_clock = env.vif.cycle;
    $display("%s: %s, commit point C = %0d, rst_ni low in C + %0d to C + %0d", name, what, point,
             int'(fall_clock) - int'(point), int'(release_clock) - int'(point) - 1);
    tb_check(fall_clock == point + offset, $sformatf(
             "%s: %s, rst_ni fell in C + %0d, not C + %0d", name, what,
             int'(fall_clock) - int'(point), offset));
    tb_check(release_clock == fall_clock + low, $sformatf(
             "%s: %s, rst_ni low for %0d clocks", name, what, release_clock - fall_clock));
    first_status(release_clock, release_mode, what);
    check_resume(fall_clock, release_clock, release_mode, what);
    env.wait_swaps_seen(4000);
    check_mode(release_mode, what);
    cal.check_store({what, ", after the release commit"});
    cal.check_state({what, ", after the release commit"});
    reach_track({what, ", track after the reset"});
    check_after_reset({what, ", end"});
  endtask

  // A register file reset in a 16-to-8 drain at a guard start while tracking. The reset values
  // keep calibration on, so their commit waits for the first guard after the drain, whose first
  // beat leaves the framer in C2, and drains back to 16-way mode from there. Every output clock
  // from C + 54 on is checked against the rows of both drains.
  task automatic apb_reset_tracking(string what);
    int unsigned point;
    int unsigned resume;
    int unsigned second;
    int errors = 0;
    bit pair_cut;
    drain_row_t row;
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    commit_mode(MODE_8WAY, what, point);
    resume = point + MODE_DRAIN_CLOCKS + 1;
    while (env.vif.cycle + 1 < point + 60) env.vif.wait_cycles(1);
    env.apb_reset_pulse(DRAIN_RESET_LOW);
    env.write_reg(ADDR_BATCH, DRAIN_RESET_DEPTH);
    env.write_reg(ADDR_CONV, 32'hFFFF);
    env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);
    read_mode_done(point, DRAIN_MODE_DONE_READ - 1, {what, ", first drain"});
    read_mode_done(point, DRAIN_MODE_DONE_READ + 1, {what, ", first drain"});
    check_irq(point, {what, ", first drain"});
    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);

    // SECOND DRAIN FROM THE FIRST GUARD AFTER THE FIRST
    second = resume + 1 + INGEST_LATENCY;
    pair_cut = (second - resume) % 2 == 0;
    row = drain_row(MODE_8WAY, pair_cut);
    check_point(second, {what, ", commit of the reset values"});
    read_mode_done(second, DRAIN_MODE_DONE_READ - 1, {what, ", second drain"});
    read_mode_done(second, DRAIN_MODE_DONE_READ + 1, {what, ", second drain"});
    while (env.vif.cycle < second + row.first_new + 22) env.vif.wait_cycles(1);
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
    $display("%s: %s, C = %0d, C2 = C + %0d, %s", name, what, point, second - point,
             pair_cut ? "the first clock of a pair" : "the second clock of a pair");
    env.wait_swaps_seen(4000);
    check_mode(MODE_16WAY, what);
    collide.check_all({what, ", after both drains"});
    reach_track({what, ", 16-way"});
    collide.check_all({what, ", end"});
  endtask

  // OVR_* values close to neutral, for drains with calibration off
  task automatic small_ovr();
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      chan_param_t value;
      value.gain = gain_t'(65536 + $urandom_range(0, 1000) - 500);
      value.offset = offset_t'($urandom_range(0, 200) - 100);
      value.skew = skew_t'($urandom_range(0, 2000) - 1000);
      env.set_ovr(m, value);
    end
  endtask

  // The epoch restarts at the core reset, so STATUS is held to the epoch of the last swap that
  // the scoreboard has matched on the output.
  task automatic check_after_reset(string what);
    logic [31:0] status;
    env.wait_swaps_seen(4000);
    env.apb.read(ADDR_STATUS, status);
    tb_check(status[3] == collide.apply_waiting() && int'(status[15:8]) == env.sb.last_epoch,
             $sformatf(
             "%s: %s, STATUS COMMIT_PENDING %0d epoch %0d, the model has %0d and epoch %0d",
             name,
             what,
             status[3],
             status[15:8],
             collide.apply_waiting(),
             env.sb.last_epoch
             ));
    cal.check_store(what);
    cal.check_state(what);
    env.cal_checkpoint(what);
  endtask

endclass

// CORE RESET WITH A COMMIT PENDING
// A COMMIT.APPLY in 8-way tracking puts the gain stage in override with new OVR_GAIN values and
// narrower gain bounds, and rst_ni falls 300 clocks before its commit point P, in P - 1, so that
// the core takes the commit and enters reset during its build, or in P + 200, after the swap of
// the commit merged with the update. The release takes the same requested settings, so after it
// the store holds the clamped OVR_GAIN values and neutral offsets and skews, with epoch 1.
localparam int PENDING_RESET_LOW = 5;
localparam int PENDING_RESET_EARLY = 300;
localparam int PENDING_RESET_LATE = 200;

class tic_pending_reset_steps extends tic_drain_reset_steps;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  task automatic reset_at(int offset, string what);
    int unsigned point;
    int unsigned fall_clock;
    int unsigned release_clock;
    bounds_t bounds;
    store_t model;

    // COMMIT WAITING FOR ITS GUARD
    settle();
    point = next_point();
    bounds = env.requested().bounds;
    bounds.gain_min = gain_t'(60000 + $urandom_range(0, 4000));
    bounds.gain_max = gain_t'(67000 + $urandom_range(0, 4000));
    collide.write(ADDR_GAIN_MIN, 32'($signed(bounds.gain_min)));
    collide.write(ADDR_GAIN_MAX, 32'($signed(bounds.gain_max)));
    collide.write(ADDR_STAGE, {26'h0, STAGE_AUTO, STAGE_AUTO, STAGE_OVERRIDE});
    for (int m = 0; m < NUM_CHANNELS; m++)
      env.write_reg(ADDR_OVR_GAIN + 4 * m, 32'($signed(env.random_param(bounds, 30).gain)));
    collide.note();
    collide.apply(what);
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);

    // RESET
    while (env.vif.cycle + 1 < point + offset) env.vif.wait_cycles(1);
    env.vif.drive_point();
    fall_clock = env.vif.cycle;
    env.vif.rst_n = 1'b0;
    env.sb.core_reset(fall_clock);
    env.vif.wait_cycles(PENDING_RESET_LOW - 1);
    env.release_core({what, ", release"});
    release_clock = env.vif.cycle;
    $display("%s: %s, commit point P = %0d, rst_ni low in P %0s%0d to P %0s%0d", name, what, point,
             (offset < 0) ? "- " : "+ ", (offset < 0) ? -offset : offset,
             (offset + PENDING_RESET_LOW - 1 < 0) ? "- " : "+ ",
             (offset + PENDING_RESET_LOW - 1 < 0) ? -(offset + PENDING_RESET_LOW - 1) :
             offset + PENDING_RESET_LOW - 1);
    tb_check(fall_clock == point + offset, $sformatf(
             "%s: %s, rst_ni fell in clock %0d, not P %0d", name, what, fall_clock, offset));

    // RELEASE COMMIT
    first_status(release_clock, MODE_8WAY, what);
    check_resume(fall_clock, release_clock, MODE_8WAY, what);
    env.wait_swaps_seen(4000);
    model = env.sb.model_store();
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      chan_param_t expected = ref_neutral_store()[m];
      expected.gain = env.ovr_values()[m].gain;
      expected = ref_clamp_param(expected, bounds);
      tb_check(model[m] == expected, $sformatf(
               "%s: %s, channel %0d model store %s after the release commit, the rule gives %s",
               name, what, m, param_text(model[m]), param_text(expected)));
    end
    tb_check(env.sb.last_epoch == 1, $sformatf(
             "%s: %s, epoch %0d after the release commit, expected 1", name, what,
             env.sb.last_epoch));
    cal.check_store({what, ", after the release commit"});
    cal.check_state({what, ", after the release commit"});
    reach_track({what, ", track after the reset"});
    check_after_reset({what, ", end"});
  endtask

endclass

task automatic test_drain_core_reset(tic_env env);
  tic_pending_reset_steps steps = new(env, "drain_core_reset");
  tb_watchdog_cycles = 400000;
  env.log_images = 1'b1;
  steps.start(MODE_16WAY);
  steps.reach_track("16-way from reset");
  env.cal_checkpoint("track from reset");

  // RESET IN A DRAIN
  steps.reset_in_drain(MODE_8WAY, 20, MODE_8WAY, "16 to 8, reset before the load");
  steps.reset_in_drain(MODE_16WAY, 90, MODE_16WAY, "8 to 16, reset after the load");
  steps.reset_in_drain(MODE_8WAY, MODE_DRAIN_CLOCKS + 1 - DRAIN_RESET_SYNC, MODE_8WAY,
                       "16 to 8, reset from C + 129");
  steps.reset_in_drain(MODE_16WAY, 20, MODE_8WAY, "8 to 16, CTRL back to 8-way in the reset");

  // THE SHORTEST PULSE, ENTERING RESET IN C + 53
  steps.reset_in_drain(MODE_16WAY, DRAIN_LOAD_CLOCK - DRAIN_RESET_SYNC, MODE_16WAY,
                       "8 to 16, four clocks low from C + 50", DRAIN_RESET_SHORTEST);
  steps.reset_in_drain(MODE_8WAY, DRAIN_LOAD_CLOCK - DRAIN_RESET_SYNC, MODE_8WAY,
                       "16 to 8, four clocks low from C + 50", DRAIN_RESET_SHORTEST);

  // COMMIT PENDING IN 8-WAY MODE
  env.drv.scramble_odd = 1'b1;
  steps.reset_at(-PENDING_RESET_EARLY, "reset with the commit pending");
  steps.reset_at(-1, "reset at the commit point");
  steps.reset_at(PENDING_RESET_LATE, "reset after the swap");
endtask

// REGISTER FILE RESET IN A DRAIN
task automatic test_drain_apb_reset(tic_env env);
  tic_drain_reset_steps steps = new(env, "drain_apb_reset");
  string name = "drain_apb_reset";
  int unsigned point;
  int unsigned second;
  int unsigned release_clock;
  drain_row_t row;
  logic [31:0] status;

  tb_watchdog_cycles = 300000;
  env.log_images = 1'b1;
  steps.cal.setup(DRAIN_RESET_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.drv.conv.noise_rms = 0.5;
  env.drv.conv.osc.jitter_rms = 2.0;
  steps.collide.set_ctrl(1'b0, MODE_16WAY, 1'b0);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  steps.small_ovr();
  steps.collide.note();
  env.release_core("core release with calibration off");
  env.wait_swaps_seen(2000);
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  env.vif.wait_cycles(200);

  // 16 TO 8 WITH NOTHING IN FLIGHT, SO C IS THE CLOCK AFTER THE WRITE
  steps.collide.set_ctrl(1'b0, MODE_8WAY, 1'b0);
  steps.collide.apply("16 to 8 with calibration off", env.vif.cycle + 20);
  point = env.apb.last_end_cycle + 1;
  second = point + MODE_DRAIN_CLOCKS + 1;

  // REGISTER FILE RESET AFTER THE LOAD OF C + 53
  // The core keeps the store that the drain loaded, read from the first clock after the reset.
  while (env.vif.cycle + 1 < point + 60) env.vif.wait_cycles(1);
  env.apb_reset_pulse(DRAIN_RESET_LOW);
  release_clock = env.vif.cycle;
  steps.collide.idle_to(release_clock + DRAIN_RESET_SYNC + 1, "LIVE_GAIN after the reset");
  for (int m = 0; m < DRAIN_RESET_LIVE_READS; m++)
    env.apb.read_check(12'(ADDR_LIVE_GAIN + 4 * m), 32'($signed(env.sb.model_store()[m].gain)),
                       '1, $sformatf("LIVE_GAIN[%0d] from r + 3 of a register file reset in a drain",
                                     m));
  steps.collide.check_clock(release_clock + DRAIN_RESET_SYNC + 2 * DRAIN_RESET_LIVE_READS - 1,
                            "LIVE_GAIN after the reset");
  env.write_reg(ADDR_BATCH, DRAIN_RESET_DEPTH);
  env.write_reg(ADDR_CONV, 32'hFFFF);
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);
  $display("%s: commit point C = %0d, presetn_i released in C + %0d", name, point,
           release_clock - point);
  tb_check(env.apb.last_end_cycle < second - 20, $sformatf(
           "%s: the writes after the reset ended in C + %0d, stimulus is wrong", name,
           env.apb.last_end_cycle - point));

  // FIRST DRAIN, MODE_DONE OF C + 129
  steps.read_mode_done(point, DRAIN_MODE_DONE_READ - 1, "first drain");
  steps.read_mode_done(point, DRAIN_MODE_DONE_READ + 1, "first drain");
  steps.check_irq(point, "first drain");
  env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);

  // SECOND DRAIN FROM C + 129, NO 8-WAY BEAT IN BETWEEN
  tb_check(env.sb.last_idle_point == second, $sformatf(
           "%s: the model took the reset values' commit at C + %0d, expected C + %0d", name,
           int'(env.sb.last_idle_point) - int'(point), second - point));
  steps.read_mode_done(second, DRAIN_MODE_DONE_READ - 1, "second drain");
  steps.read_mode_done(second, DRAIN_MODE_DONE_READ + 1, "second drain");
  row = drain_row(MODE_8WAY, 1'b1);
  row.last_old = drain_row(MODE_16WAY, 1'b0).last_old;
  row.low_first = drain_row(MODE_16WAY, 1'b0).low_first;
  row.low_last += MODE_DRAIN_CLOCKS + 1;
  row.first_new += MODE_DRAIN_CLOCKS + 1;
  steps.check_tvalid(point, MODE_16WAY, MODE_16WAY, row, "both drains");
  env.wait_swaps_seen(4000);
  steps.check_mode(MODE_16WAY, "after both drains");
  env.apb.read(ADDR_STATUS, status);
  tb_check(!status[3] && status[1:0] == 2'(CAL_ACQUIRE), $sformatf(
           "%s: STATUS 0x%05h after both drains, expected acquire without a commit pending", name,
           status[16:0]));

  // CALIBRATION ON THE RESET VALUES
  steps.collide.check_all("after both drains");
  steps.cal.wait_updates(2);
  steps.collide.check_all("two updates after the drains");

  // WHILE TRACKING
  steps.reach_track("16-way on the reset values");
  steps.apb_reset_tracking("register file reset in a drain while tracking");
endtask

// MODE_DONE ACROSS A CORE RESET
// Drains with calibration off, 16-to-8 and 8-to-16, with rst_ni falling in C + 125 to C + 128
// around the MODE_DONE event of clock C + 129. The event counts only when rst_ni falls in
// C + 128, so that C + 129 is f + 1, and the release takes the requested mode without a drain
// of its own, so for the earlier falls IRQ_STATUS.MODE_DONE and irq_o must stay clear. A core
// that kept the event's flop through its reset would raise MODE_DONE in r + 3, the first clock
// in which core events count again. The first release from power-up checks the same, with the
// flops of the core in a random state before reset.
localparam int DONE_RESET_FIRST = 125;
localparam int DONE_RESET_LAST = 128;
localparam int DONE_EVENT = MODE_DRAIN_CLOCKS + 1;  // from C
localparam int DONE_RESET_READS = 3;
localparam int DONE_RESET_WATCH = 40;  // irq_o clocks checked after r
localparam int DONE_RESET_TVALID = 20;  // old beats checked before the drain

class tic_done_reset_steps extends tic_drain_reset_steps;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  // back-to-back IRQ_STATUS reads, the first set up in r + 3
  task automatic read_after_release(int unsigned release_clock, bit expected, string what);
    logic [31:0] value;
    int unsigned setup;
    collide.idle_to(release_clock + DRAIN_RESET_SYNC + 1, {what, ", IRQ_STATUS read"});
    for (int i = 0; i < DONE_RESET_READS; i++) begin
      env.apb.read(ADDR_IRQ_STATUS, value);
      setup = env.apb.last_end_cycle - 1;
      if (i == 0)
        tb_check(setup == release_clock + DRAIN_RESET_SYNC, $sformatf(
                 "%s: %s, first IRQ_STATUS read set up in r + %0d, not r + %0d", name, what,
                 setup - release_clock, DRAIN_RESET_SYNC));
      tb_check(value[IRQ_MODE_DONE] == expected, $sformatf(
               "%s: %s, IRQ_STATUS read set up in r + %0d, MODE_DONE %0d, expected %0d",
               name,
               what,
               setup - release_clock,
               value[IRQ_MODE_DONE],
               expected
               ));
    end
  endtask

  // the old mode's beats up to the last one of the row, then tvalid low until the core resets
  task automatic check_cut_drain(int unsigned point, int unsigned fall_clock, mode_e old_mode,
                                 bit pair_cut, string what);
    int unsigned last_old = point + drain_row(old_mode, pair_cut).last_old;
    int errors = 0;
    while (env.vif.cycle < fall_clock + DRAIN_RESET_SYNC + 2) env.vif.wait_cycles(1);
    for (int unsigned t = last_old - DONE_RESET_TVALID; t <= fall_clock + DRAIN_RESET_SYNC; t++)
    begin
      bit expected = t <= last_old && (old_mode == MODE_16WAY || (last_old - t) % 2 == 0);
      if (env.mon.tvalid_at[t] != expected && errors < 4) begin
        tb_fail($sformatf(
                "%s: %s, m_axis_tvalid_o %0d in clock C + %0d, expected %0d (last old beat C + %0d)",
                name,
                what,
                env.mon.tvalid_at[t],
                int'(t) - int'(point),
                expected,
                last_old - point
                ));
        errors++;
      end
    end
  endtask

  // A mode commit with nothing in flight, whose commit point C is the clock after the write,
  // and rst_ni falling in C + offset.
  task automatic reset_near_done(mode_e mode, int offset, string what);
    mode_e old_mode = (mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY;
    int unsigned origin = env.sb.segment_first_clock;
    int unsigned point;
    int unsigned fall_clock;
    int unsigned release_clock;
    bit counted = offset + 1 >= DONE_EVENT;
    bit pair_cut;

    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);
    collide.set_ctrl(1'b0, mode, 1'b0);
    collide.apply(what, env.vif.cycle + 20);
    point = env.apb.last_end_cycle + 1;
    pair_cut = old_mode == MODE_8WAY && (point - origin) % 2 == 0;

    // RESET
    while (env.vif.cycle + 1 < point + offset) env.vif.wait_cycles(1);
    env.core_reset_pulse(DRAIN_RESET_LOW, {what, ", release"});
    fall_clock = env.sb.reset_cycle;
    release_clock = env.vif.cycle;
    $display("%s: %s, commit point C = %0d, rst_ni low in C + %0d to C + %0d, MODE_DONE %0s",
             name, what, point, int'(fall_clock) - int'(point),
             int'(release_clock) - int'(point) - 1, counted ? "counted" : "dropped");
    tb_check(fall_clock == point + offset, $sformatf(
             "%s: %s, rst_ni fell in C + %0d, not C + %0d", name, what,
             int'(fall_clock) - int'(point), offset));
    tb_check(release_clock == fall_clock + DRAIN_RESET_LOW, $sformatf(
             "%s: %s, rst_ni low for %0d clocks", name, what, release_clock - fall_clock));

    // MODE_DONE, THEN THE OUTPUT
    read_after_release(release_clock, counted, what);
    check_irq_span(point, release_clock + DONE_RESET_WATCH,
                   counted ? point + DRAIN_IRQ_RISE : 0, what);
    check_cut_drain(point, fall_clock, old_mode, pair_cut, what);
    check_resume(fall_clock, release_clock, mode, what);
    env.wait_swaps_seen(4000);
    check_mode(mode, what);
    env.vif.wait_cycles(200);
  endtask

endclass

task automatic test_drain_reset_mode_done(tic_env env);
  tic_done_reset_steps steps = new(env, "drain_reset_mode_done");
  int unsigned release_clock;

  tb_watchdog_cycles = 60000;
  env.log_images = 1'b1;
  steps.cal.setup(DRAIN_RESET_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.drv.conv.noise_rms = 0.5;
  env.drv.conv.osc.jitter_rms = 2.0;
  steps.collide.set_ctrl(1'b0, MODE_16WAY, 1'b0);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  steps.small_ovr();
  steps.collide.note();
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_MODE_DONE);

  // FIRST RELEASE FROM POWER-UP
  env.release_core("core release from power-up");
  release_clock = env.vif.cycle;
  steps.read_after_release(release_clock, 1'b0, "release from power-up");
  steps.check_irq_span(release_clock, release_clock + DONE_RESET_WATCH, 0,
                       "release from power-up");
  env.wait_swaps_seen(2000);
  env.vif.wait_cycles(200);

  // RESETS AROUND C + 129
  for (int offset = DONE_RESET_FIRST; offset <= DONE_RESET_LAST; offset++) begin
    steps.reset_near_done(MODE_8WAY, offset, $sformatf("16 to 8, rst_ni falling in C + %0d",
                                                       offset));
    steps.reset_near_done(MODE_16WAY, offset, $sformatf("8 to 16, rst_ni falling in C + %0d",
                                                        offset));
  end
endtask
