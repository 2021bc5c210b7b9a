task automatic test_flags(tic_env env);
  int unsigned at;
  use_tone(env, 0.5, 77);
  host_setup(env);
  env.vif.wait_cycles(100);
  at = env.vif.cycle + 20;

  // CLIP
  env.drv.force_clip_code(at, 16'h0008);
  env.drv.force_zero_code(at + 40, 16'h0080);
  env.drv.force_ovr(at + 80, 16'h1000);
  // code 0 while invalid is not a clip, the invalid flag covers it
  env.drv.drop_valid(at + 120, 1);
  env.drv.force_zero_code(at + 120, 16'hFFFF);

  // INTERFERENCE, a level at edge t flags the samples of edge t + 2
  env.drv.pulse_interf(at + 160, 1);
  env.drv.pulse_interf(at + 200, 3);

  env.vif.wait_cycles(320);
  check_qual_window(env, at, "clip code 4095");
  check_qual_window(env, at + 40, "clip code 0");
  check_qual_window(env, at + 80, "overrange flag");
  check_qual_window(env, at + 120, "invalid code 0");
  check_qual_window(env, at + 162, "one-clock interference");
  for (int unsigned c = at + 202 - 6; c <= at + 204 + 6; c++)
    tb_check(qual_of_input(env, c) === 16'h0, $sformatf("interference: cycle %0d qualified", c));
  tb_check(qual_of_input(env, at + 195) === 16'hFFFF, "interference window starts early");
  tb_check(qual_of_input(env, at + 211) === 16'hFFFF, "interference window ends late");

  // random flags under random commits
  for (int k = 0; k < 4; k++) begin
    int unsigned base = env.vif.cycle + 10;
    for (int j = 0; j < 6; j++) begin
      int unsigned c = base + $urandom_range(0, 150);
      case ($urandom_range(
          0, 3
      ))
        0: env.drv.force_ovr(c, 16'(1 << $urandom_range(0, 15)));
        1: env.drv.force_clip_code(c, 16'(1 << $urandom_range(0, 15)));
        2: env.drv.pulse_interf(c, $urandom_range(1, 4));
        default: env.drv.drop_valid(c, 1);
      endcase
    end
    random_commit(env, $sformatf("flags commit %0d", k));
    env.vif.wait_cycles(200);
  end
endtask
