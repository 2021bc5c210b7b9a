// WEAK TONE AT K FS/16 IN TRACK
// A tone of 1 to 2 % of full scale at k fs/16 joins the sky for eight batch periods once the
// loop has converged. It passes the tone test and shows only as a spread of the channel means,
// so the offset track limit must reject the offset part of every batch with it, and the state
// must stay in hold until the first batch after the tone.
localparam int WEAK_PERIODS = 8;
localparam real WEAK_AMPLITUDE_MIN = 0.01;
localparam real WEAK_AMPLITUDE_MAX = 0.02;
localparam int WEAK_OFFSET_NOISE = 32;  // 1/16 LSB, a converged update's offset step is smaller

// The batch that holds the last tone clock is rejected, the next one is clean, its update swaps
// at most 178 clocks after its last beat, and the bank is in force from the next beat.
localparam int WEAK_RECOVERY_CLOCKS = INTERF_PERIOD + (1 << INTERF_DEPTH_LOG2) + 178 + 1;

class tic_interf_weak_run extends tic_interf_run;

  bit rollback_auto;
  real weak_amplitude;
  tic_src_tone low_tone;
  tic_src_gate low_gate;

  function new(tic_env env, string name, bit rollback_auto);
    super.new(env, name, INTERF_TONE);
    this.rollback_auto = rollback_auto;
    multiple = 1 + int'(seed % 7);
  endfunction

  task automatic setup_weak();
    setup();
    weak_amplitude = env.drv.conv.generator().uniform_range(WEAK_AMPLITUDE_MIN, WEAK_AMPLITUDE_MAX);
    low_tone = new(
        weak_amplitude,
        tic_src_tone::coherent_freq(
            multiple, NUM_CHANNELS
        ),
        env.drv.conv.generator().uniform_range(
            0.0, 2.0 * PI
        )
    );
    low_gate = new(low_tone, 1.0, 0.0);
    mix.add(low_gate);
    if (rollback_auto) env.set_ctrl(1'b1, MODE_16WAY, 1'b1);
    $display("%s: weak tone of %0.4f of full scale at %0d fs/16, ROLLBACK_AUTO %0d", name,
             weak_amplitude, multiple, rollback_auto);
  endtask

  // The first batch with the tone sends the state to hold, and every later one keeps it there.
  task automatic weak_tone();
    cal_state_e state;
    int unsigned hold_limit;
    last_disturbed = first_disturbed + WEAK_PERIODS * INTERF_PERIOD - 1;
    low_gate.add_window(env.drv.time_of_cycle(first_disturbed),
                         env.drv.time_of_cycle(last_disturbed + 1));
    $display("%s: weak tone from input clock %0d to %0d", name, first_disturbed, last_disturbed);

    // its first batch ends within a period of the start, and its update swaps 178 clocks later
    hold_limit = first_disturbed + 2 * INTERF_PERIOD;
    while (env.vif.cycle < last_disturbed) begin
      read_state(state);
      if (state == CAL_HOLD) hold_seen = 1'b1;
      tb_check(state != CAL_OFF && state != CAL_ACQUIRE, $sformatf(
               "%s: state %s in cycle %0d", name, state.name(), env.vif.cycle));
      tb_check(!hold_seen || state == CAL_HOLD, $sformatf(
               "%s: state %s in cycle %0d, after a batch with the tone was rejected", name,
               state.name(), env.vif.cycle));
      tb_check(hold_seen || env.vif.cycle < hold_limit, $sformatf(
               "%s: no hold %0d clocks after the tone started", name,
               env.vif.cycle - first_disturbed));
      env.vif.wait_cycles(512);
    end
  endtask

  // Rejected offset parts leave every offset where it was, and with ROLLBACK_AUTO last-good is
  // the store of the batch before, one converged update away.
  task automatic check_offsets_kept();
    store_t live;
    int worst = 0;
    int worst_channel = 0;
    read_live(live);
    foreach (live[m]) begin
      int change = int'(live[m].offset) - int'(store_before[m].offset);
      if (change < 0) change = -change;
      if (change > worst) begin
        worst = change;
        worst_channel = m;
      end
    end
    $display("%s: largest offset change %0d (1/16 LSB) on channel %0d during the tone", name,
             worst, worst_channel);
    tb_check(worst <= WEAK_OFFSET_NOISE, $sformatf(
             "%s: channel %0d offset moved by %0d (1/16 LSB) during the tone, limit %0d", name,
             worst_channel, worst, WEAK_OFFSET_NOISE));
  endtask

  task automatic run_weak();
    setup_weak();
    start_loop();
    converge();
    weak_tone();
    check_offsets_kept();
    recover(WEAK_RECOVERY_CLOCKS);
    check_spurs();
  endtask

endclass

task automatic test_interf_fs16_weak(tic_env env, string name, bit rollback_auto);
  tic_interf_weak_run run = new(env, name, rollback_auto);
  run.run_weak();
  env.vif.wait_cycles(200);
endtask
