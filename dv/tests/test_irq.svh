// INTERRUPTS AND COUNTERS AT THE TOP
// Every interrupt source that the core can raise today is driven from the pins, each bit is
// compared with the scoreboard's events since its last clear, and irq_o is checked against the
// registered OR of status and enables. The meeting of a W1C write, or a counter write, with a
// hardware set in one clock is placed on the clock of a slip, which irq_o shows: the status bit
// changes in the clock after the event and irq_o one clock later.
localparam int IRQ_DEPTH = 12;
localparam int IRQ_GLITCH_CHANNEL = 5;  // both of its differences fall into one clock
localparam int IRQ_GLITCH_STEP = 1500;
localparam int IRQ_GLITCH_OFFSET = 1500;  // accumulation clock of each glitch
localparam logic [31:0] IRQ_ALL = 32'h3FF;

class tic_irq_steps;

  tic_env env;
  tic_cal_steps cal;
  int unsigned cleared_at[NUM_IRQ];  // last W1C of each bit
  int unsigned aborts;  // model aborts before the last glitch

  function new(tic_env env);
    this.env = env;
    cal = new(env);
    foreach (cleared_at[b]) cleared_at[b] = 0;
  endfunction

  // BASIC ACCESS
  task automatic clear(logic [31:0] bits);
    env.apb.write(ADDR_IRQ_STATUS, bits);
    for (int b = 0; b < NUM_IRQ; b++) if (bits[b]) cleared_at[b] = env.apb.last_end_cycle;
  endtask

  task automatic enable(logic [31:0] bits);
    env.write_reg(ADDR_IRQ_ENABLE, bits);
  endtask

  // irq_o of the clocks after the last transfer: unchanged in the next one, expected in the one
  // after it
  task automatic check_follow(bit expected, string what);
    int unsigned done = env.apb.last_end_cycle;
    env.vif.wait_cycles(3);
    tb_check(env.mon.irq_at[done+1] === env.mon.irq_at[done], $sformatf(
             "irq: %s, irq_o changed in the clock of the register write", what));
    tb_check(env.mon.irq_at[done+2] === expected, $sformatf(
             "irq: %s, irq_o %b, expected %b", what, env.mon.irq_at[done+2], expected));
  endtask

  // A bit against the model's events since its last clear. Events whose window is still open
  // may have set it or not.
  function void compare_bit(logic [31:0] status, int unsigned read_cycle, irq_bit_e bit_index,
                            tic_scoreboard::event_e kind, string what);
    longint least, most;
    env.sb.event_bounds(kind, cleared_at[bit_index], read_cycle, least, most);
    tb_check((!status[bit_index] || most > 0) && (status[bit_index] || least == 0), $sformatf(
             "irq: %s, IRQ_STATUS.%s %0d, the model has %s events since cycle %0d",
             what,
             bit_index.name(),
             status[bit_index],
             range_text(
                 least, most
             ),
             cleared_at[bit_index]
             ));
  endfunction

  task automatic check_bits(string what);
    logic [31:0] status;
    int unsigned read_cycle;
    env.apb.read(ADDR_IRQ_STATUS, status);
    read_cycle = env.apb.last_end_cycle;
    cal.catch_up(read_cycle);
    compare_bit(status, read_cycle, IRQ_CONVERGED, tic_scoreboard::EV_CONVERGED, what);
    compare_bit(status, read_cycle, IRQ_HOLD, tic_scoreboard::EV_HOLD, what);
    compare_bit(status, read_cycle, IRQ_SLIP, tic_scoreboard::EV_SLIP, what);
    compare_bit(status, read_cycle, IRQ_CLAMP, tic_scoreboard::EV_CLAMP, what);
    compare_bit(status, read_cycle, IRQ_DIV_OVF, tic_scoreboard::EV_DIV_OVF, what);
    compare_bit(status, read_cycle, IRQ_MODE_DONE, tic_scoreboard::EV_MODE_DONE, what);
    compare_bit(status, read_cycle, IRQ_ABORT, tic_scoreboard::EV_ABORT, what);
    tb_check(!status[IRQ_CAPTURE_DONE], $sformatf(
             "irq: %s, CAPTURE_DONE set without a capture", what));
  endtask

  // expects exactly these bits among the masked ones
  task automatic expect_status(logic [31:0] expected, string what, logic [31:0] mask = IRQ_ALL);
    env.apb.read_check(ADDR_IRQ_STATUS, expected, mask, what);
  endtask

  // waits until the model has applied the update of the batch that accumulated an input cycle
  task automatic wait_record(int unsigned at, output cal_record_t record);
    int unsigned start = env.vif.cycle;
    forever begin
      for (int k = env.sb.update_log.size() - 1; k >= 0; k--)
        if (env.sb.update_log[k].accum_first <= at && at <= env.sb.update_log[k].accum_last) begin
          record = env.sb.update_log[k];
          return;
        end
      if (env.vif.cycle - start > 3 * env.sb.batch_period) begin
        tb_fail($sformatf("irq: no update of the batch with input cycle %0d", at));
        record = env.sb.update_log[$];
        return;
      end
      env.vif.wait_cycles(1);
    end
  endtask

  // OR OF STATUS AND ENABLES
  // Needs a quiet core, so that no bit is set while the enables walk.
  task automatic check_or(string what);
    logic [31:0] status;
    env.apb.read(ADDR_IRQ_STATUS, status);
    tb_check(status[9:0] != '0 && status[9:0] != IRQ_ALL[9:0], $sformatf(
             "irq: %s, status 0x%03h cannot show the OR", what, status[9:0]));
    for (int b = 0; b < NUM_IRQ; b++) begin
      enable(32'h1 << b);
      check_follow(status[b], $sformatf("%s, enable of bit %0d alone", what, b));
    end
    enable(~status & IRQ_ALL);
    check_follow(1'b0, {what, ", every bit enabled but the pending ones"});
    enable(IRQ_ALL);
    check_follow(1'b1, {what, ", every bit enabled"});
    enable(32'h0);
    check_follow(1'b0, {what, ", nothing enabled"});

    // with everything enabled, irq_o stays high until the last pending bit is cleared
    enable(IRQ_ALL);
    for (int b = 0; b < NUM_IRQ; b++)
      if (status[b]) begin
        status[b] = 1'b0;
        clear(32'h1 << b);
        check_follow(status[9:0] != '0, $sformatf("%s, W1C of bit %0d", what, b));
      end
    expect_status(32'h0, {what, ", all cleared"});
  endtask

  // SOURCE WITH ITS ENABLE
  // With only this bit enabled irq_o must rise within the window, and W1C must drop it.
  task automatic source_with_enable(irq_bit_e bit_index, int unsigned max_cycles, string what);
    logic [31:0] status;
    int unsigned start = env.vif.cycle;
    while (env.vif.irq !== 1'b1 && env.vif.cycle - start < max_cycles) env.vif.wait_cycles(1);
    tb_check(env.vif.irq === 1'b1, $sformatf(
             "irq: %s, irq_o low %0d clocks after the event with %s enabled",
             what,
             max_cycles,
             bit_index.name()
             ));
    env.apb.read(ADDR_IRQ_STATUS, status);
    tb_check(status[bit_index], $sformatf("irq: %s, %s not set", what, bit_index.name()));
    clear(32'h1 << bit_index);
    check_follow(1'b0, {what, ", W1C"});
  endtask

  // GLITCHES
  // one channel's phase word off by a large step for one clock, in the accumulation of the
  // next batch, returns its input cycle
  task automatic glitch(output int unsigned at);
    env.wait_quiet(200);
    aborts = env.sb.aborts_seen;
    at = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + IRQ_GLITCH_OFFSET;
    env.drv.glitch_phase(at, IRQ_GLITCH_CHANNEL, IRQ_GLITCH_STEP);
  endtask

  // The glitch aborts its batch. Waits until the model has taken that abort and the framer has
  // started again after the hold, then expects hold.
  task automatic wait_abort(int unsigned at);
    int unsigned start = env.vif.cycle;
    while (env.sb.aborts_seen == aborts || !env.sb.sched_on) begin
      if (env.vif.cycle - start > 3 * env.sb.batch_period) begin
        tb_fail($sformatf("irq: no abort and restart after the glitch in input cycle %0d", at));
        return;
      end
      env.vif.wait_cycles(1);
    end
    tb_check(env.sb.aborts_seen == aborts + 1 && env.sb.state() == CAL_HOLD, $sformatf(
             "irq: model took %0d aborts after the glitch in input cycle %0d and is in %s",
             env.sb.aborts_seen - aborts,
             at,
             env.sb.state().name()
             ));
  endtask

  // returns once an APB write started now would complete in the given cycle
  task automatic align_write(int unsigned complete, string what);
    if (env.vif.cycle + 2 > complete) begin
      tb_fail($sformatf("irq: %s, too late to complete a write in cycle %0d", what, complete));
      return;
    end
    while (env.vif.cycle + 2 < complete) env.vif.wait_cycles(1);
  endtask

  task automatic write_at(int unsigned complete, logic [11:0] addr, logic [31:0] data, string what);
    align_write(complete, what);
    env.apb.write(addr, data);
    tb_check(env.apb.last_end_cycle == complete, $sformatf(
             "irq: %s, write completed in cycle %0d, not %0d", what, env.apb.last_end_cycle, complete
             ));
  endtask

  // CORE RESET EDGE
  // A transfer to a core resource is refused when its setup clock falls in the core's reset
  // and served when it is the first clock after it. Each probe gets a reset pulse of its own,
  // and its setup clock is placed by the release clock r.
  task automatic core_reset_probe(int unsigned offset, logic [11:0] addr, output logic [31:0] data,
                                  output bit err);
    int unsigned r;
    env.vif.drive_point();
    env.vif.rst_n = 1'b0;
    env.sb.core_reset(env.vif.cycle);
    env.vif.wait_cycles(5);
    env.release_core("core release for a probe");
    r = env.vif.cycle;
    while (env.vif.cycle + 1 < r + offset) env.vif.wait_cycles(1);
    env.apb.try_read(addr, data, err);
    tb_check(env.apb.last_end_cycle == r + offset + 1, $sformatf(
             "irq: probe at release clock + %0d had its access in clock %0d, expected %0d",
             offset,
             env.apb.last_end_cycle,
             r + offset + 1
             ));
    env.wait_swaps_seen(1000);
  endtask

  task automatic core_reset_edge();
    logic [31:0] data;
    bit err;
    int first = -1;
    for (int offset = 1; offset <= 8 && first < 0; offset++) begin
      core_reset_probe(offset, ADDR_STATUS, data, err);
      tb_check(!err, "irq: STATUS read refused after a core release");
      if (!data[16]) first = offset;
    end
    tb_check(first > 0, "irq: STATUS.CORE_RESET still set 8 clocks after the release");
    if (first <= 0) return;
    $display("irq: STATUS.CORE_RESET reads 0 from release clock + %0d", first);
    // the core domain leaves its reset three clocks after the pin rises
    tb_check(first == 3, $sformatf(
             "irq: STATUS.CORE_RESET reads 0 from release clock + %0d, expected + 3", first));
    core_reset_probe(first, 12'(ADDR_LIVE_GAIN + 4 * 5), data, err);
    tb_check(!err && data == 32'(65536), $sformatf(
             "irq: LIVE_GAIN in the first clock after the core reset, pslverr %0d, value %0d",
             err,
             data
             ));
    core_reset_probe(first, ADDR_CAP_STATUS, data, err);
    tb_check(!err && data == 32'h0, $sformatf(
             "irq: CAP_STATUS in the first clock after the core reset, pslverr %0d, value 0x%08h",
             err,
             data
             ));
    core_reset_probe(first - 1, 12'(ADDR_LIVE_SKEW + 4 * 9), data, err);
    tb_check(err, "irq: LIVE_SKEW read with its setup in the core reset was served");
  endtask

endclass

task automatic test_irq(tic_env env);
  tic_irq_steps steps = new(env);
  tic_src_tone tone = new(0.7, tic_src_tone::coherent_freq(1237, 16384), 0.4);
  logic [31:0] value;
  logic [31:0] status_before;
  logic [31:0] counts_before[NUM_COUNTERS];
  int unsigned glitch_at;
  int unsigned rise;
  int unsigned delay;
  int unsigned write_cycle;
  int unsigned start;
  cal_record_t record;
  int clamps;

  tb_watchdog_cycles = 260000;
  env.drv.kind = tic_adc_driver::SRC_MODEL;
  env.drv.set_source(tone);
  env.drv.conv.randomize_errors(0.01, 0.002, 0.03);
  env.start();
  env.set_ctrl(1'b0, MODE_16WAY);
  env.write_reg(ADDR_BATCH, IRQ_DEPTH);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  randomize_ovr(env, 16);

  // CORE RELEASE, ACCESS IN THE FIRST CLOCK AFTER IT
  env.release_core("core release, host control");
  steps.expect_status(32'h0, "first clock after the core release");
  env.wait_swaps_seen(1000);
  steps.expect_status(32'h1 << IRQ_COMMIT_DONE, "after the release commit");
  tb_check(env.vif.irq === 1'b0, "irq: irq_o high with nothing enabled");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'd1, '1, "CNT_SWAP after the release");

  // COMMIT_DONE
  steps.enable(32'h1 << IRQ_COMMIT_DONE);
  steps.check_follow(1'b1, "COMMIT_DONE pending and enabled");
  steps.clear(32'h1 << IRQ_COMMIT_DONE);
  steps.check_follow(1'b0, "COMMIT_DONE cleared");
  randomize_ovr(env, 16);
  env.commit("commit with COMMIT_DONE enabled");
  steps.source_with_enable(IRQ_COMMIT_DONE, COMMIT_IDLE_CLOCKS + 40, "host commit");
  env.wait_swaps_seen(1000);
  steps.expect_status(32'h0, "after the commit");

  // CLAMP, COUNTED VALUE BY VALUE
  steps.enable(32'h1 << IRQ_CLAMP);
  env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_CLAMP), 32'h0);
  randomize_ovr(env, 5, 100);
  env.commit("commit of values beyond the bounds");
  clamps = env.last_clamp_count;
  tb_check(clamps > 0, "irq: the model clamped nothing, stimulus is wrong");
  steps.source_with_enable(IRQ_CLAMP, COMMIT_IDLE_CLOCKS + 40, "clamping commit");
  env.wait_swaps_seen(1000);
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_CLAMP), 32'(clamps), '1, "CNT_CLAMP");
  // the values of one load may be clamped over several clocks, so CLAMP can be set again
  steps.expect_status(32'h1 << IRQ_COMMIT_DONE, "after the clamping commit",
                      IRQ_ALL & ~(32'h1 << IRQ_CLAMP));
  steps.clear(IRQ_ALL);
  // every commit loads the override values again, so they go back inside the bounds
  randomize_ovr(env, 16);

  // MODE_DONE, BOTH WAYS
  steps.enable(32'h1 << IRQ_MODE_DONE);
  env.set_ctrl(1'b0, MODE_8WAY);
  env.commit("to 8-way with MODE_DONE enabled");
  steps.source_with_enable(IRQ_MODE_DONE, COMMIT_IDLE_CLOCKS + MODE_DRAIN_CLOCKS + LATENCY + 40,
                           "mode change to 8-way");
  env.wait_swaps_seen(1000);
  env.set_ctrl(1'b0, MODE_16WAY);
  env.commit("to 16-way with MODE_DONE enabled");
  steps.source_with_enable(IRQ_MODE_DONE, COMMIT_IDLE_CLOCKS + MODE_DRAIN_CLOCKS + LATENCY + 40,
                           "mode change to 16-way");
  env.wait_swaps_seen(1000);
  steps.expect_status(32'h1 << IRQ_COMMIT_DONE, "after the mode changes");
  steps.clear(IRQ_ALL);

  // HOST ROLLBACK
  // With every stage bypassed a rollback keeps the store, so its swap is the one of a commit
  // with unchanged settings. It must not raise COMMIT_DONE or set COMMIT_PENDING.
  env.set_stages(STAGE_BYPASS, STAGE_BYPASS, STAGE_BYPASS);
  env.commit("every stage bypassed");
  env.wait_commit_done("every stage bypassed", 1000);
  env.wait_swaps_seen(1000);
  steps.clear(IRQ_ALL);
  steps.enable(32'h1 << IRQ_ROLLBACK);
  env.read_counter(CNT_SWAP, counts_before[CNT_SWAP]);
  env.read_counter(CNT_ROLLBACK, counts_before[CNT_ROLLBACK]);
  env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_ROLLBACK);
  write_cycle = env.apb.last_end_cycle;
  env.sb.host_commit(env.requested(), env.ovr_values(), write_cycle, "host rollback");
  env.apb.read(ADDR_STATUS, value);
  tb_check(!value[3], "irq: a rollback alone set COMMIT_PENDING");
  steps.source_with_enable(IRQ_ROLLBACK, COMMIT_IDLE_CLOCKS + 40, "host rollback");
  env.wait_swaps_seen(1000);
  steps.expect_status(32'h0, "after the rollback");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_ROLLBACK), counts_before[CNT_ROLLBACK] + 1, '1,
                     "CNT_ROLLBACK after a host rollback");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), counts_before[CNT_SWAP] + 1, '1,
                     "CNT_SWAP after a host rollback");

  // CALIBRATION FROM THE HOST SIDE
  // a neutral store first, so that the loop starts from the converter's own errors
  for (int m = 0; m < NUM_CHANNELS; m++) env.set_ovr(m, neutral_chan_param());
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  env.commit("neutral store");
  env.wait_swaps_seen(1000);
  steps.enable(32'h1 << IRQ_CONVERGED);
  steps.clear(IRQ_ALL);
  env.set_stages(STAGE_AUTO, STAGE_AUTO, STAGE_AUTO);
  env.set_ctrl(1'b1, MODE_16WAY);
  env.commit("enable calibration");
  env.wait_swaps_seen(1000);
  start = env.vif.cycle;
  for (int k = 0; k < 12 && env.sb.state() != CAL_TRACK; k++) steps.cal.wait_updates(1);
  tb_check(env.sb.state() == CAL_TRACK, "irq: model never reached track, stimulus is wrong");
  steps.source_with_enable(IRQ_CONVERGED, 400, "entry to track");
  steps.check_bits("in track");

  // SLIP CLOCK, FOUND BY irq_o
  steps.enable(32'h1 << IRQ_SLIP);
  steps.clear(IRQ_ALL);
  steps.glitch(glitch_at);
  while (env.vif.cycle < glitch_at + 200) env.vif.wait_cycles(1);
  rise = 0;
  for (int unsigned k = glitch_at; k < glitch_at + 200; k++)
    if (env.mon.irq_at[k] === 1'b1) begin
      rise = k;
      break;
    end
  tb_check(rise != 0, "irq: no slip on irq_o within 200 clocks of the glitch");
  delay = rise - 2 - glitch_at;
  $display("irq: SLIP set in the clock %0d after the glitched input clock", delay);
  steps.wait_abort(glitch_at);
  steps.check_bits("after the first glitch");

  // W1C IN THE CLOCK OF THE SET LEAVES THE BIT SET
  steps.clear(IRQ_ALL);
  steps.glitch(glitch_at);
  steps.write_at(glitch_at + delay, ADDR_IRQ_STATUS, 32'h1 << IRQ_SLIP, "W1C in the slip clock");
  env.vif.wait_cycles(4);
  for (int unsigned k = glitch_at + delay + 2; k < glitch_at + delay + 4; k++)
    tb_check(env.mon.irq_at[k] === 1'b1, $sformatf("irq: irq_o low in cycle %0d after the W1C", k));
  steps.expect_status(32'h1 << IRQ_SLIP, "W1C of SLIP in the clock of the slip",
                      32'h1 << IRQ_SLIP);
  steps.wait_abort(glitch_at);

  // W1C ONE CLOCK LATER CLEARS IT, AFTER ONE CLOCK OF irq_o
  steps.clear(IRQ_ALL);
  steps.glitch(glitch_at);
  steps.write_at(glitch_at + delay + 1, ADDR_IRQ_STATUS, 32'h1 << IRQ_SLIP,
                 "W1C one clock after the slip");
  env.vif.wait_cycles(4);
  tb_check(env.mon.irq_at[glitch_at+delay+2] === 1'b1 &&
               env.mon.irq_at[glitch_at+delay+3] === 1'b0, $sformatf(
           "irq: irq_o %b%b in the two clocks after a W1C that follows the slip, expected 10",
           env.mon.irq_at[glitch_at+delay+2],
           env.mon.irq_at[glitch_at+delay+3]
           ));
  steps.expect_status(32'h0, "W1C of SLIP one clock after the slip", 32'h1 << IRQ_SLIP);
  steps.wait_abort(glitch_at);

  // COUNTER WRITE IN THE CLOCK OF THE EVENT
  // The counter and the interrupt bit are taken to count the slip in the same clock.
  steps.glitch(glitch_at);
  steps.write_at(glitch_at + delay, 12'(ADDR_CNT_BASE + 4 * CNT_SLIP), 32'h0,
                 "counter write in the slip clock");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SLIP), 32'd1, '1,
                     "CNT_SLIP written in the clock of the slip");
  steps.wait_abort(glitch_at);
  steps.glitch(glitch_at);
  steps.write_at(glitch_at + delay + 1, 12'(ADDR_CNT_BASE + 4 * CNT_SLIP), 32'h0,
                 "counter write one clock after the slip");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SLIP), 32'd0, '1,
                     "CNT_SLIP written one clock after the slip");
  steps.wait_abort(glitch_at);

  // HOLD AND THE RETURN TO TRACK
  steps.clear(IRQ_ALL);
  steps.cal.wait_updates(1, GUARD_CLOCKS + 100);
  steps.check_bits("after the glitches");
  tb_check(env.sb.state() == CAL_TRACK, $sformatf(
           "irq: model in %s after a clean batch", env.sb.state().name()));

  // DIVIDER OVERFLOW
  // A mid-scale input for a whole batch leaves every highpass sum at zero, so the gain
  // divisions divide by a zero reference.
  start = env.sb.next_guard(env.vif.cycle);
  while (env.vif.cycle < start - 100) env.vif.wait_cycles(1);
  env.drv.kind = tic_adc_driver::SRC_MID;
  env.vif.wait_cycles(env.sb.batch_period + 300);
  env.drv.kind = tic_adc_driver::SRC_MODEL;
  steps.wait_record(start + GUARD_CLOCKS, record);
  tb_check(record.accum_first == start + GUARD_CLOCKS && record.update.gain_ovf,
           "irq: model saw no gain overflow, stimulus is wrong");
  steps.cal.catch_up(env.vif.cycle + 200);
  steps.enable(32'h1 << IRQ_DIV_OVF);
  steps.check_follow(1'b1, "DIV_OVF pending and enabled");
  steps.check_bits("after the overflow");
  env.apb.read(ADDR_IRQ_STATUS, value);
  tb_check(value[IRQ_HOLD], "irq: HOLD not set by the rejected gain part");
  for (int k = 0; k < 3 && env.sb.state() != CAL_TRACK; k++) steps.cal.wait_updates(1);
  steps.check_bits("back in track");

  // OR OF EVERY PENDING BIT, WITH THE LOOP OFF
  env.set_ctrl(1'b0, MODE_16WAY);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  env.commit("disable calibration");
  env.wait_swaps_seen(env.sb.batch_period + 1000);
  env.vif.wait_cycles(300);
  steps.check_or("loop off");

  // REGISTER FILE RESET, ACCESS IN THE FIRST CLOCK AFTER IT
  steps.enable(IRQ_ALL);
  randomize_ovr(env, 2, 100);
  env.commit("commit before the register reset");
  env.wait_swaps_seen(1000);
  tb_check(env.vif.irq === 1'b1, "irq: irq_o low with CLAMP and COMMIT_DONE pending");
  env.apb_reset_pulse(6);
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS in the first clock after the reset");
  env.apb.read_check(ADDR_IRQ_ENABLE, 32'h0, '1, "IRQ_ENABLE after the register reset");
  for (int i = 0; i < NUM_COUNTERS; i++)
    if (i != CNT_SWAP && i != CNT_CLAMP && i != CNT_CLIP && i != CNT_SAT)
      env.apb.read_check(12'(ADDR_CNT_BASE + 4 * i), 32'h0, '1, $sformatf(
                         "counter %0d after the register reset", i));
  tb_check(env.vif.irq === 1'b0, "irq: irq_o high after the register reset");
  env.wait_swaps_seen(1000);
  env.apb.read(ADDR_IRQ_STATUS, value);
  tb_check(value[IRQ_COMMIT_DONE], "irq: COMMIT_DONE not set by the reset commit");

  // CORE RESET KEEPS THE INTERRUPT STATE
  steps.enable(32'h1 << IRQ_COMMIT_DONE);
  steps.check_follow(1'b1, "COMMIT_DONE enabled before the core reset");
  env.apb.read(ADDR_IRQ_STATUS, status_before);
  env.vif.drive_point();
  env.vif.rst_n = 1'b0;
  env.sb.core_reset(env.vif.cycle);
  env.vif.wait_cycles(8);
  tb_check(env.vif.irq === 1'b1, "irq: irq_o fell in a core reset");
  env.release_core("core release with the interrupts pending");
  env.apb.read_check(ADDR_IRQ_STATUS, status_before, IRQ_ALL,
                     "IRQ_STATUS in the first clock after the core reset");
  env.wait_swaps_seen(env.sb.batch_period + 1000);

  // FIRST CLOCK AFTER THE CORE RESET, WITH CALIBRATION OFF
  env.set_ctrl(1'b0, MODE_16WAY);
  env.commit("calibration off for the reset probes");
  env.wait_swaps_seen(env.sb.batch_period + 1000);
  steps.core_reset_edge();
  env.vif.wait_cycles(200);
endtask
