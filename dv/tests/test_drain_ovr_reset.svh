// REGISTER FILE RESET IN A MODE DRAIN
// Calibration is off and every stage in override with OVR_GAIN[0] = 70000 in the store. A
// commit to 8-way mode with commit point C loads the store at C + 53, and presetn_i is pulsed
// around that clock. The core ignores the register file from two clocks after the pin falls to
// two clocks after it rises, and a load inside that span takes the OVR_* values of the clock
// before it. A load after the span takes the reset values. Most cases write OVR_GAIN[0] = 71000
// in C + 2, so the clock whose values are taken shows in the store. After the reset, CTRL is
// written back to 8-way mode with calibration off before the reset-value commit's point
// C + 129, so that commit keeps the mode, its automatic stages keep the loaded store, and the
// 8-way output that follows carries the loaded gain.
localparam int DRAIN_RESET_GAIN = 70000;
localparam int DRAIN_RESET_WRITTEN = 71000;  // written in the drain
localparam int DRAIN_RESET_WRITE_AT = 2;  // access clock of that write, from C
localparam int OVR_RESET_SYNC = 3;  // pin to domain, both edges

class tic_drain_reset_case;
  string what;
  int fall;  // clock in which presetn_i falls, from C
  int low;  // clocks low
  bit write;  // OVR_GAIN[0] written in C + 2
endclass

class tic_drain_ovr_steps;

  tic_env env;

  function new(tic_env env);
    this.env = env;
  endfunction

  function tic_drain_reset_case make(string what, int fall, int low, bit write);
    tic_drain_reset_case c = new();
    c.what = what;
    c.fall = fall;
    c.low = low;
    c.write = write;
    return c;
  endfunction

  // 16-way mode, calibration off, every stage in override, OVR_GAIN[0] in the store
  task automatic base(string what);
    chan_param_t value;
    value.gain = gain_t'(DRAIN_RESET_GAIN);
    value.offset = '0;
    value.skew = '0;
    env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
    env.set_ovr(0, value);
    env.set_ctrl(1'b0, MODE_16WAY);
    env.commit(what);
    env.wait_swaps_seen(2000);
    env.apb.read_check(12'(ADDR_LIVE_GAIN), 32'(DRAIN_RESET_GAIN), '1, {what, " LIVE_GAIN[0]"});
  endtask

  // The gain that the rule gives to the load in C + 53, with the pin falling in C + fall and
  // rising low clocks later.
  static function int rule_gain(tic_drain_reset_case c);
    int first = c.fall + OVR_RESET_SYNC - 1;
    int last = c.fall + c.low + OVR_RESET_SYNC - 1;
    int view = DRAIN_LOAD_CLOCK;
    if (DRAIN_LOAD_CLOCK > last) return 65536;
    if (DRAIN_LOAD_CLOCK >= first) view = first - 1;
    return (c.write && DRAIN_RESET_WRITE_AT < view) ? DRAIN_RESET_WRITTEN : DRAIN_RESET_GAIN;
  endfunction

  task automatic run(tic_drain_reset_case c);
    int unsigned point;
    int unsigned fall;
    int unsigned rise;
    int expected = rule_gain(c);
    store_t model;
    logic [31:0] value;

    // MODE CHANGE
    base({c.what, ", before"});
    env.set_ctrl(1'b0, MODE_8WAY);
    env.vif.wait_cycles(4);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
    point = env.apb.last_end_cycle + 1;
    env.commit_expect({c.what, ", commit to 8-way mode"}, point - 1);
    if (c.write) begin
      env.vif.wait_cycles(point + DRAIN_RESET_WRITE_AT - 2 - env.vif.cycle);
      env.write_reg(ADDR_OVR_GAIN, 32'(DRAIN_RESET_WRITTEN));
      tb_check(env.apb.last_end_cycle == point + DRAIN_RESET_WRITE_AT, $sformatf(
               "%s: OVR_GAIN[0] written in C + %0d, planned in C + %0d",
               c.what,
               int'(env.apb.last_end_cycle) - int'(point),
               DRAIN_RESET_WRITE_AT
               ));
    end

    // REGISTER FILE RESET
    while (env.vif.cycle + 1 < point + c.fall) env.vif.wait_cycles(1);
    env.apb_reset_pulse(c.low);
    rise = env.vif.cycle;
    fall = rise - c.low;
    tb_check(fall == point + c.fall, $sformatf(
             "%s: presetn_i fell in C + %0d, planned in C + %0d",
             c.what,
             int'(fall) - int'(point),
             c.fall
             ));
    env.set_ctrl(1'b0, MODE_8WAY);
    tb_check(env.apb.last_end_cycle < point + MODE_DRAIN_CLOCKS + 1, $sformatf(
             "%s: CTRL written in C + %0d, after the reset-value commit point",
             c.what,
             int'(env.apb.last_end_cycle) - int'(point)
             ));

    // MODEL
    while (env.vif.cycle < point + DRAIN_LOAD_CLOCK + 4) env.vif.wait_cycles(1);
    tb_check(!env.sb.drain_load_due, $sformatf("%s: the model has not taken the drain load", c.what));
    model = env.sb.model_store();
    tb_check(int'(model[0].gain) == expected, $sformatf(
             "%s: the model loads gain %0d in C + %0d, the rule gives %0d",
             c.what,
             int'(model[0].gain),
             DRAIN_LOAD_CLOCK,
             expected
             ));

    // DESIGN
    env.apb.read(12'(ADDR_LIVE_GAIN), value);
    tb_check(int'(gain_t'(value)) == int'(model[0].gain), $sformatf(
             "%s: LIVE_GAIN[0] %0d read in C + %0d, the model loads %0d in C + %0d",
             c.what,
             int'(gain_t'(value)),
             int'(env.apb.last_end_cycle) - int'(point),
             int'(model[0].gain),
             DRAIN_LOAD_CLOCK
             ));
    env.wait_swaps_seen(2000);
    env.check_live(c.what);
    $display("drain_ovr_reset: %s, C = %0d, presetn_i low C + %0d to C + %0d, gain loaded %0d",
             c.what, point, c.fall, c.fall + c.low - 1, int'(model[0].gain));

    // 8-WAY OUTPUT WITH THE LOADED GAIN
    while (env.vif.cycle < point + MODE_DRAIN_CLOCKS + LATENCY + 600) env.vif.wait_cycles(1);
  endtask

endclass

task automatic test_drain_ovr_reset(tic_env env);
  tic_drain_ovr_steps steps = new(env);
  tic_drain_reset_case cases[$];

  tb_watchdog_cycles = 60000;
  cases.push_back(steps.make("reset from C + 20 for 60 clocks", 20, 60, 1'b0));
  cases.push_back(steps.make("reset from C + 20 after a write in the drain", 20, 60, 1'b1));
  cases.push_back(steps.make("reset ending in C + 37", 5, 30, 1'b1));
  cases.push_back(steps.make("reset ending in C + 52", 5, 45, 1'b1));
  cases.push_back(steps.make("reset ending in C + 53", 5, 46, 1'b1));
  cases.push_back(steps.make("isolation from C + 53", 51, 20, 1'b1));
  cases.push_back(steps.make("isolation from C + 54", 52, 20, 1'b1));
  cases.push_back(steps.make("reset from C + 60", 60, 20, 1'b1));

  use_tone(env, 0.7, 211);
  env.log_images = 1'b1;
  env.start();
  env.set_ctrl(1'b0, MODE_16WAY);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  env.release_core("core release, calibration off, every stage in override");
  env.wait_swaps_seen(1000);
  foreach (cases[k]) steps.run(cases[k]);
endtask
