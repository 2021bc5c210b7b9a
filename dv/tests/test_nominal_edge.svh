// NOMINAL WRITTEN AROUND AN ACCUMULATION CLOCK
// With no reference interval held the slip window is the NOMINAL range, and the differences of
// accumulation clock a meet the NOMINAL of clock a + 3. Each batch carries a phase glitch at a
// that one range passes and the other does not, and NOMINAL is switched between the two by a
// write whose access clock is a + k, k from 1 to 4. A large glitch later in the batch slips
// under both ranges, so every batch aborts and no reference is ever taken. CNT_SLIP and
// IRQ_STATUS.SLIP are read around the slip's event clock a + 7 and compared with the rule and
// with the scoreboard.
localparam int NOMINAL_EDGE_DEPTH = 12;
localparam real NOMINAL_EDGE_STEP = 300.0;  // oscillator LSB per 16-way sample
localparam logic [31:0] NOMINAL_EDGE_WIDE = {16'd640, 16'd16};
localparam logic [31:0] NOMINAL_EDGE_NARROW = {16'd400, 16'd200};
localparam int NOMINAL_EDGE_GLITCH = 250;  // differences 550 and 50, or 850 and 350 in 8-way mode
localparam int NOMINAL_EDGE_LARGE = 6000;
localparam int NOMINAL_EDGE_INTO = 600;  // probe clock, clocks into the accumulation
localparam int NOMINAL_EDGE_LATER = 400;  // large glitch after the probe clock
localparam int NOMINAL_EDGE_TAKEN = 2;  // latest write offset that clock a meets

