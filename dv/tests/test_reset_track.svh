// RESETS IN TRACK
// A register file reset in 8-way mode may reach the core only through the commit of its reset
// values, which drains to 16-way mode at the next guard.
localparam int RESET_TRACK_DEPTH = 12;
localparam int RESET_TRACK_MID = GUARD_CLOCKS + 1500;  // offset of each reset in its batch
// errors small enough that the loop reaches track within a few updates
localparam real RESET_TRACK_GAIN = 0.0005;
localparam real RESET_TRACK_SKEW = 0.0002;

class tic_reset_track_steps;

  tic_env env;
  tic_mode_switch_steps steps;
  string name;
  mode_e mode;

  function new(tic_env env, string name, mode_e mode);
    this.env = env;
    this.name = name;
    this.mode = mode;
    steps = new(env, name);
  endfunction

  // The qualified counts of the output watch restart with the epochs of a core reset.
  function void forget_epochs();
    steps.beats_of_epoch.delete();
    steps.qualified_of_epoch.delete();
  endfunction

  function void expect_state(cal_state_e expected, string what);
    tb_check(env.sb.state() == expected, $sformatf(
             "%s: %s, model in %s, the specification gives %s",
             name,
             what,
             env.sb.state().name(),
             expected.name()
             ));
  endfunction

  task automatic check_status(mode_e applied, cal_state_e state, string what);
    logic [31:0] status;
    env.apb.read(ADDR_STATUS, status);
    tb_check(status[1:0] == 2'(state) && status[2] == applied, $sformatf(
             "%s: %s, STATUS state %0d mode %0d, expected state %0d mode %0d",
             name,
             what,
             status[1:0],
             status[2],
             state,
             applied
             ));
    steps.cal.check_state(what);
  endtask

  // markers in the batch before the reset, placed so that the reset cuts neither
  task automatic mark_before(mode_e applied, output int unsigned marker);
    steps.cal.wait_offset(RESET_TRACK_MID - LATENCY - 200);
    marker = env.vif.cycle + 40;
    steps.mark(marker, applied);
    steps.cal.wait_offset(RESET_TRACK_MID);
    steps.measure_latency(marker, applied, "before the reset");
  endtask

  // CORE RESET
  task automatic core_reset();
    int unsigned marker;
    int unsigned release_clock;
    logic [31:0] status;
    mark_before(mode, marker);

    env.core_reset_pulse(6, "core reset in track");
    release_clock = env.vif.cycle;
    forget_epochs();
    env.apb.read_check(ADDR_CTRL, env.image[ADDR_CTRL], '1,
                       "CTRL in the first clock after release");
    tb_check(env.apb.last_end_cycle == release_clock + 2, $sformatf(
             "%s: the access after the core reset ended in clock %0d, release in %0d",
             name,
             env.apb.last_end_cycle,
             release_clock
             ));
    marker = release_clock + 2 * LATENCY;
    steps.mark(marker, mode);
    env.wait_swaps_seen(2000);
    while (env.vif.cycle < marker + LATENCY + 40) env.vif.wait_cycles(1);
    steps.measure_latency(marker, mode, "after the core reset");
    expect_state(CAL_ACQUIRE, "after the core reset");
    check_status(mode, CAL_ACQUIRE, "after the core reset");
    steps.cal.check_store("after the core reset");
    steps.reach_track("after the core reset", 1);
  endtask

  // REGISTER FILE RESET
  // The reset values enable calibration in 16-way mode at depth 2^14. BATCH is written back at
  // once, before the commit point, so the next batch keeps the short depth.
  task automatic apb_reset();
    int unsigned marker;
    int unsigned release_clock;
    int unsigned start;
    cal_state_e  state_before = env.sb.state();
    mark_before(mode, marker);

    env.apb_reset_pulse(6);
    release_clock = env.vif.cycle;
    env.apb.read_check(ADDR_CTRL, 32'h1, '1, "CTRL in the first clock after release");
    // The register file leaves reset three clocks after the pin, and only then may the transfer
    // take its setup and complete.
    tb_check(
        env.apb.last_end_cycle >= release_clock + 4 && env.apb.last_end_cycle <= release_clock + 8,
        $sformatf(
        "%s: the access after the register reset ended in clock %0d, release in %0d",
        name,
        env.apb.last_end_cycle,
        release_clock
        ));
    $display("%s: access after the register reset ended %0d clocks after the release", name,
             env.apb.last_end_cycle - release_clock);
    env.write_reg(ADDR_BATCH, RESET_TRACK_DEPTH);
    start = env.vif.cycle;

    if (mode == MODE_8WAY) begin
      // the core keeps 8-way mode up to the commit point, then drains to 16-way mode
      int unsigned guard = env.sb.next_guard(env.vif.cycle);
      int unsigned mark_old = guard - 24;
      int unsigned mark_new = guard + MODE_DRAIN_CLOCKS + 48;
      steps.mark(mark_old, MODE_8WAY);
      steps.mark(mark_new, MODE_16WAY);
      while (env.sb.seg_open) begin
        env.vif.wait_cycles(1);
        if (env.vif.cycle - start > 4 * env.sb.batch_period) begin
          tb_fail($sformatf("%s: no drain after the register reset", name));
          return;
        end
      end
      env.drv.scramble_odd = 1'b0;
      for (int m = 1; m < NUM_CHANNELS; m += 2) env.drv.conv.set_channel(m, 0.0, 0.0, 0.0);
      env.wait_swaps_seen(4 * env.sb.batch_period);
      while (env.vif.cycle < mark_new + LATENCY + 40) env.vif.wait_cycles(1);
      tb_check(steps.previous_last == guard + INGEST_LATENCY + LATENCY, $sformatf(
               "%s: last 8-way beat in cycle %0d, expected %0d for the commit point of guard %0d",
               name,
               steps.previous_last,
               guard + INGEST_LATENCY + LATENCY,
               guard
               ));
      tb_check(
          env.sb.last_gap_length >= MODE_DRAIN_CLOCKS &&
                   env.sb.last_gap_length <= MODE_DRAIN_CLOCKS + 4,
          $sformatf("%s: tvalid low for %0d clocks in the drain", name, env.sb.last_gap_length));
      steps.measure_latency(mark_old, MODE_8WAY, "8-way, before the drain of the register reset");
      steps.measure_latency(mark_new, MODE_16WAY, "16-way, after the drain of the register reset");
      env.apb.read_check(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE, 32'h1 << IRQ_MODE_DONE,
                         "MODE_DONE after the drain of the register reset");
      expect_state(CAL_ACQUIRE, "after the register reset");
      check_status(MODE_16WAY, CAL_ACQUIRE, "after the register reset");
      steps.reach_track("16-way after the register reset", steps.segment_epoch);
    end else begin
      // the same mode and calibration still enabled, so the state is kept
      env.wait_swaps_seen(2 * env.sb.batch_period);
      marker = env.vif.cycle + 100;
      steps.mark(marker, MODE_16WAY);
      while (env.vif.cycle < marker + LATENCY + 40) env.vif.wait_cycles(1);
      steps.measure_latency(marker, MODE_16WAY, "after the register reset");
      expect_state(state_before, "after the register reset");
      check_status(MODE_16WAY, state_before, "after the register reset");
      steps.cal.wait_updates(1);
      expect_state(CAL_TRACK, "update after the register reset");
    end
    steps.cal.check_store("after the register reset");
  endtask

