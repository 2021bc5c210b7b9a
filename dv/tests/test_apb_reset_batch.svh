// The core ignores the register file from one clock before that file's reset asserts until the
// reset ends. A guard that starts inside an APB reset must therefore frame its batch with the
// depth written before the reset, not with the reset value of BATCH.
class guard_watch;

  int unsigned starts[$];

  // clocks of the guard start pulses at the framer output up to the given clock
  task automatic run(tic_env env, int unsigned last_clock);
    while (env.vif.cycle < last_clock) begin
      env.vif.wait_cycles(1);
      if (env.vif.guard_start === 1'b1) starts.push_back(env.vif.cycle);
    end
  endtask

endclass

task automatic apb_reset_batch(tic_env env);
  localparam int DEPTH = 12;
  localparam int PERIOD = GUARD_CLOCKS + (1 << DEPTH);
  localparam int RESET_LEAD = 200;  // presetn low this long before the guard and after it
  tic_cal_steps cal = new(env);
  guard_watch watch = new();
  int unsigned guard;
  int unsigned limit;

  tb_watchdog_cycles = 40000;
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");
  cal.wait_updates(1);

  // GUARD OF THE NEXT PERIOD
  limit = env.vif.cycle + 2 * PERIOD;
  while (env.vif.guard_start !== 1'b1 && env.vif.cycle < limit) env.vif.wait_cycles(1);
  if (env.vif.guard_start !== 1'b1) begin
    tb_fail("no guard start after the first update");
    return;
  end
  guard = env.vif.cycle + PERIOD;

  // APB RESET ACROSS THE FOLLOWING GUARD START
  fork
    watch.run(env, guard + PERIOD + 64);
  join_none
  while (env.vif.cycle < guard - RESET_LEAD) env.vif.wait_cycles(1);
  env.apb_reset_pulse(2 * RESET_LEAD);
  tb_check(env.vif.cycle > guard, "the APB reset ended before the guard start");

  // LENGTH OF THE PERIOD THAT STARTED IN THE RESET
  while (env.vif.cycle < guard + PERIOD + 64) env.vif.wait_cycles(1);
  tb_check(watch.starts.size() >= 1 && watch.starts[0] == guard, $sformatf(
           "no guard start in the APB reset at clock %0d, stimulus missed", guard));
  tb_check(watch.starts.size() == 2 && watch.starts[1] == guard + PERIOD, $sformatf(
           "%0d guard starts from clock %0d to %0d, expected the next one at %0d",
           watch.starts.size(),
           guard,
           guard + PERIOD + 64,
           guard + PERIOD
           ));
endtask
