// CAPTURE SOURCES AND COMMITS
// A capture starts in the first clock with an enabled trigger, whatever else that clock holds.
// Triggers are placed at an exact clock: a host trigger by the access clock of its write, an
// abort trigger from the lag that a first interference pulse gave, and a slip trigger four
// clocks after the glitched beat has left ingest. The start is the earliest trigger, SOURCE
// holds every trigger of that clock, and a later trigger falls in BUSY and sets MISSED.
localparam int CAP_SOURCES_DEPTH = 12;
localparam int CAP_SOURCES_TRIES = 3;
localparam int CAP_SOURCES_PULSE_LEAD = 100;  // quiet point to the interference pulse
localparam int CAP_SOURCES_ABORT_LIMIT = 400;  // pulse to the latest abort trigger looked for
localparam int CAP_SOURCES_SWAP_LIMIT = 20000;  // commit write to its swap on the output

class tic_cap_source_steps extends tic_cap_collide_steps;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  // CAPTURE OUTCOME
  // BUSY and DONE to the clock, SOURCE, MISSED and the first and last words of both buffers
  task automatic check_capture(int unsigned t, logic [2:0] source, bit missed, string what);
    cap_expect_t cap;
    int unsigned last_busy;
    int unsigned first_done;
    poll_end(t, MODE_16WAY, last_busy, first_done);
    finish_capture(t, MODE_16WAY, cap, what);
    check_end(cap, last_busy, first_done, 1'b0, what);
    expect_status(1'b0, 1'b1, missed, source, what);
    check_some_words(cap, what);
  endtask

  // COMMIT WITH CAPTURE
  // COMMIT.CAPTURE together with APPLY or ROLLBACK. The capture starts in the access clock and
  // a plain host trigger during BUSY is missed. The commit's swap is left to the model, which
  // checks its clock and store, and its own IRQ_STATUS bit is read after it.
  task automatic commit_with_capture(bit rollback, string what);
    applied_t next_applied = env.requested();
    logic [31:0] irq;
    int unsigned write;
    int unsigned missed;
    int flag = rollback ? IRQ_ROLLBACK : IRQ_COMMIT_DONE;
    env.wait_quiet(16);
    while (env.vif.cycle < env.last_settings_write + 12) env.vif.wait_cycles(1);
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    env.apb.write(
        ADDR_COMMIT,
        (32'h1 << COMMIT_CAPTURE) | (32'h1 << (rollback ? COMMIT_ROLLBACK : COMMIT_APPLY)));
    write = env.apb.last_end_cycle;
    if (rollback) begin
      env.sb.host_commit(next_applied, env.ovr_values(), write, what, 1'b0, 1'b1);
      env.last_clamp_count = env.sb.last_commit_clamps;
    end else begin
      env.commit_expect(what, write);
    end
    expect_status(1'b1, 1'b0, 1'b0, 3'b001, {what, ", in the fill"});

    env.vif.wait_cycles(40);
    trigger(missed);
    tb_check(missed <= write + CAP_TAP_DELAY + CAP_WORDS - 1, $sformatf(
             "%s: %s, the second trigger in clock %0d came after the fill", name, what, missed));
    check_capture(write, 3'b001, 1'b1, what);

    env.wait_swaps_seen(CAP_SOURCES_SWAP_LIMIT);
    env.apb.read(ADDR_IRQ_STATUS, irq);
    tb_check(irq[flag], $sformatf(
             "%s: %s, IRQ_STATUS 0x%03h after the swap, bit %0d clear", name, what, irq, flag));
  endtask

  // HOST TRIGGER AIMED AT AN ABORT
  // Returns whether the host write's access clock met the abort trigger.
  task automatic host_at_abort(int unsigned lag, string what, output bit met);
    int unsigned pulse;
    int unsigned host;
    int unsigned abort;
    int unsigned start;
    bit ok;
    env.wait_quiet(600);
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    pulse = env.vif.cycle + CAP_SOURCES_PULSE_LEAD;
    env.drv.pulse_interf(pulse, 1);
    wait_setup(pulse + lag - 1, ok);
    tb_check(ok, $sformatf("%s: %s, bus busy before the aimed host write", name, what));
    trigger(host);
    abort_trigger(what, pulse, pulse + CAP_SOURCES_ABORT_LIMIT, abort);
    $display("%s: %s, interference in clock %0d, host trigger %0d, abort trigger %0d", name, what,
             pulse, host, abort);
    met   = host == abort;
    start = (host < abort) ? host : abort;
    check_capture(start, {1'b0, abort == start, host == start}, !met, what);
  endtask

endclass

task automatic test_capture_sources(tic_env env);
  tic_cap_source_steps steps = new(env, "capture_sources");
  tic_cal_steps cal = new(env);
  logic [31:0] irq;
  int unsigned pulse;
  int unsigned abort;
  int unsigned lag;
  int unsigned glitch_at;
  int unsigned slip;
  int unsigned host;
  int unsigned start;
  bit met;

  tb_watchdog_cycles = 120000;
  env.apb.wait_limit = CAP_READ_WAIT_MAX;
  cal.setup(CAP_SOURCES_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.release_core("core release with calibration");
  cal.wait_updates(2);
  steps.check_fast_read();

  // COMMIT.CAPTURE WITH APPLY, THEN WITH ROLLBACK
  steps.set_ctrl(CAP_HOST);
  steps.commit_with_capture(1'b0, "APPLY and CAPTURE in one write");
  steps.commit_with_capture(1'b1, "ROLLBACK and CAPTURE in one write");

  // ABORT LAG
  // IRQ_ENABLE.ABORT alone, so irq_o rises two clocks after each abort trigger
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_ABORT);
  steps.set_ctrl(CAP_ABORT);
  cal.wait_updates(1);
  env.wait_quiet(600);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  pulse = env.vif.cycle + CAP_SOURCES_PULSE_LEAD;
  env.drv.pulse_interf(pulse, 1);
  steps.abort_trigger("first abort", pulse, pulse + CAP_SOURCES_ABORT_LIMIT, abort);
  lag = abort - pulse;
  $display("capture_sources: abort trigger %0d clocks after the interference", lag);
  steps.check_capture(abort, 3'b010, 1'b0, "abort capture");

  // HOST AND ABORT IN ONE CLOCK
  // Each attempt aborts, so the next one waits for an update after the hold.
  steps.set_ctrl(CAP_HOST | CAP_ABORT);
  met = 1'b0;
  for (int attempt = 0; attempt < CAP_SOURCES_TRIES && !met; attempt++) begin
    cal.wait_updates(1);
    steps.host_at_abort(lag, $sformatf("host trigger aimed at an abort, attempt %0d", attempt),
                        met);
  end
  tb_check(met, "capture_sources: no host trigger fell in the clock of an abort trigger");

  // SLIP THAT ABORTS ITS BATCH
  // The slip aborts like interference on its beat. Whichever trigger comes first starts the
  // capture, and both show in SOURCE when they share the clock.
  steps.set_ctrl(CAP_ABORT | CAP_SLIP);
  cal.wait_updates(1);
  env.wait_quiet(200);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  glitch_at = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + 1500;
  env.drv.glitch_phase(glitch_at, 5, 1500);
  slip = glitch_at + CAP_SLIP_DELAY;
  steps.abort_trigger("slip abort", glitch_at, glitch_at + CAP_SOURCES_ABORT_LIMIT, abort);
  $display("capture_sources: phase glitch in clock %0d, slip trigger %0d, abort trigger %0d",
           glitch_at, slip, abort);
  start = (slip < abort) ? slip : abort;
  steps.check_capture(start, {slip == start, abort == start, 1'b0}, slip != abort,
                      "slip that aborts its batch");
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(irq[IRQ_SLIP] && irq[IRQ_ABORT], $sformatf(
           "capture_sources: IRQ_STATUS 0x%03h after the glitch, stimulus is wrong", irq));

  // HOST AND SLIP IN ONE CLOCK
  // The slip's own abort comes later and falls in BUSY.
  steps.set_ctrl(CAP_HOST | CAP_ABORT | CAP_SLIP);
  cal.wait_updates(1);
  env.wait_quiet(200);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  glitch_at = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + 1500;
  env.drv.glitch_phase(glitch_at, 5, 1500);
  slip = glitch_at + CAP_SLIP_DELAY;
  steps.wait_setup(slip - 1, met);
  tb_check(met, "capture_sources: bus busy before the host write aimed at the slip");
  steps.trigger(host);
  steps.abort_trigger("slip abort after a host trigger", glitch_at,
                      glitch_at + CAP_SOURCES_ABORT_LIMIT, abort);
  $display("capture_sources: phase glitch in clock %0d, host trigger %0d, abort trigger %0d",
           glitch_at, host, abort);
  tb_check(
      host == slip, $sformatf(
      "capture_sources: host trigger in clock %0d, aimed at the slip trigger in %0d", host, slip));
  steps.check_capture(slip, {1'b1, abort == slip, 1'b1}, abort != slip,
                      "host trigger in the clock of a slip");
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(irq[IRQ_SLIP] && irq[IRQ_ABORT], $sformatf(
           "capture_sources: IRQ_STATUS 0x%03h after the second glitch, stimulus is wrong", irq));
  env.vif.wait_cycles(200);
endtask
