// Host commits, host and automatic rollbacks and aborts that meet at a commit point, each placed
// on its exact clock or swept over the clocks around it.
class tic_collide_steps;

  tic_env env;
  tic_cal_steps cal;
  logic [31:0] ctrl;

  function new(tic_env env, tic_cal_steps cal);
    this.env = env;
    this.cal = cal;
  endfunction

  // CLOCKS
  // The commit point is the clock in which the first beat of the next guard leaves the framer.
  function int unsigned next_point();
    return env.sb.next_guard(env.vif.cycle) + INGEST_LATENCY;
  endfunction

  // Interference high in clock t flags the input clock t + 2, whose beat reaches tic_qual
  // after ingest and gocorr, and abort_o follows five clocks later.
  function int unsigned interf_for_abort(int unsigned abort_clock);
    return abort_clock - 2 - INGEST_LATENCY - GOCORR_LATENCY - 5;
  endfunction

  // mid-batch, after the update of the batch before has swapped
  task automatic settle();
    cal.wait_updates(0);
    while (env.sb.pending.size() != 0 || env.sb.requests.size() != 0 || cal.offset() < 600)
      env.vif.wait_cycles(1);
  endtask

  // the swaps of the commit point have reached the output, and the model is past it
  task automatic after_point(int unsigned point);
    while (env.sb.model_cycle < point + 300 || env.sb.pending.size() != 0) env.vif.wait_cycles(1);
  endtask

  // the model has taken the abort aimed at a clock
  task automatic wait_abort(int unsigned abort_clock, int unsigned aborts, string what);
    while (env.sb.model_cycle < abort_clock + 300) env.vif.wait_cycles(1);
    tb_check(env.sb.aborts_seen == aborts + 1, $sformatf(
             "%s: %0d aborts aimed at clock %0d", what, env.sb.aborts_seen - aborts, abort_clock));
  endtask

  // WRITES
  // Every register write is logged for the model, which takes the image of its commit point.
  function void note();
    env.sb.image_write(env.apb.last_end_cycle, env.requested(), env.ovr_values());
  endfunction

  // returns where a transfer started next completes in clock at
  task automatic idle_to(int unsigned at, string what);
    if (env.vif.cycle + 2 > at) tb_fail($sformatf("%s: clock %0d already passed", what, at));
    else env.vif.wait_cycles(at - 2 - env.vif.cycle);
  endtask

  function void check_clock(int unsigned at, string what);
    tb_check(env.apb.last_end_cycle == at, $sformatf(
             "%s: write completed in clock %0d, not %0d", what, env.apb.last_end_cycle, at));
  endfunction

  task automatic write(int addr, logic [31:0] data, int unsigned at = 0, string what = "");
    if (at != 0) idle_to(at, what);
    env.write_reg(addr, data);
    if (at != 0) check_clock(at, what);
    note();
  endtask

  task automatic apply(string what, int unsigned at = 0);
    if (at != 0) idle_to(at, what);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
    if (at != 0) check_clock(at, what);
    env.commit_expect(what, env.apb.last_end_cycle);
  endtask

  task automatic rollback(string what, int unsigned at = 0);
    if (at != 0) idle_to(at, what);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_ROLLBACK);
    if (at != 0) check_clock(at, what);
    env.sb.host_commit(env.requested(), env.ovr_values(), env.apb.last_end_cycle, what, 1'b0, 1'b1);
  endtask

  task automatic set_ctrl(bit cal_en, mode_e mode, bit rollback_auto);
    write(ADDR_CTRL, {29'h0, rollback_auto, mode, cal_en});
  endtask

  task automatic random_gains();
    bounds_t bounds = env.requested().bounds;
    for (int m = 0; m < NUM_CHANNELS; m++)
      env.write_reg(ADDR_OVR_GAIN + 4 * m, 32'($signed(env.random_param(bounds).gain)));
    note();
  endtask

  task automatic random_offsets();
    bounds_t bounds = env.requested().bounds;
    for (int m = 0; m < NUM_CHANNELS; m++)
      env.write_reg(ADDR_OVR_OFFSET + 4 * m, 32'($signed(env.random_param(bounds).offset)));
    note();
  endtask

  // CHECKS
  function bit apply_waiting();
    foreach (env.sb.requests[i]) if (env.sb.requests[i].apply) return 1'b1;
    return 1'b0;
  endfunction

  function bit rollback_waiting();
    foreach (env.sb.requests[i]) if (env.sb.requests[i].rollback) return 1'b1;
    return 1'b0;
  endfunction

  // STATUS between commit points, with every modelled swap done
  task automatic check_status(string what);
    logic [31:0] status;
    env.apb.read(ADDR_STATUS, status);
    tb_check(status[3] == apply_waiting(), $sformatf(
             "%s: COMMIT_PENDING %0d, the model has %0d", what, status[3], apply_waiting()));
    tb_check(
        int'(status[15:8]) == env.sb.swaps_expected % 256, $sformatf(
        "%s: STATUS epoch %0d, the model has %0d swaps", what, status[15:8], env.sb.swaps_expected
        ));
  endtask

  task automatic check_all(string what);
    check_status(what);
    cal.check_store(what);
    cal.check_state(what);
    env.cal_checkpoint(what);
  endtask

  // the model's own reading of a rule, against the test's
  function void expect_model(bit seen, bit expected, string what);
    tb_check(seen == expected, $sformatf(
             "%s: the model has %0d, the rule gives %0d", what, seen, expected));
  endfunction

  // calibration at depth 2^12 from reset to track, every update converged
  task automatic start(bit rollback_auto, mode_e mode = MODE_16WAY);
    cal.setup(12, 0.6, 0.01, 0.002, 0.03);
    env.drv.conv.noise_rms = 0.5;
    env.drv.conv.osc.jitter_rms = 2.0;
    env.write_reg(ADDR_CONV, 32'hFFFF);
    env.set_ctrl(1'b1, mode, rollback_auto);
    note();
    env.release_core("core release with calibration");
    cal.wait_updates(2);
    settle();
    check_all("track from reset");
  endtask

endclass

task automatic test_cal_collide(tic_env env);
  tic_cal_steps cal = new(env);
  tic_collide_steps steps = new(env, cal);
  int unsigned point;
  int unsigned swaps;
  int unsigned rollbacks;
  string what;

  tb_watchdog_cycles = 600000;
  steps.start(1'b0);
  steps.write(ADDR_STAGE, {26'h0, STAGE_AUTO, STAGE_AUTO, STAGE_OVERRIDE});

  // APPLY WHILE PENDING
  steps.write(ADDR_STAGE, {26'h0, STAGE_AUTO, STAGE_AUTO, STAGE_OVERRIDE});
  for (int d = -2; d <= 2; d++) begin
    what = $sformatf("second APPLY at commit point, offset %0d", d);
    steps.settle();
    point = steps.next_point();
    steps.random_gains();
    steps.apply({what, ", first"});
    steps.apply(what, point + d);
    steps.after_point(point);
    steps.expect_model(steps.apply_waiting(), d >= 0, {what, ", commit left pending"});
    steps.check_status(what);
    steps.settle();
    steps.check_all(what);
  end

  // ROLLBACK WHILE A ROLLBACK IS PENDING
  for (int d = -1; d <= 1; d++) begin
    what = $sformatf("second ROLLBACK at commit point, offset %0d", d);
    steps.settle();
    point = steps.next_point();
    rollbacks = env.sb.rollbacks_modelled;
    swaps = env.sb.swaps_expected;
    steps.rollback({what, ", first"});
    steps.rollback(what, point + d);
    steps.after_point(point);
    steps.expect_model(steps.rollback_waiting(), d >= 0, {what, ", rollback left pending"});
    steps.expect_model(env.sb.swaps_expected == swaps + 1, 1'b1, {what, ", one swap"});
    steps.check_status(what);
    steps.settle();
    steps.expect_model(env.sb.rollbacks_modelled - rollbacks == 2, d >= 0, {what, ", rollbacks"});
    steps.check_all(what);
  end

  // HOST ROLLBACK AT A COMMIT POINT
  // It drops the update of the batch that has just ended and swaps on its own.
  for (int d = -1; d <= 1; d++) begin
    int updates;
    what = $sformatf("ROLLBACK at commit point, offset %0d", d);
    steps.settle();
    point   = steps.next_point();
    updates = env.sb.update_log.size();
    steps.rollback(what, point + d);
    steps.after_point(point);
    steps.expect_model(env.sb.update_log.size() == updates, d < 0, {what, ", update dropped"});
    steps.check_status(what);
    steps.settle();
    steps.check_all(what);
  end

  // AUTOMATIC ROLLBACK OF A REJECTED UPDATE
  // A skew spread limit of 1/256 rejects the skew part of one batch. Its automatic rollback
  // shares the update's swap, unless a host rollback at the commit point drops the update.
  steps.set_ctrl(1'b1, MODE_16WAY, 1'b1);
  steps.apply("automatic rollback on");
  for (int d = -1; d <= 0; d++) begin
    cal_record_t record;
    what = $sformatf("ROLLBACK at the commit point of a rejected update, offset %0d", d);
    steps.settle();
    env.write_reg(ADDR_QUAL_SPREAD, 32'h0001_0000);
    cal.wait_updates(1);
    steps.settle();
    env.write_reg(ADDR_QUAL_SPREAD, 32'h0);
    point = steps.next_point();
    rollbacks = env.sb.rollbacks_modelled;
    steps.rollback(what, point + d);
    steps.after_point(point);
    record = cal.last();
    if (d < 0) begin
      steps.expect_model(record.guard < point - INGEST_LATENCY, 1'b1, {what, ", update dropped"});
      steps.expect_model(env.sb.state() == CAL_TRACK, 1'b1, {what, ", state kept"});
    end else begin
      steps.expect_model(record.update.rejected && record.rolled_back, 1'b1, {
                         what, ", rejected update rolled back"});
      steps.expect_model(env.sb.state() == CAL_HOLD, 1'b1, {what, ", hold"});
    end
    steps.expect_model(env.sb.rollbacks_modelled == rollbacks + 1, 1'b1, {what, ", one rollback"});
    steps.check_status(what);
    steps.settle();
    steps.check_all(what);
    cal.wait_updates(2);
    steps.settle();
    steps.check_all({what, ", recovered"});
  end

  steps.set_ctrl(1'b1, MODE_16WAY, 1'b0);
  steps.apply("automatic rollback off");

  // OVR_* AND SETTINGS WHILE PENDING
  // Every stage is in override, so that a commit of all stages brings the store back to the
  // override values whatever the commit before took.
  steps.write(ADDR_STAGE, {26'h0, STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE});
  steps.random_offsets();
  steps.apply("every stage in override");
  for (int d = -1; d <= 1; d++) begin
    chan_param_t value;
    store_t model;
    what = $sformatf("OVR_GAIN[5] at commit point, offset %0d", d);
    steps.settle();
    point = steps.next_point();
    steps.random_gains();
    steps.apply({what, ", commit"});
    value = env.random_param(env.requested().bounds);
    steps.write(ADDR_OVR_GAIN + 4 * 5, 32'($signed(value.gain)), point + d, what);
    steps.after_point(point);
    model = env.sb.model_store();
    steps.expect_model(model[5].gain == ref_clamp_gain(value.gain, env.sb.applied.bounds), d < 0, {
                       what, ", value taken"});
    steps.check_status(what);
    steps.settle();
    steps.check_all(what);
  end
  for (int d = -1; d <= 1; d++) begin
    what = $sformatf("STAGE at commit point, offset %0d", d);
    steps.settle();
    point = steps.next_point();
    steps.write(ADDR_STAGE, {26'h0, STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE});
    steps.random_offsets();
    steps.apply({what, ", commit"});
    steps.write(ADDR_STAGE, {26'h0, STAGE_OVERRIDE, STAGE_FREEZE, STAGE_OVERRIDE}, point + d, what);
    steps.after_point(point);
    steps.expect_model(env.sb.applied.stages.offset == STAGE_FREEZE, d < 0, {what, ", stage taken"
                       });
    steps.check_status(what);
    steps.settle();
    steps.check_all(what);
  end
  steps.check_all("collisions end");
endtask

// Aborts that meet a commit point or an update. The name selects the phases, and the phases
// that leave the design and the model apart on a mismatch run alone.
task automatic test_cal_collide_abort(tic_env env, string name);
  tic_cal_steps cal = new(env);
  tic_collide_steps steps = new(env, cal);
  int unsigned point;
  int unsigned swaps;
  int unsigned rollbacks;
  int unsigned aborts;
  string what;

  tb_watchdog_cycles = 400000;
  steps.start(
      name == "cal_collide_abort" || name == "cal_collide_merge" ||
              name == "cal_collide_merge_point");
  case (name)
    "cal_collide_abort": begin
      // ABORT WHILE A REJECTED UPDATE RUNS
      // Interference on a late accumulated beat aborts after the framer has closed the batch, so
      // every part of it is rejected, and the update's automatic rollback serves the abort as well.
      for (int k = 0; k < 2; k++) begin
        int unsigned abort_clock;
        int delay = (k == 0) ? 1 : 9;
        what = $sformatf("abort %0d clocks after the commit point of a rejected update", delay);
        steps.settle();
        point = steps.next_point();
        abort_clock = point + delay;
        rollbacks = env.sb.rollbacks_modelled;
        swaps = env.sb.swaps_expected;
        aborts = env.sb.aborts_seen;
        env.drv.pulse_interf(steps.interf_for_abort(abort_clock), 1);
        steps.wait_abort(abort_clock, aborts, what);
        tb_check(env.sb.hold_from == abort_clock, $sformatf(
                 "%s: abort in clock %0d, expected %0d", what, env.sb.hold_from, abort_clock));
        steps.expect_model(cal.last().update.rejected && cal.last().rolled_back, 1'b1, {
                           what, ", rejected update rolled back"});
        steps.expect_model(env.sb.rollbacks_modelled == rollbacks + 1, 1'b1, {what, ", one rollback"
                           });
        steps.expect_model(env.sb.swaps_expected == swaps + 1, 1'b1, {what, ", one swap"});
        env.wait_swaps_seen(2000);
        cal.check_store(what);
        env.cal_checkpoint(what);
        cal.wait_updates(2);
        steps.settle();
        steps.check_all({what, ", recovered"});
      end
      steps.set_ctrl(1'b1, MODE_16WAY, 1'b0);
      steps.apply("automatic rollback off");
      test_cal_collide_states(env, steps);
      for (int d = 0; d <= 1; d++) test_cal_collide_off(env, steps, d);
      for (int d = 0; d <= 1; d++) test_cal_collide_mode(env, steps, d);
    end
    // an abort one clock before a commit point that disables calibration or changes the mode
    "cal_collide_off": test_cal_collide_off(env, steps, -1);
    "cal_collide_mode": test_cal_collide_mode(env, steps, -1);
    "cal_collide_merge": begin
      // ABORT WITH A PENDING HOST ROLLBACK
      // The rollback that the abort requests merges with a host rollback written well before it.
      int unsigned abort_clock;
      what = "abort with a pending host rollback";
      steps.settle();
      abort_clock = env.sb.guard_at + GUARD_CLOCKS + 1800;
      tb_check(abort_clock > env.vif.cycle + 400, {what, ": abort too close"});
      rollbacks = env.sb.rollbacks_modelled;
      swaps = env.sb.swaps_expected;
      aborts = env.sb.aborts_seen;
      env.drv.pulse_interf(steps.interf_for_abort(abort_clock), 1);
      steps.rollback(what, abort_clock - 500);
      steps.wait_abort(abort_clock, aborts, what);
      tb_check(env.sb.hold_from == abort_clock, $sformatf(
               "%s: abort in clock %0d, expected %0d", what, env.sb.hold_from, abort_clock));
      steps.expect_model(env.sb.rollbacks_modelled == rollbacks + 1, 1'b1, {what, ", one rollback"
                         });
      steps.expect_model(env.sb.swaps_expected == swaps + 1, 1'b1, {what, ", one swap"});
      env.wait_swaps_seen(2000);
      cal.check_store(what);
      env.cal_checkpoint(what);
      cal.wait_updates(2);
      steps.settle();
      steps.check_all({what, ", recovered"});
    end
    "cal_collide_merge_point": test_cal_collide_merge_point(env, steps);
    default: $fatal(1, "unknown test %s", name);
  endcase
  steps.check_all({name, " end"});
endtask

// ABORT AT THE COMMIT POINT OF A HOST ROLLBACK
// A ROLLBACK written well before the next guard waits for its commit point, the clock in which
// the framer starts that guard, and interference aims an abort at exactly that clock. The abort's
// automatic rollback merges with the host rollback, so the counters, the epoch and IRQ_STATUS
// are checked against one rollback and one swap as well as against the model.
task automatic test_cal_collide_merge_point(tic_env env, tic_collide_steps steps);
  string what = "abort in the clock of the commit point of a host rollback";
  int unsigned guard_clock;
  int unsigned point;
  int unsigned aborts;
  int unsigned rollbacks;
  int unsigned swaps;
  logic [31:0] status;
  logic [31:0] irq;
  logic [31:0] rollback_count[2];
  logic [31:0] swap_count[2];
  logic [31:0] epoch[2];

  // A batch period is 256 + N clocks, and the framer starts a guard in clock c + 3 of the
  // input clock c of its first beat.
  steps.settle();
  guard_clock = env.sb.guard_at + GUARD_CLOCKS + (1 << 12);
  point = guard_clock + 3;
  tb_check(point == steps.next_point(), $sformatf(
           "%s: commit point %0d from the batch period, the model has %0d",
           what,
           point,
           steps.next_point()
           ));
  tb_check(point > env.vif.cycle + 700, {what, ": commit point too close"});
  env.cal_checkpoint({what, ", before"});
  env.read_counter(CNT_ROLLBACK, rollback_count[0]);
  env.read_counter(CNT_SWAP, swap_count[0]);
  env.apb.read(ADDR_STATUS, status);
  epoch[0] = status[15:8];
  rollbacks = env.sb.rollbacks_modelled;
  swaps = env.sb.swaps_expected;
  aborts = env.sb.aborts_seen;

  env.drv.pulse_interf(steps.interf_for_abort(point), 1);
  steps.rollback(what, point - 500);
  steps.wait_abort(point, aborts, what);
  tb_check(env.sb.hold_from == point, $sformatf(
           "%s: abort in clock %0d, expected %0d", what, env.sb.hold_from, point));
  tb_check(env.sb.guard_probe.exists(point), $sformatf(
           "%s: the framer does not start the guard in clock %0d", what, point));
  steps.expect_model(env.sb.rollbacks_modelled == rollbacks + 1, 1'b1, {what, ", one rollback"});
  steps.expect_model(env.sb.swaps_expected == swaps + 1, 1'b1, {what, ", one swap"});
  steps.after_point(point);
  env.wait_swaps_seen(2000);

  // COUNTERS, EPOCH AND INTERRUPTS
  env.read_counter(CNT_ROLLBACK, rollback_count[1]);
  env.read_counter(CNT_SWAP, swap_count[1]);
  env.apb.read(ADDR_STATUS, status);
  epoch[1] = status[15:8];
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(rollback_count[1] == rollback_count[0] + 1, $sformatf(
           "%s: CNT_ROLLBACK rose by %0d, expected 1", what, rollback_count[1] - rollback_count[0]
           ));
  tb_check(swap_count[1] == swap_count[0] + 1, $sformatf(
           "%s: CNT_SWAP rose by %0d, expected 1", what, swap_count[1] - swap_count[0]));
  tb_check(epoch[1] == ((epoch[0] + 1) & 8'hFF), $sformatf(
           "%s: epoch %0d after %0d, expected one swap", what, epoch[1], epoch[0]));
  tb_check(irq[IRQ_ROLLBACK] && irq[IRQ_ABORT] && irq[IRQ_HOLD] && !irq[IRQ_CONVERGED], $sformatf(
           "%s: IRQ_STATUS 0x%03h, expected ROLLBACK, ABORT and HOLD, not CONVERGED", what, irq));
  steps.cal.check_store(what);
  env.cal_checkpoint(what);
  steps.cal.wait_updates(2);
  steps.settle();
  steps.check_all({what, ", recovered"});
endtask

// Aborts placed on the clock of an update's outcome and of a commit point that disables
// calibration. Calibration is disabled and enabled again between them to bring the state back
// to acquire with a run of one.
task automatic test_cal_collide_states(tic_env env, tic_collide_steps steps);
  tic_cal_steps cal = steps.cal;
  int unsigned point;
  int unsigned lag;
  int unsigned aborts;
  bit hit[int];  // clocks from the swap to the abort that were met
  string what;

  // ABORT AT THE OUTCOME OF AN UPDATE
  // The update that would reach track swaps a fixed number of clocks after its commit point,
  // measured on the update before it. An abort up to the clock of the swap takes effect no
  // later than the outcome and leaves hold returning to acquire.
  for (int d = -2; d <= 2; d++) begin
    int unsigned abort_clock;
    int unsigned swap_clock;
    cal_state_e  resume;
    what = $sformatf("abort at the outcome of an update, offset %0d", d);
    if (env.sb.state() != CAL_ACQUIRE || env.sb.fsm.run != 1) begin
      test_cal_collide_off(env, steps, 99);
      cal.wait_updates(1);
    end
    steps.settle();
    tb_check(env.sb.state() == CAL_ACQUIRE && env.sb.fsm.run == 1, {
             what, ": model not in acquire with a run of one"});
    lag = env.sb.last_update_swap - (cal.last().guard + INGEST_LATENCY);
    point = steps.next_point();
    abort_clock = point + lag + d;
    $display("%s: commit point %0d, swap expected %0d clocks later, abort aimed at %0d", what,
             point, lag, abort_clock);
    aborts = env.sb.aborts_seen;
    env.drv.pulse_interf(steps.interf_for_abort(abort_clock), 1);
    steps.wait_abort(abort_clock, aborts, what);
    tb_check(env.sb.hold_from == abort_clock, $sformatf(
             "%s: abort in clock %0d, expected %0d", what, env.sb.hold_from, abort_clock));
    swap_clock = env.sb.last_update_swap;
    tb_check(cal.last().guard + INGEST_LATENCY == point, {
             what, ": the update is not the one aimed at"});
    hit[int'(abort_clock)-int'(swap_clock)] = 1'b1;
    resume = (abort_clock <= swap_clock) ? CAL_ACQUIRE : CAL_TRACK;
    steps.expect_model(env.sb.state() == CAL_HOLD && env.sb.fsm.resume == resume, 1'b1, {
                       what, ", hold and the state it returns to"});
    env.wait_swaps_seen(2000);
    cal.check_state(what);
    env.cal_checkpoint(what);
    cal.wait_updates(1);
    steps.settle();
    steps.expect_model(env.sb.state() == resume, 1'b1, {what, ", state after the hold"});
    steps.check_all({what, ", after the hold"});
  end

  // the swap moved between updates, so the sweep must still contain the exact clock
  tb_check(hit.exists(0), "no abort met the clock of an update's swap");

endtask

// Disables calibration with a commit and, unless offset is 99, places an abort offset clocks
// from its commit point, then enables calibration again.
task automatic test_cal_collide_off(tic_env env, tic_collide_steps steps, int offset);
  tic_cal_steps cal = steps.cal;
  int unsigned point;
  int unsigned aborts;
  string what = (offset == 99) ? "disable" : $sformatf(
      "abort at a commit point that disables calibration, offset %0d", offset
  );
  if (env.sb.state() == CAL_HOLD) cal.wait_updates(1);
  steps.settle();
  point  = steps.next_point();
  aborts = env.sb.aborts_seen;
  steps.set_ctrl(1'b0, MODE_16WAY, 1'b0);
  steps.apply(what);
  if (offset != 99) env.drv.pulse_interf(steps.interf_for_abort(point + offset), 1);
  while (env.sb.model_cycle < point + 400) env.vif.wait_cycles(1);
  env.wait_swaps_seen(2000);
  if (offset != 99) begin
    steps.expect_model(env.sb.aborts_seen != aborts, offset <= 0, {what, ", abort taken"});
    if (offset <= 0)
      tb_check(env.sb.hold_from == point + offset, $sformatf(
               "%s: abort in clock %0d, expected %0d", what, env.sb.hold_from, point + offset));
  end
  steps.expect_model(env.sb.state() == CAL_OFF, 1'b1, {what, ", off"});
  steps.check_status(what);
  cal.check_state(what);
  env.cal_checkpoint(what);
  steps.set_ctrl(1'b1, MODE_16WAY, 1'b0);
  steps.apply({what, ", enable"});
  env.wait_swaps_seen(2000);
endtask

// A commit to 8-way mode with an abort offset clocks from its commit point, and the commit back.
task automatic test_cal_collide_mode(tic_env env, tic_collide_steps steps, int d);
  tic_cal_steps cal = steps.cal;
  int unsigned point;
  int unsigned aborts;
  string what = $sformatf("abort at a commit point that changes the mode, offset %0d", d);
  if (env.sb.state() == CAL_HOLD) cal.wait_updates(1);
  steps.settle();
  point  = steps.next_point();
  aborts = env.sb.aborts_seen;
  steps.set_ctrl(1'b1, MODE_8WAY, 1'b0);
  steps.apply(what);
  env.drv.pulse_interf(steps.interf_for_abort(point + d), 1);
  while (env.sb.model_cycle < point + 400) env.vif.wait_cycles(1);
  env.wait_swaps_seen(4000);
  steps.expect_model(env.sb.aborts_seen == aborts + 1, 1'b1, {what, ", abort taken"});
  tb_check(env.sb.hold_from == point + d, $sformatf(
           "%s: abort in clock %0d, expected %0d", what, env.sb.hold_from, point + d));
  steps.expect_model(env.sb.state() == CAL_HOLD, d > 0, {what, ", hold"});
  steps.expect_model(env.sb.state() == CAL_ACQUIRE || env.sb.fsm.resume == CAL_ACQUIRE, 1'b1, {
                     what, ", acquire"});
  cal.check_state(what);
  env.cal_checkpoint(what);
  cal.wait_updates(1);
  steps.settle();
  steps.check_all({what, ", first 8-way update"});
  steps.set_ctrl(1'b1, MODE_16WAY, 1'b0);
  steps.apply({what, ", back to 16-way"});
  env.wait_swaps_seen(8000);
  cal.wait_updates(1);
  steps.settle();
  steps.check_all({what, ", first 16-way update"});
endtask
