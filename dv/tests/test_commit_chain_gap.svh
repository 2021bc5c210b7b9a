// CHAINS OF COMMITS
// Three commits in a row, the second waiting for the first one's swap and the third written just
// after that swap, while the second builds. The bound of 128 clocks runs per commit, from its
// write or from the swap that it waits for, so the last swap may come more than 128 clocks after
// the first commit point. The swap clocks are taken from the epoch in TUSER, and every STATUS
// read of the chain must agree with them and narrows them further.
class tic_chain_steps;

  localparam int GAPS = 4;  // aimed passes, the third write 1 to GAPS clocks after the first swap
  localparam int WATCH_CLOCKS = 500;  // from the first request to the end of the STATUS poll
  localparam int POLL_TAIL = 4;  // STATUS reads after the last epoch step

  tic_env env;
  tic_idle_ovr_steps idle;
  tic_cal_steps cal;
  tic_collide_steps collide;
  string name;
  mode_e chain_mode;  // mode of the chain in progress

  // COMMITS OF ONE CHAIN
  int unsigned write_clock[$];  // host write, or the abort of an automatic rollback
  int unsigned from_clock[$];  // start of the bound when the commit waits for no swap
  bit apply[$];  // APPLY, else a rollback
  int unsigned swap_lo[$];  // swap clock from the output, from lo to hi
  int unsigned swap_hi[$];
  int unsigned seen_lo[$];  // swap clock from the output and the STATUS reads
  int unsigned seen_hi[$];
  int epoch;  // STATUS epoch before the chain
  int unsigned read_setup[$];
  logic [31:0] read_data[$];
  logic [31:0] swap_count;
  logic [31:0] rollback_count;
  int unsigned swaps;
  int unsigned rollbacks;

  int unsigned lead;  // first bound start to the first swap, from the polled pass
  int unsigned gap;  // first swap to the third write in the last pass
  int gap_least;

  function new(tic_env env, string name);
    this.env = env;
    this.name = name;
    idle = new(env, name);
    cal = idle.cal;
    collide = idle.collide;
    gap_least = -1;
  endfunction

  // CHAIN
  // The first clock of the chain is even, so that in 8-way mode every pass has the same phase to
  // the pairs and the lead measured in the polled pass places the aimed writes.
  function int unsigned even_clock(int unsigned at);
    return at + at % 2;
  endfunction

  task automatic start_chain(string what, mode_e mode);
    logic [31:0] status;
    chain_mode = mode;
    env.wait_swaps_seen(4000);
    env.cal_checkpoint({what, ", before"});
    env.read_counter(CNT_SWAP, swap_count);
    env.read_counter(CNT_ROLLBACK, rollback_count);
    swaps = env.sb.swaps_expected;
    rollbacks = env.sb.rollbacks_modelled;
    env.apb.read(ADDR_STATUS, status);
    tb_check(!status[3], {what, ": COMMIT_PENDING set before the chain"});
    epoch = int'(status[15:8]);
    write_clock.delete();
    from_clock.delete();
    apply.delete();
    read_setup.delete();
    read_data.delete();
    idle.start_commit();
  endtask

  function void add(int unsigned write, int unsigned from, bit is_apply);
    write_clock.push_back(write);
    from_clock.push_back(from);
    apply.push_back(is_apply);
  endfunction

  // STATUS POLL
  // back to back, two clocks apart
  task automatic poll(output int steps);
    logic [31:0] status;
    env.apb.read(ADDR_STATUS, status);
    read_setup.push_back(env.apb.last_end_cycle - 1);
    read_data.push_back(status);
    steps = (int'(status[15:8]) - epoch + 256) % 256;
  endtask

  // In 8-way mode the output places a swap in one of the two clocks before the first beat of its
  // bank, and a read set up in the first of them tells which. The reads are therefore set up in
  // the clocks between beats, which takes one idle clock when the bus is on the other phase.
  task automatic align_poll();
    int unsigned beat = env.vif.cycle - 1;
    if (chain_mode != MODE_8WAY) return;
    while (!(env.mon.tvalid_at.exists(beat) && env.mon.tvalid_at[beat])) begin
      if (beat + 8 < env.vif.cycle) return;
      beat--;
    end
    if ((env.vif.cycle + 1) % 2 == beat % 2) env.vif.wait_cycles(1);
  endtask

  task automatic poll_to_step(string what);
    int steps = 0;
    int unsigned limit = env.vif.cycle + WATCH_CLOCKS;
    align_poll();
    while (steps == 0 && env.vif.cycle < limit) poll(steps);
    tb_check(steps != 0, {what, ": no epoch step at STATUS"});
  endtask

  // reads that leave the bus free for a write completing in clock at
  task automatic poll_to(int unsigned at);
    int steps;
    align_poll();
    while (env.vif.cycle + 4 <= at) poll(steps);
  endtask

  task automatic poll_to_end();
    int steps = 0;
    int unsigned limit = write_clock[0] + WATCH_CLOCKS;
    align_poll();
    while (steps < write_clock.size() && env.vif.cycle < limit) poll(steps);
    for (int k = 0; k < POLL_TAIL; k++) poll(steps);
  endtask

  // SWAPS ON THE OUTPUT
  // The bank of swap clock t is first on the beat that leaves in t + 50. The beat before it bounds
  // t from below, so t is exact when beats leave in every clock.
  function void find_swaps(int unsigned first, string what);
    int unsigned previous = 0;
    int seen = epoch;
    swap_lo.delete();
    swap_hi.delete();
    for (int unsigned c = first; c < env.vif.cycle; c++) begin
      int beat_epoch;
      if (!env.mon.tvalid_at.exists(c) || !env.mon.tvalid_at[c]) continue;
      beat_epoch = int'(env.mon.tuser_at[c][23:16]);
      if (previous == 0)
        tb_check(beat_epoch == epoch, $sformatf(
                 "%s: first beat of the chain in clock %0d has epoch %0d, STATUS had %0d", what,
                 c, beat_epoch, epoch));
      else if (beat_epoch != seen) begin
        tb_check(beat_epoch == (seen + 1) % 256, $sformatf(
                 "%s: epoch %0d follows %0d on the output in clock %0d", what, beat_epoch, seen, c
                 ));
        swap_lo.push_back(previous + 1 - tic_scoreboard::SWAP_OUTPUT_CLOCKS);
        swap_hi.push_back(c - tic_scoreboard::SWAP_OUTPUT_CLOCKS);
      end
      seen = beat_epoch;
      previous = c;
    end
  endfunction

  // A read set up in clock s shows swap k when the swap clock is s or earlier, so every read that
  // falls inside a window moves one of its ends.
  function void narrow_swaps();
    seen_lo = swap_lo;
    seen_hi = swap_hi;
    foreach (read_setup[i]) begin
      int unsigned s = read_setup[i];
      int steps = (int'(read_data[i][15:8]) - epoch + 256) % 256;
      foreach (seen_lo[k]) begin
        if (s < seen_lo[k] || s >= seen_hi[k]) continue;
        if (k < steps) seen_hi[k] = s;
        else seen_lo[k] = s + 1;
      end
    end
  endfunction

  // CHECKS
  // Each swap against its own bound, which starts at the request or at the swap before it,
  // whichever is later. A swap known to a window is judged on every clock of its window and of
  // the window before it. The check fails when no choice meets the rule, and also when some
  // choices meet it and others do not, since the ports then cannot show that the rule is met.
  function void judge(bit every, bit some, string broken, string open);
    if (every) return;
    tb_fail(some ? open : broken);
  endfunction

  function void check_bounds(string what);
    tb_check(swap_lo.size() == write_clock.size(), $sformatf(
             "%s: %0d epoch steps on the output, expected %0d", what, swap_lo.size(),
             write_clock.size()));
    if (swap_lo.size() != write_clock.size()) return;
    foreach (seen_hi[k]) begin
      int unsigned start_lo = from_clock[k];
      int unsigned start_hi = from_clock[k];
      string swap;
      string bound;
      if (k > 0 && seen_lo[k-1] > start_lo) start_lo = seen_lo[k-1];
      if (k > 0 && seen_hi[k-1] > start_hi) start_hi = seen_hi[k-1];
      swap = $sformatf("%s: commit %0d swapped in clock %0d to %0d", what, k, seen_lo[k],
                       seen_hi[k]);
      bound = $sformatf("%0d clocks of the start of its bound in %0d to %0d", COMMIT_IDLE_CLOCKS,
                        start_lo, start_hi);
      $display("[%0d] %s: %s %0d requested in clock %0d, swap in %0d to %0d (output %0d to %0d)%s",
               env.vif.cycle, name, apply[k] ? "APPLY" : "rollback", k, write_clock[k],
               seen_lo[k], seen_hi[k], swap_lo[k], swap_hi[k],
               $sformatf(", bound from %0d to %0d", start_lo, start_hi));
      judge(seen_lo[k] > write_clock[k], seen_hi[k] > write_clock[k],
            $sformatf("%s, not after its request in %0d", swap, write_clock[k]),
            $sformatf("%s, not surely after its request in %0d", swap, write_clock[k]));
      judge(seen_hi[k] <= start_lo + COMMIT_IDLE_CLOCKS,
            seen_lo[k] <= start_hi + COMMIT_IDLE_CLOCKS, {swap, ", not within ", bound},
            {swap, ", not surely within ", bound});
    end
  endfunction

  // The third write lands after the first swap and before the second, and the chain outlasts
  // 128 clocks from the first commit point.
  function void check_stimulus(string what);
    if (swap_lo.size() != 3) return;
    gap = write_clock[2] - swap_hi[0];
    tb_check(write_clock[2] > swap_hi[0] && write_clock[2] < swap_lo[1], $sformatf(
             "%s: third write in clock %0d, swaps in %0d and %0d, stimulus is wrong", what,
             write_clock[2], swap_hi[0], swap_lo[1]));
    tb_check(swap_lo[2] > from_clock[0] + 1 + COMMIT_IDLE_CLOCKS, $sformatf(
             "%s: the last swap in clock %0d is within 128 clocks of the first commit, stimulus is weak",
             what, swap_lo[2]));
    if (gap_least < 0 || int'(gap) < gap_least) gap_least = int'(gap);
  endfunction

  // Every read shows the epoch steps of the swaps up to its setup clock. COMMIT_PENDING is set
  // from the clock after an APPLY write through its swap clock, and clear from the clock after
  // the swap while no other APPLY waits. The clocks next to a write are not judged.
  function void check_reads(string what);
    if (swap_lo.size() != write_clock.size()) return;
    foreach (read_setup[i]) begin
      int unsigned s = read_setup[i];
      int steps = (int'(read_data[i][15:8]) - epoch + 256) % 256;
      int least = 0;
      int most = 0;
      bit set = 1'b0;
      bit clear = 1'b1;
      foreach (swap_lo[k]) begin
        if (swap_hi[k] <= s) least++;
        if (swap_lo[k] <= s) most++;
        if (apply[k] && s >= write_clock[k] + 2 && s <= swap_lo[k]) set = 1'b1;
        if (apply[k] && s > write_clock[k] && s <= swap_hi[k]) clear = 1'b0;
      end
      tb_check(steps >= least && steps <= most, $sformatf(
               "%s: STATUS set up in clock %0d shows %0d epoch steps, the output gives %0d to %0d",
               what, s, steps, least, most));
      if (set || clear)
        tb_check(read_data[i][3] == set, $sformatf(
                 "%s: STATUS set up in clock %0d shows COMMIT_PENDING %0d", what, s,
                 read_data[i][3]));
    end
  endfunction

  task automatic expect_counter(counter_e index, logic [31:0] start_value, int step, string what);
    logic [31:0] value;
    env.read_counter(index, value);
    tb_check(value - start_value == step, $sformatf(
             "%s: %s rose by %0d, expected %0d", what, index.name(), value - start_value, step));
  endtask

  // swaps, rollbacks and counters against the rule and the model
  task automatic finish_chain(string what);
    int rollbacks_expected = 0;
    foreach (apply[k]) if (!apply[k]) rollbacks_expected++;
    env.wait_swaps_seen(4000);
    env.vif.wait_cycles(tic_scoreboard::SWAP_OUTPUT_CLOCKS);
    find_swaps(write_clock[0], what);
    check_reads(what);
    narrow_swaps();
    check_bounds(what);
    check_stimulus(what);
    expect_counter(CNT_SWAP, swap_count, write_clock.size(), what);
    expect_counter(CNT_ROLLBACK, rollback_count, rollbacks_expected, what);
    collide.expect_model(env.sb.swaps_expected - swaps == write_clock.size(), 1'b1, {
                         what, ", swaps"});
    collide.expect_model(env.sb.rollbacks_modelled - rollbacks == rollbacks_expected, 1'b1, {
                         what, ", rollbacks"});
    $display("[%0d] %s: %s, third write %0d clocks after the first swap", env.vif.cycle, name,
             what, gap);
  endtask

  // Commit point of the third commit, the clock after its write or after the swap that it
  // waits for. In 8-way mode that swap can be known to two clocks, and the model's point must
  // lie between them.
  function int unsigned third_point();
    int unsigned lo = ((seen_lo[1] > write_clock[2]) ? seen_lo[1] : write_clock[2]) + 1;
    int unsigned hi = ((seen_hi[1] > write_clock[2]) ? seen_hi[1] : write_clock[2]) + 1;
    int unsigned model = env.sb.last_idle_point;
    if (model >= lo && model <= hi) return model;
    return hi;
  endfunction

  // banks of the three swaps of the chain differ
  function void check_banks_differ(string what);
    for (int k = 1; k <= 3; k++)
    tb_check(env.sb.bank_of_epoch[(epoch+k)%256] != env.sb.bank_of_epoch[(epoch+k-1)%256],
             $sformatf("%s: the model bank of epoch %0d equals the one before, stimulus is weak",
                       what, (epoch + k) % 256));
  endfunction

  // CALIBRATION OFF
  // APPLY at W, APPLY or ROLLBACK at W + 2, and the third in the same kind after the first swap.
  // A gap of 0 polls STATUS for that swap and measures the lead, the others aim at it.
  task automatic off_pass(bit rollback, int unsigned aim, mode_e mode);
    string kind = rollback ? "ROLLBACK" : "APPLY";
    string what = (aim == 0) ? $sformatf("%s chain in %s, polled", kind, mode.name()) :
        $sformatf("%s chain in %s, aimed gap %0d", kind, mode.name(), aim);
    int unsigned first;
    int unsigned at;
    store_t ovr;
    store_t model;

    start_chain(what, mode);
    idle.write_ovr();
    idle.write_ovr();
    first = even_clock(env.vif.cycle + 4);
    collide.apply({what, ", first"}, first);
    add(first, first, 1'b1);
    if (rollback) collide.rollback({what, ", second"}, first + 2);
    else collide.apply({what, ", second"}, first + 2);
    add(first + 2, first + 2, !rollback);
    idle.write_ovr();
    idle.write_ovr();

    if (aim == 0) begin
      poll_to_step(what);
      at = env.apb.last_end_cycle + 2;
    end else begin
      at = first + lead + aim;
      poll_to(at);
    end
    if (rollback) collide.rollback({what, ", third"}, at);
    else collide.apply({what, ", third"}, at);
    add(at, at, !rollback);
    idle.write_ovr();
    idle.write_ovr();
    poll_to_end();
    finish_chain(what);
    if (aim == 0 && swap_hi.size() != 0) lead = swap_hi[0] - first;
    if (swap_lo.size() != 3) return;

    // STORE
    // Every stage is in override, so a rollback keeps the store of the APPLY before it.
    if (rollback) begin
      ovr = idle.ovr_at(first + 1);
      model = env.sb.model_store();
      foreach (ovr[m])
      collide.expect_model(model[m] == ref_clamp_param(ovr[m], env.requested().bounds), 1'b1,
                           $sformatf("%s, store of channel %0d", what, m));
      collide.expect_model(env.sb.last_idle_point == third_point(), 1'b1, $sformatf(
                           "%s, model commit point %0d", what, env.sb.last_idle_point));
      cal.check_store(what);
    end else begin
      idle.check(third_point(), what);
      check_banks_differ(what);
    end
    env.cal_checkpoint(what);
    collide.check_status(what);
  endtask

  task automatic off_passes(bit rollback, mode_e mode);
    gap_least = -1;
    for (int aim = 0; aim <= GAPS; aim++) begin
      off_pass(rollback, aim, mode);
      env.vif.wait_cycles(100);
    end
    tb_check(gap_least == 1, $sformatf(
             "%s: the closest third write was %0d clocks after the first swap, the swap moved",
             mode.name(), gap_least));
  endtask

  // ROLLBACK_AUTO WHILE CALIBRATING
  // An APPLY waits for the next guard, and an abort takes its commit point in the abort clock.
  // The abort's rollback follows at the APPLY's swap, and a host APPLY written after that swap
  // takes the next commit point. The APPLY puts the offset stage in override, and new OVR_OFFSET
  // values are written before each APPLY, so all three swaps change the bank.
  task automatic auto_pass(int unsigned aim, mode_e mode);
    string what = (aim == 0) ? $sformatf("automatic rollback chain in %s, polled", mode.name()) :
        $sformatf("automatic rollback chain in %s, aimed gap %0d", mode.name(), aim);
    int unsigned abort_clock;
    int unsigned write;
    int unsigned at;
    int unsigned aborts;
    int unsigned point;
    cal_record_t record;
    store_t ovr;
    store_t model;

    collide.settle();
    tb_check(env.sb.state() == CAL_TRACK, {what, ": model not in track"});
    start_chain(what, mode);
    abort_clock = even_clock(env.vif.cycle + 300);
    tb_check(env.sb.next_guard(env.vif.cycle) > abort_clock + 600, {
             what, ": the next guard is too close"});
    aborts = env.sb.aborts_seen;
    env.drv.pulse_interf(collide.interf_for_abort(abort_clock), 1);
    env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
    collide.note();
    write_offsets();
    write = abort_clock - 40;
    collide.apply({what, ", waiting for the guard"}, write);
    add(write, abort_clock, 1'b1);
    add(abort_clock, abort_clock, 1'b0);

    if (aim == 0) begin
      poll_to_step(what);
      at = env.apb.last_end_cycle + 2;
    end else begin
      at = abort_clock + lead + aim;
      poll_to(at);
    end
    collide.apply({what, ", host APPLY"}, at);
    tb_check(env.vif.framer_hold === 1'b1, {what, ": the framer is not held at the host APPLY"});
    add(at, at, 1'b1);
    write_offsets();
    poll_to_end();

    // ABORT
    collide.wait_abort(abort_clock, aborts, what);
    if (mode == MODE_16WAY)
      tb_check(env.sb.hold_from == abort_clock, $sformatf(
               "%s: abort in clock %0d, aimed at %0d", what, env.sb.hold_from, abort_clock));
    else
      tb_check(env.sb.hold_from + 1 >= abort_clock && env.sb.hold_from <= abort_clock + 1,
               $sformatf("%s: abort in clock %0d, aimed at %0d", what, env.sb.hold_from,
                         abort_clock));
    from_clock[0] = env.sb.hold_from;
    from_clock[1] = env.sb.hold_from;
    write_clock[1] = env.sb.hold_from;
    finish_chain(what);
    if (aim == 0 && swap_hi.size() != 0) lead = swap_hi[0] - abort_clock;
    if (swap_lo.size() != 3) return;

    // STORE
    // The automatic stages hold last-good after the rollback, and the offsets are the override
    // values of the host APPLY's commit point.
    point = third_point();
    collide.expect_model(env.sb.last_idle_point == point, 1'b1, $sformatf(
                         "%s, model commit point %0d, the output gives %0d", what,
                         env.sb.last_idle_point, point));
    record = cal.last();
    ovr = idle.ovr_at(point);
    model = env.sb.model_store();
    foreach (model[m]) begin
      chan_param_t value = record.last_good[m];
      value.offset = ovr[m].offset;
      collide.expect_model(model[m] == ref_clamp_param(value, env.requested().bounds), 1'b1,
                           $sformatf("%s, store of channel %0d", what, m));
    end
    check_banks_differ(what);
    tb_check(env.sb.held, {what, ": the model hold ended in the chain"});
    cal.check_store(what);
    env.cal_checkpoint(what);
  endtask

  // a few OVR_OFFSET registers, logged for the commit point's image
  task automatic write_offsets();
    idle.next_register = NUM_CHANNELS + $urandom_range(0, NUM_CHANNELS - 3);
    for (int k = 0; k < 3; k++) idle.write_ovr();
  endtask

  // back in track, mid-batch
  task automatic restore(string what);
    for (int k = 0; k < 6 && env.sb.state() != CAL_TRACK; k++) cal.wait_updates(1);
    tb_check(env.sb.state() == CAL_TRACK, {what, ": model not back in track"});
    collide.settle();
    collide.check_all({what, ", back in track"});
  endtask

endclass

// Calibration off with every stage in override, an APPLY or a ROLLBACK chain in each mode.
task automatic test_commit_chain_off(tic_env env, bit rollback);
  tic_chain_steps steps = new(env, rollback ? "commit_chain_rollback" : "commit_chain_apply");
  tb_watchdog_cycles = 40000;
  steps.idle.start_off();
  steps.off_passes(rollback, MODE_16WAY);

  steps.collide.set_ctrl(1'b0, MODE_8WAY, 1'b0);
  steps.collide.apply("commit to 8-way");
  env.wait_swaps_seen(4000);
  env.vif.wait_cycles(200);
  steps.off_passes(rollback, MODE_8WAY);
  steps.collide.check_status({steps.name, " end"});
endtask

// Calibrating with ROLLBACK_AUTO applied, from reset to track in one mode.
task automatic test_commit_chain_auto(tic_env env, mode_e mode);
  tic_chain_steps steps = new(env, (mode == MODE_8WAY) ? "commit_chain_auto_8way" :
                                                          "commit_chain_auto");
  tb_watchdog_cycles = 200000;
  steps.collide.start(1'b1, mode);
  for (int aim = 0; aim <= tic_chain_steps::GAPS; aim++) begin
    steps.auto_pass(aim, mode);
    steps.restore($sformatf("%s, pass %0d", steps.name, aim));
  end
  tb_check(steps.gap_least == 1, $sformatf(
           "the closest host APPLY was %0d clocks after the first swap, the swap moved",
           steps.gap_least));
endtask
