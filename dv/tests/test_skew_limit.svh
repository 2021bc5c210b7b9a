// SKEW CORNER
// Split skews of +-0.15 Ts move neighbouring differences by 0.3 of an interval, inside the slip
// window of half an interval, so every batch updates the skew. The spur is held to the float
// loop model of the same draw.
localparam real SKEW_LIMIT_MARGIN_DB = 1.5;

task automatic test_skew_limit(tic_env env);
  converge_case_t run;
  tic_src_tone tone;
  run.name = "skew_limit";
  run.channels = NUM_CHANNELS;
  run.seed = test_seed();
  run.pattern = "split";
  run.skew_max = 0.15;
  run.fraction = 0.90;
  void'($value$plusargs("PATTERN=%s", run.pattern));
  tone = converge_source(env, run);
  converge_start(env, run);
  converge_check(env, run, tone, 0.0, SKEW_LIMIT_MARGIN_DB);
  env.vif.wait_cycles(200);
endtask

// The same corner in 8-way mode, reached by a commit after the first 16-way batch as in
// converge_8way. The split pattern runs over the even channels, and the cascade keeps the spur
// well below the target there ("Worst interleaving spur" in doc/filters.rst), so the window is
// held to -60 dBc and to the float loop model's SNDR.
task automatic test_skew_limit_8way(tic_env env);
  converge_case_t run;
  tic_src_tone tone;
  run.name = "skew_limit_8way";
  run.channels = NUM_CHANNELS / 2;
  run.seed = test_seed();
  run.pattern = "split";
  run.skew_max = 0.15;
  run.fraction = 0.90;
  void'($value$plusargs("PATTERN=%s", run.pattern));
  tone = converge_source(env, run);
  converge_start(env, run);
  converge_to_8way(env, run);
  converge_check(env, run, tone, SPUR_LIMIT_DBC);
  env.vif.wait_cycles(200);
endtask
