// A transfer that waits in the register file's reset completes in the same clock as the
// automatic commit of the reset values, so a setting it writes is taken by that commit, and an
// APPLY it writes is the same commit.
localparam int APB_COMMIT_LOW = 8;  // presetn low, in clocks
localparam int APB_COMMIT_ISSUE = 5;  // clocks into the pulse at which the transfer is issued

// Register file reset with one write issued inside it. The model gets a single commit with the
// register image as it is after that write.
task automatic apb_reset_with_write(tic_env env, logic [11:0] addr, logic [31:0] data,
                                    string what, output int unsigned release_cycle,
                                    output int unsigned write_end);
  bit done = 1'b0;
  env.vif.drive_point();
  env.vif.presetn = 1'b0;
  env.reset_image();
  env.vif.wait_cycles(APB_COMMIT_ISSUE - 1);
  fork
    begin
      env.apb.write(addr, data);
      done = 1'b1;
    end
  join_none
  env.vif.wait_cycles(APB_COMMIT_LOW - APB_COMMIT_ISSUE);
  tb_check(env.vif.pready === 1'b0, $sformatf("%s: pready high in the register file reset", what));
  env.vif.drive_point();
  env.vif.presetn = 1'b1;
  release_cycle = env.vif.cycle;

  env.reset_image();
  if (addr != ADDR_COMMIT) env.image[addr] = data;
  env.register_reset_commit(release_cycle, what);

  while (!done) env.vif.wait_cycles(1);
  write_end = env.apb.last_end_cycle;
  tb_check(write_end > release_cycle + 3 && write_end <= release_cycle + 8, $sformatf(
           "%s: the write issued in the reset completed in clock %0d, release in %0d",
           what,
           write_end,
           release_cycle
           ));
endtask

// no guard start at the framer over the given number of clocks
task automatic expect_no_guard(tic_env env, int unsigned clocks, string what);
  int unsigned starts = 0;
  repeat (clocks) begin
    env.vif.wait_cycles(1);
    if (env.vif.guard_start === 1'b1) starts++;
  end
  tb_check(starts == 0, $sformatf("%s: %0d guard starts in %0d clocks", what, starts, clocks));
endtask

task automatic test_reset_apb_commit(tic_env env);
  localparam int PERIOD_DEFAULT = GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT);
  int unsigned release_cycle;
  int unsigned write_end;
  logic [31:0] status;
  logic [31:0] value;
  int epoch;

  tb_watchdog_cycles = 3 * PERIOD_DEFAULT;
  use_tone(env, 0.7, 211);
  host_setup(env);
  random_commit(env, "override values before the resets");
  env.vif.wait_cycles(150);

  // CTRL WRITTEN IN THE RESET
  // The reset values enable calibration, and the write turns it off again before the commit
  // point, so the single commit must leave the loop off.
  env.apb.read(ADDR_STATUS, status);
  epoch = int'(status[15:8]);
  apb_reset_with_write(env, ADDR_CTRL, 32'h0, "CTRL cleared in the register file reset",
                       release_cycle, write_end);
  check_rw_image(env, ADDR_CTRL, "CTRL written in the register file reset");
  env.wait_commit_done("register reset commit with CTRL cleared", COMMIT_IDLE_CLOCKS + 100,
                       (epoch + 1) % 256);
  env.wait_swaps_seen(1000);
  env.apb.read_check(ADDR_STATUS, 32'h0, 32'h0000_000B, "STATUS after the commit with CTRL cleared");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'd1, '1,
                     "CNT_SWAP after the commit with CTRL cleared");
  env.apb.read(ADDR_IRQ_STATUS, value);
  tb_check(value[IRQ_COMMIT_DONE], "COMMIT_DONE not set by the commit with CTRL cleared");
  env.check_live("after the commit with CTRL cleared");
  expect_no_guard(env, PERIOD_DEFAULT + 400, "calibration cleared in the register file reset");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'd1, '1,
                     "CNT_SWAP one batch period after the commit with CTRL cleared");

  // APPLY WRITTEN IN THE RESET
  // The host APPLY completes in the clock of the automatic one, so both are one commit with one
  // swap. Calibration is off before it, so the commit point comes within the idle bound.
  env.apb.read(ADDR_STATUS, status);
  epoch = int'(status[15:8]);
  apb_reset_with_write(env, ADDR_COMMIT, 32'h1 << COMMIT_APPLY,
                       "APPLY in the register file reset", release_cycle, write_end);
  env.wait_commit_done("register reset commit with APPLY", COMMIT_IDLE_CLOCKS + 100,
                       (epoch + 1) % 256);
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(2 * COMMIT_IDLE_CLOCKS);
  env.apb.read(ADDR_STATUS, status);
  tb_check(int'(status[15:8]) == (epoch + 1) % 256 && !status[3], $sformatf(
           "STATUS 0x%08h after APPLY in the register file reset, expected epoch %0d and no commit pending",
           status,
           (epoch + 1) % 256
           ));
  tb_check(status[1:0] == CAL_ACQUIRE, $sformatf(
           "state %0d after the reset values enabled calibration", status[1:0]));
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'd1, '1,
                     "CNT_SWAP after APPLY in the register file reset");
  env.check_live("after APPLY in the register file reset");
  env.vif.wait_cycles(300);
endtask
