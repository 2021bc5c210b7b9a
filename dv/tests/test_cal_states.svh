// Runs the closed loop from reset with the default registers except a short batch, and walks
// the state machine through track, a slip abort on a frozen and on an automatic skew stage, a
// merged commit, a mode change and a disable. The scoreboard predicts every update, and a
// checkpoint after each batch compares STATUS, the counters and the interrupt bits with the model.
task automatic states_batches(tic_env env, int count, string what);
  for (int k = 0; k < count; k++) begin
    int unsigned next = env.sb.next_guard(env.vif.cycle);
    while (next == 0) begin
      env.vif.wait_cycles(64);
      next = env.sb.next_guard(env.vif.cycle);
    end
    env.vif.wait_cycles(next - env.vif.cycle + 1);
    env.cal_checkpoint($sformatf("%s, batch %0d", what, k));
  end
endtask

// a slip in the middle of the next batch's accumulation
task automatic states_slip(tic_env env, int channel);
  int unsigned at;
  env.wait_quiet(200);
  at = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + 1000;
  env.drv.glitch_phase(at, channel, 1500);
endtask

task automatic test_cal_states(tic_env env);
  localparam int DEPTH = 12;
  tic_src_tone tone = new(0.8, tic_src_tone::coherent_freq(1237, 16384), 0.3);
  logic [31:0] status;
  int batches;

  tb_watchdog_cycles = 200000;
  env.drv.kind = tic_adc_driver::SRC_MODEL;
  env.drv.set_source(tone);
  env.drv.conv.randomize_errors(0.02, 0.004, 0.05);
  env.start();
  env.write_reg(ADDR_BATCH, DEPTH);
  env.release_core("release with calibration");
  env.wait_swaps_seen(2000);
  env.cal_checkpoint("first swap");
  tb_check(env.sb.state() == CAL_ACQUIRE, $sformatf(
           "model state %s after the release", env.sb.state().name()));

  // ACQUIRE TO TRACK
  batches = 0;
  while (env.sb.state() != CAL_TRACK && batches < 14) begin
    states_batches(env, 1, "acquire");
    batches++;
  end
  tb_check(env.sb.state() == CAL_TRACK, $sformatf(
           "model still in %s after %0d batches", env.sb.state().name(), batches));
  states_batches(env, 1, "track");
  env.check_live("track");

  // SLIP WITH THE SKEW STAGE FROZEN, MERGED COMMIT
  env.set_stages(STAGE_AUTO, STAGE_AUTO, STAGE_FREEZE);
  env.commit("freeze skew");
  env.wait_swaps_seen(5000);
  // The slip aborts its batch even though the skew part would not be used.
  states_slip(env, 5);
  states_batches(env, 2, "slip on a frozen skew stage");
  tb_check(env.sb.state() == CAL_HOLD, $sformatf(
           "model in %s after a slip on a frozen stage", env.sb.state().name()));
  states_batches(env, 1, "after the frozen stage's slip");
  tb_check(env.sb.state() == CAL_TRACK, $sformatf(
           "model in %s after a clean batch", env.sb.state().name()));

  // SLIP WITH THE SKEW STAGE IN AUTOMATIC MODE
  env.set_stages(STAGE_AUTO, STAGE_AUTO, STAGE_AUTO);
  env.commit("skew automatic");
  env.wait_swaps_seen(5000);
  states_slip(env, 9);
  states_batches(env, 2, "slip on an automatic skew stage");
  tb_check(env.sb.state() == CAL_HOLD, $sformatf("model in %s after a slip", env.sb.state().name()
           ));
  states_batches(env, 1, "after the slip");
  tb_check(env.sb.state() == CAL_TRACK, $sformatf(
           "model in %s after a clean batch", env.sb.state().name()));
  env.check_live("after hold");

  // MODE CHANGE WHILE CALIBRATING
  env.set_ctrl(1'b1, MODE_8WAY);
  env.commit("to 8-way");
  env.wait_swaps_seen(6000);
  states_batches(env, 3, "8-way");
  env.check_live("8-way");

  // DISABLE
  env.set_ctrl(1'b0, MODE_8WAY);
  env.commit("disable");
  env.wait_swaps_seen(6000);
  env.vif.wait_cycles(400);
  env.apb.read(ADDR_STATUS, status);
  tb_check(status[1:0] == 2'(CAL_OFF), $sformatf("STATUS state %0d after disabling", status[1:0]));
  env.cal_checkpoint("disabled");
  env.check_live("disabled");
  env.vif.wait_cycles(200);
endtask