endclass

task automatic test_reset_track(tic_env env, string name, mode_e mode);
  tic_reset_track_steps steps = new(env, name, mode);
  tic_src_tone tone;

  tb_watchdog_cycles = 500000;
  tone = new(
      REF_AMPLITUDE,
      tic_src_tone::coherent_freq(
          SWITCH_TONE_BIN, WINDOW_POINTS
      ),
      env.drv.conv.generator().uniform_range(
          0.0, 2.0 * PI
      )
  );
  env.drv.conv.randomize_errors(RESET_TRACK_GAIN, 0.0, RESET_TRACK_SKEW);
  env.drv.kind = tic_adc_driver::SRC_MODEL;
  env.drv.set_source(tone);
  env.start();
  env.write_reg(ADDR_BATCH, RESET_TRACK_DEPTH);
  fork
    steps.steps.watch();
  join_none
  env.release_core("core release, 16-way calibration");
  env.wait_swaps_seen(2000);
  steps.steps.reach_track("16-way from reset", 1);
  if (mode == MODE_8WAY) begin
    steps.steps.switch_mode(MODE_8WAY, "16 to 8");
    steps.steps.reach_track("8-way", steps.steps.segment_epoch);
  end
  steps.steps.cal.wait_updates(1);

  // EACH RESET ALONE IN TRACK
  steps.core_reset();
  steps.steps.cal.wait_updates(1);
  steps.apb_reset();

  // STATUS, COUNTERS AND INTERRUPTS OVER ONE MORE UPDATE
  // The core reset restarted the epoch and the register file reset cleared the counters, so
  // they are compared as steps between two checkpoints.
  env.cal_checkpoint("after the resets");
  steps.steps.cal.wait_updates(1);
  env.cal_checkpoint($sformatf("%s end", name));
  steps.steps.cal.check_store($sformatf("%s end", name));
endtask
