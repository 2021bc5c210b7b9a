// A core reset under a raw CAP_DATA read that waits for a fill. The core domain enters its reset
// three clocks after the pin falls, and a read still waiting in that first clock completes with
// PSLVERR in the next one, even when its data arrives in that clock ("Core reset" under "Capture"
// in doc/interface.rst). A read during a 16-way fill completes four clocks after raw word 255.
localparam int CAP_RESET_SYNC = 3;

task automatic test_capture_reset_edge(tic_env env);
  tic_capture_steps steps = new(env, "capture_reset_edge");
  // clocks from the trigger to the falling pin, the last one puts the first reset clock in the
  // clock before the read's data arrives
  int leads[2] = '{200, CAP_WORDS + 4 - CAP_RESET_SYNC - 1};
  int unsigned trigger;
  int unsigned fall;
  logic [31:0] data;
  int waits;

  tb_watchdog_cycles = 60000;
  capture_setup(env, MODE_16WAY);
  steps.set_ctrl(CAP_HOST);
  foreach (leads[i]) begin
    string what = $sformatf("core reset %0d clocks after the trigger", leads[i]);
    int unsigned first_reset;
    steps.trigger(trigger);
    fall = trigger + leads[i];
    first_reset = fall + CAP_RESET_SYNC;
    fork
      begin
        while (env.vif.cycle + 1 < fall) env.vif.wait_cycles(1);
        env.vif.drive_point();
        env.vif.rst_n = 1'b0;
        env.sb.core_reset(env.vif.cycle);
        tb_check(env.vif.cycle == fall, $sformatf("capture_reset_edge: %s, the pin fell in clock %0d, planned %0d",
                                                  what, env.vif.cycle, fall));
      end
    join_none
    steps.read_slice(CAP_RAM_RAW, 11, 2, data, waits, 1'b1);
    $display("capture_reset_edge: %s, read completed in clock %0d, the pin fell in %0d", what,
             env.apb.last_end_cycle, fall);
    tb_check(env.apb.last_end_cycle == first_reset + 1, $sformatf(
             "capture_reset_edge: %s, the read completed in clock %0d, expected %0d",
             what, env.apb.last_end_cycle, first_reset + 1));
    tb_check(first_reset + 1 <= trigger + CAP_WORDS + 4, $sformatf(
             "capture_reset_edge: %s, the reset comes after the read's data, stimulus is wrong", what));
    env.vif.wait_cycles(8);
    env.release_core({what, ", release"});
    env.wait_swaps_seen(2000);
    env.vif.wait_cycles(300);
  end
endtask