class tic_nominal_edge_steps;

  tic_env env;
  tic_slip_run_steps slip;
  tic_counter_edge_steps counter;
  tic_irq_steps irq;
  mode_e mode;
  int probes;

  function new(tic_env env, mode_e mode);
    this.env = env;
    this.mode = mode;
    slip = new(env, "nominal_edge", (mode == MODE_8WAY) ? 6 : 5);
    counter = new(env);
    counter.index = CNT_SLIP;
    counter.kind = tic_scoreboard::EV_SLIP;
    irq = new(env);
  endfunction

  // IRQ_STATUS read with its setup in a given clock
  task automatic read_irq_at(int unsigned setup, string what, output logic [31:0] status);
    irq.align_write(setup + 1, what);
    env.apb.read(ADDR_IRQ_STATUS, status);
    tb_check(env.apb.last_end_cycle == setup + 1, $sformatf(
             "%s: IRQ_STATUS read completed in clock %0d, expected %0d",
             what,
             env.apb.last_end_cycle,
             setup + 1
             ));
  endtask

  // One batch. NOMINAL holds the first range up to the write of the second in clock a + k, and
  // clock a slips when the range that it meets does not pass the probe glitch.
  task automatic probe(int k, bit narrow_after);
    logic [31:0] first_range = narrow_after ? NOMINAL_EDGE_WIDE : NOMINAL_EDGE_NARROW;
    logic [31:0] second_range = narrow_after ? NOMINAL_EDGE_NARROW : NOMINAL_EDGE_WIDE;
    bit slip_expected = (k <= NOMINAL_EDGE_TAKEN) == narrow_after;
    int pair_clock = (k + int'(narrow_after)) % 2;
    string what;
    int unsigned a, x, counter_setup, irq_setup;
    logic [31:0] base;
    logic [31:0] status;
    int offset;
    bit shown;

    // BATCH AHEAD
    slip.next_disturbance(NOMINAL_EDGE_INTO + pair_clock, a);
    what = $sformatf(
        "%s, %s NOMINAL written in a + %0d, a = %0d",
        mode.name(),
        pick_text(
            narrow_after, "narrow", "wide"
        ),
        k,
        a
    );
    tb_check(env.sb.skew_est.reference_interval() == 0, $sformatf(
             "%s: the model holds a reference interval, stimulus is wrong", what));
    tb_check(mode == MODE_16WAY || (a - env.sb.accum_at) % 2 == pair_clock, $sformatf(
             "%s: probe clock is not clock %0d of its pair", what, pair_clock + 1));
    env.write_reg(ADDR_NOMINAL, first_range);
    env.drv.glitch_phase(a, slip.channel, NOMINAL_EDGE_GLITCH);
    env.drv.glitch_phase(a + NOMINAL_EDGE_LATER, slip.channel, NOMINAL_EDGE_LARGE);
    irq.clear(32'h1 << IRQ_SLIP);
    counter.read_at(0);
    base = counter.log[$].value;

    // NOMINAL WRITE
    irq.align_write(a + k, what);
    env.write_reg(ADDR_NOMINAL, second_range);
    tb_check(env.apb.last_end_cycle == a + k, $sformatf(
             "%s: NOMINAL write completed in clock %0d", what, env.apb.last_end_cycle));

    // READS AROUND THE EVENT CLOCK
    // One read of each register, set up two clocks apart. Over the four offsets each register
    // has its setup once in every clock from x - 1 to x + 2.
    x = a + tic_scoreboard::SLIP_EVENT_CLOCKS;
    counter_setup = x - ((k >= 3) ? 1 : 0);
    irq_setup = counter_setup + 2;
    if (k == 2 || k == 3) begin
      irq_setup = counter_setup;
      counter_setup += 2;
      read_irq_at(irq_setup, what, status);
      counter.read_at(counter_setup + 1);
    end else begin
      counter.read_at(counter_setup + 1);
      read_irq_at(irq_setup, what, status);
    end

    // OUTCOME
    slip.hold.wait_abort(what, a);
    counter.read_at(0);
    slip.cal.catch_up(env.apb.last_end_cycle);
    slip.expect_model(slip.model_slips_at(a) == longint'(slip_expected), $sformatf(
                      "%s: the model has %0d slips in clock a, the rule gives %0d",
                      what,
                      slip.model_slips_at(
                          a
                      ),
                      slip_expected
                      ));
    slip.expect_model(slip.model_slips_at(a + NOMINAL_EDGE_LATER) == longint'(!slip_expected),
                      $sformatf(
                      "%s: the model has %0d slips at the large glitch, expected %0d",
                      what,
                      slip.model_slips_at(
                          a + NOMINAL_EDGE_LATER
                      ),
                      !slip_expected
                      ));
    offset = int'(counter_setup) - int'(x);
    shown  = slip_expected && offset >= 1;
    tb_check(counter.log[1].value == base + 32'(shown), $sformatf(
             "%s: CNT_SLIP set up in x %s %0d is %0d, expected %0d",
             what,
             pick_text(
                 offset < 0, "-", "+"
             ),
             (offset < 0) ? -offset : offset,
             counter.log[1].value - base,
             shown
             ));
    tb_check(counter.log[2].value == base + 1, $sformatf(
             "%s: CNT_SLIP rose by %0d in the batch, expected 1", what, counter.log[2].value - base
             ));
    counter.check_log(what);
    offset = int'(irq_setup) - int'(x);
    shown  = slip_expected && offset >= 1;
    tb_check(status[IRQ_SLIP] == shown, $sformatf(
             "%s: IRQ_STATUS.SLIP set up in x %s %0d is %0d, expected %0d",
             what,
             pick_text(
                 offset < 0, "-", "+"
             ),
             (offset < 0) ? -offset : offset,
             status[IRQ_SLIP],
             shown
             ));
    irq.compare_bit(status, irq_setup + 1, IRQ_SLIP, tic_scoreboard::EV_SLIP, what);
    slip.cal.check_counter(CNT_ABORT_SLIP, what);
    $display("nominal_edge: %s, clock a %s", what, pick_text(slip_expected, "slips", "passes"));
    while (env.sb.held) env.vif.wait_cycles(1);
    probes++;
  endtask

  task automatic run();
    for (int k = 1; k <= 4; k++) begin
      probe(k, 1'b1);
      probe(k, 1'b0);
    end
  endtask

endclass

task automatic test_nominal_edge(tic_env env);
  tic_nominal_edge_steps steps = new(env, MODE_16WAY);
  tic_cal_steps cal = steps.slip.cal;

  tb_watchdog_cycles = 60000;
  cal.setup(NOMINAL_EDGE_DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  tb_check(env.drv.conv.osc.nominal == NOMINAL_EDGE_STEP, $sformatf(
           "oscillator steps %0.1f per sample, the ranges are set for %0.1f",
           env.drv.conv.osc.nominal,
           NOMINAL_EDGE_STEP
           ));
  env.write_reg(ADDR_NOMINAL, NOMINAL_EDGE_WIDE);
  env.release_core("core release with calibration");
  steps.run();

  // 8-WAY
  // The mode change clears the reference that the batch before it may take.
  env.set_ctrl(1'b1, MODE_8WAY);
  env.commit("to 8-way mode");
  env.wait_swaps_seen(3 * (GUARD_CLOCKS + (1 << NOMINAL_EDGE_DEPTH)));
  steps.mode = MODE_8WAY;
  steps.slip.channel = 6;
  steps.run();
  tb_check(steps.probes == 16, $sformatf("%0d of 16 probes ran", steps.probes));
  cal.check_final("nominal_edge end");
endtask
