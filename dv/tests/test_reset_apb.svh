task automatic test_reset_apb(tic_env env);
  bounds_t wide;
  logic [31:0] value;
  use_tone(env, 0.7, 97);
  host_setup(env);

  // store outside the reset bounds, so that the automatic commit has to clamp it
  wide.gain_min   = gain_t'(40000);
  wide.gain_max   = gain_t'(100000);
  wide.offset_min = offset_t'(-100000);
  wide.offset_max = offset_t'(100000);
  wide.skew_min   = skew_t'(-60000);
  wide.skew_max   = skew_t'(60000);
  env.set_bounds(wide);
  randomize_ovr(env, 16);
  env.commit("wide bounds");
  env.wait_commit_done("wide bounds", 1000);
  env.wait_swaps_seen(1000);
  env.check_live("wide bounds");
  env.write_reg(ADDR_IRQ_ENABLE, 32'h3FF);
  env.vif.wait_cycles(137);

  // REGISTER FILE RESET, THE CORE KEEPS STREAMING
  env.apb_reset_pulse(10);
  env.apb.read_check(ADDR_CTRL, 32'h1, '1, "CTRL in the first clock after release");
  foreach (env.image[addr]) check_rw_image(env, addr, "reset value after register reset");
  env.wait_commit_done("register reset commit", 1000, 3);
  env.wait_swaps_seen(1000);
  env.check_live("after register reset");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'd1, '1, "CNT_SWAP after register reset");
  env.apb.read(ADDR_IRQ_STATUS, value);
  tb_check(value[IRQ_COMMIT_DONE], "COMMIT_DONE not set by the automatic commit");
  tb_check(env.vif.irq === 1'b0, "irq_o high with the enables reset");
  env.vif.wait_cycles(400);
endtask
