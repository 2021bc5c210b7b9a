// QUAL_IMPULSE written while a tone gives impulses on every beat, first with calibration off and
// then in a hold that the impulse limit keeps high. The thresholds alternate between one that
// flags most samples and one that flags about half as many, so a write taken one clock early or late moves
// CNT_IMPULSE by several counts. With calibration off and in a hold, the impulse test of the
// beat of input clock c uses the register value of clock c + 7, and its impulses count as events
// of clock c + 12 ("Qualification settings" in doc/interface.rst). The test counts the impulses
// itself from the output, which equals the gain and offset output with the skew stage at zero,
// and compares CNT_IMPULSE over a clear-to-read span exactly. The scoreboard checks the
// qualified bits, the hold and the aborts against its model on every beat.
localparam int QUAL_WRITE_DEPTH = 12;
localparam real QUAL_WRITE_AMPLITUDE = 0.5;
localparam int QUAL_WRITE_LOW = 3000;  // flags most samples of the tone
localparam int QUAL_WRITE_HIGH = 8000;  // flags about half as many
localparam int QUAL_WRITE_COUNT = 8;  // writes in a span
localparam int QUAL_WRITE_LIMIT = 4;  // impulses per sub-block that keep the hold high

class tic_qual_write_steps;

  tic_env env;
  int unsigned write_cycle[$];  // access clocks of the QUAL_IMPULSE writes
  int thresh_written[$];
  int impulse_spans;

  function new(tic_env env);
    this.env = env;
  endfunction

  // THRESH in clock t, from this test's writes
  function int thresh_at(int unsigned t);
    int value = 0;
    foreach (write_cycle[i]) if (write_cycle[i] < t) value = thresh_written[i];
    return value;
  endfunction

  task automatic write_impulse(int limit, int thresh);
    env.write_reg(ADDR_QUAL_IMPULSE, {16'(limit), 16'(thresh)});
    write_cycle.push_back(env.apb.last_end_cycle);
    thresh_written.push_back(thresh);
  endtask

  // impulse samples of the 16-way beat of input clock c, from the output beats of c and c - 1
  function int impulses_of(int unsigned c, output bit known);
    int unsigned at = c + LATENCY;
    int thresh = thresh_at(c + 7);
    int count = 0;
    known = env.mon.tvalid_at.exists(at) && env.mon.tvalid_at[at] &&
        env.mon.tvalid_at.exists(at - 1) && env.mon.tvalid_at[at-1];
    if (!known || thresh == 0) return 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int x = int'($signed(env.mon.tdata_at[at][lane*16+:16]));
      int previous = int'($signed(env.mon.tdata_at[at-1][lane*16+:16]));
      int diff = (x > previous) ? x - previous : previous - x;
      if (diff > 2 * thresh) count++;
    end
    return count;
  endfunction

  // Clears CNT_IMPULSE, writes THRESH QUAL_WRITE_COUNT times at random spacings while impulses
  // arrive, reads the counter and compares it with the impulses of the beats whose events fall
  // between the clear and the read. The span ends with THRESH at final.
  task automatic impulse_span(string what, int limit, int final_thresh, bit check_qual);
    int unsigned clear_cycle;
    int unsigned setup_cycle;
    logic [31:0] value;
    longint expected = 0;
    int flagged[int unsigned];
    int unsigned first;
    int unsigned last;

    env.apb.write(12'(ADDR_CNT_BASE + 4 * int'(CNT_IMPULSE)), 32'h0);
    clear_cycle = env.apb.last_end_cycle;
    // the clear keeps the events from its access clock on, as a read one clock later would
    env.counter_seen[CNT_IMPULSE] = '0;
    env.counter_cycle[CNT_IMPULSE] = clear_cycle + 1;
    for (int k = 0; k < QUAL_WRITE_COUNT; k++) begin
      env.vif.wait_cycles($urandom_range(20, 300));
      write_impulse(limit, (k % 2 == 0) ? QUAL_WRITE_HIGH : QUAL_WRITE_LOW);
    end
    env.vif.wait_cycles($urandom_range(20, 300));
    env.read_counter(CNT_IMPULSE, value);
    setup_cycle = env.apb.last_end_cycle - 1;
    write_impulse(limit, final_thresh);
    env.vif.wait_cycles(setup_cycle + LATENCY + 40 - env.vif.cycle);

    // events of clock c + 12 in the clear's access clock or later, and before the read's setup
    first = clear_cycle - 12;
    last  = setup_cycle - 13;
    for (int unsigned c = first - QUAL_REACH_BEATS; c <= last + QUAL_REACH_BEATS; c++) begin
      bit known;
      flagged[c] = impulses_of(c, known);
      if (!known) begin
        tb_fail($sformatf("%s: no output beat for input clock %0d", what, c));
        return;
      end
      if (c >= first && c <= last) expected += flagged[c];
    end
    $display("%s: CNT_IMPULSE %0d over input clocks %0d to %0d, %0d expected", what, value, first,
             last, expected);
    tb_check(longint'(value) == expected, $sformatf(
             "%s: CNT_IMPULSE %0d between the clear in clock %0d and the read in clock %0d, expected %0d",
             what,
             value,
             clear_cycle,
             setup_cycle + 1,
             expected
             ));
    tb_check(expected > 100 * QUAL_WRITE_COUNT, $sformatf(
             "%s: only %0d impulses in the span, stimulus is weak", what, expected));

    // QUALIFIED BITS
    // A beat is qualified when no beat within six of it has an impulse, or never when the
    // coefficients are not fit.
    for (int unsigned c = first; c <= last; c++) begin
      logic [15:0] seen = qual_of_input(env, c);
      bit clean = 1'b1;
      for (int unsigned d = c - QUAL_REACH_BEATS; d <= c + QUAL_REACH_BEATS; d++)
      if (flagged[d] != 0) clean = 1'b0;
      if (seen !== {16{check_qual && clean}}) begin
        tb_fail($sformatf(
                "%s: beat of input clock %0d qualified 0x%04h, expected %0d",
                what,
                c,
                seen,
                check_qual && clean
                ));
        break;
      end
    end
    impulse_spans++;
  endtask

