// A mid-scale input over a whole batch leaves every highpass sum at zero, so the gain divisions
// of its update divide by a zero reference. DIV_OVF is raised whether that update is used or
// dropped, and a dropped update moves neither the state nor CNT_REJECT.
class tic_dropped_steps;

  tic_env env;
  tic_cal_steps cal;
  int unsigned guard;  // guard start of the batch held at mid-scale
  int unsigned next;  // guard start after it, whose commit point drops the update

  function new(tic_env env, tic_cal_steps cal);
    this.env = env;
    this.cal = cal;
  endfunction

  // the batch of the next guard start is held at mid-scale up to its last clock
  task automatic start_quiet_batch();
    cal.wait_guard(guard);
    env.vif.wait_cycles(16);
    env.drv.kind = tic_adc_driver::SRC_MID;
    next = guard + env.sb.batch_period;
    // the host request goes in the middle of the batch, far from both guard starts
    while (env.vif.cycle < guard + env.sb.batch_period / 2) env.vif.wait_cycles(1);
  endtask

  // back to the tone inside the next guard, then the update window and its events
  task automatic finish_quiet_batch(string what);
    longint power = 0;
    while (env.vif.cycle < next + 64) env.vif.wait_cycles(1);
    env.drv.kind = tic_adc_driver::SRC_MODEL;
    cal.catch_up(next + GUARD_CLOCKS + 100);
    foreach (env.sb.update_stats.highpass[m]) power += env.sb.update_stats.highpass[m];
    tb_check(power == 0, $sformatf(
             "%s: the quiet batch has a highpass sum of %0d, stimulus is wrong", what, power));
    env.wait_swaps_seen(2000);
  endtask

  task automatic expect_irq(logic [31:0] expected, logic [31:0] mask, string what);
    logic [31:0] irq;
    env.apb.read(ADDR_IRQ_STATUS, irq);
    tb_check((irq & mask) == (expected & mask), $sformatf(
             "%s: IRQ_STATUS 0x%03h, expected 0x%03h in mask 0x%03h", what, irq, expected, mask));
  endtask

endclass

task automatic test_cal_div_ovf_dropped(tic_env env);
  localparam int DEPTH = 12;
  localparam logic [31:0] DROP_MASK = (32'h1 << IRQ_DIV_OVF) | (32'h1 << IRQ_HOLD) |
      (32'h1 << IRQ_ABORT);
  tic_cal_steps cal = new(env);
  tic_dropped_steps steps = new(env, cal);
  int unsigned write_cycle;
  int updates;
  logic [31:0] rejects;

  tb_watchdog_cycles = 120000;
  cal.setup(DEPTH, 0.6, 0.005, 0.001, 0.02);
  env.release_core("core release with calibration");
  for (int k = 0; k < 10 && env.sb.state() != CAL_TRACK; k++) cal.wait_updates(1);
  tb_check(env.sb.state() == CAL_TRACK, "the model is not in track, stimulus is weak");
  env.cal_checkpoint("track before the quiet batches");

  // DROPPED BY A HOST ROLLBACK
  steps.start_quiet_batch();
  updates = env.sb.update_log.size();
  env.read_counter(CNT_REJECT, rejects);
  env.rollback("rollback that drops the overflowing update", 1'b0, write_cycle);
  steps.finish_quiet_batch("rollback");
  tb_check(env.sb.update_log.size() == updates, "the model used the update, stimulus is wrong");
  steps.expect_irq(32'h1 << IRQ_DIV_OVF, DROP_MASK, "update dropped by a rollback");
  env.apb.read_check(ADDR_STATUS, CAL_TRACK, 32'h3, "state after the dropped update");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_REJECT), rejects, '1,
                     "CNT_REJECT after the dropped update");
  cal.check_store("after the rollback");
  env.cal_checkpoint("update dropped by a rollback");

  // DROPPED BY A MODE CHANGE
  for (int k = 0; k < 2; k++) cal.wait_updates(1);
  env.cal_checkpoint("track again");
  steps.start_quiet_batch();
  env.read_counter(CNT_REJECT, rejects);
  env.set_ctrl(1'b1, MODE_8WAY);
  env.commit("mode change that drops the overflowing update");
  steps.finish_quiet_batch("mode change");
  steps.expect_irq(32'h1 << IRQ_DIV_OVF, DROP_MASK, "update dropped by a mode change");
  env.apb.read_check(ADDR_STATUS, CAL_ACQUIRE, 32'h3, "state after the mode change");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_REJECT), rejects, '1,
                     "CNT_REJECT after the mode change");
  env.cal_checkpoint("update dropped by a mode change");

  // DROPPED BY A DISABLE
  for (int k = 0; k < 2; k++) cal.wait_updates(1);
  env.cal_checkpoint("8-way batches");
  steps.start_quiet_batch();
  env.read_counter(CNT_REJECT, rejects);
  env.set_ctrl(1'b0, MODE_8WAY);
  env.commit("disable that drops the overflowing update");
  steps.finish_quiet_batch("disable");
  steps.expect_irq(32'h1 << IRQ_DIV_OVF, DROP_MASK, "update dropped by a disable");
  env.apb.read_check(ADDR_STATUS, CAL_OFF, 32'h3, "state after the disable");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_REJECT), rejects, '1,
                     "CNT_REJECT after the disable");
  env.cal_checkpoint("update dropped by a disable");

  // ENABLED AGAIN
  // The dropped update has left the update engine, so the batches after the enable give their
  // own updates.
  env.set_ctrl(1'b1, MODE_8WAY);
  env.commit("enable after the dropped update");
  for (int k = 0; k < 2; k++) cal.wait_updates(1);
  cal.check_store("after the enable");
  env.cal_checkpoint("updates after the enable");
  env.vif.wait_cycles(300);
endtask
