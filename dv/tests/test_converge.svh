// CONVERGENCE RUNS
// The spur window holds 16,384 interleaved samples that end with input clock 131,072, counted
// from the first valid beat after the core reset, so it is corrected by the bank of the seventh
// update. In 8-way mode the same count of samples spans 2,048 clocks.
localparam int WINDOW_END_CLOCK = 131072;
localparam int WINDOW_EPOCH = 8;  // the reset commit and seven updates
localparam real SPUR_LIMIT_DBC = -60.0;
localparam real SNDR_MARGIN_DB = 1.0;  // RTL window against the float loop model, either way
localparam int CONVERGE_TONES = 7;
localparam int CONVERGE_PATTERNS = 5;
localparam int MODE_EPOCH_8WAY = 2;  // the reset commit and the mode commit
localparam real ODD_SKEW_8WAY = 0.4;  // Ts, far outside the estimator's window

typedef struct {
  string name;
  string pattern;
  real skew_max;
  real fraction;  // tone, of Nyquist
  int tone_bin;
  int unsigned seed;
  int unsigned origin;  // sim cycle of input clock 0
  int window_epoch;
  int channels;  // active channels, 16 or 8
} converge_case_t;

function automatic real converge_tone(int index);
  real tones[CONVERGE_TONES] = '{0.05, 0.15, 0.30, 0.45, 0.60, 0.75, 0.85};
  return tones[index];
endfunction

// the float model's patterns, with its two random draws as two seeds of the random pattern
function automatic string converge_pattern(int index);
  string patterns[CONVERGE_PATTERNS] = '{"alternating", "split", "period4", "random", "random"};
  return patterns[index];
endfunction

function automatic int unsigned test_seed();
  int unsigned seed = 1;
  void'($value$plusargs("SEED=%d", seed));
  return seed;
endfunction

// FILES AND TOOLS
// Output goes to +OUT (the runner passes its build folder), scripts run from the repository root.
function automatic string out_path(converge_case_t run, string extension);
  string dir = "build/out";
  void'($value$plusargs("OUT=%s", dir));
  void'($system({"mkdir -p ", dir}));
  return $sformatf("%s/%s_%0d.%s", dir, run.name, run.seed, extension);
endfunction

function automatic int run_tool(string command);
  int status;
  $display("run: %s", command);
  status = $system(command);
  if (status != 0) $display("run: exit status %0d", status);
  return status;
endfunction

function automatic bit append_channels(string path, int channels);
  int fd = $fopen(path, "a");
  if (fd == 0) return 0;
  $fwrite(fd, "channels %0d\n", channels);
  $fclose(fd);
  return 1;
endfunction

// reads "key value" lines, returns 0 when the file is missing or a key is absent
function automatic bit read_figures(string path, string keys[$], output real figures[string]);
  int fd = $fopen(path, "r");
  string key;
  real value;
  if (fd == 0) return 0;
  while ($fscanf(fd, "%s %f", key, value) == 2) figures[key] = value;
  $fclose(fd);
  foreach (keys[i]) if (!figures.exists(keys[i])) return 0;
  return 1;
endfunction

// SETUP
// Converter with the float model's noise and oscillator, a mismatch draw and one coherent tone
// on an odd bin of the window. The window holds samples of the mode's own rate, so in 8-way mode
// the tone has half the frequency per 16-way sample period.
function automatic tic_src_tone converge_source(tic_env env, ref converge_case_t run);
  tic_src_tone tone;
  real freq;
  real phase;
  run.tone_bin = tic_src_tone::window_bin(run.fraction, WINDOW_POINTS, run.channels);
  freq = tic_src_tone::coherent_freq(run.tone_bin, WINDOW_POINTS * NUM_CHANNELS / run.channels);
  phase = env.drv.conv.generator().uniform_range(0.0, 2.0 * PI);
  tone = new(REF_AMPLITUDE, freq, phase);
  env.drv.conv.use_reference_setup();
  if (!env.drv.conv.draw_mismatch(run.pattern, run.skew_max))
    $fatal(1, "%s: unknown skew pattern %s", run.name, run.pattern);
  if (run.channels != NUM_CHANNELS) draw_even_channels(env, run);
  env.drv.kind = tic_adc_driver::SRC_MODEL;
  env.drv.set_source(tone);
  $display("%s: seed %0d, %s skews of +-%0.3f Ts, tone bin %0d (%0.3f of Nyquist)", run.name,
           run.seed, run.pattern, run.skew_max, run.tone_bin,
           2.0 * real'(run.tone_bin) / real'(WINDOW_POINTS));
  for (int m = 0; m < NUM_CHANNELS; m++) begin
    tic_channel_error_t error = env.drv.conv.channel[m];
    $display("%s: channel %2d gain error %0.5f offset %0.5f skew %0.4f", run.name, m,
             error.gain_error, error.offset, error.skew);
  end
  return tone;
