// A register file reset under a CAP_DATA read that waits for a fill. The reset abandons the read,
// and the capture unit drops its answer when the next read is requested ("Core reset" under
// "Capture" in doc/interface.rst), so the next read returns its own slice, whether it is
// requested while the fill still runs or after the capture has ended.
localparam int CAP_APB_RESET_AT = 30;  // clocks from the trigger to the register file reset
localparam int CAP_APB_RESET_LOW = 6;

class tic_capture_apb_reset_steps;

  tic_env env;
  tic_capture_steps steps;

  function new(tic_env env, tic_capture_steps steps);
    this.env   = env;
    this.steps = steps;
  endfunction

  // A raw read of word 9 that waits for the fill, given up by the host in the reset. The
  // register file reset follows the trigger, and the bus goes idle while it is low.
  task automatic abandoned_read(output int unsigned trigger);
    cap_sel_t sel;
    sel.ram   = CAP_RAM_RAW;
    sel.word  = CAP_ADDR_W'(9);
    sel.slice = CAP_SLICE_IDX_W'(0);
    env.apb.write(ADDR_CAP_ADDR, 32'(sel));
    steps.trigger(trigger);
    env.vif.drive_point();
    env.vif.psel = 1'b1;
    env.vif.penable = 1'b0;
    env.vif.pwrite = 1'b0;
    env.vif.paddr = ADDR_CAP_DATA;
    env.vif.pwdata = '0;
    env.vif.pstrb = '0;
    env.vif.drive_point();
    env.vif.penable = 1'b1;
    while (env.vif.cycle < trigger + CAP_APB_RESET_AT) begin
      env.vif.wait_cycles(1);
      tb_check(env.vif.pready !== 1'b1,
               "capture_apb_reset: the raw read did not wait for the fill");
    end
    fork
      env.apb_reset_pulse(CAP_APB_RESET_LOW);
    join_none
    env.vif.wait_cycles(2);
    env.apb.idle();
    env.vif.wait_cycles(CAP_APB_RESET_LOW);
  endtask

endclass

task automatic test_capture_apb_reset(tic_env env);
  tic_capture_steps steps = new(env, "capture_apb_reset");
  tic_capture_apb_reset_steps reset_steps = new(env, steps);
  cap_expect_t cap;
  int unsigned trigger;
  int unsigned last_busy;
  int unsigned first_done;
  logic [31:0] data;
  logic [31:0] expected;
  int waits;

  tb_watchdog_cycles = 120000;
  capture_setup(env, MODE_16WAY);

  // NEXT READ DURING THE FILL
  // It waits for the clock after raw word 255, as a read during a fill does, and returns its own
  // word of the new capture.
  steps.set_ctrl(CAP_HOST);
  reset_steps.abandoned_read(trigger);
  steps.read_slice(CAP_RAM_RAW, 200, 5, data, waits);
  tb_check(env.apb.last_end_cycle == trigger + CAP_WORDS + 4, $sformatf(
           "capture_apb_reset: raw read after the reset completed in clock %0d, expected %0d",
           env.apb.last_end_cycle,
           trigger + CAP_WORDS + 4
           ));
  steps.finish_capture(trigger, MODE_16WAY, cap, "capture under a register file reset");
  expected = cap.raw[200][5*CAP_SLICE_W+:CAP_SLICE_W];
  tb_check(data == expected, $sformatf(
           "capture_apb_reset: raw word 200 slice 5 read during the fill after the reset is 0x%08h, expected 0x%08h (word 9 slice 0 is 0x%08h)",
           data,
           expected,
           cap.raw[9][CAP_SLICE_W-1:0]
           ));
  steps.check_some_words(cap, "capture under a register file reset");
  env.wait_swaps_seen(2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)) + 2000);

  // NEXT READ AFTER THE CAPTURE
  // The answer of the abandoned read is ready long before, and the next read must not take it.
  steps.set_ctrl(CAP_HOST);
  reset_steps.abandoned_read(trigger);
  steps.poll_end(trigger, MODE_16WAY, last_busy, first_done);
  steps.read_slice(CAP_RAM_CORR, 77, 3, data, waits);
  steps.finish_capture(trigger, MODE_16WAY, cap, "capture ended after a register file reset");
  expected = cap.corrected[77][3*CAP_SLICE_W+:CAP_SLICE_W];
  tb_check(data == expected && waits == CAP_FAST_WAITS, $sformatf(
           "capture_apb_reset: corrected word 77 slice 3 read after the capture is 0x%08h with %0d wait states, expected 0x%08h with %0d",
           data,
           waits,
           expected,
           CAP_FAST_WAITS
           ));
  steps.check_some_words(cap, "capture ended after a register file reset");
  env.wait_swaps_seen(2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)) + 2000);
  env.vif.wait_cycles(200);
endtask
