// The scoreboard must report a bank that differs from the one the design uses.
task automatic test_sb_selfcheck(tic_env env);
  int unsigned errors_before;
  int unsigned mismatches_before;
  use_tone(env, 0.8, 19);
  host_setup(env);
  env.vif.wait_cycles(100);
  errors_before = tb_errors;
  mismatches_before = env.sb.mismatches;
  tb_error_print_limit = tb_errors + 3;
  env.sb.corrupt_next_bank = 1'b1;
  random_commit(env, "corrupted expectation");
  env.vif.wait_cycles(300);

  // a core reset closes the corrupted run, then every error counts again
  env.core_reset_pulse(6);
  env.wait_swaps_seen(1000);
  $display("self-check: %0d mismatching beats reported", env.sb.mismatches - mismatches_before);
  if (env.sb.mismatches - mismatches_before < 250)
    tb_fail("scoreboard missed most beats of a corrupted bank");
  else tb_errors = errors_before;
  tb_error_print_limit = tb_errors + 30;
  random_commit(env, "clean commit");
  env.vif.wait_cycles(300);

  // AUTOMATIC UPDATE
  // One LSB of gain in the predicted update must show in the store check and in the stream.
  env.write_reg(ADDR_BATCH, 12);
  env.set_ctrl(1'b1, MODE_16WAY);
  env.set_stages(STAGE_AUTO, STAGE_AUTO, STAGE_AUTO);
  env.commit("calibration on");
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(5000);
  errors_before = tb_errors;
  mismatches_before = env.sb.mismatches;
  begin
    int unsigned store_before = env.sb.store_mismatches;
    tb_error_print_limit = tb_errors + 3;
    env.sb.corrupt_next_update = 1'b1;
    env.vif.wait_cycles(2 * (GUARD_CLOCKS + 4096));
    env.core_reset_pulse(6);
    env.wait_swaps_seen(1000);
    $display("self-check: %0d store and bank mismatches, %0d mismatching beats",
             env.sb.store_mismatches - store_before, env.sb.mismatches - mismatches_before);
    if (env.sb.store_mismatches == store_before)
      tb_fail("scoreboard missed a wrong store after an automatic update");
    else if (env.sb.mismatches - mismatches_before < 1000)
      tb_fail("scoreboard missed most beats of a wrong automatic update");
    else tb_errors = errors_before;
  end
  tb_error_print_limit = tb_errors + 30;
  env.vif.wait_cycles(300);
endtask
