// Host rollbacks while calibrating, after accepted batches, after a bound change and after a
// 16-to-8 mode switch, each followed by an accepted batch.
class tic_rollback_steps;

  tic_env env;
  tic_cal_steps cal;
  store_t prior;  // model store just before the rollback took effect
  store_t restored;

  function new(tic_env env, tic_cal_steps cal);
    this.env = env;
    this.cal = cal;
  endfunction

  // Writes COMMIT.ROLLBACK (with APPLY when asked), waits until the model has taken it and the
  // swap has reached the output, and checks the store and the pending flag.
  task automatic host(string what, bit apply = 1'b0);
    int unsigned write_cycle;
    int unsigned rollbacks = env.sb.rollbacks_modelled;
    logic [31:0] status;
    env.rollback(what, apply, write_cycle);
    env.apb.read(ADDR_STATUS, status);
    if (!apply) tb_check(!status[3], $sformatf("%s: COMMIT_PENDING set by a rollback", what));
    while (env.sb.requests.size() != 0) begin
      prior = env.sb.model_store();
      env.vif.wait_cycles(1);
    end
    restored = env.sb.model_store();
    tb_check(env.sb.rollbacks_modelled == rollbacks + 1, $sformatf(
             "%s: model took %0d rollbacks", what, env.sb.rollbacks_modelled - rollbacks));
    tb_check(restored != prior, $sformatf(
             "%s: the rollback changes no store value, stimulus is weak", what));
    env.wait_swaps_seen(3000);
    cal.check_store(what);
    cal.check_state(what);
  endtask

  // the next update is accepted and starts from the restored store
  task automatic accepted(string what);
    cal_record_t record;
    cal.wait_updates(1);
    record = cal.last();
    tb_check(!record.update.rejected, $sformatf("%s: model rejected the batch", what));
    tb_check(record.store_before == restored, $sformatf(
             "%s: the update did not start from the restored store", what));
    cal.check_store(what);
  endtask

endclass

task automatic test_cal_rollback(tic_env env);
  localparam int DEPTH = 12;
  tic_cal_steps cal = new(env);
  tic_rollback_steps steps = new(env, cal);
  bounds_t narrow;
  store_t model;
  int reach_gain;
  int reach_offset;

  tb_watchdog_cycles = 160000;
  cal.setup(DEPTH, 0.6, 0.02, 0.004, 0.05);
  env.drv.conv.noise_rms = 0.5;
  env.release_core("core release with calibration");
  cal.wait_updates(3);
  cal.check_store("three accepted batches");

  // AFTER ACCEPTED BATCHES
  steps.host("rollback after three accepted batches");
  steps.accepted("batch after the rollback");
  cal.check_final("after the first rollback");

  // AFTER A BOUND CHANGE
  // Last-good still holds the store of the batch before the commit, outside the new bounds.
  model = env.sb.model_store();
  reach_gain = 1;
  reach_offset = 1;
  foreach (model[m]) begin
    int gain_error = int'(model[m].gain) - 65536;
    int offset_error = int'(model[m].offset);
    if (gain_error < 0) gain_error = -gain_error;
    if (offset_error < 0) offset_error = -offset_error;
    if (gain_error / 2 > reach_gain) reach_gain = gain_error / 2;
    if (offset_error / 2 > reach_offset) reach_offset = offset_error / 2;
  end
  narrow = env.requested().bounds;
  narrow.gain_min = gain_t'(65536 - reach_gain);
  narrow.gain_max = gain_t'(65536 + reach_gain);
  narrow.offset_min = offset_t'(-reach_offset);
  narrow.offset_max = offset_t'(reach_offset);
  env.set_bounds(narrow);
  env.commit("narrow bounds");
  env.wait_swaps_seen(6000);
  steps.host("rollback after a bound change");
  foreach (steps.restored[m])
    tb_check(steps.restored[m] == ref_clamp_param(steps.restored[m], narrow), $sformatf(
             "channel %0d restored outside the bounds in force", m));
  tb_check(env.sb.last_good != ref_apply_commit(env.sb.last_good, env.applied, env.ovr_values()),
           "last-good lies inside the new bounds, stimulus is weak");
  steps.accepted("batch after the bound rollback");
  cal.check_final("after the bound rollback");
  env.restore_bounds();
  env.commit("default bounds");
  env.wait_swaps_seen(6000);

  // AFTER A 16-TO-8 MODE SWITCH
  // The first 8-way batch's update is dropped by the rollback, so last-good is a 16-way store.
  env.set_ctrl(1'b1, MODE_8WAY);
  env.commit("to 8-way");
  env.wait_swaps_seen(8000);
  steps.host("rollback in 8-way mode");
  steps.accepted("8-way batch after the rollback");
  cal.wait_updates(1);
  cal.check_store("second 8-way batch");

  // APPLY AND ROLLBACK IN ONE WRITE
  env.set_stages(STAGE_AUTO, STAGE_OVERRIDE, STAGE_AUTO);
  randomize_ovr(env, 16);
  steps.host("rollback with an offset override", 1'b1);
  model = env.ovr_values();
  foreach (steps.restored[m])
    tb_check(steps.restored[m].offset == ref_clamp_offset(model[m].offset, env.applied.bounds),
             $sformatf("channel %0d offset is not the override value", m));
  steps.accepted("batch after the combined write");
  cal.check_final("rollback end");
endtask