endclass

task automatic test_qual_write(tic_env env);
  tic_cal_steps cal = new(env);
  tic_qual_write_steps steps = new(env);
  chan_param_t value;

  tb_watchdog_cycles = 60000;

  // CALIBRATION OFF
  // Every stage in override, skew at zero, so the coefficients are fit and the output is the
  // gain and offset output.
  cal.setup(QUAL_WRITE_DEPTH, QUAL_WRITE_AMPLITUDE, 0.01, 0.002, 0.0);
  env.set_ctrl(1'b0, MODE_16WAY);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  for (int m = 0; m < NUM_CHANNELS; m++) begin
    value = env.random_param(env.requested().bounds);
    value.skew = '0;
    env.set_ovr(m, value);
  end
  env.release_core("core release, calibration off");
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(200);
  steps.impulse_span("calibration off", 0, 0, 1'b1);
  env.cal_checkpoint("calibration off");

  // HOLD
  // The batch counts its impulses against the limit and aborts, and every sub-block of the hold
  // reaches the limit on its own count. The thresholds of the span keep it there, and a limit
  // raised at the end lets a clean sub-block end the hold.
  steps.write_impulse(QUAL_WRITE_LIMIT, QUAL_WRITE_LOW);
  env.set_stages(STAGE_AUTO, STAGE_AUTO, STAGE_OVERRIDE);
  env.set_ctrl(1'b1, MODE_16WAY);
  env.commit("enable calibration with the impulse limit");
  while (!(env.sb.held && env.vif.framer_hold === 1'b1)) begin
    if (env.vif.cycle > 30000) begin
      tb_fail("no hold from the impulse limit, stimulus is wrong");
      return;
    end
    env.vif.wait_cycles(1);
  end
  env.vif.wait_cycles(100);
  env.cal_checkpoint("hold entered");
  steps.impulse_span("in the hold", QUAL_WRITE_LIMIT, QUAL_WRITE_LOW, 1'b0);
  tb_check(env.vif.framer_hold === 1'b1 && env.sb.held, "the hold ended during the span");
  steps.write_impulse(16'hFFFF, QUAL_WRITE_HIGH);
  while (env.vif.framer_hold === 1'b1) begin
    if (env.vif.cycle > 50000) begin
      tb_fail("the hold does not end after the limit is raised");
      return;
    end
    env.vif.wait_cycles(1);
  end
  env.vif.wait_cycles(2 * GUARD_CLOCKS);
  env.cal_checkpoint("hold ended");
  tb_check(steps.impulse_spans == 2, "not every span ran");
endtask
