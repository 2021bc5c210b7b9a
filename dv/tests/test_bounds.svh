task automatic test_bounds(tic_env env);
  logic [31:0] clamps;
  logic [31:0] irq;
  logic [31:0] sat;
  longint sat_before;
  bounds_t narrow;

  use_noise(env, 0.35);
  host_setup(env);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);

  // OVERRIDE VALUES OUTSIDE THE BOUNDS
  for (int k = 0; k < 4; k++) begin
    env.read_counter(CNT_CLAMP, clamps);
    random_commit(env, $sformatf("clamped commit %0d", k), 50);
    env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_CLAMP), clamps + env.last_clamp_count, '1,
                       "CNT_CLAMP after an override load");
    env.apb.read(ADDR_IRQ_STATUS, irq);
    tb_check(irq[IRQ_CLAMP] == (env.last_clamp_count > 0), $sformatf(
             "IRQ_STATUS.CLAMP %0d after %0d clamps", irq[IRQ_CLAMP], env.last_clamp_count));
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    env.check_live($sformatf("clamped commit %0d", k));
    env.vif.wait_cycles($urandom_range(50, 200));
  end

  // NARROWER BOUNDS RE-CLAMP THE FROZEN STORE
  narrow.gain_min   = gain_t'($urandom_range(60000, 65536));
  narrow.gain_max   = gain_t'($urandom_range(65536, 70000));
  narrow.offset_min = offset_t'(-$urandom_range(0, 3000));
  narrow.offset_max = offset_t'($urandom_range(0, 3000));
  narrow.skew_min   = skew_t'(-$urandom_range(0, 6000));
  narrow.skew_max   = skew_t'($urandom_range(0, 6000));
  env.set_bounds(narrow);
  env.set_stages(STAGE_FREEZE, STAGE_FREEZE, STAGE_FREEZE);
  randomize_ovr(env, 16, 0);  // must not reach the store
  env.read_counter(CNT_CLAMP, clamps);
  env.commit("narrow bounds");
  env.wait_commit_done("narrow bounds", 1000);
  env.wait_swaps_seen(1000);
  tb_check(env.last_clamp_count > 0, "narrow bounds clamped nothing, pick narrower bounds");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_CLAMP), clamps + env.last_clamp_count, '1,
                     "CNT_CLAMP after narrowing");
  env.check_live("narrow bounds");
  env.vif.wait_cycles(300);

  // SATURATED OUTPUT SAMPLES
  env.restore_bounds();
  env.write_reg(ADDR_GAIN_MAX, 32'(131071));
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  for (int m = 0; m < 16; m++) begin
    chan_param_t value;
    value.gain   = gain_t'($urandom_range(70000, 131071));
    value.offset = offset_t'($urandom_range(0, 32767) - 16384);
    value.skew   = skew_t'($urandom_range(0, 65535) - 32768);
    env.set_ovr(m, value);
  end
  env.drv.kind = tic_adc_driver::SRC_MID;
  env.commit("high gain");
  env.wait_commit_done("high gain", 1000);
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(100);
  env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_SAT), 32'h0);
  sat_before = env.sb.sat_expected;
  env.drv.kind = tic_adc_driver::SRC_RANDOM;
  env.drv.random_lo = 0;
  env.drv.random_hi = 4095;
  env.vif.wait_cycles(400);
  env.drv.kind = tic_adc_driver::SRC_MID;
  env.vif.wait_cycles(200);
  env.read_counter(CNT_SAT, sat);
  tb_check(env.sb.sat_expected - sat_before > 0, "no saturated samples were produced");
  tb_check(longint'(sat) == env.sb.sat_expected - sat_before, $sformatf(
           "CNT_SAT %0d, model %0d", sat, env.sb.sat_expected - sat_before));
  env.vif.wait_cycles(100);
endtask
