// Aborts by interference and by invalid input in acquire and in track. Each abort holds the
// framer off, the hold returns to the state it came from, and a return to acquire still needs
// two converged updates to reach track.
class tic_hold_steps;

  tic_env env;
  tic_cal_steps cal;

  function new(tic_env env, tic_cal_steps cal);
    this.env = env;
    this.cal = cal;
  endfunction

  // input cycle in the accumulation of the next batch, at the pins
  function int unsigned next_accum(int unsigned offset);
    return env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + offset;
  endfunction

  // waits until the model has taken the abort of a disturbance at the pins
  task automatic wait_abort(string what, int unsigned at);
    int unsigned aborts = env.sb.aborts_seen;
    while (env.sb.aborts_seen == aborts) begin
      if (env.vif.cycle > at + 4 * GUARD_CLOCKS) begin
        tb_fail($sformatf(
                "%s: no abort within %0d clocks of input cycle %0d", what, 4 * GUARD_CLOCKS, at));
        return;
      end
      env.vif.wait_cycles(1);
    end
    tb_check(env.sb.state() == CAL_HOLD, $sformatf(
             "%s: model state %s after the abort", what, env.sb.state().name()));
    cal.check_state(what);
  endtask

  task automatic after_hold(string what, cal_state_e expected, bit converged = 1'b1);
    cal_record_t record;
    cal.wait_updates(1);
    record = cal.last();
    tb_check(!record.update.rejected && (record.update.converged || !converged), $sformatf(
             "%s: model update rejected or not converged, stimulus is weak", what));
    tb_check(env.sb.state() == expected, $sformatf(
             "%s: model state %s, the rule gives %s", what, env.sb.state().name(), expected.name()
             ));
    cal.check_state(what);
    cal.check_store(what);
  endtask

endclass

task automatic test_cal_hold(tic_env env);
  localparam int DEPTH = 12;
  tic_cal_steps  cal = new(env);
  tic_hold_steps steps = new(env, cal);
  int unsigned   at;

  tb_watchdog_cycles = 140000;
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");
  // the first update from reset is not converged, the second starts the run
  cal.wait_updates(2);
  tb_check(env.sb.state() == CAL_ACQUIRE && cal.last().update.converged,
           "model not in acquire with a run of one, stimulus is wrong");

  // INTERFERENCE IN ACQUIRE
  // in the batch in progress, before its update could make a second converged one
  at = env.sb.guard_at + GUARD_CLOCKS + 1200;
  tb_check(at > env.vif.cycle + 100, "the interference comes too late for the batch in progress");
  env.drv.pulse_interf(at, 3);
  steps.wait_abort("interference in acquire", at);
  cal.check_final("hold from acquire");
  steps.after_hold("first update after the hold", CAL_ACQUIRE);
  steps.after_hold("second update after the hold", CAL_TRACK);

  // INVALID INPUT IN TRACK
  at = steps.next_accum(3000);
  env.drv.drop_valid(at, 2);
  steps.wait_abort("invalid input in track", at);
  steps.after_hold("update after the hold from track", CAL_TRACK);

  // INTERFERENCE IN THE GUARD
  // after the swap of the update in flight, which comes at most 178 clocks into the guard
  env.wait_quiet(300);
  at = env.sb.next_guard(env.vif.cycle) + 200;
  env.drv.pulse_interf(at, 1);
  steps.wait_abort("interference in a guard", at);
  steps.after_hold("update after the guard abort", CAL_TRACK);

  // A LONG DISTURBANCE GIVES ONE ABORT
  at = steps.next_accum(500);
  for (int k = 0; k < 12; k++) env.drv.pulse_interf(at + 150 * k, 1);
  steps.wait_abort("interference train", at);
  steps.after_hold("update after the train", CAL_TRACK);
  cal.check_final("hold end");
endtask
