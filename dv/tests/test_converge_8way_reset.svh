// 8-WAY CONVERGENCE FROM THE CORE RESET
// CTRL.MODE is written before the core leaves reset, so unlike converge_8way the clocks count
// from the reset itself.
task automatic test_converge_8way_reset(tic_env env);
  converge_case_t run;
  tic_src_tone tone;
  int unsigned released;
  int index;

  tb_watchdog_cycles = 300000;
  run.name = "converge_8way_reset";
  run.channels = NUM_CHANNELS / 2;
  run.seed = test_seed();
  index = int'(run.seed % (CONVERGE_TONES * CONVERGE_PATTERNS));
  run.fraction = converge_tone(index % CONVERGE_TONES);
  run.pattern = converge_pattern(index / CONVERGE_TONES);
  run.skew_max = REF_SKEW_MAX;
  tone = converge_source(env, run);

  run.window_epoch = WINDOW_EPOCH;
  env.sb.cal_period = GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT);
  env.start();
  env.set_ctrl(1'b1, MODE_8WAY);
  env.drv.scramble_odd = 1'b1;
  released = env.vif.cycle;
  env.release_core("core reset release, 8-way calibration from reset");
  env.vif.wait_cycles(LATENCY + 16);
  run.origin = 0;
  for (int unsigned k = released; k < env.vif.cycle; k++)
    if (env.mon.tvalid_at.exists(k) && env.mon.tvalid_at[k]) begin
      run.origin = k - LATENCY - 1;
      break;
    end
  if (run.origin == 0) $fatal(1, "%s: no valid beat after the core reset", run.name);
  tb_check(run.origin + LATENCY + 1 <= released + LATENCY + 8, $sformatf(
           "%s: first beat in cycle %0d, %0d clocks after the release",
           run.name,
           run.origin + LATENCY + 1,
           run.origin + LATENCY + 1 - released
           ));

  converge_check(env, run, tone, SPUR_LIMIT_DBC);
  env.vif.wait_cycles(200);
endtask
