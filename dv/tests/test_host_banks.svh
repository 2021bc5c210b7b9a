task automatic test_host_banks(tic_env env);
  logic [31:0] swaps;
  env.drv.kind = tic_adc_driver::SRC_RANDOM;
  host_setup(env);
  env.check_live("setup");
  for (int k = 0; k < 24; k++) begin
    if (k == 6) use_tone(env, 0.9, 131);
    if (k == 14) use_noise(env, 0.3);
    random_commit(env, $sformatf("host commit %0d", k));
    env.vif.wait_cycles($urandom_range(10, 300));
    if (k % 3 == 2) env.check_live($sformatf("after host commit %0d", k));
  end
  env.read_counter(CNT_SWAP, swaps);
  tb_check(swaps == env.commits_expected, $sformatf(
           "CNT_SWAP %0d after %0d commits", swaps, env.commits_expected));
  env.vif.wait_cycles(200);
endtask