endfunction

// 8-way mode draws the patterns over the active channels and scales gains and offsets so that
// the largest of them sits at its limit. The odd channels get skews far outside the window of
// the skew estimator, so a design that read their phases would slip in every batch.
function automatic void draw_even_channels(tic_env env, converge_case_t run);
  real gain[NUM_CHANNELS/2];
  real offset[NUM_CHANNELS/2];
  real skew[NUM_CHANNELS/2];
  foreach (gain[j]) begin
    gain[j]   = env.drv.conv.channel[2*j].gain_error;
    offset[j] = env.drv.conv.channel[2*j].offset;
    skew[j]   = env.drv.conv.channel[2*j].skew;
  end
  scale_to_largest(gain, REF_GAIN_MAX);
  scale_to_largest(offset, REF_OFFSET_MAX);
  foreach (skew[j])
    case (run.pattern)
      "alternating": skew[j] = (j % 2 == 0) ? run.skew_max : -run.skew_max;
      "split": skew[j] = (j < NUM_CHANNELS / 4) ? run.skew_max : -run.skew_max;
      "period4": skew[j] = (j % 4 < 2) ? run.skew_max : -run.skew_max;
      default: ;
    endcase
  if (run.pattern == "random") scale_to_largest(skew, run.skew_max);
  foreach (gain[j]) begin
    env.drv.conv.set_channel(2 * j, gain[j], offset[j], skew[j]);
    env.drv.conv.channel[2*j+1].skew = (j % 2 == 0) ? ODD_SKEW_8WAY : -ODD_SKEW_8WAY;
  end
endfunction

function automatic void scale_to_largest(ref real values[NUM_CHANNELS/2], input real limit);
  real largest = 0.0;
  foreach (values[j]) if ((values[j] < 0.0 ? -values[j] : values[j]) > largest)
    largest = values[j] < 0.0 ? -values[j] : values[j];
  foreach (values[j]) values[j] = (largest > 0.0) ? values[j] * limit / largest : 0.0;
endfunction

