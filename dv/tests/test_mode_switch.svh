// MODE SWITCH WHILE TRACKING
// The loop runs from reset in 16-way mode to track, switches to 8-way mode and back, and every
// swap is compared with the scoreboard's model. After each switch the loop must pass acquire
// again with two converged updates before a beat is qualified, the interleaving spurs of a
// 16K-point window must fall below the limit once it tracks, and the latency is measured on
// the data around each drain. The odd channels get new errors while they are ignored, so the
// return to 16-way mode has channels that the 8-way loop never calibrated.
localparam int SWITCH_DEPTH = 12;
localparam int SWITCH_TONE_BIN = 2457;  // 16-way window, 4914 in the 8-way window
localparam int SWITCH_UPDATES_IN_TRACK = 2;  // before the spur window
localparam int SWITCH_MAX_UPDATES = 16;  // to reach track in one mode
localparam int SWITCH_LATENCY_REACH = 8;  // latencies tried either side of the specification's
localparam real SWITCH_ODD_SKEW_8WAY = 0.4;  // Ts, far outside the estimator's window
localparam real SWITCH_ODD_GAIN = 0.015;  // new errors of the odd channels for the return
localparam real SWITCH_ODD_OFFSET = 0.005;
localparam real SWITCH_ODD_SKEW = 0.06;

