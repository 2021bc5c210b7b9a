// ABORT IN THE FIRST BATCH AFTER A MODE SWITCH
// The loop tracks with ROLLBACK_AUTO applied and switches mode at a guard start. The first batch
// of the new mode starts with the first beat after the drain, input clock C + 129. After the
// switch to 8-way mode an interference pulse aborts that batch's guard, and after the switch
// back a clip burst aborts its accumulation (QUAL_CLIP.LIMIT = 8). The update of the batch
// before the switch was dropped, so no update runs, and the abort's rollback restores the
// last-good store of the old mode, built for the new one, within the idle bound. The hold
// entered from acquire returns to acquire, and the loop must reach track again. A third switch
// has interference and invalid input on drain clocks only, up to C + 128, which abort nothing,
// and two more have interference on C + 129 and C + 130, the first clocks after the drain.
localparam int MODE_ABORT_DEPTH = 12;
localparam int MODE_ABORT_CLIP_LIMIT = 8;
localparam int MODE_ABORT_GUARD_PIN = 100;  // pulse after the first clock of the guard
localparam int MODE_ABORT_ACCUM_PIN = GUARD_CLOCKS + 600;  // clip burst after it
localparam int MODE_ABORT_SETTLE = 800;  // model clocks after the disturbed clock
localparam int MODE_ABORT_MARK_DELAY = 2;  // a level at clock t marks the samples of t + 2

class tic_mode_abort_steps extends tic_drain_steps;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  task automatic start_auto();
    cal.setup(MODE_ABORT_DEPTH, 0.6, 0.01, 0.002, 0.03);
    env.drv.conv.noise_rms = 0.5;
    env.drv.conv.osc.jitter_rms = 2.0;
    env.write_reg(ADDR_CONV, 32'hFFFF);
    env.write_reg(ADDR_QUAL_CLIP, MODE_ABORT_CLIP_LIMIT);
    collide.set_ctrl(1'b1, MODE_16WAY, 1'b1);
    env.release_core("core release with automatic rollback");
  endtask

  // The disturbance starts pin_offset clocks after C + 129, interference in the guard or a
  // clip burst in the accumulation.
  task automatic abort_after_switch(mode_e mode, bit in_guard, int pin_offset, string what);
    int unsigned point;
    int unsigned first_clock;
    int unsigned pin;
    int unsigned aborts;
    int unsigned rollbacks;
    int unsigned swaps;
    store_t good;

    // SWITCH
    settle();
    point = next_point();
    collide.set_ctrl(1'b1, mode, 1'b1);
    collide.apply(what);
    check_point(point, what);
    first_clock = point + MODE_DRAIN_CLOCKS + 1;
    good = env.sb.last_good;

    // DISTURBANCE
    aborts = env.sb.aborts_seen;
    rollbacks = env.sb.rollbacks_modelled;
    swaps = env.sb.swaps_expected;
    pin = first_clock + pin_offset;
    if (in_guard) env.drv.pulse_interf(pin, 2);
    else for (int k = 0; k < 2; k++) env.drv.force_clip_code(pin + k, 16'hFFFF);
    $display("%s: %s, commit point C = %0d, disturbance in C + %0d", name, what, point,
             pin - point);
    while (env.sb.model_cycle < pin + MODE_ABORT_SETTLE) env.vif.wait_cycles(1);
    tb_check(env.sb.aborts_seen == aborts + 1, $sformatf(
             "%s: %s, the model took %0d aborts, stimulus is wrong", name, what,
             env.sb.aborts_seen - aborts));
    tb_check(env.sb.rollbacks_modelled == rollbacks + 1, $sformatf(
             "%s: %s, the model has %0d rollbacks after the abort", name, what,
             env.sb.rollbacks_modelled - rollbacks));
    tb_check(env.sb.swaps_expected == swaps + 1, $sformatf(
             "%s: %s, the model has %0d swaps after the mode commit, expected the rollback alone",
             name, what, env.sb.swaps_expected - swaps));

    // ROLLBACK TO THE LAST-GOOD STORE OF THE OLD MODE
    env.wait_swaps_seen(4000);
    for (int m = 0; m < NUM_CHANNELS; m++)
      tb_check(env.sb.model_store()[m] == ref_clamp_param(good[m], env.sb.applied.bounds),
               $sformatf("%s: %s, channel %0d model store %s after the rollback, last-good %s",
                         name, what, m, param_text(env.sb.model_store()[m]), param_text(good[m])));
    cal.check_store({what, ", after the rollback"});
    cal.check_state({what, ", in the hold"});
    collide.check_status({what, ", after the rollback"});
    check_mode(mode, what);

    // BACK TO TRACK
    reach_track({what, ", after the hold"});
    collide.check_all({what, ", end"});
  endtask

  // Interference and invalid input on input clocks of the drain only, the last pulse marking
  // C + 128. Those clocks give bubbles, which carry no flag, so nothing aborts and the first
  // batch of the new mode gives an accepted update.
  task automatic flags_in_drain(mode_e mode, string what);
    int unsigned point;
    int unsigned aborts;
    settle();
    point = next_point();
    collide.set_ctrl(1'b1, mode, 1'b1);
    collide.apply(what);
    aborts = env.sb.aborts_seen;
    env.drv.pulse_interf(point + 40, 2);
    env.drv.drop_valid(point + 80, 3);
    env.drv.pulse_interf(point + MODE_DRAIN_CLOCKS - 2, 1);
    check_point(point, what);
    cal.wait_updates(1);
    tb_check(env.sb.aborts_seen == aborts, $sformatf(
             "%s: %s, the model took %0d aborts", name, what, env.sb.aborts_seen - aborts));
    tb_check(!cal.last().update.rejected && cal.last().qual_rejected == 0, $sformatf(
             "%s: %s, the first update after the drain is rejected in the model", name, what));
    cal.check_state({what, ", first update"});
    reach_track({what, ", track"});
    collide.check_all({what, ", end"});
  endtask

endclass

task automatic test_mode_first_abort(tic_env env);
  tic_mode_abort_steps steps = new(env, "mode_first_abort");
  tb_watchdog_cycles = 400000;
  steps.start_auto();
  steps.reach_track("16-way from reset");
  env.cal_checkpoint("track from reset");
  steps.abort_after_switch(MODE_8WAY, 1'b1, MODE_ABORT_GUARD_PIN,
                           "16 to 8, interference in the first guard");
  steps.abort_after_switch(MODE_16WAY, 1'b0, MODE_ABORT_ACCUM_PIN,
                           "8 to 16, clip burst in the first batch");
  steps.flags_in_drain(MODE_8WAY, "16 to 8, interference and invalid input in the drain");

  // interference marking C + 129, the first beat after the drain, in both directions
  steps.abort_after_switch(MODE_16WAY, 1'b1, -MODE_ABORT_MARK_DELAY,
                           "8 to 16, interference on the first beat after the drain");
  steps.abort_after_switch(MODE_8WAY, 1'b1, -MODE_ABORT_MARK_DELAY,
                           "16 to 8, interference on the first beat after the drain");
endtask
