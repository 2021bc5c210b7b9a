// ESTIMATOR DUTY CYCLE
// With BATCH.DUTY = D the loop runs one batch in every D + 1 batch periods. The test counts
// batches and swaps against that rate, lets the loop reach track and checks the spurs of two
// windows in track, one active batch apart. A clipped sample in an idle period must still clear
// the qualified bits of the six beats either side, because the flags are never gated.
// test_mode_i toggles through the run and must not change a single output beat.
localparam int DUTY_DEPTH = 12;
localparam int DUTY_CYCLE = 3;
localparam int DUTY_RATE_PERIODS = 4 * (DUTY_CYCLE + 1);  // span of the rate count
localparam int DUTY_MAX_ACTIVE = 10;  // active batches allowed to reach track
localparam int DUTY_TEST_MODE_CLOCKS = 2900;  // test_mode_i toggles this often
localparam int DUTY_HOLD_CLOCKS = 600;  // hold after a single disturbed beat, with margin

class tic_duty_steps;

  tic_env env;
  int unsigned period;

  function new(tic_env env);
    this.env = env;
    period = GUARD_CLOCKS + (1 << DUTY_DEPTH);
  endfunction

  task automatic toggle_test_mode();
    forever begin
      env.vif.wait_cycles(DUTY_TEST_MODE_CLOCKS + $urandom_range(0, 200));
      env.vif.test_mode = !env.vif.test_mode;
    end
  endtask

  task automatic read_state(output cal_state_e state, output int epoch);
    logic [31:0] status;
    env.apb.read(ADDR_STATUS, status);
    state = cal_state_e'(status[1:0]);
    epoch = int'(status[15:8]);
  endtask

  // waits until the epoch on the output moves, and returns the cycle
  task automatic wait_swap(int unsigned max_cycles, output int unsigned at);
    int epoch;
    int unsigned start = env.vif.cycle;
    while (env.vif.tvalid !== 1'b1) env.vif.wait_cycles(1);
    epoch = int'(env.vif.tuser[23:16]);
    at = 0;
    while (env.vif.cycle - start < max_cycles) begin
      env.vif.wait_cycles(1);
      if (env.vif.tvalid === 1'b1 && int'(env.vif.tuser[23:16]) != epoch) begin
        at = env.vif.cycle;
        return;
      end
    end
  endtask

endclass

task automatic test_duty(tic_env env);
  tic_duty_steps steps = new(env);
  tic_mode_switch_steps spur = new(env, "duty");
  tic_cal_steps cal = new(env);
  tic_src_tone tone;
  logic [31:0] batches_before, batches_after, swaps_before, swaps_after;
  logic [31:0] rejects_before, rejects_after;
  int unsigned retries;
  logic [31:0] aborts_before, aborts_after;
  int unsigned guard_estimate;
  int unsigned interf_at;
  int unsigned reject_at;
  cal_state_e state;
  int epoch;
  int active;
  int unsigned swap_at;
  int unsigned clip_at;

  tb_watchdog_cycles = 500000;
  tone = new(0.7, tic_src_tone::coherent_freq(SWITCH_TONE_BIN, WINDOW_POINTS), 0.2);
  env.drv.kind = tic_adc_driver::SRC_MODEL;
  env.drv.set_source(tone);
  env.drv.conv.noise_rms = REF_NOISE_RMS;
  env.drv.conv.randomize_errors(0.01, 0.002, 0.03);
  env.start();
  env.write_reg(ADDR_BATCH, {20'h0, 4'(DUTY_CYCLE), 3'h0, 5'(DUTY_DEPTH)});
  fork
    steps.toggle_test_mode();
  join_none
  env.release_core("core release, calibration with a duty cycle");
  env.wait_swaps_seen(2000);

  // RATE
  // One batch and one swap in every DUTY + 1 periods, counted over a whole number of cycles.
  // An update with a rejected part retries its batch in the next period and restarts the count
  // there, so every reject in the span can add one batch.
  steps.wait_swap(2 * (DUTY_CYCLE + 1) * steps.period, swap_at);
  tb_check(swap_at != 0, "duty: no update within two duty cycles");
  env.read_counter(CNT_BATCH, batches_before);
  env.read_counter(CNT_SWAP, swaps_before);
  env.read_counter(CNT_REJECT, rejects_before);
  env.vif.wait_cycles(DUTY_RATE_PERIODS * steps.period);
  env.read_counter(CNT_BATCH, batches_after);
  env.read_counter(CNT_SWAP, swaps_after);
  env.read_counter(CNT_REJECT, rejects_after);
  retries = rejects_after - rejects_before;
  tb_check(batches_after - batches_before >= DUTY_RATE_PERIODS / (DUTY_CYCLE + 1) &&
           batches_after - batches_before <= DUTY_RATE_PERIODS / (DUTY_CYCLE + 1) + retries,
           $sformatf(
           "duty: %0d batches in %0d batch periods with DUTY %0d and %0d rejects, expected %0d",
           batches_after - batches_before,
           DUTY_RATE_PERIODS,
           DUTY_CYCLE,
           retries,
           DUTY_RATE_PERIODS / (DUTY_CYCLE + 1)
           ));
  tb_check(swaps_after - swaps_before == batches_after - batches_before, $sformatf(
           "duty: %0d swaps for %0d batches", swaps_after - swaps_before,
           batches_after - batches_before));

  // CONVERGENCE
  active = 0;
  steps.read_state(state, epoch);
  while (state != CAL_TRACK && active < DUTY_MAX_ACTIVE) begin
    steps.wait_swap((DUTY_CYCLE + 1) * steps.period + 400, swap_at);
    active++;
    steps.read_state(state, epoch);
  end
  tb_check(state == CAL_TRACK, $sformatf(
           "duty: state %0d after %0d active batches, expected track", state, active));
  cal.check_store("duty, in track");

  // SPURS IN TRACK, TWICE
  steps.wait_swap((DUTY_CYCLE + 1) * steps.period + 400, swap_at);
  env.vif.wait_cycles(400);
  spur.spur_window(MODE_16WAY, "track");
  steps.wait_swap((DUTY_CYCLE + 1) * steps.period + 400, swap_at);
  env.vif.wait_cycles(400);
  spur.spur_window(MODE_16WAY, "later");
  steps.read_state(state, epoch);
  tb_check(state == CAL_TRACK, $sformatf("duty: state %0d one active batch later", state));

  // DISTURBANCE IN AN IDLE PERIOD
  // The update of the active batch has just swapped, so the next two periods are idle.
  steps.wait_swap((DUTY_CYCLE + 1) * steps.period + 400, swap_at);
  env.read_counter(CNT_BATCH, batches_before);
  clip_at = env.vif.cycle + steps.period + 1000;
  env.drv.force_ovr(clip_at, 16'h0008);
  env.vif.wait_cycles(clip_at - env.vif.cycle + LATENCY + 40);
  env.read_counter(CNT_BATCH, batches_after);
  tb_check(batches_after == batches_before, $sformatf(
           "duty: %0d batches ended around the idle clip, the period was not idle",
           batches_after - batches_before));
  check_qual_window(env, clip_at, "clip in an idle period");

  // RETRY AFTER AN ABORT
  // An interference pulse in the middle of an active batch aborts it, so the batch runs again in
  // the first period after the hold instead of a whole duty cycle later. The swap comes about 210
  // clocks after the guard start of the idle period that follows the active batch.
  steps.wait_swap((DUTY_CYCLE + 1) * steps.period + 400, swap_at);
  guard_estimate = swap_at - 210;
  interf_at = guard_estimate + DUTY_CYCLE * steps.period + GUARD_CLOCKS + 2000;
  env.drv.pulse_interf(interf_at, 1);
  env.vif.wait_cycles(interf_at - env.vif.cycle - 200);
  env.read_counter(CNT_BATCH, batches_before);
  env.read_counter(CNT_ABORT_INTERF, aborts_before);
  env.vif.wait_cycles(200 + DUTY_HOLD_CLOCKS + steps.period + 400);
  env.read_counter(CNT_BATCH, batches_after);
  env.read_counter(CNT_ABORT_INTERF, aborts_after);
  tb_check(aborts_after - aborts_before == 1, $sformatf(
           "duty: %0d interference aborts for one pulse in an active batch",
           aborts_after - aborts_before));
  tb_check(batches_after - batches_before == 1, $sformatf(
           "duty: %0d batches in the period after the abort, expected the retried one",
           batches_after - batches_before));
  steps.read_state(state, epoch);
  tb_check(state == CAL_TRACK, $sformatf("duty: state %0d after the retried batch", state));

  // RETRY AFTER A REJECT
  // OFFSET_TRACK at 1/16 LSB rejects the offset part of an update in track, and the next period
  // must carry the retried batch even though the count says idle.
  env.wait_quiet(64);
  env.write_reg(ADDR_QUAL_SPREAD, {8'd1, 24'h0});
  env.read_counter(CNT_REJECT, rejects_before);
  reject_at = 0;
  for (int unsigned waited = 0; waited < 3 * (DUTY_CYCLE + 1) * steps.period; waited += 64) begin
    env.read_counter(CNT_REJECT, rejects_after);
    if (rejects_after != rejects_before) begin
      reject_at = env.vif.cycle;
      break;
    end
    env.vif.wait_cycles(64);
  end
  tb_check(reject_at != 0, "duty: no update rejected with OFFSET_TRACK at 1/16 LSB");
  if (reject_at != 0) begin
    env.read_counter(CNT_BATCH, batches_before);
    env.vif.wait_cycles(steps.period + 300);
    env.read_counter(CNT_BATCH, batches_after);
    tb_check(batches_after - batches_before == 1, $sformatf(
             "duty: %0d batches in the period after a rejected update, expected the retried one",
             batches_after - batches_before));
  end
  env.wait_quiet(64);
  env.write_reg(ADDR_QUAL_SPREAD, 32'h0);
  env.vif.wait_cycles(2 * (DUTY_CYCLE + 1) * steps.period);
  steps.read_state(state, epoch);
  tb_check(state == CAL_TRACK, $sformatf("duty: state %0d after the rejects", state));
  cal.check_store("duty, end");
  env.vif.wait_cycles(200);
endtask
