// INTERFERENCE SCENARIOS
// The loop converges from reset at the default depth, then runs at depth 2^12 through a
// disturbance of several batch periods. The spur windows of the converged state are taken at
// 2^12 too, so both sides of the comparison carry the same estimate noise.
localparam int INTERF_DEPTH_LOG2 = 12;
localparam int INTERF_PERIOD = GUARD_CLOCKS + (1 << INTERF_DEPTH_LOG2);
localparam int INTERF_CONVERGE_EPOCH = 8;  // the reset commit and seven updates
localparam int INTERF_STATE_BANKS = 8;  // spur windows that give the level of a state
localparam int INTERF_DISTURB_CLOCKS = 3 * INTERF_PERIOD;
localparam int INTERF_START_OFFSET = 1200;  // disturbance start after the swap of a batch's guard
localparam real INTERF_AMPLITUDE = 0.5;  // sky tone and interferer, of full scale
localparam real INTERF_SKY_FRACTION = 0.394;  // of Nyquist, 0.15 of a channel's own rate
localparam real INTERF_DEGRADE_DB = 3.0;

// hold release, guard, batch and update swap after the last disturbed beat leaves gocorr
localparam int RECOVERY_FIXED_CLOCKS = 778 + 178;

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
  int channels;  // active channels, 16 or 8
  string pattern;
  int tone_bin;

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

  // FIGURES
  string converged_windows;  // file names, separated by spaces
  string after_windows;
  real reference_worst;
  real worst_after;
  int unsigned recovery_clocks;
  bit hold_seen;
  store_t store_before;

  function new(tic_env env, string name, interf_kind_e kind, int multiple = 0,
               int channels = NUM_CHANNELS);
    this.env = env;
    this.name = name;
    this.kind = kind;
    this.multiple = multiple;
    this.channels = channels;
    seed = test_seed();
    pattern = converge_pattern(int'(seed % CONVERGE_PATTERNS));
  endfunction

  // SETUP
  // Converter with the float model's noise and oscillator and a mismatch draw, a sky tone on
  // an odd window bin, every disturbance source in place but idle, and the QUAL_* fields.
  task automatic setup();
    tb_watchdog_cycles = 300000;
    setup_sources();
    env.start();
    write_qual();
  endtask

  // In 8-way mode the sky sits on a bin of the 8-way window, and the mismatch is drawn over the
  // even channels as in the 8-way convergence runs.
  function void setup_sources();
    real freq;
    tone_bin = tic_src_tone::window_bin(INTERF_SKY_FRACTION, WINDOW_POINTS, channels);
    freq = tic_src_tone::coherent_freq(tone_bin, WINDOW_POINTS * NUM_CHANNELS / channels);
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
    if (channels != NUM_CHANNELS) begin
      converge_case_t draw;
      draw.name = name;
      draw.pattern = pattern;
      draw.skew_max = REF_SKEW_MAX;
      draw_even_channels(env, draw);
    end
    env.drv.kind = tic_adc_driver::SRC_MODEL;
    env.drv.set_source(mix);
    $display("%s: seed %0d, %s skews, sky tone bin %0d, interferer %0d fs/16", name, seed, pattern,
             tone_bin, multiple);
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
  // The first span of WINDOW_POINTS / channels input clocks from a clock on whose beats are all
  // valid and carry one epoch. In 8-way mode a beat leaves with the second clock of its pair, so
  // the span starts on such a clock and steps by two.
  task automatic find_window(int unsigned from, output int unsigned start, output int epoch,
                             output bit ok);
    int unsigned step = NUM_CHANNELS / channels;
    int unsigned clocks = WINDOW_POINTS / channels;
    start = from;
    ok = 1'b0;
    epoch = -1;
    while (start < from + 4 * INTERF_PERIOD) begin
      bit whole = 1'b1;
      while (env.vif.cycle <= start + clocks + LATENCY + 1) env.vif.wait_cycles(16);
      if (step > 1 && !(env.mon.tvalid_at.exists(start + LATENCY) &&
                        env.mon.tvalid_at[start+LATENCY]))
        start++;
      for (int unsigned k = start; k < start + clocks; k += step) begin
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
    for (int unsigned k = start; k < start + WINDOW_POINTS / channels; k += NUM_CHANNELS / channels)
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
  // Seven updates at the default depth, then the depth goes to 2^12 during the seventh batch.
  // The windows of the banks of the next eight updates, all from 2^12 batches, give the
  // converged state, and the disturbance starts in the batch after them.
  task automatic converge();
    int unsigned stamp;
    int epoch;
    real worst;
    wait_epoch(INTERF_CONVERGE_EPOCH - 1, 8 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)), stamp,
               "convergence");
    env.wait_quiet(64);
    env.write_reg(ADDR_BATCH, 32'(INTERF_DEPTH_LOG2));
    wait_epoch(INTERF_CONVERGE_EPOCH, 2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)), stamp,
               "seventh update");
    converged_windows = "";
    for (int k = 1; k <= INTERF_STATE_BANKS; k++) begin
      wait_epoch(INTERF_CONVERGE_EPOCH + k, 2 * INTERF_PERIOD, stamp, "update at depth 2^12");
      window_after(stamp + 16, $sformatf("converged%0d", k), SPUR_LIMIT_DBC, worst, epoch,
                   converged_windows);
      tb_check(
          epoch == INTERF_CONVERGE_EPOCH + k, $sformatf(
          "%s: converged window in epoch %0d, expected %0d", name, epoch, INTERF_CONVERGE_EPOCH + k
          ));
    end
    average(converged_windows, "converged", SPUR_LIMIT_DBC, reference_worst);
    wait_epoch(INTERF_CONVERGE_EPOCH + INTERF_STATE_BANKS + 1, 2 * INTERF_PERIOD, stamp,
               "update before the disturbance");
    first_disturbed = stamp + INTERF_START_OFFSET;
    read_live(store_before);
    $display(
        "%s: converged, worst spur of the mean spectrum %0.1f dBc, disturbance from input clock %0d",
        name, reference_worst, first_disturbed);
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
        env.drv.count_clips(first_disturbed, last_disturbed);
      end
      INTERF_IMPULSE: begin
        int  count = int'($floor(real'(NUM_CHANNELS * INTERF_DISTURB_CLOCKS) / IMPULSE_PERIOD));
        real last_pulse = t0 + 3.0 + real'(count - 1) * IMPULSE_PERIOD;
        pulses.add_train(t0 + 3.0, IMPULSE_PERIOD, count, IMPULSE_HEIGHT);
        last_disturbed = first_disturbed + int'($floor((last_pulse - t0) / NUM_CHANNELS));
      end
      INTERF_SLIP: begin
        last_disturbed = first_disturbed;
        // three quarters of an interval, because a step of half an interval lands on the edge
        // of the slip window and passes
        env.drv.osc_slip(first_disturbed, 0, 0.75 * env.drv.conv.osc.nominal);
      end
      default: ;
    endcase
    // the highpass of the next clock still reads the disturbed samples
    if (kind != INTERF_SLIP) last_disturbed++;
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
  // Follows the swaps after the disturbance until the state is back in track, and measures the
  // clocks from the last disturbed clock to the first beat of that bank.
  task automatic recover(int unsigned bound);
    cal_state_e state;
    int unsigned stamp;
    int epoch;
    int swaps = 0;
    real worst;

    // the bank that the disturbance left in force, before the output history moves on
    after_windows = "";
    window_after(last_disturbed + 64, "after", SPUR_LIMIT_DBC, worst, epoch, after_windows);
    scan_cycle = last_disturbed + LATENCY;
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
    $display("%s: recovery %0d clocks after the last disturbed clock, bound %0d", name,
             recovery_clocks, bound);
    tb_check(recovery_clocks <= bound, $sformatf(
             "%s: the next accepted update swaps %0d clocks after the disturbance, bound %0d",
             name,
             recovery_clocks,
             bound
             ));
    tb_check(hold_seen, $sformatf("%s: the state never went to hold", name));
  endtask

  // The bank that the disturbance left in force, the recovered bank and the next six give the
  // state after the disturbance, whose mean spectrum may have its worst spur at most
  // INTERF_DEGRADE_DB above the converged state's.
  task automatic check_spurs();
    real limit = reference_worst + INTERF_DEGRADE_DB;
    real worst;
    int unsigned stamp;
    int epoch;
    if (recovery_stamp == 0) return;
    window_after(recovery_stamp + 16, "recovered", SPUR_LIMIT_DBC, worst, epoch, after_windows);
    tb_check(epoch == recovery_epoch, $sformatf(
             "%s: recovered window in epoch %0d, expected %0d", name, epoch, recovery_epoch));
    scan_cycle = recovery_stamp + LATENCY + 1;
    for (int k = 1; k < INTERF_STATE_BANKS - 1; k++) begin
      next_epoch(2 * INTERF_PERIOD, stamp, epoch, "update after the recovery");
      if (epoch < 0) return;
      window_after(stamp + 16, $sformatf("next%0d", k), SPUR_LIMIT_DBC, worst, epoch,
                   after_windows);
      scan_cycle = stamp + LATENCY + 1;
    end
    average(after_windows, "disturbed", limit, worst_after);
    $display(
        "%s: worst spur of the mean spectrum %0.1f dBc after the disturbance, %0.1f dBc converged",
        name, worst_after, reference_worst);
    tb_check(worst_after <= limit, $sformatf(
             "%s: worst spur %0.1f dBc after the disturbance, more than %0.1f dB above %0.1f dBc",
             name,
             worst_after,
             INTERF_DEGRADE_DB,
             reference_worst
             ));
  endtask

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
    recover((1 << INTERF_DEPTH_LOG2) + RECOVERY_FIXED_CLOCKS + GOCORR_LATENCY + 1);
    check_spurs();
    check_events();
  endtask

endclass

task automatic test_interf(tic_env env, string name, interf_kind_e kind, int multiple = 0);
  tic_interf_run run = new(env, name, kind, multiple);
  run.run();
  env.vif.wait_cycles(200);
endtask
