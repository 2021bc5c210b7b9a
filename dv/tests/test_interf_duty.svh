// IMPULSES UNDER A DUTY CYCLE
// With BATCH.DUTY = 3 the estimators idle in part of the time, but the impulse detector must
// not. Impulses at random clocks over four batch periods cover every phase of the duty cycle,
// and the qualified bits around each one must clear while all others stay set. The span holds
// the whole of one active batch, whose bank is in force when the impulses end.
localparam int DUTY_SETTING = 3;
localparam int DUTY_IMPULSES = 128;
localparam int DUTY_SPAN_CLOCKS = (DUTY_SETTING + 1) * INTERF_PERIOD;
localparam int DUTY_THRESH = 6000;  // the sky's |h| stays below 4,500
localparam real DUTY_SKY_AMPLITUDE = 0.3;
localparam real DUTY_IMPULSE_HEIGHT = 0.68;

class tic_interf_duty_run extends tic_interf_run;

  int unsigned impulse_clock[$];

  function new(tic_env env);
    super.new(env, "interf_duty", INTERF_IMPULSE);
  endfunction

  // An impulse at clock c flags the beat of c and the beat of c + 1, whose sample of the same
  // channel has the impulse as its predecessor.
  function bit flagged(int unsigned cycle);
    foreach (impulse_clock[i])
    if (cycle == impulse_clock[i] || cycle == impulse_clock[i] + 1) return 1'b1;
    return 1'b0;
  endfunction

  function bit expected_qual(int unsigned cycle);
    for (int d = -QUAL_REACH_BEATS; d <= QUAL_REACH_BEATS; d++) if (flagged(cycle + d)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_duty();
    real freq;
    int unsigned first;
    int unsigned stamp;
    int unsigned cleared = 0;
    int unsigned set = 0;
    int epoch;
    bit ok;
    string paths = "";
    logic [31:0] irq;
    cal_state_e state;

    // small errors, so the loop reaches track after a few batches
    tb_watchdog_cycles = 500000;
    tone_bin = tic_src_tone::window_bin(INTERF_SKY_FRACTION);
    freq = tic_src_tone::coherent_freq(tone_bin, WINDOW_POINTS);
    sky = new(DUTY_SKY_AMPLITUDE, freq, 0.7);
    pulses = new(sky);
    env.drv.conv.use_reference_setup();
    env.drv.conv.randomize_errors(0.0005, 0.0, 0.0002);
    env.drv.kind = tic_adc_driver::SRC_MODEL;
    env.drv.set_source(pulses);
    env.start();
    env.write_reg(ADDR_QUAL_IMPULSE, 32'(DUTY_THRESH));
    start_loop();
    reach_track(stamp, epoch, ok);
    if (!ok) return;
    measure_converged(stamp, epoch);

    // DUTY CYCLE AND IMPULSES
    env.wait_quiet(64);
    env.write_reg(ADDR_BATCH, {20'h0, 4'(DUTY_SETTING), 3'h0, 5'(DEPTH_LOG2_DEFAULT)});
    first = env.vif.cycle + 2 * INTERF_PERIOD;
    for (int i = 0; i < DUTY_IMPULSES; i++) begin
      int unsigned at;
      do at = first + $urandom_range(0, DUTY_SPAN_CLOCKS - 1); while (near_impulse(at));
      impulse_clock.push_back(at);
      pulses.add_pulse(env.drv.time_of_cycle(at) + real'($urandom_range(0, NUM_CHANNELS - 1)),
                       (i % 2 == 0) ? DUTY_IMPULSE_HEIGHT : -DUTY_IMPULSE_HEIGHT);
    end
    env.vif.wait_cycles(first - env.vif.cycle - 64);
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);

    // QUALIFIED BITS
    // The monitor keeps 4,096 clocks, so the span is checked in steps behind the output.
    for (int unsigned c = first - 32; c < first + DUTY_SPAN_CLOCKS + 32; c++) begin
      logic [15:0] seen;
      bit expected = expected_qual(c);
      while (env.vif.cycle <= c + LATENCY + 1) env.vif.wait_cycles(64);
      seen = qual_of_input(env, c);
      if (seen !== {16{expected}})
        tb_fail(
            $sformatf(
            "%s: beat of input clock %0d qualified 0x%04h, expected %0d", name, c, seen, expected));
      if (expected) set++;
      else cleared++;
    end
    $display("%s: %0d beats cleared around %0d impulses, %0d set", name, cleared, DUTY_IMPULSES,
             set);

    // SPURS AFTER THE IMPULSES
    // The batch in progress at the DUTY write gives one update, and the active batch of the
    // span the next.
    window_after(first + DUTY_SPAN_CLOCKS + 64, "left", SPUR_LIMIT_DBC, worst_left,
                 epoch_in_force, paths);
    tb_check(epoch_in_force >= last_converged_epoch + 2, $sformatf(
             "%s: epoch %0d in force after the impulses, no update learned under them", name,
             epoch_in_force));
    scan_cycle = first + DUTY_SPAN_CLOCKS + LATENCY;
    next_epoch((DUTY_SETTING + 2) * INTERF_PERIOD, recovery_stamp, recovery_epoch,
               "update after the impulses");
    if (recovery_epoch < 0) return;
    window_after(recovery_stamp + 16, "recovered", SPUR_LIMIT_DBC, worst_recovered, epoch, paths);
    tb_check(epoch == recovery_epoch, $sformatf(
             "%s: recovered window in epoch %0d, expected %0d", name, epoch, recovery_epoch));
    compare_spur("left in force", worst_left);
    compare_spur("recovered", worst_recovered);

    // the impulses must neither abort nor move the state
    env.apb.read(ADDR_IRQ_STATUS, irq);
    tb_check(!irq[IRQ_ABORT] && !irq[IRQ_HOLD], $sformatf(
             "%s: IRQ_STATUS 0x%03h, impulses with no limit set ABORT or HOLD", name, irq));
    read_state(state);
    tb_check(state == CAL_TRACK, $sformatf("%s: state %s at the end", name, state.name()));
  endtask

  protected function bit near_impulse(int unsigned at);
    foreach (impulse_clock[i])
    if (at + 2 * QUAL_REACH_BEATS + 4 > impulse_clock[i] &&
        at < impulse_clock[i] + 2 * QUAL_REACH_BEATS + 4)
      return 1'b1;
    return 1'b0;
  endfunction

endclass

task automatic test_interf_duty(tic_env env);
  tic_interf_duty_run run = new(env);
  run.run_duty();
  env.vif.wait_cycles(200);
endtask
