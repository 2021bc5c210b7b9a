task automatic test_cal_ref_power(tic_env env);
  localparam int DEPTH = 12;
  // A tone at a quarter of the channel rate has a highpass power of A^2 / 4 per sample, so half
  // full scale over 2^12 samples gives P_ref = 2^38.
  localparam int POWER_LOG2 = 38;
  localparam real TONE_FREQ = 13.0 / 64.0;
  tic_cal_steps cal = new(env);
  real amplitude[2] = '{0.49, 0.51};
  int mu_gain[2] = '{1, 2};
  tic_src_tone tone;
  store_t old_store;
  store_t after;
  int unsigned guard;

  cal.setup(DEPTH, amplitude[0], 0.015, 0.002, 0.05);
  tone = new(amplitude[0], TONE_FREQ, 0.4);
  env.drv.set_source(tone);
  env.release_core("core release with calibration");
  old_store = ref_neutral_store();

  foreach (amplitude[side]) begin
    if (side > 0) begin
      cal.wait_offset(GUARD_CLOCKS + 1000);
      env.write_reg(ADDR_MU, {env.image[ADDR_MU][31:4], 4'(mu_gain[side])});
      cal.wait_guard(guard);
      tone = new(amplitude[side], TONE_FREQ, 0.4);
      env.drv.set_source(tone);
      cal.wait_model(guard);
      cal.wait_updates(0);
      cal.read_live(old_store);
    end
    for (int k = 0; k < 3; k++) begin
      string what = $sformatf(
          "amplitude %.2f MU.gain %0d update %0d", amplitude[side], mu_gain[side], k
      );
      cal_record_t record;
      longint power_sum = 0;
      longint power_ref;
      real ratio;

      cal.wait_updates(1);
      record = cal.last();
      cal.read_live(after);
      tb_check(int'(record.cfg.mu_gain) == mu_gain[side], $sformatf(
               "%s: model latched MU.gain %0d", what, record.cfg.mu_gain));

      // REFERENCE POWER FROM THE PREDICTED STATISTIC
      for (int m = 0; m < NUM_CHANNELS; m++) power_sum += record.stats.highpass[m];
      power_ref = power_sum / NUM_CHANNELS;
      ratio = real'(power_ref) / real'(longint'(1) <<< POWER_LOG2);
      if (side == 0)
        tb_check(
            ratio >= 0.93 && ratio < 1.0, $sformatf(
            "%s: P_ref %0d is %.4f of 2^%0d, stimulus is wrong", what, power_ref, ratio, POWER_LOG2
            ));
      else
        tb_check(
            ratio > 1.0 && ratio <= 1.07, $sformatf(
            "%s: P_ref %0d is %.4f of 2^%0d, stimulus is wrong", what, power_ref, ratio, POWER_LOG2
            ));

      // GAIN STEP IS EXACTLY -rnd(E, 2 + MU.gain)
      for (int m = 0; m < NUM_CHANNELS; m++) begin
        tic_ref_cal_pkg::ref_div_t e = tic_ref_cal_pkg::ref_div(
            record.stats.highpass[m] - power_ref, longint'(power_ref)
        );
        longint expected = -tic_ref_cal_pkg::ref_rnd(longint'(e.quot), 2 + mu_gain[side]);
        longint seen = longint'(after[m].gain) - longint'(old_store[m].gain);
        tb_check(!e.ovf && tic_ref_cal_pkg::ref_abs(expected) < longint'(env.applied.slew.gain),
                 $sformatf(
                 "%s: channel %0d step %0d would be limited, stimulus is wrong", what, m, expected
                 ));
        tb_check(seen == expected, $sformatf(
                 "%s: channel %0d gain step %0d, expected %0d (P %0d, P_ref %0d, E %0d)",
                 what,
                 m,
                 seen,
                 expected,
                 record.stats.highpass[m],
                 power_ref,
                 e.quot
                 ));
      end
      cal.compare_store(after, what);
      $display("%s: P_ref %0d (%.4f of 2^%0d)", what, power_ref, ratio, POWER_LOG2);
      old_store = after;
    end
  end
  cal.check_final("reference power end");
endtask
