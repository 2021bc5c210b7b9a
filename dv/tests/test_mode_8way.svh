task automatic change_mode(tic_env env, mode_e mode, string what);
  logic [31:0] value;
  int segments = env.sb.segments;
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  env.set_ctrl(1'b0, mode);
  randomize_ovr(env, 16);
  env.commit(what);
  env.wait_commit_done(what, 1000);
  env.wait_swaps_seen(2000);
  env.vif.wait_cycles(100);
  tb_check(env.sb.segments == segments + 1, $sformatf(
           "%s: %0d output gaps", what, env.sb.segments - segments));
  $display("%s: output gap of %0d clocks", what, env.sb.last_gap_length);
  tb_check(env.sb.last_gap_length >= MODE_DRAIN_CLOCKS, $sformatf(
           "%s: tvalid low for only %0d clocks", what, env.sb.last_gap_length));
  tb_check(env.sb.last_gap_length <= MODE_DRAIN_CLOCKS + 4, $sformatf(
           "%s: tvalid low for %0d clocks", what, env.sb.last_gap_length));
  env.apb.read(ADDR_IRQ_STATUS, value);
  tb_check(value[IRQ_MODE_DONE], $sformatf("%s: MODE_DONE not set", what));
  env.apb.read_check(ADDR_STATUS, 32'(mode) << 2, 32'h4, "STATUS applied mode");
  env.check_live(what);
endtask

task automatic test_mode_8way(tic_env env);
  use_tone(env, 0.6, 23);
  host_setup(env);
  random_commit(env, "16-way commit");
  env.vif.wait_cycles(150);

  change_mode(env, MODE_8WAY, "to 8-way");
  env.drv.scramble_odd = 1'b1;
  env.vif.wait_cycles(100);
  // flags on odd channels are ignored, even channels count
  env.drv.force_ovr(env.vif.cycle + 20, 16'h0020);
  env.drv.force_clip_code(env.vif.cycle + 60, 16'h0010);
  env.drv.drop_valid(env.vif.cycle + 100, 1);
  env.vif.wait_cycles(200);
  random_commit(env, "8-way commit 1");
  use_noise(env, 0.3);
  env.vif.wait_cycles(100);
  random_commit(env, "8-way commit 2");
  env.vif.wait_cycles(150);

  env.drv.scramble_odd = 1'b0;
  change_mode(env, MODE_16WAY, "back to 16-way");
  env.vif.wait_cycles(300);

  // a few more round trips with random spacing
  for (int k = 0; k < 3; k++) begin
    change_mode(env, MODE_8WAY, $sformatf("to 8-way %0d", k));
    env.vif.wait_cycles($urandom_range(20, 400));
    random_commit(env, $sformatf("8-way commit %0d", k + 3));
    change_mode(env, MODE_16WAY, $sformatf("to 16-way %0d", k));
    env.vif.wait_cycles($urandom_range(20, 400));
  end
endtask
