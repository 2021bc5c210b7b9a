task automatic test_cal_commit(tic_env env);
  localparam int DEPTH = 12;
  int unsigned period = GUARD_CLOCKS + (1 << DEPTH);
  logic [31:0] swaps;
  logic [31:0] value;

  use_tone(env, 0.7, 211);
  env.start();
  env.set_ctrl(1'b1, MODE_16WAY);
  env.write_reg(ADDR_BATCH, DEPTH);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  randomize_ovr(env, 16);
  env.release_core("first commit with calibration");
  env.wait_swaps_seen(period);
  tb_check(env.sb.cal_schedule, "batch schedule not started");
  env.check_live("first commit");
  env.cal_checkpoint("first commit");

  for (int k = 0; k < 4; k++) begin
    string what = $sformatf("calibration commit %0d", k);
    int unsigned write_cycle;
    int unsigned guard;
    env.vif.wait_cycles($urandom_range(100, period - 400));
    env.wait_quiet(300);
    guard = env.sb.next_guard(env.vif.cycle);
    case (k)
      1: begin
        // a second APPLY while pending merges into the same swap
        randomize_ovr(env, 16);
        env.commit(what);
        env.apb.write(ADDR_COMMIT, 32'h1);
      end
      2: begin
        // override values written while pending take effect in that commit
        randomize_ovr(env, 4);
        env.commit_write(write_cycle);
        randomize_ovr(env, 16);
        env.write_reg(ADDR_STAGE, {26'h0, STAGE_OVERRIDE, STAGE_FREEZE, STAGE_OVERRIDE});
        env.commit_expect(what, write_cycle);
      end
      default: begin
        randomize_ovr(env, 16);
        env.commit(what);
      end
    endcase
    tb_check(env.vif.cycle < guard - 20, "commit writes ran into the guard");
    env.vif.wait_cycles(20);
    env.apb.read(ADDR_STATUS, value);
    tb_check(value[3], $sformatf("%s: COMMIT_PENDING clear before the guard", what));
    env.wait_commit_done(what, period + 200);
    env.wait_swaps_seen(period);
    env.check_live(what);
    env.cal_checkpoint(what);
  end

  // every batch swaps, so the count is that of the model, not of the commits
  env.wait_quiet(300);
  env.read_counter(CNT_SWAP, swaps);
  tb_check(swaps == env.sb.swaps_expected, $sformatf(
           "CNT_SWAP %0d after %0d commits, the model has %0d swaps",
           swaps,
           env.commits_expected,
           env.sb.swaps_expected
           ));
  tb_check(env.sb.updates_done >= 4, $sformatf(
           "only %0d automatic updates in the test", env.sb.updates_done));
  for (int i = CNT_ABORT_CLIP; i <= CNT_ABORT_POWER; i++) begin
    env.apb.read(12'(ADDR_CNT_BASE + 4 * i), value);
    if (value != 0) $display("note: abort counter %0d is %0d", i, value);
  end
  env.vif.wait_cycles(300);
endtask
