// Under ROLLBACK_AUTO an abort comes while the update of the batch before is running, and its
// rollback waits for that update's swap t. A COMMIT with APPLY and ROLLBACK written while it
// waits gives two swaps, the update's in t and the commit's in t' ("Commits" in
// doc/interface.rst). The APPLY freezes the gain stage and puts skew in override with one value
// above SKEW_MAX, so the store after t' shows which value each stage took. In the rejected case
// the update's batch is held at mid-scale, its gain divisions overflow, and the update's own
// rollback serves the abort.
localparam int ROLLBACK_APPLY_ABORT = 40;  // commit point to the abort
localparam int ROLLBACK_APPLY_WRITE = 12;  // abort to the access clock of the COMMIT write
localparam int ROLLBACK_APPLY_WATCH = 800;

task automatic test_abort_rollback_apply(tic_env env, bit rejected);
  tic_cal_steps cal = new(env);
  tic_collide_steps collide = new(env, cal);
  tic_held_update_steps steps = new(env, cal, collide, "rollback_apply");
  string what = rejected ? "APPLY and ROLLBACK behind a rejected update" :
      "APPLY and ROLLBACK behind an accepted update";
  int unsigned point;
  int unsigned abort_clock;
  int unsigned write_clock;
  int unsigned swaps;
  int unsigned rollbacks;
  int unsigned aborts;
  int updates;
  int epoch;
  int skew_channel = $urandom_range(0, 15);
  cal_record_t record;
  applied_t present;
  applied_t next;
  store_t ovr;
  store_t expected;
  store_t model;
  bank_t update_bank;
  bank_t other_bank;
  logic [31:0] status;
  logic [31:0] irq;
  logic [31:0] swap_count;
  logic [31:0] rollback_count;
  logic [31:0] reject_count;

  tb_watchdog_cycles = 200000;
  collide.start(1'b1);

  // SETTINGS OF THE APPLY
  collide.settle();
  tb_check(env.sb.state() == CAL_TRACK, {what, ": model not in track"});
  if (rejected) steps.quiet_batch(point);
  else point = collide.next_point();
  present = env.requested();
  collide.idle_to(point - 300, "settings of the APPLY");
  env.set_stages(STAGE_FREEZE, STAGE_AUTO, STAGE_OVERRIDE);
  for (int m = 0; m < NUM_CHANNELS; m++) begin
    chan_param_t value = env.random_param(present.bounds);
    if (m == skew_channel) value.skew = skew_t'(longint'(present.bounds.skew_max) + 1 + $urandom_range(0, 2000));
    env.set_ovr(m, value);
  end
  collide.note();
  next = env.requested();
  ovr = env.ovr_values();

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
  abort_clock = point + ROLLBACK_APPLY_ABORT;
  write_clock = abort_clock + ROLLBACK_APPLY_WRITE;
  env.drv.pulse_interf(collide.interf_for_abort(abort_clock), 1);
  collide.idle_to(write_clock, what);
  env.apb.write(ADDR_COMMIT, (32'h1 << COMMIT_ROLLBACK) | (32'h1 << COMMIT_APPLY));
  collide.check_clock(write_clock, what);
  env.sb.host_commit(next, ovr, write_clock, what, 1'b1, 1'b1);
  env.applied = next;
  env.commits_expected++;
  steps.watch(epoch, point + ROLLBACK_APPLY_WATCH, 2);
  collide.after_point(point);
  env.wait_swaps_seen(4000);

  // SWAPS
  // t is the update's swap and t' the commit's. STATUS shows each epoch step in the read set up
  // in its swap clock or the next, and COMMIT_PENDING reads 1 through t.
  tb_check(steps.swap_probe.size() == 2, $sformatf(
           "%s: %0d swaps of u_coef, expected 2", what, steps.swap_probe.size()));
  tb_check(steps.step_clock.size() == 2, $sformatf(
           "%s: %0d epoch steps at STATUS, expected 2", what, steps.step_clock.size()));
  if (steps.swap_probe.size() == 2 && steps.step_clock.size() == 2) begin
    int unsigned t = steps.swap_probe[0];
    int unsigned t_commit = steps.swap_probe[1];
    $display("%s: commit point %0d, abort %0d, write %0d, swaps %0d and %0d", what, point,
             abort_clock, write_clock, t, t_commit);
    tb_check(abort_clock < t && write_clock <= t, $sformatf(
             "%s: the update swapped in clock %0d, before the abort or the write, stimulus is wrong",
             what, t));
    foreach (steps.step_clock[i])
    tb_check(steps.step_clock[i] >= steps.swap_probe[i] &&
                 steps.step_clock[i] <= steps.swap_probe[i] + 2, $sformatf(
             "%s: STATUS shows epoch step %0d in clock %0d, u_coef swaps in clock %0d", what, i,
             steps.step_clock[i], steps.swap_probe[i]));
    tb_check(steps.step_pending[0], $sformatf(
             "%s: COMMIT_PENDING clear at the update's swap in clock %0d", what, t));
    tb_check(steps.pending_clock.size() != 0 && steps.pending_clock[0] <= write_clock + 3,
             $sformatf("%s: COMMIT_PENDING not seen set after the write in clock %0d", what,
                       write_clock));
    tb_check(!steps.step_pending[1] || steps.pending_clear_after(steps.step_clock[1]) ==
                 t_commit + 2, $sformatf(
             "%s: COMMIT_PENDING after the commit's swap in clock %0d, clear from clock %0d", what,
             t_commit, steps.pending_clear_after(steps.step_clock[1])));
    tb_check(steps.irq_between_valid, {what, ": no IRQ_STATUS read between the two swaps"});
    if (steps.irq_between_valid) begin
      steps.expect_irq(steps.irq_between, IRQ_COMMIT_DONE, 1'b0, {what, ", after the update's swap"});
      steps.expect_irq(steps.irq_between, IRQ_ROLLBACK, rejected, {what, ", after the update's swap"});
    end
  end

  // COUNTERS AND INTERRUPTS
  env.apb.read(ADDR_IRQ_STATUS, irq);
  steps.expect_counter(CNT_SWAP, swap_count, 2, what);
  steps.expect_counter(CNT_ROLLBACK, rollback_count, rejected ? 2 : 1, what);
  steps.expect_counter(CNT_REJECT, reject_count, int'(rejected), what);
  steps.expect_irq(irq, IRQ_COMMIT_DONE, 1'b1, what);
  steps.expect_irq(irq, IRQ_ROLLBACK, 1'b1, what);
  steps.expect_irq(irq, IRQ_ABORT, 1'b1, what);
  steps.expect_irq(irq, IRQ_CLAMP, 1'b1, what);
  env.apb.read(ADDR_STATUS, status);
  tb_check(int'(status[15:8]) == (epoch + 2) % 256, $sformatf(
           "%s: STATUS epoch %0d, expected %0d", what, status[15:8], (epoch + 2) % 256));

  // MODEL AGAINST THE RULES
  collide.expect_model(env.sb.swaps_expected - swaps == 2, 1'b1, {what, ", swaps"});
  collide.expect_model(env.sb.rollbacks_modelled - rollbacks == (rejected ? 2 : 1), 1'b1, {
                       what, ", rollbacks"});
  collide.expect_model(env.sb.aborts_seen - aborts == 1, 1'b1, {what, ", abort"});
  collide.expect_model(env.sb.update_log.size() == updates + 1, 1'b1, {what, ", update used"});
  record = cal.last();
  tb_check(record.guard + INGEST_LATENCY == point, $sformatf(
           "%s: the update was taken at guard %0d, the commit point is %0d", what, record.guard,
           point));
  collide.expect_model(record.update.rejected, rejected, {what, ", update rejected"});
  collide.expect_model(record.rolled_back, rejected, {what, ", update rolled back"});

  // LAST-GOOD AND STORE
  // Last-good is the batch copy of the update's batch when the update is accepted, and stays as
  // it was otherwise. From t' automatic stages take last-good, override stages OVR_* and frozen
  // stages their values after t, each clamped to the bounds of the APPLY.
  if (!rejected)
    foreach (record.last_good[m])
    tb_check(record.last_good[m] == record.store_before[m], $sformatf(
             "%s: last-good of channel %0d %s, the batch copy is %s", what, m,
             param_text(record.last_good[m]), param_text(record.store_before[m])));
  foreach (expected[m]) begin
    chan_param_t value;
    value.gain = record.store_after[m].gain;
    value.offset = record.last_good[m].offset;
    value.skew = ovr[m].skew;
    expected[m] = ref_clamp_param(value, next.bounds);
  end
  tb_check(expected[skew_channel].skew == next.bounds.skew_max, {
           what, ": the skew override is not clamped, stimulus is wrong"});
  steps.expect_store(expected, what);
  cal.check_store(what);

  // BANKS
  // The active bank is built from that store with the settings of the APPLY, and the other bank
  // holds the bank of the update's swap.
  update_bank = ref_build_bank(record.store_after, record.applied);
  other_bank = env.vif.coef_bank_sel ? env.vif.coef_bank_a : env.vif.coef_bank_b;
  tb_check(other_bank == update_bank, {what, ": the inactive bank is not that of the update's swap"});
  tb_check((env.vif.coef_bank_sel ? env.vif.coef_bank_b : env.vif.coef_bank_a) ==
               ref_build_bank(expected, next), {what, ": the active bank is not built from the store"});

  cal.check_state(what);
  env.cal_checkpoint(what);
  cal.wait_updates(1);
  collide.settle();
  collide.check_all({what, ", end"});
endtask
