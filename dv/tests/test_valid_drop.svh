task automatic test_valid_drop(tic_env env);
  int unsigned at;
  use_tone(env, 0.6, 45);
  host_setup(env);
  env.vif.wait_cycles(100);
  at = env.vif.cycle + 20;
  env.drv.drop_valid(at, 1);
  env.drv.drop_valid(at + 60, 1);
  env.drv.drop_valid(at + 120, 3);
  env.drv.drop_valid(at + 200, 40);
  env.drv.drop_valid(at + 300, 1);
  env.drv.drop_valid(at + 308, 1);
  env.vif.wait_cycles(400);
  check_qual_window(env, at, "single drop");
  check_qual_window(env, at + 60, "single drop");
  for (int unsigned c = at + 120 - 6; c <= at + 122 + 6; c++)
    tb_check(qual_of_input(env, c) === 16'h0, $sformatf("three-clock drop: cycle %0d qualified", c
             ));
  tb_check(qual_of_input(env, at + 113) === 16'hFFFF, "three-clock drop: window too wide");
  tb_check(qual_of_input(env, at + 129) === 16'hFFFF, "three-clock drop: window too wide");
  for (int unsigned c = at + 300 - 6; c <= at + 308 + 6; c++)
    tb_check(qual_of_input(env, c) === 16'h0, $sformatf("close drops: cycle %0d qualified", c));
  random_commit(env, "after drops");
  env.drv.drop_valid(env.vif.cycle + 10, 2);
  env.vif.wait_cycles(200);

  // random drops with commits in between
  for (int k = 0; k < 12; k++) begin
    int unsigned base = env.vif.cycle + 10;
    for (int j = 0; j < 4; j++)
    env.drv.drop_valid(base + $urandom_range(0, 250), $urandom_range(1, 12));
    if (k % 3 == 0) random_commit(env, $sformatf("drop commit %0d", k));
    env.vif.wait_cycles(300);
  end
endtask
