// CHAINS OF COMMITS WITHOUT A GUARD
// Three commits, each written before the one ahead of it has swapped, so that each waits for the
// swap before it. Every swap must come within 128 clocks of its write or of the swap that it
// waits for, whichever is later ("Commits" in doc/interface.rst), while the chain as a whole
// lasts longer than that.
localparam int CHAIN_WATCH = 600;  // clocks after the first request in which swaps are taken
localparam int CHAIN_GAP = 3;  // first swap to the access clock of the third request

class tic_commit_chain_steps;

  tic_env env;
  tic_cal_steps cal;
  tic_collide_steps collide;
  string name;
  int unsigned swap_clock[$];  // swap_o of u_coef
  int unsigned from_clock[$];  // request, or the abort that it counts from

  function new(tic_env env, string name);
    this.env = env;
    this.name = name;
    cal = new(env);
    collide = new(env, cal);
  endfunction

  task automatic watch_swaps();
    swap_clock.delete();
    from_clock.delete();
    fork
      begin
        env.vif.wait_cycles(1);
        repeat (CHAIN_WATCH) begin
          env.vif.sample_point();
          if (env.vif.coef_swap === 1'b1) swap_clock.push_back(env.vif.cycle);
          env.vif.wait_cycles(1);
        end
      end
    join_none
  endtask

  task automatic request(bit rollback, string what, int unsigned at = 0);
    if (rollback) collide.rollback(what, at);
    else collide.apply(what, at);
    from_clock.push_back(env.apb.last_end_cycle);
  endtask

  // the third request, CHAIN_GAP clocks after the first swap
  task automatic after_first_swap(bit rollback, string what);
    int unsigned start = env.vif.cycle;
    while (swap_clock.size() == 0) begin
      if (env.vif.cycle > start + CHAIN_WATCH) begin
        tb_fail($sformatf("%s: %s, no swap within %0d clocks", name, what, CHAIN_WATCH));
        return;
      end
      env.vif.wait_cycles(1);
    end
    request(rollback, what, swap_clock[0] + CHAIN_GAP);
  endtask

  // Each commit counts from its request, or from the swap before it when that is later.
  task automatic check_chain(int unsigned first_point, string what);
    int unsigned origin;
    env.vif.wait_cycles(CHAIN_WATCH);
    env.wait_swaps_seen(4000);
    $display("%s: %s, requests %p, swaps %p", name, what, from_clock, swap_clock);
    tb_check(swap_clock.size() == 3, $sformatf(
             "%s: %s, %0d swaps of u_coef, expected 3", name, what, swap_clock.size()));
    tb_check(from_clock.size() == 3, $sformatf(
             "%s: %s, %0d requests noted, expected 3", name, what, from_clock.size()));
    if (swap_clock.size() != 3 || from_clock.size() != 3) return;
    foreach (swap_clock[i]) begin
      origin = from_clock[i];
      if (i > 0 && swap_clock[i-1] > origin) origin = swap_clock[i-1];
      tb_check(swap_clock[i] > origin && swap_clock[i] <= origin + COMMIT_IDLE_CLOCKS, $sformatf(
               "%s: %s, swap %0d in clock %0d, %0d clocks after clock %0d that it counts from",
               name, what, i, swap_clock[i], swap_clock[i] - origin, origin));
    end
    tb_check(swap_clock[2] > first_point + COMMIT_IDLE_CLOCKS, $sformatf(
             "%s: %s, the chain ends %0d clocks after its first commit point, stimulus is weak",
             name, what, swap_clock[2] - first_point));
    collide.check_status(what);
    env.check_live(what);
  endtask

endclass

// Calibration off and every stage in override: a chain of APPLY and a chain of ROLLBACK, the
// second request two clocks after the first.
task automatic test_commit_chain(tic_env env);
  tic_commit_chain_steps steps = new(env, "commit_chain");
  tb_watchdog_cycles = 20000;
  use_noise(env, 0.35);
  host_setup(env);
  steps.collide.note();
  env.vif.wait_cycles(200);
  for (int pass = 0; pass < 2; pass++) begin
    bit rollback = (pass == 1);
    string what = rollback ? "ROLLBACK chain" : "APPLY chain";
    int unsigned first_write;
    if (!rollback) steps.collide.random_gains();
    steps.watch_swaps();
    steps.request(rollback, {what, ", first"});
    first_write = env.apb.last_end_cycle;
    steps.request(rollback, {what, ", second"}, first_write + 2);
    steps.after_first_swap(rollback, {what, ", third"});
    steps.check_chain(first_write + 1, what);
    env.cal_checkpoint(what);
    env.vif.wait_cycles(100);
  end
endtask

// Under ROLLBACK_AUTO an APPLY waits for its guard and an abort gives it its commit point in the
// abort's clock. The abort's rollback follows at the APPLY's swap, and a second APPLY written
// CHAIN_GAP clocks after that swap waits for the rollback's.
task automatic test_held_rollback_chain(tic_env env);
  tic_commit_chain_steps steps = new(env, "held_rollback_chain");
  string what = "APPLY, abort rollback and APPLY while held";
  int unsigned at;
  int unsigned abort_clock;
  int unsigned swaps_before;
  int unsigned rollbacks;

  tb_watchdog_cycles = 100000;
  steps.cal.setup(HELD_ROLLBACK_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.set_ctrl(1'b1, MODE_16WAY, 1'b1);
  steps.collide.note();
  env.release_core("core release with automatic rollback");
  steps.cal.wait_updates(2);

  // APPLY WAITING FOR ITS GUARD
  steps.cal.wait_updates(1, GUARD_CLOCKS + 600);
  steps.collide.apply({what, ", first APPLY"});

  // ABORT IN THE SAME BATCH
  swaps_before = env.sb.swaps_expected;
  rollbacks = env.sb.rollbacks_modelled;
  at = env.vif.cycle + 300;
  tb_check(at + 200 < env.sb.next_guard(env.vif.cycle), $sformatf(
           "%s: pulse at input cycle %0d too close to the guard, stimulus is wrong", what, at));
  steps.watch_swaps();
  env.drv.pulse_interf(at, 2);
  while (env.vif.framer_abort !== 1'b1) begin
    if (env.vif.cycle > at + 2 * GUARD_CLOCKS) begin
      tb_fail($sformatf("%s: no abort at the framer within %0d clocks of the pulse", what,
                        2 * GUARD_CLOCKS));
      return;
    end
    env.vif.wait_cycles(1);
  end
  abort_clock = env.vif.cycle;
  steps.from_clock = '{abort_clock, abort_clock};
  steps.after_first_swap(1'b0, {what, ", second APPLY"});
  tb_check(env.vif.framer_hold === 1'b1, {what, ": the hold fell before the second APPLY"});

  steps.check_chain(abort_clock, what);
  tb_check(env.sb.swaps_expected == swaps_before + 3, $sformatf(
           "%s: the model has %0d swaps, expected three", what, env.sb.swaps_expected - swaps_before));
  tb_check(env.sb.rollbacks_modelled == rollbacks + 1, $sformatf(
           "%s: the model has %0d rollbacks, expected one", what,
           env.sb.rollbacks_modelled - rollbacks));
  steps.cal.check_store(what);
  env.vif.wait_cycles(2 * GUARD_CLOCKS);
  steps.cal.check_final({what, ", end"});
endtask
