task automatic test_reset_core(tic_env env);
  logic [31:0] value;
  logic [31:0] clips;
  use_tone(env, 0.8, 301);
  host_setup(env);
  random_commit(env, "before reset 1");
  env.vif.wait_cycles(200);

  // LONG CORE RESET WITH ACCESSES INSIDE
  env.vif.drive_point();
  env.vif.rst_n = 1'b0;
  env.sb.core_reset(env.vif.cycle);
  env.vif.wait_cycles(6);
  // clipped samples while the core is in reset are not counted
  env.read_counter(CNT_CLIP, clips);
  for (int k = 0; k < 4; k++) env.drv.force_clip_code(env.vif.cycle + 2 + k, 16'hFFFF);
  env.apb.read(ADDR_LIVE_GAIN + 12, value, 1'b1);
  env.apb.read(ADDR_LIVE_SKEW + 40, value, 1'b1);
  env.apb.read_check(ADDR_STATUS, 32'h1_0000, 32'h1_0000, "STATUS.CORE_RESET");
  foreach (env.image[addr]) check_rw_image(env, addr, "kept in core reset");
  // requested values written during the reset are taken at the release
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), clips, '1, "CNT_CLIP in core reset");
  randomize_ovr(env, 16);
  env.release_core("core reset 1 release");
  env.apb.read_check(ADDR_CTRL, env.image[ADDR_CTRL], '1, "CTRL in the first clock after release");
  env.wait_swaps_seen(1000);
  env.apb.read_check(ADDR_STATUS, 32'h0000_0100, 32'h0001_FF0F, "STATUS after the reset commit");
  env.check_live("after core reset 1");
  env.vif.wait_cycles(100);

  // SHORTEST RESET, WRITE IN THE FIRST CLOCK AFTER RELEASE
  random_commit(env, "before reset 2");
  env.vif.wait_cycles($urandom_range(30, 90));
  env.core_reset_pulse(4, "core reset 2 release");
  env.write_reg(ADDR_QUAL_TONE, 32'h5A);
  check_rw_image(env, ADDR_QUAL_TONE, "write in the first clock after release");
  env.wait_swaps_seen(1000);
  env.check_live("after core reset 2");
  foreach (env.image[addr]) check_rw_image(env, addr, "kept over core reset 2");
  random_commit(env, "after reset 2");
  env.vif.wait_cycles(300);
endtask
