// A host rollback next to the commit point of a commit that is pending at the first guard behind
// the enabling swap. The commit point is the clock after that swap, so a rollback whose access
// clock is the swap clock or earlier acts in that commit, and one from the commit point on waits
// for the next guard ("Where requests meet" in doc/interface.rst).
localparam int GUARD_ROLLBACK_DEPTH = 12;
localparam int GUARD_ROLLBACK_ROUNDS = 10;

class tic_guard_rollback_steps;

  tic_env env;
  tic_cal_steps cal;
  int unsigned swap_clock;  // first swap of u_coef after the enabling write

  function new(tic_env env, tic_cal_steps cal);
    this.env = env;
    this.cal = cal;
  endfunction

  task automatic watch_swap(int unsigned from);
    swap_clock = 0;
    while (env.vif.cycle < from + 4 * COMMIT_IDLE_CLOCKS) begin
      env.vif.wait_cycles(1);
      if (env.vif.coef_swap === 1'b1) begin
        swap_clock = env.vif.cycle;
        return;
      end
    end
  endtask

  // writes ROLLBACK with its access clock in the given cycle
  task automatic rollback_at(int unsigned access, string what, output int unsigned write_cycle);
    while (env.vif.cycle + 2 < access) env.vif.wait_cycles(1);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_ROLLBACK);
    write_cycle = env.apb.last_end_cycle;
    env.sb.host_commit(env.requested(), env.ovr_values(), write_cycle, what, 1'b0, 1'b1);
  endtask

endclass

task automatic test_cal_commit_guard_rollback(tic_env env);
  tic_cal_steps cal = new(env);
  tic_guard_rollback_steps steps = new(env, cal);
  int offsets[$] = '{8, 0, 1, -1, 2};
  int lag = -1;  // clocks from the enabling write to its swap, from the round before
  bit merged_edge = 1'b0;  // a rollback in the swap clock was merged
  bit separate_edge = 1'b0;  // a rollback in the commit point was not
  logic [31:0] status;
  logic [31:0] rollbacks_before;
  logic [31:0] rollbacks_after;

  tb_watchdog_cycles = 160000;
  cal.setup(GUARD_ROLLBACK_DEPTH, 0.6, 0.002, 0.0005, 0.001);
  env.set_ctrl(1'b0, MODE_16WAY);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  randomize_ovr(env, 16);
  env.release_core("core release with calibration off");
  env.wait_swaps_seen(2000);
  env.vif.wait_cycles(200);

  for (
      int round = 0; round < GUARD_ROLLBACK_ROUNDS && !(merged_edge && separate_edge); round++
  ) begin
    string what = $sformatf("round %0d", round);
    int offset = offsets[round%offsets.size()];
    int unsigned first_write;
    int unsigned second_write;
    int unsigned write_cycle;
    int epoch;
    bit merged;

    // STORE AWAY FROM LAST-GOOD
    // With calibration off and every stage in override the store takes new host values, and the
    // enabling commit keeps them for the automatic gain and skew stages.
    env.set_ctrl(1'b0, MODE_16WAY);
    env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
    randomize_ovr(env, 16);
    env.commit({what, ": override values with calibration off"});
    env.wait_swaps_seen(2 * env.sb.batch_period + 2000);
    env.vif.wait_cycles(200);

    // ENABLE, SECOND COMMIT AND ROLLBACK
    env.set_ctrl(1'b1, MODE_16WAY);
    env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
    env.read_counter(CNT_ROLLBACK, rollbacks_before);
    env.apb.read(ADDR_STATUS, status);
    epoch = int'(status[15:8]);
    tb_check(!status[3], $sformatf("%s: COMMIT_PENDING set before the enabling commit", what));
    while (env.vif.cycle < env.last_settings_write + 12) env.vif.wait_cycles(1);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
    first_write = env.apb.last_end_cycle;
    env.commit_expect({what, ": enabling commit"}, first_write);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
    second_write = env.apb.last_end_cycle;
    env.commit_expect({what, ": commit behind the enabling swap"}, second_write);
    fork
      steps.watch_swap(first_write);
    join_none
    if (lag < 0)
      steps.rollback_at(second_write + COMMIT_IDLE_CLOCKS + 64, {what, ": rollback"}, write_cycle);
    else steps.rollback_at(first_write + lag + offset, {what, ": rollback"}, write_cycle);
    while (steps.swap_clock == 0 && env.vif.cycle < first_write + 4 * COMMIT_IDLE_CLOCKS)
    env.vif.wait_cycles(1);
    tb_check(steps.swap_clock != 0, $sformatf("%s: no swap after the enabling commit", what));
    if (steps.swap_clock == 0) return;
    lag = int'(steps.swap_clock - first_write);

    // OUTCOME
    // The rule: a rollback written up to the swap clock joins the second commit, so its swap
    // counts in CNT_ROLLBACK before the first batch ends. A later one waits for the next guard.
    merged = (write_cycle <= steps.swap_clock);
    do
    env.apb.read(ADDR_STATUS, status);
    while ((status[3] || int'(status[15:8]) != (epoch + 2) % 256) &&
           env.vif.cycle < second_write + GUARD_CLOCKS + 8);
    tb_check(!status[3] && int'(status[15:8]) == (epoch + 2) % 256, $sformatf(
             "%s: STATUS 0x%08h after the second commit, expected epoch %0d and no commit pending",
             what,
             status,
             (epoch + 2) % 256
             ));
    env.read_counter(CNT_ROLLBACK, rollbacks_after);
    $display(
        "[%0d] test: %s, enabling write %0d, swap %0d, rollback written %0d (%0d from the swap), merged %0d",
        env.vif.cycle, what, first_write, steps.swap_clock, write_cycle,
        int'(write_cycle) - int'(steps.swap_clock), merged);
    tb_check(rollbacks_after - rollbacks_before == 32'(merged), $sformatf(
             "%s: CNT_ROLLBACK rose by %0d by the second swap, rollback written %0d clocks from the enabling swap",
             what,
             rollbacks_after - rollbacks_before,
             int'(write_cycle) - int'(steps.swap_clock)
             ));
    cal.wait_model(steps.swap_clock + 8);
    tb_check(env.sb.last_point == steps.swap_clock + 1, $sformatf(
             "%s: model commit point %0d, not the clock after the swap in %0d, stimulus is wrong",
             what,
             env.sb.last_point,
             steps.swap_clock
             ));
    env.wait_swaps_seen(2 * env.sb.batch_period + 2000);
    if (write_cycle == steps.swap_clock) merged_edge = 1'b1;
    if (write_cycle == steps.swap_clock + 1) separate_edge = 1'b1;
    cal.check_store({what, ": after the rollback"});
  end
  tb_check(merged_edge && separate_edge, $sformatf(
           "no rollback in the swap clock (%0d) or in the commit point (%0d), stimulus is weak",
           merged_edge,
           separate_edge
           ));
  cal.check_final("commit guard rollback end");
endtask
