// INTERFERENCE SCENARIOS
// Everything runs at the default depth, where the spur of a single bank is steady enough to
// hold it to the 3 dB of the requirement.
localparam int INTERF_PERIOD = GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT);
localparam int INTERF_TRACK_UPDATES = 12;  // updates from reset within which track must come
localparam int INTERF_CONVERGED_BANKS = 8;  // banks in track that give the converged state
localparam int INTERF_DISTURB_CLOCKS = INTERF_PERIOD;
localparam int INTERF_START_OFFSET = 1200;  // disturbance start after the swap of a batch's guard
localparam real INTERF_AMPLITUDE = 0.5;  // sky tone and interferer, of full scale
localparam real INTERF_SKY_FRACTION = 0.394;  // of Nyquist, 0.15 of a channel's own rate
localparam real INTERF_DEGRADE_DB = 3.0;

// hold release, guard, batch and update swap after the last disturbed beat leaves gocorr
localparam int RECOVERY_FIXED_CLOCKS = 778 + 178;

// input clocks from the last disturbed clock to the first beat of the recovered bank
localparam int RECOVERY_BOUND = (1 << DEPTH_LOG2_DEFAULT) + RECOVERY_FIXED_CLOCKS +
    GOCORR_LATENCY + 1;

// CLIP BURSTS
// Overdriven to 1.5 of full scale a tone clips in 54 % of its samples, so five bursts of 256
// clocks every 3,360 clocks clip 5 % of the samples of the disturbed stretch.
localparam real CLIP_FACTOR = 3.0;
localparam int CLIP_BURSTS = 5;
localparam int CLIP_BURST_CLOCKS = 256;
localparam int CLIP_PERIOD = 3360;

// The interferer fades in while the sky fades out, so that the switch itself gives no highpass
// above the impulse threshold and the tone test is the first cause.
localparam int TONE_RAMP_CLOCKS = 64;

// IMPULSE TRAIN
localparam real IMPULSE_HEIGHT = 0.45;  // of full scale, alternating sign
localparam real IMPULSE_PERIOD = 997.0;  // samples, so the pulses walk across the channels

// QUAL_* FIELDS
localparam int QUAL_CLIP_LIMIT = 16;
localparam int QUAL_IMPULSE_THRESH = 9830;  // 0.3 of full scale, the sky's |h| reaches 0.23
localparam int QUAL_IMPULSE_LIMIT = 8;
localparam int QUAL_TONE_FRACTION = 1;
localparam int QUAL_TONE_SHIFT = 4;  // highpass power below 1/16 of the broadband power
localparam int QUAL_POWER_FLOOR = 65536;  // 256 LSB rms
localparam int QUAL_SPREAD_GAIN = 64;  // 25 %
localparam int QUAL_SPREAD_OFFSET = 64;  // 1,024 LSB
localparam int QUAL_SPREAD_SKEW = 128;  // 50 %
localparam int QUAL_SPREAD_OFFSET_TRACK = 128;  // 8 LSB

typedef enum {
  INTERF_TONE,
  INTERF_CLIP,
  INTERF_IMPULSE,
  INTERF_OFF,
  INTERF_SLIP
} interf_kind_e;

