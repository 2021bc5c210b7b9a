// SKEW ESTIMATE ERROR
// With the default skew step of mu = 1 every accepted update sets the store to that batch's
// estimate, so LIVE_SKEW after each update is the estimate of one default batch.
localparam int SKEW_ERROR_BATCHES = 7;
localparam real SKEW_ERROR_BUDGET = 5e-4;  // Ts rms per channel
localparam int SKEW_READ_DELAY = 768;  // clocks after the guard start, past any update

task automatic test_skew_error(tic_env env);
  string patterns[4] = '{"alternating", "split", "period4", "random"};
  int unsigned period = GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT);
  converge_case_t run;
  real sum_sq[NUM_CHANNELS];
  real worst = 0.0;
  logic [31:0] value;

  run.name = "skew_error";
  run.channels = NUM_CHANNELS;
  run.seed = test_seed();
  run.pattern = patterns[run.seed%4];
  run.skew_max = REF_SKEW_MAX;
  run.fraction = 0.45;
  void'($value$plusargs("PATTERN=%s", run.pattern));
  void'(converge_source(env, run));
  foreach (sum_sq[m]) sum_sq[m] = 0.0;
  converge_start(env, run);

  for (int b = 0; b < SKEW_ERROR_BATCHES; b++) begin
    int unsigned at = run.origin + (b + 1) * period + SKEW_READ_DELAY;
    real largest = 0.0;
    while (env.vif.cycle < at) env.vif.wait_cycles(64);
    env.apb.read(ADDR_STATUS, value);
    tb_check(
        int'(value[15:8]) == b + 2, $sformatf(
        "skew_error: epoch %0d after the update of batch %0d, expected %0d", value[15:8], b, b + 2
        ));
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      real error;
      env.apb.read(12'(ADDR_LIVE_SKEW + 4 * m), value);
      error = real'($signed(value)) / real'(1 << SKEW_FRAC) - env.drv.conv.relative_skew(m);
      sum_sq[m] += error * error;
      if ((error < 0.0 ? -error : error) > largest) largest = error < 0.0 ? -error : error;
    end
    $display("skew_error: batch %0d, largest estimate error %0.2e Ts", b, largest);
  end

  for (int m = 0; m < NUM_CHANNELS; m++) begin
    real rms = $sqrt(sum_sq[m] / real'(SKEW_ERROR_BATCHES));
    $display("skew_error: channel %2d, true skew %0.5f Ts, estimate error %0.2e Ts rms", m,
             env.drv.conv.relative_skew(m), rms);
    if (rms > worst) worst = rms;
    tb_check(rms <= SKEW_ERROR_BUDGET, $sformatf(
             "skew_error: channel %0d estimate error %0.2e Ts rms, budget %0.0e",
             m,
             rms,
             SKEW_ERROR_BUDGET
             ));
  end
  $display("skew_error: worst channel %0.2e Ts rms over %0d batches, budget %0.0e", worst,
           SKEW_ERROR_BATCHES, SKEW_ERROR_BUDGET);

  // the reference oscillator never slips, so every skew part must be accepted
  env.read_counter(CNT_SLIP, value);
  tb_check(value == 0, $sformatf("skew_error: %0d slip clocks", value));
  env.read_counter(CNT_REJECT, value);
  tb_check(value == 0, $sformatf("skew_error: %0d rejected batches", value));
  show_cal_status(env, run.name);
  env.vif.wait_cycles(200);
endtask
