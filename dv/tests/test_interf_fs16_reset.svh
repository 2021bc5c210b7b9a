// TONE AT FS/16 FROM RESET
// The input is a tone at exactly fs/16 from the core reset for two default batch periods, so
// every channel sees a constant. Nothing may be learned from it, the state never reaches track,
// and once the sky tone arrives the spur target is met after seven updates and track follows.
localparam int FS16_TONE_CLOCKS = 2 * INTERF_PERIOD;

class tic_interf_reset_run extends tic_interf_run;

  function new(tic_env env);
    super.new(env, "interf_fs16_reset", INTERF_TONE, 1);
  endfunction

  task automatic run_from_reset();
    int unsigned arrival;
    int unsigned stamp;
    int epoch;
    int first_epoch;
    logic [31:0] status;
    logic [31:0] count;
    cal_state_e state;
    store_t live;
    real worst;
    string paths = "";

    setup();
    arrival = env.vif.cycle + 16 + FS16_TONE_CLOCKS;
    sky_gate.add_window(-1.0e18, env.drv.time_of_cycle(arrival));
    interferer.add_window(-1.0e18, env.drv.time_of_cycle(arrival));
    start_loop();
    $display("%s: tone at fs/16 up to input clock %0d", name, arrival - 1);

    // NOTHING LEARNED
    // the state follows the release a few clocks later, through the reset synchronizer
    env.vif.wait_cycles(64);
    poll_state(arrival - 600, 1'b0);
    env.apb.read(ADDR_STATUS, status);
    tb_check(int'(status[15:8]) == 1, $sformatf(
             "%s: epoch %0d during the tone, only the reset commit may swap", name, status[15:8]));
    read_live(live);
    compare_live(ref_neutral_store(), live, 1'b0, "store during the tone");
    env.read_counter(CNT_ABORT_TONE, count);
    tb_check(count > 0, $sformatf("%s: CNT_ABORT_TONE is 0 after the tone", name));
    tb_check(hold_seen, $sformatf("%s: the state never went to hold during the tone", name));

    // FIRST UPDATE AFTER THE SKY ARRIVES
    last_disturbed = arrival;
    scan_cycle = arrival + LATENCY;
    next_epoch(2 * INTERF_PERIOD, stamp, epoch, "first update");
    if (epoch < 0) return;
    read_state(state);
    recovery_clocks = stamp - last_disturbed;
    $display("%s: first beat of the first update's bank %0d clocks after the tone, state %s", name,
             recovery_clocks, state.name());
    tb_check(recovery_clocks <= RECOVERY_BOUND, $sformatf(
             "%s: first beat of the first update's bank %0d clocks after the tone, bound %0d",
             name,
             recovery_clocks,
             RECOVERY_BOUND
             ));
    tb_check(state == CAL_ACQUIRE, $sformatf(
             "%s: state %s after the first update, expected acquire", name, state.name()));

    // CONVERGENCE
    // counted from the first update after the tone, so that updates learned from the tone do
    // not count
    first_epoch = epoch;
    wait_epoch(first_epoch + 6, 8 * INTERF_PERIOD, stamp, "seventh update after the tone");
    window_after(stamp + 16, "converged", SPUR_LIMIT_DBC, worst, epoch, paths);
    tb_check(epoch == first_epoch + 6, $sformatf(
             "%s: converged window in epoch %0d, expected %0d", name, epoch, first_epoch + 6));

    // track needs two converged updates in a row, which may take a few more
    scan_cycle = stamp + LATENCY + 1;
    read_state(state);
    for (int k = 0; k < 3 && state != CAL_TRACK; k++) begin
      next_epoch(2 * INTERF_PERIOD, stamp, epoch, "update after seven");
      if (epoch < 0) return;
      scan_cycle = stamp + LATENCY + 1;
      read_state(state);
    end
    tb_check(state == CAL_TRACK, $sformatf(
             "%s: state %s three updates after the spur window", name, state.name()));
  endtask

endclass

task automatic test_interf_fs16_reset(tic_env env);
  tic_interf_reset_run run = new(env);
  run.run_from_reset();
  env.vif.wait_cycles(200);
endtask
