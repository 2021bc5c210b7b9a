// The clamps of a commit point P count in CNT_CLAMP together in clock P + 3, so a read whose setup
// clock is P + 4 shows them and one at P + 3 does not. A core reset whose first clock is P + 4 or
// earlier drops them all, and one from P + 5 on keeps them all ("Commits" in doc/interface.rst).
// Calibration is off and every stage in override, so an APPLY written in clock W has its commit
// point in W + 1, and its clamps are the OVR_GAIN values above GAIN_MAX.
class tic_clamp_clock_steps;

  localparam int RESET_CLOCKS = 8;  // rst_ni low

  tic_env env;
  int clamp_channels[$];  // OVR_GAIN above the bound

  function new(tic_env env);
    this.env = env;
  endfunction

  // calibration off, override values in range, then some gains above GAIN_MAX
  task automatic start();
    bounds_t bounds;
    env.start();
    env.set_ctrl(1'b0, MODE_16WAY);
    env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
    bounds = env.requested().bounds;
    for (int m = 0; m < NUM_CHANNELS; m++) env.set_ovr(m, env.random_param(bounds));
    env.release_core("core release with calibration off");
    env.wait_swaps_seen(1000);
    for (int m = 0; m < NUM_CHANNELS; m++) if ($urandom_range(0, 2) == 0) clamp_channels.push_back(m);
    if (clamp_channels.size() == 0) clamp_channels.push_back($urandom_range(0, 15));
  endtask

  task automatic gains_outside();
    bounds_t bounds = env.requested().bounds;
    foreach (clamp_channels[i])
      env.write_reg(ADDR_OVR_GAIN + 4 * clamp_channels[i],
                    32'(longint'(bounds.gain_max) + 1 + $urandom_range(0, 4000)));
  endtask

  task automatic gains_inside();
    bounds_t bounds = env.requested().bounds;
    foreach (clamp_channels[i])
      env.write_reg(ADDR_OVR_GAIN + 4 * clamp_channels[i], 32'($signed(bounds.gain_max)));
  endtask

  // clamps of the next commit by the rule, against the model's reading of the same commit
  function int expected_clamps();
    bounds_t bounds = env.requested().bounds;
    store_t ovr = env.ovr_values();
    int count = 0;
    foreach (ovr[m])
      count += int'(ovr[m].gain > bounds.gain_max || ovr[m].gain < bounds.gain_min) +
          int'(ovr[m].offset > bounds.offset_max || ovr[m].offset < bounds.offset_min) +
          int'(ovr[m].skew > bounds.skew_max || ovr[m].skew < bounds.skew_min);
    return count;
  endfunction

  // Writes COMMIT.APPLY so that it completes in clock at, which is then the commit point less one.
  task automatic apply_at(int unsigned at, string what);
    if (env.vif.cycle + 2 > at) tb_fail($sformatf("%s: clock %0d already passed", what, at));
    else env.vif.wait_cycles(at - 2 - env.vif.cycle);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
    tb_check(env.apb.last_end_cycle == at, $sformatf(
             "%s: COMMIT written in clock %0d, not %0d", what, env.apb.last_end_cycle, at));
    env.commit_expect(what, env.apb.last_end_cycle);
  endtask

  // Reads a register with the setup phase in clock setup.
  task automatic read_at(int unsigned setup, logic [11:0] addr, output logic [31:0] value,
                         input string what);
    while (env.vif.cycle < setup - 1) env.vif.wait_cycles(1);
    env.apb.read(addr, value);
    tb_check(env.apb.last_end_cycle == setup + 1, $sformatf(
             "%s: read set up in clock %0d, not %0d", what, env.apb.last_end_cycle - 1, setup));
  endtask

  task automatic clear_irq();
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  endtask

  // READS AT P + s
  // One commit per read, so that each read is the first after its commit point.
  task automatic read_clock(int s, bit irq);
    string what = $sformatf("CNT_CLAMP read set up in clock P + %0d", s);
    int expected = expected_clamps();
    logic [31:0] count_before;
    logic [31:0] value;
    int unsigned write_clock;
    if (irq) what = $sformatf("IRQ_STATUS read set up in clock P + %0d", s);
    env.wait_swaps_seen(2000);
    env.vif.wait_cycles(20);
    env.read_counter(CNT_CLAMP, count_before);
    clear_irq();
    write_clock = env.vif.cycle + 20;
    apply_at(write_clock, what);
    read_at(write_clock + 1 + s, irq ? ADDR_IRQ_STATUS : 12'(ADDR_CNT_BASE + 4 * CNT_CLAMP), value,
            what);
    $display("%s: P = %0d, read 0x%08h, CNT_CLAMP was %0d, %0d clamps", what, write_clock + 1,
             value, count_before, expected);
    if (irq)
      tb_check(value[IRQ_CLAMP] == (s >= 4), $sformatf(
               "%s: CLAMP %0d, expected %0d", what, value[IRQ_CLAMP], s >= 4));
    else
      tb_check(value - count_before == ((s >= 4) ? expected : 0), $sformatf(
               "%s: CNT_CLAMP rose by %0d, expected %0d of %0d clamps", what, value - count_before,
               (s >= 4) ? expected : 0, expected));
    env.wait_swaps_seen(2000);
    tb_check(env.sb.last_idle_point == write_clock + 1, $sformatf(
             "%s: the model has the commit point in clock %0d, the rule %0d", what,
             env.sb.last_idle_point, write_clock + 1));
    tb_check(env.sb.last_commit_clamps == expected, $sformatf(
             "%s: the model clamps %0d values, the rule %0d", what, env.sb.last_commit_clamps,
             expected));
    env.read_counter(CNT_CLAMP, value);
    tb_check(value - count_before == expected, $sformatf(
             "%s: CNT_CLAMP rose by %0d after the swap, expected %0d", what, value - count_before,
             expected));
  endtask

  // CORE RESET FROM P + d
  // rst_ni falls in clock P + d - 3, so the core's reset starts in P + d. The override values are
  // moved inside the bounds during the reset, so the commit of the release clamps nothing.
  task automatic reset_after(int d);
    string what = $sformatf("core reset from clock P + %0d", d);
    int expected;
    int kept;
    logic [31:0] count_before;
    logic [31:0] after;
    logic [31:0] irq;
    int unsigned write_clock;
    int unsigned fall;
    env.wait_swaps_seen(2000);
    env.vif.wait_cycles(20);
    gains_outside();
    expected = expected_clamps();
    tb_check(expected == clamp_channels.size(), $sformatf(
             "%s: %0d values outside the bounds, stimulus is wrong", what, expected));
    env.vif.wait_cycles(20);
    env.read_counter(CNT_CLAMP, count_before);
    clear_irq();
    write_clock = env.vif.cycle + 20;
    fall = write_clock + 1 + d - 3;
    fork
      apply_at(write_clock, what);
      begin
        while (env.vif.cycle < fall) env.vif.wait_cycles(1);
        env.vif.rst_n = 1'b0;
        env.sb.core_reset(env.vif.cycle);
      end
    join
    while (env.vif.cycle < fall + RESET_CLOCKS - 1) env.vif.wait_cycles(1);
    gains_inside();
    tb_check(expected_clamps() == 0, $sformatf("%s: values still outside, stimulus is wrong", what));
    env.release_core({what, ", release"});
    env.wait_swaps_seen(4000);
    env.vif.wait_cycles(20);
    env.read_counter(CNT_CLAMP, after);
    env.apb.read(ADDR_IRQ_STATUS, irq);
    kept = (d >= 5) ? expected : 0;
    $display("%s: P = %0d, rst_ni fell in %0d, CNT_CLAMP %0d to %0d, IRQ_STATUS.CLAMP %0d, %0d clamps",
             what, write_clock + 1, fall, count_before, after, irq[IRQ_CLAMP], expected);
    tb_check(after - count_before == kept, $sformatf(
             "%s: CNT_CLAMP rose by %0d, expected %0d of %0d clamps", what, after - count_before, kept,
             expected));
    tb_check(irq[IRQ_CLAMP] == (kept != 0), $sformatf(
             "%s: IRQ_STATUS.CLAMP %0d, expected %0d", what, irq[IRQ_CLAMP], kept != 0));
    env.check_live(what);
  endtask

endclass

task automatic test_clamp_clock(tic_env env);
  tic_clamp_clock_steps steps = new(env);
  tb_watchdog_cycles = 40000;
  steps.start();
  steps.gains_outside();
  for (int s = 2; s <= 5; s++) begin
    steps.read_clock(s, 1'b0);
    steps.read_clock(s, 1'b1);
  end
endtask

task automatic test_clamp_reset(tic_env env);
  tic_clamp_clock_steps steps = new(env);
  tb_watchdog_cycles = 60000;
  steps.start();
  for (int d = 1; d <= 7; d++) steps.reset_after(d);
endtask
