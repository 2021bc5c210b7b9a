// WEAK TONE AT K FS/16 UNDER A TRACK LIMIT WRITTEN IN TRACK
// A tone of 1 to 2 % of full scale at exactly k fs/16 is constant on every channel, and the sky
// keeps the tone test passing, so only the offset track limit keeps it out of the offsets. The
// limit must also hold in the hold that its own reject causes, so every batch with the tone is
// rejected in its offset part and the state stays in hold until the tone is gone.
localparam int SPREAD_CONV = 400;
localparam logic [31:0] SPREAD_TONE_SETTING = 32'h0000_0401;  // F = 1, S = 4
localparam logic [31:0] SPREAD_SETTING = 32'h3000_0000;  // OFFSET_TRACK 48, 3 LSB
localparam int SPREAD_UPDATES_MAX = 30;  // from the enabling commit to track
localparam int SPREAD_SETTLE_UPDATES = 5;
localparam int SPREAD_REFERENCE_BANKS = 4;
localparam int SPREAD_TONE_PERIODS = 8;
localparam real SPREAD_TONE_MIN = 0.01;  // of full scale
localparam real SPREAD_TONE_MAX = 0.02;

class tic_interf_spread_run extends tic_interf_run;

  bit rollback_auto;
  mode_e mode;
  real level;  // of the tone, of full scale
  tic_cal_steps cal;

  // TIMES, input clocks
  int unsigned tone_first;  // a guard start
  int unsigned tone_end;  // first clock without the tone, a guard start

  // FIGURES
  int offset_bound;  // 1/16 LSB
  int offset_moved;
  int moved_channel;
  int hold_misses;
  int unsigned store_checks_before;

  function new(tic_env env, string name, int channels, bit rollback_auto);
    super.new(env, name, INTERF_TONE, 0, channels);
    multiple = 1 + int'(seed % ((channels == NUM_CHANNELS) ? 7 : 3));
    this.rollback_auto = rollback_auto;
    mode = (channels == NUM_CHANNELS) ? MODE_16WAY : MODE_8WAY;
    cal = new(env);
  endfunction

  // SETUP
  // The core leaves reset with calibration off, then the host writes the settings and enables
  // calibration with one commit.
  task automatic start_spread();
    tb_watchdog_cycles = 400000;
    setup_sources();
    level = env.drv.conv.generator().uniform_range(SPREAD_TONE_MIN, SPREAD_TONE_MAX);
    tone.amplitude = level;
    interferer.ramp = 0.0;
    $display("%s: %0d-way, ROLLBACK_AUTO %0d, tone of %0.4f of full scale at %0d fs/16", name,
             channels, rollback_auto, level, multiple);

    env.start();
    env.set_ctrl(1'b0, mode);
    if (mode == MODE_8WAY) env.drv.scramble_odd = 1'b1;
    start_loop();
    env.wait_swaps_seen(1000);
    env.write_reg(ADDR_BATCH, 32'(INTERF_DEPTH_LOG2));
    env.write_reg(ADDR_CONV, 32'(SPREAD_CONV));
    env.write_reg(ADDR_QUAL_TONE, SPREAD_TONE_SETTING);
    env.set_ctrl(1'b1, mode, rollback_auto);
    env.commit("calibration on");
  endtask

  // CONVERGED STATE
  // Track and five more updates, then QUAL_SPREAD. The banks of the last four updates before
  // the tone give the converged level, the highest single-window figure among them, because
  // the recovered bank is measured in one window as well.
  task automatic settle();
    cal_record_t record;
    real worst;
    int epoch;
    for (int n = 0; n < SPREAD_UPDATES_MAX && env.sb.state() != CAL_TRACK; n++) cal.wait_updates(1);
    tb_check(env.sb.state() == CAL_TRACK, $sformatf(
             "%s: model not in track after %0d updates, stimulus is wrong", name, SPREAD_UPDATES_MAX));
    cal.check_state("track reached");
    cal.wait_updates(SPREAD_SETTLE_UPDATES);
    env.write_reg(ADDR_QUAL_SPREAD, SPREAD_SETTING);

    converged_windows = "";
    reference_worst = -200.0;
    for (int k = 0; k < SPREAD_REFERENCE_BANKS; k++) begin
      if (k > 0) cal.wait_updates(1);
      record = cal.last();
      if (k == 2) check_latched(record);
      if (k >= 2)
        tb_check(record.qual_rejected == 3'b000, $sformatf(
                 "%s: model rejects %b before the tone, stimulus is wrong", name,
                 record.qual_rejected));
      window_after(record.guard + GUARD_CLOCKS, $sformatf("converged%0d", k + 1), SPUR_LIMIT_DBC,
                   worst, epoch, converged_windows);
      if (worst > reference_worst) reference_worst = worst;
    end
    $display("%s: converged, worst spur %0.1f dBc in the worst of %0d windows", name,
             reference_worst, SPREAD_REFERENCE_BANKS);
  endtask

  // The batch after the write has taken the new limit with its guard, and the state is track.
  task automatic check_latched(cal_record_t record);
    logic [31:0] value;
    cal_state_e state;
    env.apb.read(ADDR_QUAL_SPREAD, value);
    tb_check(value == SPREAD_SETTING, $sformatf("%s: QUAL_SPREAD reads 0x%08h", name, value));
    tb_check(int'(record.qual.spread_offset_track) == int'(SPREAD_SETTING[31:24]) &&
             record.track_limit, $sformatf(
             "%s: model batch %0d has OFFSET_TRACK %0d, track limit %0d, two batches after the write",
             name, record.batch, record.qual.spread_offset_track, record.track_limit));
    read_state(state);
    tb_check(state == CAL_TRACK, $sformatf(
             "%s: state %s once QUAL_SPREAD is latched, expected track", name, state.name()));
    cal.check_state("QUAL_SPREAD latched");
  endtask

  // TONE
  // From a guard start for eight whole batch periods. Without ROLLBACK_AUTO every offset part is
  // rejected and no offset may move. With it each reject restores last-good, which takes back
  // the last update accepted before the tone. That update passed the track limit, so no offset
  // step of it exceeds rnd(OFFSET_TRACK 2^k / 16, k + MU.offset - 4), 24 at MU.offset 1, and
  // that is the bound on every LIVE_OFFSET move while the tone lasts.
  task automatic run_tone();
    cal_record_t record = cal.last();
    int depth = int'(record.cfg.depth_log2);
    offset_bound = int'(tic_ref_cal_pkg::ref_rnd(
        (longint'(record.qual.spread_offset_track) <<< depth) / 16,
        depth + int'(record.cfg.mu_offset) - 4
    ));
    offset_moved = 0;
    moved_channel = 0;
    hold_misses = 0;

    tone_first = env.sb.next_guard(env.vif.cycle + 16);
    if (tone_first == 0) begin
      tb_fail($sformatf("%s: no guard ahead for the tone", name));
      return;
    end
    tone_end = tone_first + SPREAD_TONE_PERIODS * INTERF_PERIOD;
    first_disturbed = tone_first;
    last_disturbed = tone_end;
    interferer.add_window(env.drv.time_of_cycle(tone_first), env.drv.time_of_cycle(tone_end));
    $display("%s: tone from input clock %0d to %0d, offset bound %0d", name, tone_first,
             tone_end - 1, offset_bound);

    // the store after the last update before the tone, which swaps before this accumulation
    env.vif.wait_cycles(tone_first + GUARD_CLOCKS + 64 - env.vif.cycle);
    read_live(store_before);
    store_checks_before = env.sb.store_checks;

    // The first reject swaps in the next guard. From then on every read must see hold, up to
    // the guard whose update is the first without the tone.
    for (int j = 1; j <= SPREAD_TONE_PERIODS; j++) begin
      poll_hold(tone_first + j * INTERF_PERIOD + GUARD_CLOCKS + 64);
      check_offsets();
    end
    cal.check_store("end of the tone");
    poll_hold(tone_end + INTERF_PERIOD - 64);

    $display("%s: largest LIVE_OFFSET move %0d (1/16 LSB) on channel %0d while the tone lasts, bound %0d",
             name, offset_moved, moved_channel, offset_bound);
    tb_check(offset_moved <= offset_bound, $sformatf(
             "%s: LIVE_OFFSET of channel %0d moved by %0d while the tone lasts, bound %0d", name,
             moved_channel, offset_moved, offset_bound));
    tb_check(hold_misses == 0, $sformatf(
             "%s: state not hold in %0d reads while the tone lasts", name, hold_misses));
  endtask

  // STATUS every 512 clocks up to a clock, hold expected from the first reject's swap on
  task automatic poll_hold(int unsigned end_cycle);
    cal_state_e state;
    while (env.vif.cycle < end_cycle) begin
      if (env.vif.cycle >= tone_first + INTERF_PERIOD + GUARD_CLOCKS) begin
        read_state(state);
        if (state != CAL_HOLD) begin
          if (hold_misses == 0)
            $display("%s: state %s in cycle %0d while the tone lasts", name, state.name(),
                     env.vif.cycle);
          hold_misses++;
        end
      end
      if (env.vif.cycle < end_cycle)
        env.vif.wait_cycles((end_cycle - env.vif.cycle < 512) ? end_cycle - env.vif.cycle : 512);
    end
  endtask

  task automatic check_offsets();
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      logic [31:0] value;
      int moved;
      env.apb.read(12'(ADDR_LIVE_OFFSET + 4 * m), value);
      moved = int'(offset_t'(value)) - int'(store_before[m].offset);
      if (moved < 0) moved = -moved;
      if (moved > offset_moved) begin
        offset_moved  = moved;
        moved_channel = m;
      end
    end
  endtask

  // RECOVERY
  // The first update after the tone is accepted and returns the state to track, and its bank
  // meets the spur target within INTERF_DEGRADE_DB of the converged level.
  task automatic recover_track();
    cal_state_e state;
    int unsigned stamp;
    int epoch;
    int window_epoch;
    real worst;
    string paths = "";
    scan_cycle = tone_end + INTERF_PERIOD - 64 + LATENCY;
    next_epoch(2 * INTERF_PERIOD, stamp, epoch, "first update after the tone");
    if (epoch < 0) return;
    read_state(state);
    $display("%s: swap to epoch %0d at input clock %0d, state %s", name, epoch, stamp,
             state.name());
    tb_check(state == CAL_TRACK, $sformatf(
             "%s: state %s after the first update without the tone, expected track", name,
             state.name()));
    cal.check_state("first update after the tone");

    window_after(stamp + 16, "recovered", SPUR_LIMIT_DBC, worst, window_epoch, paths);
    tb_check(window_epoch == epoch, $sformatf(
             "%s: recovered window in epoch %0d, expected %0d", name, window_epoch, epoch));
    $display("%s: worst spur %0.1f dBc in the recovered bank, %0.1f dBc converged", name, worst,
             reference_worst);
    tb_check(worst <= reference_worst + INTERF_DEGRADE_DB, $sformatf(
             "%s: worst spur %0.1f dBc in the recovered bank, more than %0.1f dB above %0.1f dBc",
             name, worst, INTERF_DEGRADE_DB, reference_worst));
  endtask

  // MODEL
  // Every batch with the tone is rejected in its offset part under the track limit, and the first
  // one after it is accepted. The design's stores were compared at every swap.
  function void check_model();
    int tone_batches = 0;
    bit after_seen = 1'b0;
    foreach (env.sb.update_log[i]) begin
      cal_record_t record = env.sb.update_log[i];
      longint total;
      if (record.accum_last < tone_first) continue;
      if (record.accum_first >= tone_end) begin
        if (!after_seen)
          tb_check(record.qual_rejected == 3'b000 && record.state == CAL_TRACK, $sformatf(
                   "%s: model batch %0d after the tone rejects %b, state %s", name, record.batch,
                   record.qual_rejected, record.state.name()));
        after_seen = 1'b1;
        continue;
      end
      if (tone_batches == 0)
        $display("%s: channel means of the first batch with the tone differ by %0d LSB", name,
                 tic_ref_cal_pkg::ref_spread(mode, record.stats.offset, total) >>>
                 int'(record.cfg.depth_log2));
      tone_batches++;
      tb_check(record.qual_rejected[PART_OFFSET] && record.track_limit, $sformatf(
               "%s: model batch %0d with the tone rejects %b, track limit %0d, stimulus is wrong",
               name, record.batch, record.qual_rejected, record.track_limit));
    end
    tb_check(tone_batches == SPREAD_TONE_PERIODS, $sformatf(
             "%s: %0d model batches with the tone, expected %0d", name, tone_batches,
             SPREAD_TONE_PERIODS));
    tb_check(after_seen, $sformatf("%s: model has no update after the tone", name));
    tb_check(env.sb.store_checks > store_checks_before + SPREAD_TONE_PERIODS, $sformatf(
             "%s: %0d swaps compared with the model since the tone began", name,
             env.sb.store_checks - store_checks_before));
    tb_check(env.sb.store_mismatches == 0, $sformatf(
             "%s: %0d swaps differ from the model", name, env.sb.store_mismatches));
  endfunction

  task automatic run_spread();
    start_spread();
    settle();
    run_tone();
    recover_track();
    cal.check_final("end of the run");
    check_model();
  endtask

endclass

task automatic test_interf_spread(tic_env env, string name, int channels, bit rollback_auto);
  tic_interf_spread_run run = new(env, name, channels, rollback_auto);
  run.run_spread();
  env.vif.wait_cycles(200);
endtask
