// A core reset under a raw CAP_DATA read that waits for a fill. A read still waiting in the first
// clock of the core's reset completes with PSLVERR in the next one, even when its data arrives in
// that clock ("Core reset" under "Capture" in doc/interface.rst). That first clock is the one in
// which STATUS.CORE_RESET first reads 1, which the test finds with STATUS reads set up one to four
// clocks after the pin falls, each in a reset of its own. A read during a 16-way fill completes
// four clocks after raw word 255.
localparam int CAP_RESET_PROBES = 4;

class tic_capture_reset_edge_steps;

  tic_env env;

  function new(tic_env env);
    this.env = env;
  endfunction

  // drives the core reset pin low in the given clock
  task automatic fall_at(int unsigned fall);
    while (env.vif.cycle + 1 < fall) env.vif.wait_cycles(1);
    env.vif.drive_point();
    env.vif.rst_n = 1'b0;
    env.sb.core_reset(env.vif.cycle);
    tb_check(env.vif.cycle == fall, $sformatf(
             "capture_reset_edge: the pin fell in clock %0d, planned %0d", env.vif.cycle, fall));
  endtask

  task automatic release_after(string what);
    env.vif.wait_cycles(8);
    env.release_core(what);
    env.wait_swaps_seen(2000);
    env.vif.wait_cycles(300);
  endtask

  // clocks from the falling pin to the first STATUS read that shows CORE_RESET, by its setup
  task automatic find_entry(output int entry);
    entry = -1;
    for (int k = 1; k <= CAP_RESET_PROBES && entry < 0; k++) begin
      logic [31:0] status;
      int unsigned fall = env.vif.cycle + 4;
      fork
        fall_at(fall);
      join_none
      while (env.vif.cycle + 1 < fall + k) env.vif.wait_cycles(1);
      env.apb.read(ADDR_STATUS, status);
      tb_check(env.apb.last_end_cycle == fall + k + 1, $sformatf(
               "capture_reset_edge: STATUS probe set up in clock %0d completed in %0d",
               fall + k,
               env.apb.last_end_cycle
               ));
      if (status[16]) entry = k;
      release_after($sformatf("release after the STATUS probe %0d", k));
    end
  endtask

endclass

task automatic test_capture_reset_edge(tic_env env);
  tic_capture_steps steps = new(env, "capture_reset_edge");
  tic_capture_reset_edge_steps edge_steps = new(env);
  int entry;
  int leads[2];
  int unsigned trigger;
  logic [31:0] data;
  int waits;

  tb_watchdog_cycles = 60000;
  capture_setup(env, MODE_16WAY);
  steps.set_ctrl(CAP_HOST);
  edge_steps.find_entry(entry);
  tb_check(entry > 0, "capture_reset_edge: STATUS.CORE_RESET never read 1 after the pin fell");
  if (entry <= 0) return;
  $display("capture_reset_edge: STATUS.CORE_RESET reads 1 from fall clock + %0d", entry);

  // Clocks from the trigger to the falling pin. The second puts the first clock of the reset in
  // the clock before the read's data arrives.
  leads[0] = 200;
  leads[1] = CAP_WORDS + 4 - entry - 1;
  foreach (leads[i]) begin
    string what = $sformatf("core reset %0d clocks after the trigger", leads[i]);
    int unsigned fall;
    steps.trigger(trigger);
    fall = trigger + leads[i];
    fork
      edge_steps.fall_at(fall);
    join_none
    steps.read_slice(CAP_RAM_RAW, 11, 2, data, waits, 1'b1);
    $display("capture_reset_edge: %s, read completed in clock %0d, the pin fell in %0d", what,
             env.apb.last_end_cycle, fall);
    tb_check(env.apb.last_end_cycle == fall + entry + 1, $sformatf(
             "capture_reset_edge: %s, the read completed in clock %0d, expected %0d",
             what,
             env.apb.last_end_cycle,
             fall + entry + 1
             ));
    tb_check(
        fall + entry + 1 <= trigger + CAP_WORDS + 4, $sformatf(
        "capture_reset_edge: %s, the reset comes after the read's data, stimulus is wrong", what));
    edge_steps.release_after({what, ", release"});
  end
endtask
