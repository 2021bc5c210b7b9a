// CAPTURE TRIGGERS AND HISTORY RECORDS IN A REGISTER FILE RESET
// Every trigger and the history record are enabled before presetn_i falls. In the reset an
// update swaps, a phase glitch in an accumulated clock gives a slip and an abort, interference
// gives a second abort, and a COMMIT.CAPTURE write waits for the end of the reset. No trigger is
// taken and no record started while the core ignores the register file, and the write completes
// on the reset CAP_CTRL, so the capture status, the ring and both buffers are as they were.
localparam int TRIGGER_RESET_DEPTH = 12;
localparam int TRIGGER_RESET_LEAD = 200;  // pin falls this many clocks before the guard start
localparam int TRIGGER_RESET_GLITCH = GUARD_CLOCKS + 1500;  // from the guard start
localparam int TRIGGER_RESET_INTERF = 2200;  // from the glitch, accumulating again after the hold
localparam int TRIGGER_RESET_TAIL = 400;  // interference to the rising pin
localparam int TRIGGER_RESET_SYNC = 3;  // pin to domain, both edges
localparam logic [31:0] TRIGGER_RESET_ALL = CAP_HOST | CAP_ABORT | CAP_SLIP | CAP_HISTORY;

class tic_trigger_reset_steps extends tic_capture_steps;

  int unsigned abort_clocks[$];
  int unsigned swap_clocks[$];
  int unsigned host_write_end;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  // the record slot that the next swap would take, every slice of its first word
  task automatic read_slot(int next, output cap_word_t word);
    read_word(CAP_RAM_HISTORY, HIST_RECORD_WORDS * next, word);
  endtask

  // COMMIT.CAPTURE issued in the reset, completes after it
  task automatic host_write_in_reset(int unsigned issue);
    while (env.vif.cycle + 1 < issue) env.vif.wait_cycles(1);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_CAPTURE);
    host_write_end = env.apb.last_end_cycle;
  endtask

  // abort pulses at the framer and swaps of u_coef, clock by clock up to a clock
  task automatic watch_until(int unsigned last);
    while (env.vif.cycle < last) begin
      env.vif.wait_cycles(1);
      if (env.vif.framer_abort === 1'b1) abort_clocks.push_back(env.vif.cycle);
      if (env.vif.coef_swap === 1'b1) swap_clocks.push_back(env.vif.cycle);
    end
  endtask

  static function int count_in(int unsigned clocks[$], int unsigned first, int unsigned last);
    int n = 0;
    foreach (clocks[i]) if (clocks[i] >= first && clocks[i] <= last) n++;
    return n;
  endfunction

endclass

task automatic test_capture_trigger_apb_reset(tic_env env);
  tic_trigger_reset_steps steps = new(env, "capture_trigger_apb_reset");
  tic_cal_steps cal = new(env);
  cap_expect_t cap;
  cap_status_t earlier;
  cap_status_t later;
  cap_word_t slot_before;
  cap_word_t slot_after;
  int unsigned trigger;
  int unsigned guard;
  int unsigned fall;
  int unsigned glitch;
  int unsigned interf;
  int unsigned rise;
  int unsigned ignore_first;
  int unsigned ignore_last;
  longint least;
  longint most;
  logic [31:0] irq;

  tb_watchdog_cycles = 160000;
  env.apb.wait_limit = CAP_READ_WAIT_MAX;
  cal.setup(TRIGGER_RESET_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.release_core("core release with calibration");
  cal.wait_updates(2);

  // REFERENCE CAPTURE AND RING
  steps.set_ctrl(TRIGGER_RESET_ALL);
  steps.trigger(trigger);
  steps.finish_capture(trigger, MODE_16WAY, cap, "host capture before the reset");
  steps.expect_status(1'b0, 1'b1, 1'b0, 3'b001, "host capture before the reset");
  cal.wait_updates(1);
  steps.status(earlier);
  tb_check(earlier.hist_next != 0 || earlier.hist_full,
           "capture_trigger_apb_reset: no history record before the reset, stimulus is weak");
  steps.read_slot(int'(earlier.hist_next), slot_before);

  // DISTURBANCES PLANNED INSIDE THE RESET
  env.wait_quiet(TRIGGER_RESET_LEAD + 100);
  guard = env.sb.next_guard(env.vif.cycle);
  fall = guard - TRIGGER_RESET_LEAD;
  glitch = guard + TRIGGER_RESET_GLITCH;
  interf = glitch + TRIGGER_RESET_INTERF;
  rise = interf + TRIGGER_RESET_TAIL;
  // the core ignores the register file from the clock before its reset asserts to the end of it
  ignore_first = fall + TRIGGER_RESET_SYNC - 1;
  ignore_last = rise + TRIGGER_RESET_SYNC - 1;
  env.drv.glitch_phase(glitch, 5, 1500);
  env.drv.pulse_interf(interf, 4);
  while (env.vif.cycle + 1 < fall) env.vif.wait_cycles(1);
  fork
    env.apb_reset_pulse(rise - fall);
    steps.host_write_in_reset(rise - 8);
  join_none
  env.vif.wait_cycles(2);
  tb_check(env.vif.presetn === 1'b0 && env.vif.cycle == fall + 1, $sformatf(
           "capture_trigger_apb_reset: presetn_i not low in clock %0d, planned from %0d",
           env.vif.cycle,
           fall
           ));
  steps.watch_until(rise + 8);
  while (steps.host_write_end == 0) env.vif.wait_cycles(1);

  // STIMULUS INSIDE THE IGNORED SPAN
  cal.catch_up(rise);
  env.sb.event_bounds(tic_scoreboard::EV_SLIP, ignore_first, ignore_last, least, most);
  tb_check(least >= 1, $sformatf(
           "capture_trigger_apb_reset: the model has %s slips in clocks %0d to %0d, stimulus is weak",
           range_text(
               least, most
           ),
           ignore_first,
           ignore_last
           ));
  tb_check(steps.count_in(steps.abort_clocks, ignore_first + 1, ignore_last - 1) >= 2, $sformatf(
           "capture_trigger_apb_reset: %0d abort pulses in clocks %0d to %0d, expected two",
           steps.count_in(
               steps.abort_clocks, ignore_first + 1, ignore_last - 1
           ),
           ignore_first + 1,
           ignore_last - 1
           ));
  tb_check(steps.count_in(steps.swap_clocks, ignore_first + 1, ignore_last - 1) >= 1, $sformatf(
           "capture_trigger_apb_reset: no swap in clocks %0d to %0d, stimulus is weak",
           ignore_first + 1,
           ignore_last - 1
           ));
  $display("capture_trigger_apb_reset: pin low %0d to %0d, aborts %p, swaps %p, write done %0d",
           fall, rise - 1, steps.abort_clocks, steps.swap_clocks, steps.host_write_end);
  tb_check(steps.host_write_end == rise + TRIGGER_RESET_SYNC + 1, $sformatf(
           "capture_trigger_apb_reset: COMMIT.CAPTURE issued in the reset completed in clock %0d, expected %0d",
           steps.host_write_end,
           rise + TRIGGER_RESET_SYNC + 1
           ));

  // NOTHING TAKEN
  steps.status(later);
  tb_check(later == earlier, $sformatf(
           "capture_trigger_apb_reset: CAP_STATUS after the reset busy %0d done %0d missed %0d source %03b HIST_NEXT %0d HIST_FULL %0d, before it %0d %0d %0d %03b %0d %0d",
           later.busy,
           later.done,
           later.missed,
           later.source,
           later.hist_next,
           later.hist_full,
           earlier.busy,
           earlier.done,
           earlier.missed,
           earlier.source,
           earlier.hist_next,
           earlier.hist_full
           ));
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(!irq[IRQ_CAPTURE_DONE], "capture_trigger_apb_reset: CAPTURE_DONE set after the reset");
  env.apb.read_check(ADDR_CAP_CTRL, 32'h0, '1, "CAP_CTRL after the register file reset");
  steps.read_slot(int'(earlier.hist_next), slot_after);
  tb_check(slot_after === slot_before, $sformatf(
           "capture_trigger_apb_reset: history word %0d changed in the reset, %h before, %h after",
           HIST_RECORD_WORDS * earlier.hist_next,
           slot_before,
           slot_after
           ));
  steps.check_some_words(cap, "buffers after triggers in the register file reset");

  // THE HOST TRIGGER STILL WORKS
  env.wait_swaps_seen(2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)) + 2000);
  steps.set_ctrl(CAP_HOST);
  steps.trigger(trigger);
  steps.expect_status(1'b1, 1'b0, 1'b0, 3'b001, "host capture after the reset");
  env.vif.wait_cycles(400);
endtask