class tic_mode_switch_steps;

  tic_env env;
  tic_cal_steps cal;
  string name;

  // OUTPUT WATCH
  int unsigned beats_of_epoch[int];
  int unsigned qualified_of_epoch[int];
  bit have_valid;
  int unsigned last_valid;
  int unsigned segment_start;  // output cycle of the first beat of the present run
  int segment_epoch;
  int unsigned previous_last;  // last beat before the present run

  function new(tic_env env, string name);
    this.env = env;
    this.name = name;
    cal = new(env);
  endfunction

  // Counts beats and qualified beats per epoch, and notes where each run of beats starts. A run
  // ends when a beat slot of 8-way mode (two clocks) passes without a beat.
  task automatic watch();
    forever begin
      env.vif.drive_point();
      env.vif.sample_point();
      if (env.vif.tvalid === 1'b1) begin
        int epoch = int'(env.vif.tuser[23:16]);
        int unsigned now = env.vif.cycle;
        if (!have_valid || now - last_valid > 2) begin
          previous_last = have_valid ? last_valid : 0;
          segment_start = now;
          segment_epoch = epoch;
        end
        beats_of_epoch[epoch] = beats_of_epoch.exists(epoch) ? beats_of_epoch[epoch] + 1 : 1;
        if (!qualified_of_epoch.exists(epoch)) qualified_of_epoch[epoch] = 0;
        if (env.vif.tuser[15:0] != '0) qualified_of_epoch[epoch]++;
        have_valid = 1'b1;
        last_valid = now;
      end
    end
  endtask

  // LATENCY
  // One input slot is forced to mid-scale on every channel, which leaves a beat of zeros in a
  // tone, and the output beats around it are compared with the converted inputs at each latency
  // in reach. The corrections move a sample by a few percent of full scale, a misplaced marker
  // by the whole tone, so the latency is where the error is smallest by far. The tone alone
  // would not do, because it repeats after a few clocks.
  function void mark(int unsigned at, mode_e mode);
    env.drv.code_at[at] = {NUM_CHANNELS{CODE_W'(CODE_MID)}};
    if (mode == MODE_8WAY) env.drv.code_at[at+1] = {NUM_CHANNELS{CODE_W'(CODE_MID)}};
  endfunction

  function void measure_latency(int unsigned marker, mode_e mode, string what);
    bit eight_way = (mode == MODE_8WAY);
    int step = eight_way ? 2 : 1;
    int unsigned first = marker + LATENCY - 8 * step;
    int unsigned last = marker + LATENCY + 8 * step + 1;
    real error[int];
    int best = -1;
    int second = -1;
    int beats = 0;
    for (int latency = LATENCY - SWITCH_LATENCY_REACH; latency <= LATENCY + SWITCH_LATENCY_REACH;
         latency++) begin
      real sum = 0.0;
      int count = 0;
      for (int unsigned t = first; t <= last; t++) begin
        if (!env.mon.tvalid_at.exists(t) || !env.mon.tvalid_at[t]) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int channel = eight_way ? 2 * (lane % 8) : lane;
          int unsigned at = (eight_way && lane < 8) ? t - latency - 1 : t - latency;
          real x, y;
          if (!env.mon.code_at.exists(at)) begin
            tb_fail($sformatf("%s: %s, input of cycle %0d no longer kept", name, what, at));
            return;
          end
          x = real'((int'(env.mon.code_at[at][channel*CODE_W+:CODE_W]) - CODE_MID) * 16);
          y = real'($signed(env.mon.tdata_at[t][lane*SAMPLE_W+:SAMPLE_W]));
          sum += (y - x) * (y - x);
        end
        count++;
      end
      error[latency] = sum;
      beats = count;
    end
    foreach (error[latency]) begin
      if (best < 0 || error[latency] < error[best]) begin
        second = best;
        best   = latency;
      end else if (second < 0 || error[latency] < error[second]) second = latency;
    end
    tb_check(beats >= 8, $sformatf(
             "%s: %s, only %0d beats around the marker to measure the latency on", name, what, beats
             ));
    tb_check(best == LATENCY, $sformatf(
             "%s: %s, latency measured as %0d clocks, expected %0d", name, what, best, LATENCY));
    tb_check(error[best] * 20.0 < error[second], $sformatf(
             "%s: %s, latency %0d is not clearly better than %0d (%0.3g against %0.3g)",
             name,
             what,
             best,
             second,
             error[best],
             error[second]
             ));
    $display("%s: %s, latency %0d clocks on %0d beats, next best %0d at %0.0f times the error",
             name, what, best, beats, second, error[second] / (error[best] + 1.0));
  endfunction

  // SPUR WINDOW
  // 1,024 consecutive beats of one epoch from the next beat on, 16,384 samples in stream order.
  task automatic spur_window(mode_e mode, string label);
    int channels = (mode == MODE_8WAY) ? NUM_CHANNELS / 2 : NUM_CHANNELS;
    int step = NUM_CHANNELS / channels;
    int bin = SWITCH_TONE_BIN * step;
    int beats = WINDOW_POINTS / NUM_LANES;
    string dir = "build/out";
    string path, report;
    int unsigned first;
    int epoch;
    int fd;
    real figures[string];

    void'($value$plusargs("OUT=%s", dir));
    void'($system({"mkdir -p ", dir}));
    path   = $sformatf("%s/%s_%0d_%s.window", dir, name, test_seed(), label);
    report = $sformatf("%s/%s_%0d_%s.spur", dir, name, test_seed(), label);

    // the first beat among the clocks that the monitor has already recorded
    env.vif.wait_cycles(8);
    first = env.vif.cycle - 6;
    while (env.mon.tvalid_at.exists(first) && !env.mon.tvalid_at[first]) first++;
    if (!env.mon.tvalid_at.exists(first)) begin
      tb_fail($sformatf("%s: %s, no beat to start the window", name, label));
      return;
    end
    env.vif.wait_cycles(first + beats * step - env.vif.cycle + 2);
    epoch = int'(env.mon.tuser_at[first][23:16]);

    fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_fail($sformatf("%s: cannot write %s", name, path));
      return;
    end
    $fwrite(fd, "# points %0d\n# channels %0d\n# bin %0d\n", WINDOW_POINTS, channels, bin);
    for (int k = 0; k < beats; k++) begin
      int unsigned t = first + k * step;
      if (!env.mon.tvalid_at[t] || int'(env.mon.tuser_at[t][23:16]) != epoch) begin
        tb_fail($sformatf(
                "%s: %s window beat %0d in cycle %0d is missing or not of epoch %0d",
                name,
                label,
                k,
                t,
                epoch
                ));
        $fclose(fd);
        return;
      end
      for (int lane = 0; lane < NUM_LANES; lane++)
        $fwrite(fd, "%0d\n", int'($signed(env.mon.tdata_at[t][lane*SAMPLE_W+:SAMPLE_W])));
    end
    $fclose(fd);

    tb_check(run_tool($sformatf(
             "python3 scripts/spur_fft.py --limit %0.2f --report %s %s", SPUR_LIMIT_DBC, report, path
             )) == 0, $sformatf(
             "%s: %s, interleaving spur at or above %0.1f dBc", name, label, SPUR_LIMIT_DBC));
    if (!read_figures(report, '{"worst_dbc", "sndr_db"}, figures))
      tb_fail($sformatf("%s: %s, no figures in %s", name, label, report));
    else
      $display("%s: %s, epoch %0d, worst spur %0.1f dBc, SNDR %0.2f dB", name, label, epoch,
               figures["worst_dbc"], figures["sndr_db"]);
  endtask

  // TRACKING
  // Waits for the model to reach track from acquire and checks that no beat was qualified
  // before the bank of the update that entered track. The count starts with the epoch of the
  // commit that restarted the loop, and each update adds one swap.
  task automatic reach_track(string what, int start_epoch);
    int first_record = env.sb.update_log.size();
    int updates = 0;
    int track_epoch;
    cal_record_t record;

    tb_check(env.sb.state() == CAL_ACQUIRE, $sformatf(
             "%s: %s, model in %s at the start", name, what, env.sb.state().name()));
    while (env.sb.state() != CAL_TRACK && updates < SWITCH_MAX_UPDATES) begin
      cal.wait_updates(1);
      updates++;
      record = cal.last();
      tb_check(!record.update.rejected && record.skew.slips == 0, $sformatf(
               "%s: %s, update %0d rejected or slipped in the model, stimulus is wrong",
               name,
               what,
               updates
               ));
    end
    tb_check(env.sb.state() == CAL_TRACK, $sformatf(
             "%s: %s, no track after %0d updates", name, what, updates));
    tb_check(updates >= 2, $sformatf(
             "%s: %s, track after %0d update, two converged updates are needed", name, what,
             updates));
    if (updates >= 2)
      tb_check(
          env.sb.update_log[first_record+updates-1].update.converged &&
              env.sb.update_log[first_record+updates-2].update.converged,
          $sformatf("%s: %s, model entered track without two converged updates", name, what));
    $display("%s: %s, track after %0d updates", name, what, updates);

    // QUALIFIED FLAG
    track_epoch = (start_epoch + updates) % 256;
    cal.wait_updates(1);
    for (int k = 0; k < updates; k++) begin
      int epoch = (start_epoch + k) % 256;
      tb_check(beats_of_epoch.exists(epoch) && beats_of_epoch[epoch] > 0, $sformatf(
               "%s: %s, no beat of epoch %0d", name, what, epoch));
      if (beats_of_epoch.exists(epoch))
        tb_check(qualified_of_epoch[epoch] == 0, $sformatf(
                 "%s: %s, %0d of %0d beats of epoch %0d qualified before track",
                 name,
                 what,
                 qualified_of_epoch[epoch],
                 beats_of_epoch[epoch],
                 epoch
                 ));
    end
    tb_check(qualified_of_epoch.exists(track_epoch) && qualified_of_epoch[track_epoch] > 0,
             $sformatf("%s: %s, no qualified beat in track, epoch %0d", name, what, track_epoch));
  endtask

  // Converged updates in track, then the spur window.
  task automatic settle_and_measure(mode_e mode, string label);
    cal.wait_updates(SWITCH_UPDATES_IN_TRACK - 1);
    spur_window(mode, label);
  endtask

  // SWITCH
  // Commits the new mode while calibrating and checks the drain, MODE_DONE and the latency on
  // both sides of the gap. The commit point is the next guard start. The marker before it lies
  // in the batch whose update the mode change drops, the one after it in the first guard of the
  // new mode, so neither reaches an update. The odd channels change once the drain has begun.
  task automatic switch_mode(mode_e mode, string what);
    mode_e old_mode = (mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY;
    int unsigned start = env.vif.cycle;
    int unsigned guard;
    int unsigned mark_old;
    int unsigned mark_new;
    logic [31:0] value;
    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_MODE_DONE);
    env.set_ctrl(1'b1, mode);
    env.commit(what);
    guard = env.sb.next_guard(env.vif.cycle);
    mark_old = guard - 24;
    mark_new = guard + MODE_DRAIN_CLOCKS + 48;
    mark(mark_old, old_mode);
    mark(mark_new, mode);

    // DRAIN
    while (env.sb.seg_open) begin
      env.vif.wait_cycles(1);
      if (env.vif.cycle - start > 4 * env.sb.batch_period) begin
        tb_fail($sformatf("%s: %s, no drain", name, what));
        return;
      end
    end
    change_odd_channels(mode);
    env.wait_swaps_seen(4 * env.sb.batch_period);
    while (env.vif.cycle < mark_new + LATENCY + 40) env.vif.wait_cycles(1);

    $display("%s: %s, gap of %0d clocks, first beat in cycle %0d with epoch %0d", name, what,
             env.sb.last_gap_length, segment_start, segment_epoch);
    // The commit point C is the clock in which the first guard beat leaves the framer. In 16-way
    // mode the input of C is the last one kept, and in 8-way mode C is the first clock of a pair,
    // which the drain drops. Both give the last old beat at the guard plus INGEST_LATENCY and
    // LATENCY.
    tb_check(previous_last == guard + INGEST_LATENCY + LATENCY, $sformatf(
             "%s: %s, last beat before the drain in cycle %0d, expected %0d for the guard of input cycle %0d",
             name,
             what,
             previous_last,
             guard + INGEST_LATENCY + LATENCY,
             guard
             ));
    // tvalid is low from C + 54 to C + 182 after 16-way mode, and from C + 53 to C + 181 after a
    // pair cut at C
    tb_check(env.sb.last_gap_length == MODE_DRAIN_CLOCKS + 1, $sformatf(
             "%s: %s, tvalid low for %0d clocks, expected %0d", name, what,
             env.sb.last_gap_length, MODE_DRAIN_CLOCKS + 1));
    tb_check(mark_new + LATENCY > segment_start + 16, $sformatf(
             "%s: %s, the marker after the drain came too early", name, what));
    env.apb.read(ADDR_IRQ_STATUS, value);
    tb_check(value[IRQ_MODE_DONE], $sformatf("%s: %s, MODE_DONE not set", name, what));
    env.apb.read_check(ADDR_STATUS, 32'(mode) << 2, 32'h4, "STATUS applied mode");

    measure_latency(mark_old, old_mode, {what, ", before the drain"});
    measure_latency(mark_new, mode, {what, ", after the drain"});
  endtask

  // The odd channels are ignored in 8-way mode, so they get skews that would slip and random
  // codes. For the return they get new errors that the loop has never seen.
  function void change_odd_channels(mode_e mode);
    tic_rng rng = env.drv.conv.generator();
    env.drv.scramble_odd = (mode == MODE_8WAY);
    for (int m = 1; m < NUM_CHANNELS; m += 2)
      if (mode == MODE_8WAY)
        env.drv.conv.channel[m].skew = (m % 4 == 1) ? SWITCH_ODD_SKEW_8WAY : -SWITCH_ODD_SKEW_8WAY;
      else
        env.drv.conv.set_channel(m, rng.uniform_range(-SWITCH_ODD_GAIN, SWITCH_ODD_GAIN),
                                 rng.uniform_range(-SWITCH_ODD_OFFSET, SWITCH_ODD_OFFSET),
                                 rng.uniform_range(-SWITCH_ODD_SKEW, SWITCH_ODD_SKEW));
  endfunction

endclass

task automatic test_mode_switch(tic_env env);
  tic_mode_switch_steps steps = new(env, "mode_switch");
  tic_src_tone tone;
  store_t before_8way;
  store_t after_16way;
  int first_record;
  bit odd_moved;
  bit odd_unconverged;
  logic [31:0] slips;

  tb_watchdog_cycles = 420000;
  tone = new(REF_AMPLITUDE, tic_src_tone::coherent_freq(SWITCH_TONE_BIN, WINDOW_POINTS),
             env.drv.conv.generator().uniform_range(0.0, 2.0 * PI));
  env.drv.conv.use_reference_setup();
  void'(env.drv.conv.draw_mismatch("random"));
  env.drv.kind = tic_adc_driver::SRC_MODEL;
  env.drv.set_source(tone);
  env.start();
  env.write_reg(ADDR_BATCH, SWITCH_DEPTH);
  fork
    steps.watch();
  join_none
  env.release_core("core release, 16-way calibration");
  env.wait_swaps_seen(2000);

  // 16-WAY FROM RESET
  steps.reach_track("16-way from reset", 1);
  steps.settle_and_measure(MODE_16WAY, "16way_reset");
  before_8way = env.sb.model_store();

  // TO 8-WAY WHILE TRACKING
  steps.switch_mode(MODE_8WAY, "16 to 8 while tracking");
  steps.reach_track("8-way", steps.segment_epoch);
  steps.settle_and_measure(MODE_8WAY, "8way");
  steps.cal.check_store("8-way in track");
  for (int m = 1; m < NUM_CHANNELS; m += 2)
    tb_check(env.sb.model_store()[m] == before_8way[m], $sformatf(
             "mode_switch: model changed odd channel %0d in 8-way mode", m));

  // BACK TO 16-WAY
  first_record = env.sb.update_log.size();
  steps.switch_mode(MODE_16WAY, "8 to 16 while tracking");
  steps.reach_track("16-way after 8-way", steps.segment_epoch);
  steps.settle_and_measure(MODE_16WAY, "16way_return");
  after_16way = env.sb.model_store();
  odd_moved = 1'b0;
  for (int m = 1; m < NUM_CHANNELS; m += 2)
    if (after_16way[m].gain != before_8way[m].gain) odd_moved = 1'b1;
  odd_unconverged = 1'b0;
  for (int k = first_record; k < env.sb.update_log.size(); k++)
    if (!env.sb.update_log[k].update.converged) odd_unconverged = 1'b1;
  tb_check(odd_moved && odd_unconverged,
           "mode_switch: the odd channels needed no calibration after the return, stimulus is wrong");

  // NO SLIPS, COUNTERS AND STATUS
  env.read_counter(CNT_SLIP, slips);
  tb_check(slips == 0, $sformatf("mode_switch: CNT_SLIP %0d", slips));
  tb_check(env.sb.events[tic_scoreboard::EV_SLIP].size() == 0, "mode_switch: model counted a slip");
  steps.cal.check_store("end");
  steps.cal.check_final("mode switch end");
endtask