// The scenario steps are class methods, as in tic_cal_steps, to keep the build short.
class tic_interf_run;

  tic_env env;
  string name;
  int unsigned seed;
  interf_kind_e kind;
  int multiple;  // k of the interferer at k fs/16
  string pattern;
  int tone_bin;

  // MODE
  mode_e mode;
  int channels;  // active channels
  int beat_clocks;  // input clocks per beat
  int window_clocks;

  // SOURCES
  tic_src_tone sky;
  tic_src_burst burst;  // the sky, overdriven in clip bursts
  tic_src_gate sky_gate;  // the sky, switched off
  tic_src_tone tone;
  tic_src_gate interferer;
  tic_src_impulse pulses;
  tic_src_sum mix;

  // TIMES, input clocks
  int unsigned scan_cycle;  // next output cycle to look at for an epoch
  int unsigned first_disturbed;
  int unsigned last_disturbed;  // last clock whose samples or predecessors are disturbed
  int unsigned recovery_stamp;
  int recovery_epoch;
  int epoch_in_force;  // bank that the disturbance finds
  int last_converged_epoch;

  // FIGURES
  real reference_worst;  // worst spur of the converged windows
  real converged_mean;  // worst spur of their mean spectrum, printed only
  real worst_left;
  real worst_recovered;
  int unsigned recovery_clocks;
  bit hold_seen;
  store_t store_before;

  function new(tic_env env, string name, interf_kind_e kind, int multiple = 0,
               mode_e mode = MODE_16WAY);
    this.env = env;
    this.name = name;
    this.kind = kind;
    this.multiple = multiple;
    this.mode = mode;
    channels = (mode == MODE_8WAY) ? NUM_CHANNELS / 2 : NUM_CHANNELS;
    beat_clocks = NUM_CHANNELS / channels;
    window_clocks = WINDOW_POINTS / channels;
    seed = test_seed();
    pattern = converge_pattern(int'(seed % CONVERGE_PATTERNS));
  endfunction

  // SETUP
  task automatic setup();
    setup_sources();
    env.start();
    write_qual();
    if (mode == MODE_8WAY) begin
      env.set_ctrl(1'b1, MODE_8WAY);
      env.drv.scramble_odd = 1'b1;
    end
  endtask

  // Converter with the float model's noise and oscillator and a mismatch draw, a sky tone on
  // an odd window bin, and every disturbance source in place but idle.
  // The 8-way sky keeps the 16-way frequency, so every active channel sees it at 0.15 of its
  // rate again. At 0.394 of the 8-way Nyquist its highpass would reach 0.49 of full scale, above
  // the impulse threshold.
  function void setup_sources();
    real freq;
    tb_watchdog_cycles = 450000;
    tone_bin = tic_src_tone::window_bin(beat_clocks * INTERF_SKY_FRACTION, WINDOW_POINTS, channels);
    freq = tic_src_tone::coherent_freq(tone_bin, beat_clocks * WINDOW_POINTS);
    sky = new(INTERF_AMPLITUDE, freq, env.drv.conv.generator().uniform_range(0.0, 2.0 * PI));
    tone = new(
        INTERF_AMPLITUDE,
        tic_src_tone::coherent_freq(
            multiple, NUM_CHANNELS
        ),
        env.drv.conv.generator().uniform_range(
            0.0, 2.0 * PI
        )
    );
    burst = new(sky, CLIP_FACTOR);
    sky_gate = new(burst, 0.0, 1.0, (kind == INTERF_TONE) ? NUM_CHANNELS * TONE_RAMP_CLOCKS : 0.0);
    interferer = new(tone, 1.0, 0.0, NUM_CHANNELS * TONE_RAMP_CLOCKS);
    pulses = new();
    mix = new();
    mix.add(sky_gate);
    mix.add(interferer);
    mix.add(pulses);
    env.drv.conv.use_reference_setup();
    if (!env.drv.conv.draw_mismatch(pattern)) $fatal(1, "%s: unknown pattern %s", name, pattern);
    if (mode == MODE_8WAY) draw_even_channels(env, even_draw());
    env.drv.kind = tic_adc_driver::SRC_MODEL;
    env.drv.set_source(mix);
    $display("%s: seed %0d, %s skews, %0d channels, sky tone bin %0d, interferer %0d fs/%0d", name,
             seed, pattern, channels, tone_bin, multiple, channels);
  endfunction

  // the mismatch of converge_8way, odd channels far outside the skew window
  function converge_case_t even_draw();
    converge_case_t run;
    run.name = name;
    run.pattern = pattern;
    run.skew_max = REF_SKEW_MAX;
    run.channels = channels;
    return run;
  endfunction

  task automatic write_qual();
    env.write_reg(ADDR_QUAL_CLIP, 32'(QUAL_CLIP_LIMIT));
    env.write_reg(ADDR_QUAL_IMPULSE, {16'(QUAL_IMPULSE_LIMIT), 16'(QUAL_IMPULSE_THRESH)});
    env.write_reg(ADDR_QUAL_TONE, {20'h0, 4'(QUAL_TONE_SHIFT), 4'h0, 4'(QUAL_TONE_FRACTION)});
    env.write_reg(ADDR_QUAL_FLOOR, 32'(QUAL_POWER_FLOOR));
    env.write_reg(ADDR_QUAL_SPREAD, {
                  8'(QUAL_SPREAD_OFFSET_TRACK),
                  8'(QUAL_SPREAD_SKEW),
                  8'(QUAL_SPREAD_OFFSET),
                  8'(QUAL_SPREAD_GAIN)
                  });
  endtask

  task automatic start_loop();
    env.release_core("core reset release, calibration from reset");
    scan_cycle = env.vif.cycle;
  endtask

  // EPOCHS ON THE OUTPUT
  // Scans the output from scan_cycle on for the first valid beat with another epoch than the
  // beat before it, and returns its input clock. Bubbles are skipped.
  task automatic next_epoch(int unsigned limit, output int unsigned stamp, output int epoch,
                            input string what);
    int last = -1;
    int unsigned start = env.vif.cycle;
    stamp = 0;
    epoch = -1;
    forever begin
      while (env.vif.cycle <= scan_cycle + 1) env.vif.wait_cycles(1);
      if (env.mon.tvalid_at.exists(scan_cycle) && env.mon.tvalid_at[scan_cycle]) begin
        int seen = int'(env.mon.tuser_at[scan_cycle][23:16]);
        if (last >= 0 && seen != last) begin
          stamp = scan_cycle - LATENCY;
          epoch = seen;
          return;
        end
        last = seen;
      end
      scan_cycle++;
      if (env.vif.cycle > start + limit) begin
        tb_fail($sformatf("%s: no swap within %0d clocks", what, limit));
        return;
      end
    end
  endtask

  task automatic wait_epoch(int target, int unsigned limit, output int unsigned stamp,
                            input string what);
    int epoch = -1;
    int unsigned start = env.vif.cycle;
    stamp = 0;
    while (epoch != target) begin
      next_epoch(limit, stamp, epoch, what);
      if (epoch < 0) return;
      if (epoch > target || env.vif.cycle > start + limit) begin
        tb_fail($sformatf("%s: epoch %0d on the output, waiting for %0d", what, epoch, target));
        return;
      end
    end
    scan_cycle = stamp + LATENCY + 1;
  endtask

  // SPUR WINDOWS
  // The first span of window_clocks input clocks from a beat's clock on whose beats are all
  // valid and carry one epoch.
  task automatic find_window(int unsigned from, output int unsigned start, output int epoch,
                             output bit ok);
    start = from;
    ok = 1'b0;
    epoch = -1;
    while (start < from + 4 * INTERF_PERIOD) begin
      bit whole = 1'b1;
      while (env.vif.cycle <= start + window_clocks + LATENCY + 1) env.vif.wait_cycles(16);
      for (int unsigned k = start; k < start + window_clocks; k += beat_clocks) begin
        int unsigned at = k + LATENCY;
        if (!env.mon.tvalid_at.exists(at) || !env.mon.tvalid_at[at]) begin
          tb_fail($sformatf("%s: no valid output beat for input clock %0d", name, k));
          return;
        end
        if (k == start) epoch = int'(env.mon.tuser_at[at][23:16]);
        else if (int'(env.mon.tuser_at[at][23:16]) != epoch) begin
          start = k + 16;
          whole = 1'b0;
          break;
        end
      end
      if (whole) begin
        ok = 1'b1;
        return;
      end
    end
    tb_fail($sformatf("%s: no window of one epoch after input clock %0d", name, from));
  endtask

  // Writes the window's output samples and measures them with scripts/spur_fft.py, which fails
  // when the worst interleaving spur is at or above the limit.
  task automatic measure(int unsigned start, string tag, real limit_dbc, output real worst,
                         output string path);
    string dir = "build/out";
    string report;
    string command;
    real figures[string];
    int fd;
    worst = 0.0;
    path  = "";
    void'($value$plusargs("OUT=%s", dir));
    void'($system({"mkdir -p ", dir}));
    path = $sformatf("%s/%s_%0d_%s.window", dir, name, seed, tag);
    report = $sformatf("%s/%s_%0d_%s.spur", dir, name, seed, tag);
    fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_fail($sformatf("%s: cannot write %s", name, path));
      return;
    end
    $fwrite(fd, "# points %0d\n# channels %0d\n# bin %0d\n# first_clock %0d\n", WINDOW_POINTS,
            channels, tone_bin, start);
    for (int unsigned k = start; k < start + window_clocks; k += beat_clocks)
      for (int lane = 0; lane < NUM_LANES; lane++)
        $fwrite(fd, "%0d\n", int'($signed(env.mon.tdata_at[k+LATENCY][lane*SAMPLE_W+:SAMPLE_W])));
    $fclose(fd);
    command = $sformatf("python3 scripts/spur_fft.py --limit %0.2f --report %s %s", limit_dbc,
                        report, path);
    tb_check(run_tool(command) == 0, $sformatf(
             "%s: %s window, an interleaving spur at or above %0.1f dBc", name, tag, limit_dbc));
    if (!read_figures(report, '{"worst_dbc", "sndr_db"}, figures)) begin
      tb_fail($sformatf("%s: no spur figures in %s", name, report));
      return;
    end
    worst = figures["worst_dbc"];
    $display("%s: %s window from input clock %0d, worst spur %0.1f dBc, SNDR %0.2f dB", name, tag,
             start, worst, figures["sndr_db"]);
  endtask

  task automatic window_after(int unsigned from, string tag, real limit_dbc, output real worst,
                              output int epoch, inout string paths);
    int unsigned start;
    string path;
    bit ok;
    worst = 0.0;
    find_window(from, start, epoch, ok);
    if (!ok) return;
    measure(start, tag, limit_dbc, worst, path);
    if (path != "") paths = {paths, " ", path};
  endtask

  // worst interleaving spur of the mean power spectrum of several windows
  task automatic average(string paths, string tag, real limit_dbc, output real worst);
    string dir = "build/out";
    string report;
    real figures[string];
    void'($value$plusargs("OUT=%s", dir));
    report = $sformatf("%s/%s_%0d_%s.spur", dir, name, seed, tag);
    worst  = 0.0;
    tb_check(run_tool(
             $sformatf(
                 "python3 scripts/spur_fft.py --average --limit %0.2f --report %s%s",
                 limit_dbc,
                 report,
                 paths)
             ) == 0, $sformatf(
             "%s: mean spectrum of the %s windows, a spur at or above %0.1f dBc",
             name,
             tag,
             limit_dbc
             ));
    if (!read_figures(report, '{"worst_dbc"}, figures)) begin
      tb_fail($sformatf("%s: no spur figures in %s", name, report));
      return;
    end
    worst = figures["worst_dbc"];
  endtask

  // REGISTERS
  task automatic read_live(output store_t live);
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      logic [31:0] value;
      env.apb.read(12'(ADDR_LIVE_GAIN + 4 * m), value);
      live[m].gain = gain_t'(value);
      env.apb.read(12'(ADDR_LIVE_OFFSET + 4 * m), value);
      live[m].offset = offset_t'(value);
      env.apb.read(12'(ADDR_LIVE_SKEW + 4 * m), value);
      live[m].skew = skew_t'(value);
    end
  endtask

  function void compare_live(store_t earlier, store_t later, bit skew_only, string what);
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      if (!skew_only && (later[m].gain != earlier[m].gain || later[m].offset != earlier[m].offset))
        tb_fail($sformatf(
                "%s: %s, channel %0d gain %0d offset %0d, before %0d %0d",
                name,
                what,
                m,
                int'(later[m].gain),
                int'(later[m].offset),
                int'(earlier[m].gain),
                int'(earlier[m].offset)
                ));
      if (later[m].skew != earlier[m].skew)
        tb_fail($sformatf(
                "%s: %s, channel %0d skew %0d, before %0d",
                name,
                what,
                m,
                int'(later[m].skew),
                int'(earlier[m].skew)
                ));
    end
  endfunction

  task automatic read_state(output cal_state_e state);
    logic [31:0] status;
    env.apb.read(ADDR_STATUS, status);
    state = cal_state_e'(status[1:0]);
  endtask

  // STATUS every 512 clocks up to a clock, notes hold and fails on off
  task automatic poll_state(int unsigned end_cycle, bit track_allowed = 1'b1);
    cal_state_e state;
    while (env.vif.cycle < end_cycle) begin
      read_state(state);
      if (state == CAL_HOLD) hold_seen = 1'b1;
      tb_check(state != CAL_OFF, $sformatf("%s: state off in cycle %0d", name, env.vif.cycle));
      if (!track_allowed)
        tb_check(state != CAL_TRACK, $sformatf(
                 "%s: state track in cycle %0d with nothing to learn from", name, env.vif.cycle));
      env.vif.wait_cycles((end_cycle - env.vif.cycle < 512) ? end_cycle - env.vif.cycle + 1 : 512);
    end
  endtask

  // CONVERGED STATE
  // Follows the updates from reset until one leaves the state in track.
  task automatic reach_track(output int unsigned stamp, output int epoch, output bit ok);
    cal_state_e state = CAL_OFF;
    ok = 1'b0;
    for (int k = 0; k < INTERF_TRACK_UPDATES; k++) begin
      next_epoch(2 * INTERF_PERIOD, stamp, epoch, "update before track");
      if (epoch < 0) return;
      scan_cycle = stamp + LATENCY + 1;
      read_state(state);
      if (state == CAL_TRACK) begin
        ok = 1'b1;
        return;
      end
    end
    tb_fail($sformatf("%s: state %s after %0d updates, not track", name, state.name(),
                      INTERF_TRACK_UPDATES));
  endtask

  // One window in the bank of the swap at stamp and in each of the banks of the next updates,
  // all in track. The worst spur of these windows is the converged state.
  task automatic measure_converged(int unsigned stamp, int epoch);
    string paths = "";
    cal_state_e state;
    real worst;
    int seen;
    reference_worst = -1000.0;
    for (int k = 1; k <= INTERF_CONVERGED_BANKS; k++) begin
      if (k > 1) begin
        next_epoch(2 * INTERF_PERIOD, stamp, epoch, "update in track");
        if (epoch < 0) return;
        read_state(state);
        tb_check(state == CAL_TRACK, $sformatf(
                 "%s: state %s after the update to epoch %0d, converged banks must be in track",
                 name, state.name(), epoch));
      end
      window_after(stamp + 16, $sformatf("converged%0d", k), SPUR_LIMIT_DBC, worst, seen, paths);
      tb_check(seen == epoch, $sformatf("%s: converged window in epoch %0d, expected %0d", name,
                                        seen, epoch));
      if (worst > reference_worst) reference_worst = worst;
      scan_cycle = stamp + LATENCY + 1;
    end
    last_converged_epoch = epoch;
    average(paths, "converged", SPUR_LIMIT_DBC, converged_mean);
    $display("%s: converged state %0.1f dBc, the worst of %0d windows, mean spectrum %0.1f dBc",
             name, reference_worst, INTERF_CONVERGED_BANKS, converged_mean);
  endtask

  // The disturbance starts in the batch after the converged banks.
  task automatic converge();
    int unsigned stamp;
    int epoch;
    bit ok;
    reach_track(stamp, epoch, ok);
    if (!ok) return;
    measure_converged(stamp, epoch);
    next_epoch(2 * INTERF_PERIOD, stamp, epoch, "update before the disturbance");
    if (epoch < 0) return;
    epoch_in_force = epoch;
    first_disturbed = stamp + INTERF_START_OFFSET;
    read_live(store_before);
    $display("%s: disturbance from input clock %0d, epoch %0d in force", name, first_disturbed,
             epoch_in_force);
  endtask

  // DISTURBANCE
  task automatic disturb();
    real t0 = env.drv.time_of_cycle(first_disturbed);
    real t1;
    case (kind)
      INTERF_TONE: begin
        last_disturbed = first_disturbed + INTERF_DISTURB_CLOCKS - 1;
        t1 = env.drv.time_of_cycle(last_disturbed + 1);
        sky_gate.add_window(t0, t1);
        interferer.add_window(t0, t1);
      end
      INTERF_OFF: begin
        last_disturbed = first_disturbed + INTERF_DISTURB_CLOCKS - 1;
        t1 = env.drv.time_of_cycle(last_disturbed + 1);
        sky_gate.add_window(t0, t1);
      end
      INTERF_CLIP: begin
        last_disturbed = first_disturbed + (CLIP_BURSTS - 1) * CLIP_PERIOD + CLIP_BURST_CLOCKS - 1;
        burst.add_bursts(t0, real'(NUM_CHANNELS * CLIP_PERIOD), CLIP_BURSTS,
                         real'(NUM_CHANNELS * CLIP_BURST_CLOCKS));
        env.drv.count_clips(first_disturbed, last_disturbed, beat_clocks);
      end
      INTERF_IMPULSE: begin
        // counted in samples of the stream, so 8-way pulses land on even channels only
        real period = beat_clocks * IMPULSE_PERIOD;
        real first_pulse = t0 + 3.0 * beat_clocks;
        int  count = int'($floor(real'(NUM_CHANNELS * INTERF_DISTURB_CLOCKS) / period));
        real last_pulse = first_pulse + real'(count - 1) * period;
        pulses.add_train(first_pulse, period, count, IMPULSE_HEIGHT);
        last_disturbed = first_disturbed + int'($floor((last_pulse - t0) / NUM_CHANNELS));
      end
      INTERF_SLIP: begin
        last_disturbed = first_disturbed;
        // three quarters of the mode's interval, because a step of half an interval lands on
        // the edge of the slip window and passes
        env.drv.osc_slip(first_disturbed, 0, 0.75 * beat_clocks * env.drv.conv.osc.nominal);
      end
      default: ;
    endcase
    // the highpass of the next clock still reads the disturbed samples
    if (kind != INTERF_SLIP) last_disturbed++;
    // An 8-way beat leaves with the second clock of its pair. first_disturbed is such a clock,
    // as the swap stamp is and the start offset is even.
    last_disturbed += (last_disturbed - first_disturbed) % beat_clocks;
    $display("%s: disturbed from input clock %0d to %0d", name, first_disturbed, last_disturbed);

    // The slip's abort holds for at least a sub-block after its beat.
    if (kind == INTERF_SLIP) begin
      if (env.vif.cycle < first_disturbed + 200)
        env.vif.wait_cycles(first_disturbed + 200 - env.vif.cycle);
      poll_state(env.vif.cycle + 1);
      return;
    end
    poll_state(last_disturbed + 1);
    if (kind == INTERF_CLIP) begin
      real fraction = real'(env.drv.clipped_counted) / real'(env.drv.samples_counted);
      $display("%s: %0.2f %% of the disturbed samples clipped", name, 100.0 * fraction);
      tb_check(fraction > 0.04 && fraction < 0.06, $sformatf(
               "%s: %0.2f %% of the samples clipped, stimulus is wrong", name, 100.0 * fraction));
    end
  endtask

  // nothing may be learned while the disturbance lasts
  task automatic check_store_kept();
    store_t live;
    read_live(live);
    compare_live(store_before, live, 1'b0, "store at the end of the disturbance");
  endtask

  // RECOVERY
  task automatic recover(int unsigned bound);
    measure_left();
    scan_cycle = last_disturbed + LATENCY;
    follow_swaps(bound);
  endtask

  // the bank that the disturbance left in force, before the output history moves on
  task automatic measure_left();
    int epoch;
    string paths = "";
    window_after(last_disturbed + 64, "left", SPUR_LIMIT_DBC, worst_left, epoch, paths);
    tb_check(epoch == epoch_in_force, $sformatf(
             "%s: window after the disturbance in epoch %0d, expected %0d", name, epoch,
             epoch_in_force));
  endtask

  // Follows the swaps from scan_cycle until the state is back in track, and measures the clocks
  // from the last disturbed clock to the first beat of that bank.
  task automatic follow_swaps(int unsigned bound);
    cal_state_e state;
    int unsigned stamp;
    int epoch;
    int swaps = 0;
    recovery_stamp = 0;
    while (swaps < 4) begin
      next_epoch(2 * INTERF_PERIOD, stamp, epoch, "recovery");
      if (epoch < 0) return;
      swaps++;
      read_state(state);
      $display("%s: swap to epoch %0d at input clock %0d, state %s", name, epoch, stamp,
               state.name());
      if (state == CAL_HOLD) hold_seen = 1'b1;
      if (state == CAL_TRACK) begin
        recovery_stamp = stamp;
        recovery_epoch = epoch;
        break;
      end
      scan_cycle = stamp + LATENCY + 1;
    end
    if (recovery_stamp == 0) begin
      tb_fail($sformatf("%s: no return to track within %0d swaps", name, swaps));
      return;
    end
    recovery_clocks = recovery_stamp - last_disturbed;
    $display("%s: recovered bank from input clock %0d, %0d clocks after the last disturbed one",
             name, recovery_stamp, recovery_clocks);
    tb_check(recovery_clocks <= bound, $sformatf(
             "%s: first beat of the recovered bank %0d clocks after the disturbance, bound %0d",
             name,
             recovery_clocks,
             bound
             ));
    tb_check(hold_seen, $sformatf("%s: the state never went to hold", name));
  endtask

  // SPURS AFTER THE DISTURBANCE
  task automatic check_spurs();
    string paths = "";
    int epoch;
    if (recovery_stamp == 0) return;
    window_after(recovery_stamp + 16, "recovered", SPUR_LIMIT_DBC, worst_recovered, epoch, paths);
    tb_check(epoch == recovery_epoch, $sformatf(
             "%s: recovered window in epoch %0d, expected %0d", name, epoch, recovery_epoch));
    compare_spur("left in force", worst_left);
    compare_spur("recovered", worst_recovered);
  endtask

  function void compare_spur(string bank, real worst);
    real rise = worst - reference_worst;
    $display("%s: %s bank %0.1f dBc, %s%0.1f dB against the converged state %0.1f dBc", name,
             bank, worst, (rise < 0.0) ? "-" : "+", (rise < 0.0) ? -rise : rise, reference_worst);
    tb_check(worst <= reference_worst + INTERF_DEGRADE_DB, $sformatf(
             "%s: worst spur of the %s bank %0.1f dBc, more than %0.1f dB above %0.1f dBc",
             name,
             bank,
             worst,
             INTERF_DEGRADE_DB,
             reference_worst
             ));
  endfunction

  // the abort counter of the scenario's cause, and the interrupt bits
  task automatic check_events();
    logic [31:0] irq;
    logic [31:0] count;
    cal_state_e state;
    env.apb.read(ADDR_IRQ_STATUS, irq);
    case (kind)
      INTERF_TONE: env.read_counter(CNT_ABORT_TONE, count);
      INTERF_CLIP: begin
        // an overdriven tone also has a highpass above the impulse threshold, and only the
        // first cause of an abort counts
        logic [31:0] impulse_aborts;
        env.read_counter(CNT_ABORT_CLIP, count);
        env.read_counter(CNT_ABORT_IMPULSE, impulse_aborts);
        count += impulse_aborts;
      end
      INTERF_IMPULSE: env.read_counter(CNT_ABORT_IMPULSE, count);
      INTERF_OFF: env.read_counter(CNT_ABORT_POWER, count);
      default: env.read_counter(CNT_ABORT_SLIP, count);
    endcase
    $display("%s: cause count %0d, IRQ_STATUS 0x%03h", name, count, irq);
    tb_check(count > 0, $sformatf("%s: the counter of the disturbance's cause is 0", name));
    if (kind == INTERF_SLIP) tb_check(irq[IRQ_SLIP], $sformatf("%s: IRQ_STATUS.SLIP clear", name));
    tb_check(irq[IRQ_ABORT], $sformatf("%s: IRQ_STATUS.ABORT clear", name));
    tb_check(irq[IRQ_HOLD], $sformatf("%s: IRQ_STATUS.HOLD clear", name));
    if (kind == INTERF_IMPULSE) begin
      env.read_counter(CNT_IMPULSE, count);
      tb_check(count > 0, $sformatf("%s: CNT_IMPULSE is 0", name));
    end
    if (kind == INTERF_CLIP) begin
      env.read_counter(CNT_CLIP, count);
      tb_check(count > 0, $sformatf("%s: CNT_CLIP is 0", name));
    end
    read_state(state);
    tb_check(state == CAL_TRACK, $sformatf("%s: state %s at the end", name, state.name()));
  endtask

  task automatic run();
    setup();
    start_loop();
    converge();
    disturb();
    check_store_kept();
    recover(RECOVERY_BOUND);
    check_spurs();
    check_events();
  endtask

endclass

task automatic test_interf(tic_env env, string name, interf_kind_e kind, int multiple = 0,
                           mode_e mode = MODE_16WAY);
  tic_interf_run run = new(env, name, kind, multiple, mode);
  run.run();
  env.vif.wait_cycles(200);
endtask
