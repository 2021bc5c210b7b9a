// WEAK TONE AT K FS/16 UNDER A TRACK LIMIT WRITTEN IN TRACK
localparam int SPREAD_CONV = 400;
localparam logic [31:0] SPREAD_TONE_SETTING = 32'h0000_0401;  // F = 1, S = 4
localparam logic [31:0] SPREAD_SETTING = 32'h3000_0000;  // OFFSET_TRACK 48, 3 LSB
localparam int SPREAD_LATCH_UPDATES = 2;  // from the write to the first batch that takes it
localparam int SPREAD_TONE_PERIODS = 8;
localparam real SPREAD_TONE_MIN = 0.01;  // of full scale
localparam real SPREAD_TONE_MAX = 0.02;

// The tone starts and ends inside a batch, so it reaches one batch more than its periods.
localparam int SPREAD_TONE_BATCHES = SPREAD_TONE_PERIODS + 1;

// The batch that holds the last tone clock is rejected at its end and the next one is clean. Its
// update swaps at most 178 clocks after its last beat leaves gocorr.
localparam int SPREAD_RECOVERY_BOUND = INTERF_PERIOD + (1 << DEPTH_LOG2_DEFAULT) + 178 +
    GOCORR_LATENCY + 1;

class tic_interf_spread_run extends tic_interf_run;

  bit rollback_auto;
  real level;  // of the tone, of full scale
  tic_cal_steps cal;

  // TIMES, input clocks
  int unsigned spread_write;
  int unsigned first_guard;  // ends the first batch with the tone
  int unsigned clean_guard;  // starts the first batch without it
  int latched_batch;

  // FIGURES
  store_t store_good;  // last-good that every rollback must restore
  int offset_bound;  // 1/16 LSB
  int offset_moved;
  int moved_channel;
  int rollback_misses;
  int hold_reads;
  int hold_misses;
  int unsigned store_checks_before;
  logic [31:0] counts_before[NUM_COUNTERS];

  function new(tic_env env, string name, mode_e mode, bit rollback_auto);
    super.new(env, name, INTERF_TONE, 0, mode);
    multiple = 1 + int'(seed % ((mode == MODE_8WAY) ? 3 : 7));
    this.rollback_auto = rollback_auto;
    cal = new(env);
  endfunction

  // SETUP
  // Calibration is off through reset, and one commit then enables it with the host's settings.
  task automatic start_spread();
    setup_sources();
    tb_watchdog_cycles = 600000;
    level = env.drv.conv.generator().uniform_range(SPREAD_TONE_MIN, SPREAD_TONE_MAX);
    tone.amplitude = level;
    interferer.ramp = 0.0;
    $display("%s: ROLLBACK_AUTO %0d, tone of %0.4f of full scale", name, rollback_auto, level);

    env.start();
    env.set_ctrl(1'b0, mode);
    if (mode == MODE_8WAY) env.drv.scramble_odd = 1'b1;
    start_loop();
    env.wait_swaps_seen(1000);
    env.write_reg(ADDR_CONV, 32'(SPREAD_CONV));
    env.write_reg(ADDR_QUAL_TONE, SPREAD_TONE_SETTING);
    env.set_ctrl(1'b1, mode, rollback_auto);
    scan_cycle = env.vif.cycle;
    env.commit("calibration on");
  endtask

  // TRACK LIMIT
  // written once the converged banks are measured, the tone from 1,200 clocks after the next swap
  task automatic write_limit();
    cal_record_t record;
    int unsigned stamp;
    int epoch;
    int good_epoch;
    env.write_reg(ADDR_QUAL_SPREAD, SPREAD_SETTING);
    spread_write = env.vif.cycle;
    cal.wait_updates(SPREAD_LATCH_UPDATES);
    record = cal.last();
    latched_batch = record.batch;
    check_latched(record);
    read_good(good_epoch);

    scan_cycle = env.vif.cycle;
    next_epoch(2 * INTERF_PERIOD, stamp, epoch, "update before the tone");
    if (epoch < 0) return;
    tb_check(epoch == (good_epoch + 1) % 256, $sformatf(
             "%s: the update before the tone swaps to epoch %0d, last-good was read in epoch %0d",
             name,
             epoch,
             good_epoch
             ));
    first_disturbed = stamp + INTERF_START_OFFSET;
    last_disturbed  = first_disturbed + SPREAD_TONE_PERIODS * INTERF_PERIOD;
    interferer.add_window(env.drv.time_of_cycle(first_disturbed), env.drv.time_of_cycle(
                          last_disturbed));
    read_live(store_before);
    read_counts(counts_before);
    store_checks_before = env.sb.store_checks;
    $display("%s: tone from input clock %0d to %0d", name, first_disturbed, last_disturbed - 1);
  endtask

  task automatic check_latched(cal_record_t record);
    logic [31:0] value;
    cal_state_e state;
    env.apb.read(ADDR_QUAL_SPREAD, value);
    tb_check(value == SPREAD_SETTING, $sformatf("%s: QUAL_SPREAD reads 0x%08h", name, value));
    tb_check(
        int'(record.qual.spread_offset_track) == int'(SPREAD_SETTING[31:24]) && record.track_limit,
        $sformatf(
        "%s: model batch %0d has OFFSET_TRACK %0d, track limit %0d, two batches after the write",
        name,
        record.batch,
        record.qual.spread_offset_track,
        record.track_limit
        ));
    read_state(state);
    tb_check(state == CAL_TRACK, $sformatf(
             "%s: state %s once QUAL_SPREAD is latched, expected track", name, state.name()));
    cal.check_state("QUAL_SPREAD latched");

    // Without ROLLBACK_AUTO no offset may move. With it each reject restores last-good and takes
    // back the last update before the tone, which passed the track limit.
    offset_bound = rollback_auto ? int'(tic_ref_cal_pkg::ref_rnd(
        (longint'(record.qual.spread_offset_track) <<< int'(record.cfg.depth_log2)) / 16,
        int'(record.cfg.depth_log2) + int'(record.cfg.mu_offset) - 4
    )) : 0;
  endtask

  // LAST-GOOD
  // The store while the batch of the update before the tone accumulates, which becomes
  // last-good when that update swaps. The STATUS reads around it show that no swap split it.
  task automatic read_good(output int epoch);
    logic [31:0] first, last;
    env.apb.read(ADDR_STATUS, first);
    read_live(store_good);
    env.apb.read(ADDR_STATUS, last);
    epoch = int'(last[15:8]);
    tb_check(first[15:8] == last[15:8], $sformatf(
             "%s: epoch %0d moved to %0d while last-good was read", name, first[15:8], last[15:8]));
  endtask

  task automatic read_counts(output logic [31:0] counts[NUM_COUNTERS]);
    for (int i = 0; i < NUM_COUNTERS; i++) env.read_counter(counter_e'(i), counts[i]);
  endtask

  // Each of the nine batches reaches its last beat, none aborts, and each swaps its rejected
  // update, with a rollback in that same swap under ROLLBACK_AUTO.
  task automatic check_counts();
    logic [31:0] counts[NUM_COUNTERS];
    read_counts(counts);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      counter_e counter = counter_e'(i);
      int expected;
      case (counter)
        CNT_BATCH, CNT_REJECT, CNT_SWAP: expected = SPREAD_TONE_BATCHES;
        CNT_ROLLBACK: expected = rollback_auto ? SPREAD_TONE_BATCHES : 0;
        CNT_ABORT_CLIP, CNT_ABORT_IMPULSE, CNT_ABORT_INTERF, CNT_ABORT_INVALID, CNT_ABORT_SLIP,
            CNT_ABORT_TONE, CNT_ABORT_POWER:
        expected = 0;
        default: continue;
      endcase
      tb_check(counts[i] - counts_before[i] == 32'(expected), $sformatf(
               "%s: %s rose by %0d while the tone lasts, expected %0d",
               name,
               counter.name(),
               counts[i] - counts_before[i],
               expected
               ));
    end
  endtask

  // TONE
  task automatic run_tone();
    offset_moved = 0;
    moved_channel = 0;
    rollback_misses = 0;
    hold_reads = 0;
    hold_misses = 0;
    first_guard = env.sb.next_guard(first_disturbed);
    clean_guard = env.sb.next_guard(last_disturbed);
    if (first_guard == 0 || clean_guard == 0) begin
      tb_fail($sformatf("%s: no batch framed around the tone", name));
      return;
    end

    // every batch with the tone swaps its update in the guard after it
    for (int j = 0; j < SPREAD_TONE_BATCHES - 1; j++) begin
      poll_hold(first_guard + j * INTERF_PERIOD + GUARD_CLOCKS + 64);
      check_offsets();
    end
    poll_hold(last_disturbed);
    take_left_epoch();
    measure_left();
    poll_hold(clean_guard + GUARD_CLOCKS + 64);
    check_offsets();
    check_counts();
    cal.check_store("end of the tone");
    poll_hold(clean_guard + INTERF_PERIOD - 64);

    $display(
        "%s: largest LIVE_OFFSET move %0d (1/16 LSB) on channel %0d while the tone lasts, bound %0d",
        name, offset_moved, moved_channel, offset_bound);
    tb_check(offset_moved <= offset_bound, $sformatf(
             "%s: LIVE_OFFSET of channel %0d moved by %0d while the tone lasts, bound %0d",
             name,
             moved_channel,
             offset_moved,
             offset_bound
             ));
    if (rollback_auto)
      tb_check(rollback_misses == 0, $sformatf(
               "%s: store differs from last-good in %0d channel reads after a reject",
               name,
               rollback_misses
               ));
    tb_check(
        hold_reads >= SPREAD_TONE_BATCHES, $sformatf(
        "%s: %0d STATUS reads while the tone lasts, expected at least one a batch", name, hold_reads
        ));
    tb_check(hold_misses == 0, $sformatf(
             "%s: state not hold in %0d reads while the tone lasts", name, hold_misses));
  endtask

  // STATUS every 512 clocks, hold from the guard end after the first batch with the tone
  task automatic poll_hold(int unsigned end_cycle);
    cal_state_e state;
    while (env.vif.cycle < end_cycle) begin
      if (env.vif.cycle >= first_guard + GUARD_CLOCKS) begin
        read_state(state);
        hold_reads++;
        if (state == CAL_HOLD) hold_seen = 1'b1;
        else begin
          if (hold_misses == 0)
            $display(
                "%s: state %s in cycle %0d while the tone lasts", name, state.name(), env.vif.cycle
            );
          hold_misses++;
        end
      end
      if (env.vif.cycle < end_cycle)
        env.vif.wait_cycles((end_cycle - env.vif.cycle < 512) ? end_cycle - env.vif.cycle : 512);
    end
  endtask

  // Every read follows a reject, so under ROLLBACK_AUTO the whole store must be last-good.
  task automatic check_offsets();
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      chan_param_t live;
      logic [31:0] value;
      int moved;
      env.apb.read(12'(ADDR_LIVE_OFFSET + 4 * m), value);
      live.offset = offset_t'(value);
      moved = int'(live.offset) - int'(store_before[m].offset);
      if (moved < 0) moved = -moved;
      if (moved > offset_moved) begin
        offset_moved  = moved;
        moved_channel = m;
      end
      if (!rollback_auto) continue;

      env.apb.read(12'(ADDR_LIVE_GAIN + 4 * m), value);
      live.gain = gain_t'(value);
      env.apb.read(12'(ADDR_LIVE_SKEW + 4 * m), value);
      live.skew = skew_t'(value);
      if (live != store_good[m]) begin
        if (rollback_misses == 0)
          $display(
              "%s: channel %0d reads %0d %0d %0d after a reject, last-good %0d %0d %0d",
              name,
              m,
              live.gain,
              live.offset,
              live.skew,
              store_good[m].gain,
              store_good[m].offset,
              store_good[m].skew
          );
        rollback_misses++;
      end
    end
  endtask

  // BANK LEFT IN FORCE
  // Every batch with the tone swaps an update or a rollback, so the bank left in force is the
  // one on the output at the last disturbed clock.
  task automatic take_left_epoch();
    int unsigned at = last_disturbed + LATENCY;
    while (env.vif.cycle <= at + 1) env.vif.wait_cycles(16);
    if (!env.mon.tvalid_at.exists(at) || !env.mon.tvalid_at[at]) begin
      tb_fail($sformatf("%s: no valid output beat for input clock %0d", name, last_disturbed));
      return;
    end
    epoch_in_force = int'(env.mon.tuser_at[at][23:16]);
    $display("%s: epoch %0d in force at the end of the tone", name, epoch_in_force);
  endtask

  // MODEL
  function void check_model();
    int clean_batches = 0;
    int tone_batches = 0;
    bit after_seen = 1'b0;
    cal_record_t good;
    foreach (env.sb.update_log[i]) begin
      cal_record_t record = env.sb.update_log[i];
      longint total;
      if (record.batch < latched_batch) continue;
      if (record.accum_last < first_disturbed) begin
        tb_check(record.qual_rejected == 3'b000, $sformatf(
                 "%s: model batch %0d rejects %b before the tone, stimulus is wrong",
                 name,
                 record.batch,
                 record.qual_rejected
                 ));
        clean_batches++;
        good = record;
        continue;
      end
      if (record.accum_first > last_disturbed) begin
        if (!after_seen)
          tb_check(record.qual_rejected == 3'b000 && record.state == CAL_TRACK, $sformatf(
                   "%s: model batch %0d after the tone rejects %b, state %s",
                   name,
                   record.batch,
                   record.qual_rejected,
                   record.state.name()
                   ));
        after_seen = 1'b1;
        continue;
      end
      if (tone_batches == 0)
        $display(
            "%s: channel means of the first batch with the tone differ by %0d LSB",
            name,
            tic_ref_cal_pkg::ref_spread(
                mode, record.stats.offset, total
            ) >>> int'(record.cfg.depth_log2)
        );
      tone_batches++;
      tb_check(record.qual_rejected[PART_OFFSET] && record.track_limit, $sformatf(
               "%s: model batch %0d with the tone rejects %b, track limit %0d, stimulus is wrong",
               name,
               record.batch,
               record.qual_rejected,
               record.track_limit
               ));
      tb_check(record.rolled_back == rollback_auto && record.last_good == store_good, $sformatf(
               "%s: model batch %0d with the tone rolls back %0d, last-good kept %0d",
               name,
               record.batch,
               record.rolled_back,
               record.last_good == store_good
               ));
    end

    // last-good is the store read while the batch of the update before the tone ran
    if (clean_batches > 0)
      tb_check(
          good.batch == latched_batch + 1 && !good.update.rejected && good.last_good == store_good,
          $sformatf(
          "%s: model batch %0d before the tone, rejected %0d, last-good equal to the read %0d",
          name,
          good.batch,
          good.update.rejected,
          good.last_good == store_good
          ));
    tb_check(clean_batches > 0, $sformatf(
             "%s: no model batch under the track limit before the tone", name));
    tb_check(
        tone_batches == SPREAD_TONE_BATCHES, $sformatf(
        "%s: %0d model batches with the tone, expected %0d", name, tone_batches, SPREAD_TONE_BATCHES
        ));
    tb_check(after_seen, $sformatf("%s: model has no update after the tone", name));
    tb_check(env.sb.store_checks > store_checks_before + SPREAD_TONE_BATCHES, $sformatf(
             "%s: %0d swaps compared with the model since the tone began",
             name,
             env.sb.store_checks - store_checks_before
             ));
    tb_check(env.sb.store_mismatches == 0, $sformatf(
             "%s: %0d swaps differ from the model", name, env.sb.store_mismatches));
  endfunction

  task automatic run_spread();
    int unsigned stamp;
    int epoch;
    bit ok;
    start_spread();
    reach_track(stamp, epoch, ok);
    if (!ok) return;
    measure_converged(stamp, epoch);
    write_limit();
    if (first_disturbed == 0) return;
    run_tone();
    scan_cycle = env.vif.cycle;
    follow_swaps(SPREAD_RECOVERY_BOUND);
    cal.check_state("first update after the tone");
    check_spurs();
    cal.check_final("end of the run");
    check_model();
  endtask

endclass

task automatic test_interf_spread(tic_env env, string name, mode_e mode, bit rollback_auto);
  tic_interf_spread_run run = new(env, name, mode, rollback_auto);
  run.run_spread();
  env.vif.wait_cycles(200);
endtask