// Reset with the default registers, so calibration runs in 16-way mode from the first beat.
// +HOST_IDEAL instead turns calibration off and commits the converter's ideal words as host
// overrides in the mode of the run, which checks the converter model and the spur script
// without the loop.
task automatic converge_start(tic_env env, ref converge_case_t run);
  int unsigned released;
  run.window_epoch  = WINDOW_EPOCH;
  env.sb.cal_period = GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT);
  env.start();
  if ($test$plusargs("HOST_IDEAL")) begin
    store_t ideal = env.drv.conv.ideal_store();
    env.set_ctrl(1'b0, (run.channels == NUM_CHANNELS) ? MODE_16WAY : MODE_8WAY);
    env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
    for (int m = 0; m < NUM_CHANNELS; m++) env.set_ovr(m, ideal[m]);
    run.window_epoch = 1;
  end
  released = env.vif.cycle;
  env.release_core("core reset release, calibration from reset");
  env.vif.wait_cycles(LATENCY + 16);
  run.origin = 0;
  for (int unsigned k = released; k < env.vif.cycle; k++)
    if (env.mon.tvalid_at.exists(k) && env.mon.tvalid_at[k]) begin
      run.origin = k - LATENCY - NUM_CHANNELS / run.channels + 1;
      break;
    end
  if (run.origin == 0) $fatal(1, "%s: no valid beat after the core reset", run.name);
endtask

// Waits for the window to leave the output and writes it, one sample a line in stream order. In
// 8-way mode a beat holds two clocks and leaves with the second one.
task automatic dump_window(tic_env env, converge_case_t run, string path, output bit ok);
  int unsigned step = NUM_CHANNELS / run.channels;
  int unsigned clocks = WINDOW_POINTS / run.channels;
  int unsigned first = run.origin + LATENCY + WINDOW_END_CLOCK - clocks + step - 1;
  int fd;
  ok = 1'b0;
  while (env.vif.cycle <= first + clocks + 1) env.vif.wait_cycles(64);
  fd = $fopen(path, "w");
  if (fd == 0) begin
    tb_fail($sformatf("%s: cannot write %s", run.name, path));
    return;
  end
  $fwrite(fd, "# points %0d\n# channels %0d\n# bin %0d\n# first_clock %0d\n", WINDOW_POINTS,
          run.channels, run.tone_bin, WINDOW_END_CLOCK - clocks);
  ok = 1'b1;
  for (int unsigned k = first; k < first + clocks; k += step) begin
    if (!env.mon.tvalid_at.exists(k) || !env.mon.tvalid_at[k]) begin
      tb_fail($sformatf("%s: window beat of output cycle %0d is missing", run.name, k));
      ok = 1'b0;
      break;
    end
    if (int'(env.mon.tuser_at[k][23:16]) != run.window_epoch) begin
      tb_fail($sformatf(
              "%s: window beat of output cycle %0d has epoch %0d, expected %0d",
              run.name,
              k,
              env.mon.tuser_at[k][23:16],
              run.window_epoch
              ));
      ok = 1'b0;
      break;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      sample_t sample = env.mon.tdata_at[k][lane*SAMPLE_W+:SAMPLE_W];
      $fwrite(fd, "%0d\n", int'(sample));
    end
  end
  $fclose(fd);
endtask

// CHECKS
// The window against the spur limit (scripts/spur_fft.py) and against the float loop model run
// on the same converter parameters. With a float margin the limit is the float model's worst
// spur plus that margin.
task automatic converge_check(tic_env env, converge_case_t run, tic_src_tone tone, real limit_dbc,
                              real float_margin_db = 0.0);
  string window = out_path(run, "window");
  string params = out_path(run, "params");
  string float_report = out_path(run, "float");
  string rtl_report = out_path(run, "spur");
  real model[string];
  real rtl[string];
  real sndr_error;
  string command;
  bit ok;

  if (!env.drv.conv.write_params(params, tone) || !append_channels(params, run.channels))
    tb_fail($sformatf("cannot write %s", params));
  command = {"python3 scripts/calibration_model.py --params ", params, " --report ", float_report};
  tb_check(run_tool(command) == 0, $sformatf("%s: float loop model failed", run.name));
  if (!read_figures(float_report, '{"sndr_db", "worst_dbc"}, model)) begin
    tb_fail($sformatf("%s: no float model figures in %s", run.name, float_report));
    model["sndr_db"]   = 0.0;
    model["worst_dbc"] = 0.0;
  end
  if (float_margin_db > 0.0) limit_dbc = model["worst_dbc"] + float_margin_db;

  dump_window(env, run, window, ok);
  if (!ok) return;
  command = $sformatf("python3 scripts/spur_fft.py --limit %0.2f --report %s %s", limit_dbc,
                      rtl_report, window);
  tb_check(run_tool(command) == 0, $sformatf(
           "%s: interleaving spur at or above %0.1f dBc", run.name, limit_dbc));
  if (!read_figures(rtl_report, '{"sndr_db", "worst_dbc"}, rtl)) begin
    tb_fail($sformatf("%s: no spur figures in %s", run.name, rtl_report));
    return;
  end
  $display("%s: RTL worst spur %0.1f dBc, SNDR %0.2f dB; float model %0.1f dBc, SNDR %0.2f dB",
           run.name, rtl["worst_dbc"], rtl["sndr_db"], model["worst_dbc"], model["sndr_db"]);
  sndr_error = rtl["sndr_db"] - model["sndr_db"];
  tb_check(sndr_error <= SNDR_MARGIN_DB && sndr_error >= -SNDR_MARGIN_DB, $sformatf(
           "%s: SNDR %0.2f dB, float model %0.2f dB, margin %0.1f dB",
           run.name,
           rtl["sndr_db"],
           model["sndr_db"],
           SNDR_MARGIN_DB
           ));
  show_cal_status(env, run.name);
endtask

task automatic show_cal_status(tic_env env, string what);
  logic [31:0] status, batches, rejects, slips, swaps;
  env.apb.read(ADDR_STATUS, status);
  env.read_counter(CNT_BATCH, batches);
  env.read_counter(CNT_REJECT, rejects);
  env.read_counter(CNT_SLIP, slips);
  env.read_counter(CNT_SWAP, swaps);
  $display("%s: state %0d, epoch %0d, %0d batches, %0d rejected, %0d slip clocks, %0d swaps", what,
           status[1:0], status[15:8], batches, rejects, slips, swaps);
endtask

task automatic test_converge(tic_env env);
  converge_case_t run;
  tic_src_tone tone;
  int index;
  run.name = "converge";
  run.channels = NUM_CHANNELS;
  run.seed = test_seed();
  index = int'(run.seed % (CONVERGE_TONES * CONVERGE_PATTERNS));
  run.fraction = converge_tone(index % CONVERGE_TONES);
  run.pattern = converge_pattern(index / CONVERGE_TONES);
  run.skew_max = REF_SKEW_MAX;
  void'($value$plusargs("TONE=%f", run.fraction));
  void'($value$plusargs("PATTERN=%s", run.pattern));

  tone = converge_source(env, run);
  converge_start(env, run);
  converge_check(env, run, tone, SPUR_LIMIT_DBC);
  env.vif.wait_cycles(200);
endtask

// 8-WAY CONVERGENCE
// Calibration starts from reset in 16-way mode and a commit to 8-way mode follows at once, every
// other register at its default. Its commit point is the next guard, so the update of the first
// 16-way batch is dropped and the 8-way loop starts from the neutral store. Input clocks count
// from the first clock of the first 8-way beat. A batch period is still 16,640 clocks and every
// active channel gives one sample a clock, so the window ending with clock 131,072 again
// follows seven updates, and its epoch counts the mode commit as well.
task automatic converge_to_8way(tic_env env, ref converge_case_t run);
  int unsigned written;
  int unsigned low = 0;
  int unsigned gap = 0;
  env.set_ctrl(1'b1, MODE_8WAY);
  written = env.vif.cycle;
  env.commit("commit to 8-way mode");

  // the drain gap, then the first 8-way beat
  run.origin = 0;
  for (int unsigned k = written; run.origin == 0; k++) begin
    while (env.vif.cycle <= k + 1) env.vif.wait_cycles(1);
    if (env.mon.tvalid_at.exists(k) && env.mon.tvalid_at[k]) begin
      if (low >= MODE_DRAIN_CLOCKS) begin
        run.origin = k - LATENCY - 1;
        gap = low;
      end
      low = 0;
    end else low++;
    if (k > written + 2 * env.sb.cal_period)
      $fatal(1, "%s: no 8-way beat after the mode commit", run.name);
  end
  env.drv.scramble_odd = 1'b1;
  tb_check(int'(env.mon.tuser_at[run.origin+LATENCY+1][23:16]) == MODE_EPOCH_8WAY, $sformatf(
           "%s: first 8-way beat has epoch %0d, expected %0d",
           run.name,
           env.mon.tuser_at[run.origin+LATENCY+1][23:16],
           MODE_EPOCH_8WAY
           ));
  run.window_epoch = WINDOW_EPOCH + MODE_EPOCH_8WAY - 1;
  $display("%s: first 8-way beat leaves in cycle %0d after a gap of %0d clocks", run.name,
           run.origin + LATENCY + 1, gap);
endtask

task automatic test_converge_8way(tic_env env);
  converge_case_t run;
  tic_src_tone tone;
  int index;
  run.name = "converge_8way";
  run.channels = NUM_CHANNELS / 2;
  run.seed = test_seed();
  index = int'(run.seed % (CONVERGE_TONES * CONVERGE_PATTERNS));
  run.fraction = converge_tone(index % CONVERGE_TONES);
  run.pattern = converge_pattern(index / CONVERGE_TONES);
  run.skew_max = REF_SKEW_MAX;
  void'($value$plusargs("TONE=%f", run.fraction));
  void'($value$plusargs("PATTERN=%s", run.pattern));

  tone = converge_source(env, run);
  converge_start(env, run);
  if ($test$plusargs("HOST_IDEAL")) env.drv.scramble_odd = 1'b1;
  else converge_to_8way(env, run);
  converge_check(env, run, tone, SPUR_LIMIT_DBC);
  env.vif.wait_cycles(200);
endtask
