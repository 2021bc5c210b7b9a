// A host request written just after a guard start meets an abort later in that guard, while the
// update of the batch before it is still running. The abort holds the framer, so the request
// takes its commit point only once that update has swapped, the update is used, and two swaps
// follow. The same request written before the guard start merges with the update or drops it
// in one swap, and runs first as the contrast.
class tic_held_update_steps;

  localparam int ABORT_DELAY = 90;  // from the commit point, inside the update path
  localparam int EARLY_WRITE = 100;  // before the commit point
  localparam int LATE_WRITE = 20;  // after the commit point
  localparam int WATCH_CLOCKS = 800;
  localparam int UPDATE_SWAP_CLOCKS = 178;

  tic_env env;
  tic_cal_steps cal;
  tic_collide_steps collide;
  string variant;  // rollback, mode, disable or apply
  int unsigned update_lag;  // update's swap after the commit point, in the last late phase
  int abort_to_swap;  // abort clock less the update's swap clock, in the last late phase

  // EPOCH STEPS SEEN AT STATUS
  int unsigned step_clock[$];
  bit step_pending[$];  // COMMIT_PENDING in the read that showed the step
  int unsigned pending_clock[$];  // setup clocks of the reads in which COMMIT_PENDING changed
  int unsigned swap_probe[$];  // clocks of swap_o of u_coef
  logic [31:0] irq_between;  // IRQ_STATUS after the first step and before a second one
  bit irq_between_valid;

  function new(tic_env env, tic_cal_steps cal, tic_collide_steps collide, string variant);
    this.env = env;
    this.cal = cal;
    this.collide = collide;
    this.variant = variant;
  endfunction

  // REQUEST
  // CTRL goes in well before the commit point, so that only the clock of the commit write differs
  // between the two phases.
  task automatic prepare(int unsigned point);
    case (variant)
      "mode": begin
        collide.idle_to(point - 300, "CTRL write");
        collide.set_ctrl(1'b1, MODE_8WAY, 1'b0);
      end
      "disable": begin
        collide.idle_to(point - 300, "CTRL write");
        collide.set_ctrl(1'b0, MODE_16WAY, 1'b0);
      end
      default: ;
    endcase
  endtask

  task automatic request(string what, int unsigned at);
    if (variant == "rollback") collide.rollback(what, at);
    else collide.apply(what, at);
  endtask

  // back to track in 16-way mode with calibration on
  task automatic restore(string what);
    if (variant == "mode" || variant == "disable") begin
      collide.set_ctrl(1'b1, MODE_16WAY, 1'b0);
      collide.apply({what, ", restore"});
      env.wait_swaps_seen(12000);
    end
    for (int k = 0; k < 6 && env.sb.state() != CAL_TRACK; k++) cal.wait_updates(1);
    tb_check(env.sb.state() == CAL_TRACK, $sformatf(
             "%s: model not back in track, stimulus is weak", what));
    collide.settle();
    collide.check_all({what, ", back in track"});
  endtask

  // STATUS POLL
  // Back-to-back reads, two clocks apart, and swaps at least 50 clocks apart, so each epoch step
  // is seen alone. Between the steps of a pair IRQ_STATUS is read once. The swap pulses of u_coef
  // are logged beside the reads for the messages.
  task automatic watch(int epoch, int unsigned end_clock, int steps_expected);
    logic [31:0] status;
    bit pending = 1'b0;
    step_clock.delete();
    step_pending.delete();
    pending_clock.delete();
    swap_probe.delete();
    irq_between_valid = 1'b0;
    fork
      begin
        env.vif.wait_cycles(1);
        while (env.vif.cycle < end_clock) begin
          env.vif.sample_point();
          if (env.vif.coef_swap === 1'b1) swap_probe.push_back(env.vif.cycle);
          env.vif.wait_cycles(1);
        end
      end
    join_none
    while (env.vif.cycle < end_clock) begin
      env.apb.read(ADDR_STATUS, status);
      if (status[3] != pending) begin
        pending = status[3];
        pending_clock.push_back(env.apb.last_end_cycle - 1);
        $display("[%0d] %s: STATUS COMMIT_PENDING %0d, epoch %0d", env.apb.last_end_cycle - 1,
                 variant, pending, status[15:8]);
      end
      if (int'(status[15:8]) == epoch) continue;
      step_clock.push_back(env.apb.last_end_cycle - 1);
      step_pending.push_back(status[3]);
      epoch = int'(status[15:8]);
      $display("[%0d] %s: STATUS epoch %0d, COMMIT_PENDING %0d", env.apb.last_end_cycle - 1,
               variant, epoch, status[3]);
      if (steps_expected == 2 && step_clock.size() == 1) begin
        logic [31:0] irq;
        logic [31:0] again;
        env.apb.read(ADDR_IRQ_STATUS, irq);
        env.apb.read(ADDR_STATUS, again);
        if (int'(again[15:8]) == epoch) begin
          irq_between = irq;
          irq_between_valid = 1'b1;
        end
      end
    end
    foreach (swap_probe[i]) $display("[%0d] %s: u_coef swap", swap_probe[i], variant);
  endtask

  // clock of the first read after a step that shows COMMIT_PENDING clear
  function int unsigned pending_clear_after(int unsigned step);
    foreach (pending_clock[i]) if (pending_clock[i] >= step) return pending_clock[i];
    return 0;
  endfunction

  task automatic expect_counter(counter_e index, logic [31:0] start_value, int step, string what);
    logic [31:0] value;
    env.read_counter(index, value);
    tb_check(value - start_value == step, $sformatf(
             "%s: %s rose by %0d, expected %0d", what, index.name(), value - start_value, step));
  endtask

  function void expect_irq(logic [31:0] irq, irq_bit_e index, bit expected, string what);
    tb_check(irq[index] == expected, $sformatf(
             "%s: IRQ_STATUS.%s %0d, expected %0d", what, index.name(), irq[index], expected));
  endfunction

  function void expect_store(store_t expected, string what);
    store_t model = env.sb.model_store();
    foreach (model[m])
    tb_check(
        model[m] == expected[m], $sformatf(
        "%s: model store of channel %0d %s, the rule gives %s", what, m, param_text(model[m]),
        param_text(expected[m])));
  endfunction

  // The batch of the next guard start is held at mid-scale, so every highpass sum is zero and
  // the gain divisions of its update overflow. The tone returns inside the guard after it.
  task automatic quiet_batch(output int unsigned point);
    int unsigned guard;
    int unsigned resume;
    cal.wait_guard(guard);
    env.vif.wait_cycles(16);
    env.drv.kind = tic_adc_driver::SRC_MID;
    point  = guard + env.sb.batch_period + INGEST_LATENCY;
    resume = point + 60;
    fork
      begin
        while (env.vif.cycle < resume) env.vif.wait_cycles(1);
        env.drv.kind = tic_adc_driver::SRC_MODEL;
      end
    join_none
    while (env.vif.cycle < guard + env.sb.batch_period / 2) env.vif.wait_cycles(1);
  endtask

  // ONE PHASE
  // late clear writes the request before the commit point, set after it. quiet holds the batch
  // before the commit point at mid-scale, and delay places the abort after the commit point.
  // Only an abort near the update's swap may come after that swap.
  task automatic phase(bit late, bit quiet = 1'b0, int unsigned delay = ABORT_DELAY,
                       bit near_swap = 1'b0);
    string side = late ? "after" : "before";
    string batch = quiet ? ", overflowing update" : "";
    string what = $sformatf("%s written %s the guard start, abort %0d clocks after it%s", variant,
                            side, delay, batch);
    int unsigned point;
    int unsigned abort_clock;
    int unsigned write_clock;
    int unsigned swaps;
    int unsigned rollbacks;
    int unsigned aborts;
    int updates;
    int epoch;
    int expected_swaps;
    bit update_used;
    bit abort_expected;
    bit hold_expected;
    cal_state_e state_expected;
    cal_record_t previous;
    cal_record_t record;
    store_t store_expected;
    logic [31:0] status;
    logic [31:0] irq;
    logic [31:0] swap_count;
    logic [31:0] rollback_count;
    logic [31:0] reject_count;

    // RULES
    // Written before the guard start, a rollback, a mode change or a disable drops the update
    // and an APPLY merges with it. Written after it, the request waits for the hold's commit
    // point, which comes after the update's swap, so the update is used and swaps on its own.
    update_used = late || variant == "apply";
    expected_swaps = late ? 2 : 1;
    // in the drain or with calibration off the interference meets no valid beat in a state
    // other than off
    abort_expected = late || variant == "rollback" || variant == "apply";

    collide.settle();
    tb_check(env.sb.state() == CAL_TRACK, {what, ": model not in track"});
    if (quiet) quiet_batch(point);
    else point = collide.next_point();
    previous = cal.last();
    tb_check(!previous.update.rejected, {what, ": the update before is rejected, stimulus is weak"
             });
    prepare(point);
    env.cal_checkpoint({what, ", before"});
    env.apb.read(ADDR_STATUS, status);
    epoch = int'(status[15:8]);
    env.read_counter(CNT_SWAP, swap_count);
    env.read_counter(CNT_ROLLBACK, rollback_count);
    env.read_counter(CNT_REJECT, reject_count);
    swaps = env.sb.swaps_expected;
    rollbacks = env.sb.rollbacks_modelled;
    aborts = env.sb.aborts_seen;
    updates = env.sb.update_log.size();

    // STIMULUS
    abort_clock = point + delay;
    env.drv.pulse_interf(collide.interf_for_abort(abort_clock), 1);
    write_clock = late ? point + LATE_WRITE : point - EARLY_WRITE;
    request(what, write_clock);
    watch(epoch, point + WATCH_CLOCKS, expected_swaps);
    collide.after_point(point);
    env.wait_swaps_seen(4000);

    // SWAPS
    // The swap clocks come from swap_o of u_coef, and STATUS must show each epoch step in the
    // read whose setup is the swap clock or in the next one. COMMIT_PENDING is set until the
    // swap of its commit, so it may still read 1 in the swap clock and must read 0 after it.
    tb_check(swap_probe.size() == expected_swaps, $sformatf(
             "%s: %0d swaps of u_coef, expected %0d", what, swap_probe.size(), expected_swaps));
    tb_check(step_clock.size() == expected_swaps, $sformatf(
             "%s: %0d epoch steps at STATUS, expected %0d", what, step_clock.size(),
             expected_swaps));
    if (swap_probe.size() == expected_swaps && step_clock.size() == expected_swaps) begin
      foreach (step_clock[i])
      tb_check(step_clock[i] >= swap_probe[i] && step_clock[i] <= swap_probe[i] + 2, $sformatf(
               "%s: STATUS shows epoch step %0d in clock %0d, u_coef swaps in clock %0d", what, i,
               step_clock[i], swap_probe[i]));
      tb_check(swap_probe[0] > point, $sformatf(
               "%s: first swap in clock %0d, not after the commit point %0d", what, swap_probe[0],
               point));
      tb_check(!step_pending[$] || step_clock[$] == swap_probe[$], $sformatf(
               "%s: COMMIT_PENDING set in clock %0d after the last swap in clock %0d", what,
               step_clock[$], swap_probe[$]));
      tb_check(!step_pending[$] || pending_clear_after(step_clock[$]) == swap_probe[$] + 2,
               $sformatf(
               "%s: COMMIT_PENDING set in the swap clock %0d, clear only from clock %0d", what,
               swap_probe[$], pending_clear_after(step_clock[$])));
      if (step_pending[$])
        $display("%s: COMMIT_PENDING still reads 1 in the swap clock %0d", what, swap_probe[$]);
    end
    if (late && swap_probe.size() == 2 && step_clock.size() == 2) begin
      update_lag = swap_probe[0] - point;
      abort_to_swap = int'(abort_clock) - int'(swap_probe[0]);
      tb_check(near_swap || swap_probe[0] > abort_clock, $sformatf(
               "%s: the update swapped in clock %0d, before the abort at %0d, stimulus is wrong",
               what, swap_probe[0], abort_clock));
      tb_check(swap_probe[0] <= point - 1 + UPDATE_SWAP_CLOCKS, $sformatf(
               "%s: first swap in clock %0d, the update bound is %0d", what, swap_probe[0],
               point - 1 + UPDATE_SWAP_CLOCKS));
      tb_check(step_pending[0] == (variant != "rollback"), $sformatf(
               "%s: COMMIT_PENDING %0d at the update's swap", what, step_pending[0]));
      tb_check(swap_probe[1] <= swap_probe[0] + COMMIT_IDLE_CLOCKS +
                   ((variant == "mode") ? MODE_DRAIN_CLOCKS : 0), $sformatf(
               "%s: second swap in clock %0d, %0d clocks after the update's", what,
               swap_probe[1], swap_probe[1] - swap_probe[0]));
      tb_check(irq_between_valid, {what, ": no IRQ_STATUS read between the two swaps"});
      if (irq_between_valid) begin
        expect_irq(irq_between, IRQ_COMMIT_DONE, 1'b0, {what, ", after the update's swap"});
        expect_irq(irq_between, IRQ_ROLLBACK, 1'b0, {what, ", after the update's swap"});
      end
    end

    // COUNTERS AND INTERRUPTS
    // An abort after the update's swap finds no update running, so the held request takes its
    // commit point in the abort's own clock. A mode change or a disable there leaves the state to
    // the commit, and hold is never entered.
    hold_expected = abort_expected;
    if (late && swap_probe.size() != 0 && abort_clock > swap_probe[0] &&
        (variant == "mode" || variant == "disable"))
      hold_expected = 1'b0;
    env.apb.read(ADDR_IRQ_STATUS, irq);
    expect_counter(CNT_SWAP, swap_count, expected_swaps, what);
    expect_counter(CNT_ROLLBACK, rollback_count, int'(variant == "rollback"), what);
    expect_counter(CNT_REJECT, reject_count, int'(quiet && update_used), what);
    expect_irq(irq, IRQ_COMMIT_DONE, variant != "rollback", what);
    expect_irq(irq, IRQ_ROLLBACK, variant == "rollback", what);
    expect_irq(irq, IRQ_MODE_DONE, variant == "mode", what);
    expect_irq(irq, IRQ_DIV_OVF, quiet, what);
    expect_irq(irq, IRQ_ABORT, abort_expected, what);
    expect_irq(irq, IRQ_HOLD, hold_expected, what);
    expect_irq(irq, IRQ_CONVERGED, 1'b0, what);
    env.apb.read(ADDR_STATUS, status);
    tb_check(int'(status[15:8]) == (epoch + expected_swaps) % 256, $sformatf(
             "%s: STATUS epoch %0d, expected %0d", what, status[15:8],
             (epoch + expected_swaps) % 256));

    // MODEL AGAINST THE RULES
    collide.expect_model(env.sb.swaps_expected - swaps == expected_swaps, 1'b1, {what, ", swaps"});
    collide.expect_model(env.sb.rollbacks_modelled - rollbacks == 1, variant == "rollback", {
                         what, ", rollbacks"});
    collide.expect_model(env.sb.aborts_seen - aborts == 1, abort_expected, {what, ", abort"});
    if (abort_expected)
      tb_check(env.sb.hold_from == abort_clock, $sformatf(
               "%s: abort in clock %0d, aimed at %0d", what, env.sb.hold_from, abort_clock));
    collide.expect_model(env.sb.update_log.size() == updates + 1, update_used, {
                         what, ", update used"});
    record = cal.last();
    if (update_used && env.sb.update_log.size() == updates + 1) begin
      tb_check(record.guard + INGEST_LATENCY == point, $sformatf(
               "%s: the update was taken at guard %0d, the commit point is %0d", what,
               record.guard, point));
      collide.expect_model(record.host, !late, {what, ", update merged with the commit"});
      collide.expect_model(record.update.rejected, quiet, {what, ", update rejected"});
    end
    if (quiet) begin
      longint power = 0;
      foreach (env.sb.update_stats.highpass[m]) power += env.sb.update_stats.highpass[m];
      tb_check(power == 0, $sformatf(
               "%s: the quiet batch has a highpass sum of %0d, stimulus is wrong", what, power));
    end

    // STATE
    // An abort while the update runs leaves hold returning to track. A mode change gives
    // acquire and a disable off, whether the commit point comes before or after the abort.
    case (variant)
      "mode": state_expected = CAL_ACQUIRE;
      "disable": state_expected = CAL_OFF;
      default: state_expected = CAL_HOLD;
    endcase
    collide.expect_model(env.sb.state() == state_expected, 1'b1, {what, ", state"});
    if (state_expected == CAL_HOLD)
      collide.expect_model(env.sb.fsm.resume == CAL_TRACK, 1'b1, {what, ", state after the hold"});

    // STORE
    // A rollback restores last-good, the store that corrected the latest accepted batch. When the
    // update of the batch that has just ended was used and accepted, that batch is the one
    // before the guard.
    if (variant == "rollback") begin
      store_expected = (late && !quiet) ? record.store_before : previous.store_before;
      if (late && !quiet) begin
        tb_check(record.store_before != record.store_after, {
                 what, ": the update changes no value, stimulus is weak"});
        tb_check(record.store_before != previous.store_before, {
                 what, ": both readings restore the same store, stimulus is weak"});
      end
    end else store_expected = update_used ? record.store_after : previous.store_after;
    expect_store(store_expected, what);
    cal.check_store(what);
    cal.check_state(what);
    env.cal_checkpoint(what);
  endtask

endclass

task automatic test_held_update(tic_env env, string name);
  tic_cal_steps cal = new(env);
  tic_collide_steps collide = new(env, cal);
  tic_held_update_steps steps;
  string variant;
  bit hit[int];  // abort clocks met, from the update's swap

  case (name)
    "held_update_rollback": variant = "rollback";
    "held_update_mode": variant = "mode";
    "held_update_disable": variant = "disable";
    "held_update_apply": variant = "apply";
    default: $fatal(1, "unknown test %s", name);
  endcase
  steps = new(env, cal, collide, variant);
  tb_watchdog_cycles = 400000;
  collide.start(1'b0);

  // CONTRAST
  steps.phase(1'b0);
  steps.restore({name, ", write before the guard start"});

  // WRITE AFTER THE GUARD START
  // aborts over the update path, then one clock before, in and after the clock of its swap
  for (int delay = 80; delay <= 110; delay += 15) begin
    steps.phase(1'b1, 1'b0, delay);
    steps.restore($sformatf("%s, write after the guard start, abort at %0d", name, delay));
  end
  for (int d = -1; d <= 1; d++) begin
    int unsigned delay = steps.update_lag + d;
    steps.phase(1'b1, 1'b0, delay, 1'b1);
    steps.restore($sformatf("%s, write after the guard start, abort at %0d", name, delay));
    hit[steps.abort_to_swap] = 1'b1;
  end
  tb_check(hit.exists(0), "no abort met the clock of the update's swap, the swap moved");

  // OVERFLOWING UPDATE
  // DIV_OVF is set whether the update is dropped or used, and only a used one counts in
  // CNT_REJECT.
  if (variant == "rollback") begin
    steps.phase(1'b0, 1'b1);
    steps.restore({name, ", overflowing update dropped"});
    steps.phase(1'b1, 1'b1);
    steps.restore({name, ", overflowing update used"});
  end
  cal.wait_updates(1);
  collide.settle();
  collide.check_all({name, " end"});
endtask
