// GAIN CONVERGENCE AROUND A POWER OF TWO
// A normalization by the leading one of the reference power would nearly double the loop gain
// just below 2^38, so the residuals are followed on both sides of it.
localparam int CONVERGE_POWER_DEPTH = 12;
localparam int CONVERGE_POWER_LOG2 = 38;
localparam int CONVERGE_POWER_UPDATES = 6;
localparam real CONVERGE_POWER_GAIN_ERROR = 0.03;
localparam real CONVERGE_POWER_NOISE = 0.0006;  // residual from the code steps of the tone
localparam real CONVERGE_POWER_SLACK = 0.1;  // of the previous residual, for the E^2 term
localparam real CONVERGE_POWER_FINAL = 0.002;

// residual gain error of every channel, the corrected gain against the rms over the channels
function automatic void converge_power_residuals(tic_env env, store_t live,
                                                 output real residual[NUM_CHANNELS]);
  real corrected[NUM_CHANNELS];
  real power = 0.0;
  real rms;
  foreach (corrected[m]) begin
    corrected[m] = (1.0 + env.drv.conv.channel[m].gain_error) * real'(live[m].gain) /
        real'(GAIN_ONE);
    power += corrected[m] * corrected[m] / real'(NUM_CHANNELS);
  end
  rms = $sqrt(power);
  foreach (corrected[m]) residual[m] = corrected[m] / rms - 1.0;
endfunction

task automatic test_cal_ref_power_converge(tic_env env);
  localparam real TONE_FREQ = 13.0 / 64.0;  // P_ref = 2^38 at half full scale, see cal_ref_power
  tic_cal_steps cal = new(env);
  tic_rng rng = env.drv.conv.generator();
  real amplitude[2] = '{0.488, 0.512};
  real mu = 1.0 / real'(1 << env.image[ADDR_MU][3:0]);
  tic_src_tone tone;
  store_t live;
  real residual[NUM_CHANNELS];
  real previous[NUM_CHANNELS];
  int unsigned guard;

  tb_watchdog_cycles = 150000;
  cal.setup(CONVERGE_POWER_DEPTH, amplitude[0], CONVERGE_POWER_GAIN_ERROR, 0.0, 0.0);
  tone = new(amplitude[0], TONE_FREQ, 0.4);
  env.drv.set_source(tone);
  env.release_core("core release with calibration");
  live = ref_neutral_store();

  foreach (amplitude[side]) begin
    real worst;
    real worst_ratio_error = 0.0;
    if (side > 0) begin
      // new gain errors and the louder tone from the guard of a batch on
      cal.wait_offset(GUARD_CLOCKS + 1000);
      cal.wait_guard(guard);
      tone = new(amplitude[side], TONE_FREQ, 0.4);
      env.drv.set_source(tone);
      foreach (residual[m])
      env.drv.conv.channel[m].gain_error =
          rng.uniform_range(-CONVERGE_POWER_GAIN_ERROR, CONVERGE_POWER_GAIN_ERROR);
      cal.wait_model(guard);
      cal.wait_updates(0);
      cal.read_live(live);
    end
    converge_power_residuals(env, live, previous);
    worst = 0.0;
    foreach (previous[m])
    if ((previous[m] < 0.0 ? -previous[m] : previous[m]) > worst)
      worst = previous[m] < 0.0 ? -previous[m] : previous[m];
    tb_check(
        worst > 0.5 * CONVERGE_POWER_GAIN_ERROR, $sformatf(
        "amplitude %.3f: largest starting residual %.4f, stimulus is weak", amplitude[side], worst
        ));

    for (int k = 0; k < CONVERGE_POWER_UPDATES; k++) begin
      string what = $sformatf("amplitude %.3f update %0d", amplitude[side], k);
      cal_record_t record;
      longint power_sum = 0;
      real ratio;

      cal.wait_updates(1);
      record = cal.last();
      cal.read_live(live);
      cal.compare_store(live, what);

      // REFERENCE POWER ON THE INTENDED SIDE OF 2^38
      for (int m = 0; m < NUM_CHANNELS; m++) power_sum += record.stats.highpass[m];
      ratio = real'(power_sum / NUM_CHANNELS) / real'(longint'(1) <<< CONVERGE_POWER_LOG2);
      tb_check(side == 0 ? (ratio >= 0.93 && ratio < 1.0) : (ratio > 1.0 && ratio <= 1.07),
               $sformatf(
               "%s: P_ref is %.4f of 2^%0d, stimulus is wrong", what, ratio, CONVERGE_POWER_LOG2));

      // EVERY RESIDUAL SHRINKS BY 1 - MU
      converge_power_residuals(env, live, residual);
      foreach (residual[m]) begin
        real expected = (1.0 - mu) * previous[m];
        real size = previous[m] < 0.0 ? -previous[m] : previous[m];
        real error = residual[m] - expected;
        if (error < 0.0) error = -error;
        tb_check(error <= CONVERGE_POWER_SLACK * size + CONVERGE_POWER_NOISE, $sformatf(
                 "%s: channel %0d residual %.5f after %.5f, expected %.5f for a loop gain of %.3f",
                 what,
                 m,
                 residual[m],
                 previous[m],
                 expected,
                 mu
                 ));
        if (size > 4.0 * CONVERGE_POWER_NOISE) begin
          tb_check(residual[m] * previous[m] > 0.0, $sformatf(
                   "%s: channel %0d residual changed sign from %.5f to %.5f",
                   what,
                   m,
                   previous[m],
                   residual[m]
                   ));
          if (error / size > worst_ratio_error) worst_ratio_error = error / size;
        end
      end
      previous = residual;
    end

    worst = 0.0;
    foreach (residual[m])
    if ((residual[m] < 0.0 ? -residual[m] : residual[m]) > worst)
      worst = residual[m] < 0.0 ? -residual[m] : residual[m];
    tb_check(worst <= CONVERGE_POWER_FINAL, $sformatf(
             "amplitude %.3f: largest residual %.5f after %0d updates",
             amplitude[side],
             worst,
             CONVERGE_POWER_UPDATES
             ));
    $display("amplitude %.3f: largest residual %.5f after %0d updates, step error up to %.3f",
             amplitude[side], worst, CONVERGE_POWER_UPDATES, worst_ratio_error);
  end
  cal.check_final("reference power convergence end");
endtask
