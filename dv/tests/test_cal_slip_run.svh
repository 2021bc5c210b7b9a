// SLIP RUN BROKEN BY AN ABORT WITHOUT A SLIP
// The skew reference is cleared by the second of two batches in a row that closed with a slip,
// an aborted batch with a slip counting too, and any batch that closes without a slip breaks the
// run. Batch A is aborted by a large phase glitch, B by interference, and C by a large glitch
// again, so C is the first of a new run and the reference stays. Batch D then carries small
// glitches, outside the window around the reference but passed with no reference and NOMINAL
// off, so it must abort at its first glitch. Without B, C clears the reference and D closes
// normally. The 8-way run glitches an even channel, because odd channels are not active there.
localparam int SLIP_RUN_DEPTH = 12;
localparam int SLIP_RUN_LARGE = 6000;  // glitches of A and C
localparam int SLIP_RUN_SMALL = 2000;  // glitches of D, the oscillator steps 300 per sample
localparam int SLIP_RUN_D_GLITCHES = 16;
localparam int SLIP_RUN_D_SPACING = 250;
localparam int SLIP_RUN_INTO = 500;  // disturbance, clocks into the accumulation
localparam int SLIP_RUN_D_INTO = 200;  // first glitch of D, so that the last one is still in D

class tic_slip_run_steps;

  tic_env env;
  tic_cal_steps cal;
  tic_hold_steps hold;
  string name;
  int channel;

  function new(tic_env env, string name, int channel);
    this.env = env;
    this.name = name;
    this.channel = channel;
    cal = new(env);
    hold = new(env, cal);
  endfunction

  // MODEL QUERIES
  function longint model_total(tic_scoreboard::event_e kind);
    longint least, most;
    env.sb.event_total(kind, 32'hFFFF_FFFF, least, most);
    return most;
  endfunction

  // slips the model has logged for one input clock
  // the model logs a slip of accumulation clock k in the read clock of its event, k + 7
  function longint model_slips_at(int unsigned clock);
    longint count = 0;
    int unsigned logged = clock + tic_scoreboard::SLIP_EVENT_CLOCKS + tic_scoreboard::READ_LAG_CLOCKS;
    foreach (env.sb.events[tic_scoreboard::EV_SLIP][i])
    if (env.sb.events[tic_scoreboard::EV_SLIP][i].lo == logged)
      count += env.sb.events[tic_scoreboard::EV_SLIP][i].count;
    return count;
  endfunction

  function void expect_model(bit seen, string what);
    tb_check(seen, $sformatf("%s: %s", name, what));
  endfunction

  // WAITS
  // input clock a number of clocks into the accumulation of the first batch that starts after now
  task automatic next_disturbance(int unsigned into, output int unsigned at);
    while (env.sb.held || !env.sb.sched_on) env.vif.wait_cycles(1);
    at = env.sb.accum_at + into;
    if (at < env.vif.cycle + 50) at = hold.next_accum(into);
  endtask

  // the model has taken the abort of the disturbance, and the hold has ended
  task automatic after_abort(string what, int unsigned at, tic_scoreboard::event_e cause);
    longint causes = model_total(cause);
    hold.wait_abort({name, ": ", what}, at);
    expect_model(model_total(cause) == causes + 1, $sformatf(
                 "%s: the model took the abort without its cause %s, stimulus is wrong",
                 what,
                 cause.name()
                 ));
    cal.check_counter(CNT_SLIP, {name, ": ", what});
    cal.check_counter(CNT_ABORT_SLIP, {name, ": ", what});
    cal.check_counter(CNT_ABORT_INTERF, {name, ": ", what});
    while (env.sb.held) env.vif.wait_cycles(1);
  endtask

  // BATCHES
  task automatic slip_batch(string what);
    int unsigned at;
    next_disturbance(SLIP_RUN_INTO, at);
    env.drv.glitch_phase(at, channel, SLIP_RUN_LARGE);
    after_abort(what, at, tic_scoreboard::EV_ABORT_SLIP);
    expect_model(model_slips_at(at) == 1, $sformatf(
                 "%s: the model has %0d slips at the glitch in clock %0d, expected 1",
                 what,
                 model_slips_at(
                     at
                 ),
                 at
                 ));
  endtask

  task automatic interference_batch(string what);
    int unsigned at;
    longint slips = model_total(tic_scoreboard::EV_SLIP);
    next_disturbance(SLIP_RUN_INTO, at);
    env.drv.pulse_interf(at, 1);
    after_abort(what, at, tic_scoreboard::EV_ABORT_INTERF);
    expect_model(model_total(tic_scoreboard::EV_SLIP) == slips, $sformatf(
                 "%s: the model has a slip in the batch aborted by interference", what));
  endtask

  // D: small glitches, every one inside the accumulation of the batch
  task automatic small_glitches(output int unsigned first, output int unsigned last);
    next_disturbance(SLIP_RUN_D_INTO, first);
    expect_model(first > env.vif.cycle + 20, $sformatf(
                 "the first glitch of D in clock %0d is not ahead of clock %0d", first, env.vif.cycle));
    for (int k = 0; k < SLIP_RUN_D_GLITCHES; k++)
      env.drv.glitch_phase(first + SLIP_RUN_D_SPACING * k, channel, SLIP_RUN_SMALL);
    last = first + SLIP_RUN_D_SPACING * (SLIP_RUN_D_GLITCHES - 1);
    expect_model(last < env.sb.last_at, $sformatf(
                 "the glitches of D end in clock %0d, after its last accumulated clock %0d",
                 last,
                 env.sb.last_at
                 ));
  endtask

endclass

task automatic test_cal_slip_run(tic_env env, string name);
  bit eight_way = name == "cal_slip_run_8way";
  bit with_b = name != "cal_slip_run_clear";
  tic_slip_run_steps steps = new(env, name, eight_way ? 6 : 5);
  tic_cal_steps cal = steps.cal;
  int unsigned first;
  int unsigned last;
  int unsigned aborts;
  longint slips;

  tb_watchdog_cycles = 120000;
  cal.setup(SLIP_RUN_DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.set_ctrl(1'b1, eight_way ? MODE_8WAY : MODE_16WAY);
  env.release_core("core release with calibration");
  cal.wait_updates(2);
  steps.expect_model(env.sb.skew_est.reference_interval() != 0,
                     "the model holds no reference after two updates, stimulus is wrong");
  cal.check_state("before A");

  // A, B AND C
  steps.slip_batch("A, slip");
  if (with_b) steps.interference_batch("B, interference");
  steps.slip_batch("C, slip");
  if (with_b)
    steps.expect_model(env.sb.skew_est.reference_interval() != 0,
                       "the model cleared the reference at C, the rule keeps it because B broke the run");
  else
    steps.expect_model(env.sb.skew_est.reference_interval() == 0,
                       "the model keeps the reference after C, the rule clears it as A and C slipped in a row");

  // D
  aborts = env.sb.aborts_seen;
  slips = steps.model_total(tic_scoreboard::EV_SLIP);
  steps.small_glitches(first, last);
  if (with_b) begin
    // C and D slipped in a row, so D also clears the reference
    steps.hold.wait_abort({name, ": D, first small glitch"}, first);
    steps.expect_model(steps.model_slips_at(first) == 1, $sformatf(
                       "D: the model has no slip at the first glitch in clock %0d", first));
    steps.expect_model(env.sb.skew_est.reference_interval() == 0,
                       "D: the model keeps the reference, the rule clears it as C and D slipped");
    cal.check_counter(CNT_SLIP, {name, ": D aborted"});
    cal.check_counter(CNT_ABORT_SLIP, {name, ": D aborted"});
  end else begin
    cal.wait_model(last + 200);
    steps.expect_model(env.sb.aborts_seen == aborts, "D: the model aborts with no reference held");
    steps.expect_model(steps.model_total(tic_scoreboard::EV_SLIP) == slips,
                       "D: the model slips with no reference held");
    cal.check_state({name, ": D passed"});
    cal.check_counter(CNT_SLIP, {name, ": D passed"});
    cal.check_counter(CNT_ABORT_SLIP, {name, ": D passed"});
  end

  // RECOVERY
  cal.wait_updates(1);
  cal.check_store({name, ": first update after D"});
  cal.check_final({name, ": end"});
endtask
