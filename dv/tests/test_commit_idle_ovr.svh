// OVR_* AROUND THE COMMIT POINT OF A COMMIT WITHOUT A GUARD
// Every stage is in override, so the store after a commit is the clamp of OVR_* as they are in
// its commit point's clock P. OVR_* writes are placed on the clocks around P, each on its own
// register, and the store is checked at LIVE_* against the test's own reading of the rule: a
// write whose access clock is before P is taken, one in P or later waits for the next commit.
// With nothing in flight P is the clock after the APPLY write, which no other transfer can reach,
// so the clocks next to P are reached behind a drain or behind an earlier commit's swap.
class tic_idle_ovr_steps;

  localparam int SWEEP_WRITES = 40;  // back to back, past the longest build of 64 clocks

  tic_env env;
  tic_cal_steps cal;
  tic_collide_steps collide;
  string name;

  // OVR_* writes of the commit under test
  int address[$];
  int unsigned access[$];
  logic [31:0] old_value[$];
  int offsets_seen[int];  // access clock less the commit point, over every pass
  int next_register;

  // swap_o of u_coef, by clock
  int unsigned swap_clocks[$];
  bit watching;

  function new(tic_env env, string name);
    this.env = env;
    this.name = name;
    cal = new(env);
    collide = new(env, cal);
    next_register = $urandom_range(0, 3 * NUM_CHANNELS - 1);
  endfunction

  // REGISTERS
  // gain, offset and skew of every channel in turn
  function int register_address(int k);
    int field = (k / NUM_CHANNELS) % 3;
    return ADDR_OVR_GAIN + 64 * field + 4 * (k % NUM_CHANNELS);
  endfunction

  // a value inside the requested bounds that differs from the register's present one
  function logic [31:0] fresh_value(int addr);
    bounds_t bounds = env.requested().bounds;
    chan_param_t value;
    logic [31:0] data;
    do begin
      value = env.random_param(bounds);
      case ((addr - ADDR_OVR_GAIN) / 64)
        0: data = 32'($signed(value.gain));
        1: data = 32'($signed(value.offset));
        default: data = 32'($signed(value.skew));
      endcase
    end while (data == env.image[addr]);
    return data;
  endfunction

  // WRITES
  function void start_commit();
    address.delete();
    access.delete();
    old_value.delete();
  endfunction

  // an OVR_* write on the next register of the round, completing in clock at or, at 0, next
  task automatic write_ovr(int unsigned at = 0);
    int addr = register_address(next_register);
    logic [31:0] previous = env.image[addr];
    next_register++;
    collide.write(addr, fresh_value(addr), at, $sformatf("%s, OVR_* 0x%03h", name, addr));
    address.push_back(addr);
    access.push_back(env.apb.last_end_cycle);
    old_value.push_back(previous);
  endtask

  task automatic sweep();
    for (int k = 0; k < SWEEP_WRITES; k++) write_ovr();
  endtask

  // SWAPS
  task automatic watch_swaps();
    swap_clocks.delete();
    watching = 1'b1;
    fork
      begin
        env.vif.wait_cycles(1);
        while (watching) begin
          env.vif.sample_point();
          if (env.vif.coef_swap === 1'b1) swap_clocks.push_back(env.vif.cycle);
          env.vif.wait_cycles(1);
        end
      end
    join_none
  endtask

  // first swap from a clock on
  function int unsigned swap_after(int unsigned t);
    foreach (swap_clocks[i]) if (swap_clocks[i] >= t) return swap_clocks[i];
    tb_fail($sformatf("%s: no swap of u_coef seen from clock %0d", name, t));
    return t;
  endfunction

  // CHECKS
  // OVR_* in the commit point's clock, from the register image with every later write undone
  function store_t ovr_at(int unsigned point);
    store_t ovr;
    logic [31:0] image[int];
    foreach (env.image[a]) image[a] = env.image[a];
    for (int k = address.size() - 1; k >= 0; k--)
    if (access[k] >= point) image[address[k]] = old_value[k];
    foreach (ovr[m]) begin
      ovr[m].gain   = gain_t'(image[ADDR_OVR_GAIN+4*m]);
      ovr[m].offset = offset_t'(image[ADDR_OVR_OFFSET+4*m]);
      ovr[m].skew   = skew_t'(image[ADDR_OVR_SKEW+4*m]);
    end
    return ovr;
  endfunction

  // The store against the rule, at LIVE_* and in the model. The model must also have placed the
  // commit point on the test's clock.
  task automatic check(int unsigned point, string what);
    bounds_t bounds = env.requested().bounds;
    store_t ovr = ovr_at(point);
    store_t model;
    store_t live;
    int taken = 0;
    env.wait_swaps_seen(4000);
    watching = 1'b0;
    collide.expect_model(
        env.sb.last_idle_point == point, 1'b1, $sformatf(
        "%s, model commit point %0d, the rule gives %0d", what, env.sb.last_idle_point, point));
    model = env.sb.model_store();
    cal.read_live(live);
    foreach (ovr[m]) begin
      chan_param_t expected = ref_clamp_param(ovr[m], bounds);
      tb_check(live[m] == expected, $sformatf(
               "%s: LIVE_* of channel %0d %s, the rule gives %s",
               what,
               m,
               param_text(
                   live[m]
               ),
               param_text(
                   expected
               )
               ));
      collide.expect_model(model[m] == expected, 1'b1, $sformatf(
                           "%s, model store of channel %0d %s", what, m, param_text(model[m])));
    end
    foreach (access[k]) begin
      int offset = int'(access[k]) - int'(point);
      offsets_seen[offset] = 1;
      if (offset < 0) taken++;
    end
    $display("[%0d] %s: %s, commit point %0d, %0d OVR_* writes before it, %0d at or after it",
             env.vif.cycle, name, what, point, taken, access.size() - taken);
  endtask

  // writes in the clock before, in and after the commit point, over the passes so far
  function void require_offsets(int offsets[$], string what);
    foreach (offsets[i])
    tb_check(offsets_seen.exists(offsets[i]), $sformatf(
             "%s: %s, no OVR_* write at P %0d, stimulus is weak", name, what, offsets[i]));
    offsets_seen.delete();
  endfunction

  // SETUP
  // calibration off, every stage in override with random values, noise on the converter
  task automatic start_off();
    use_noise(env, 0.35);
    host_setup(env);
    collide.note();
    env.vif.wait_cycles(200);
  endtask

  // A commit behind the swap of another written just before it. The second APPLY follows the
  // first after one or two clocks, so that the two passes put the writes on both parities.
  task automatic behind_build(int pass, string what);
    int unsigned first_write;
    int unsigned point;
    start_commit();
    watch_swaps();
    collide.apply({what, ", first commit"});
    first_write = env.apb.last_end_cycle;
    collide.apply({what, ", second commit"}, first_write + 2 + pass % 2);
    sweep();
    env.wait_swaps_seen(4000);
    point = swap_after(first_write + 1) + 1;
    check(point, what);
  endtask

endclass

// Calibration off: an APPLY with nothing in flight, and an APPLY written in a mode drain, whose
// commit point is the clock after the drain.
task automatic test_commit_off_ovr(tic_env env);
  tic_idle_ovr_steps steps = new(env, "commit_off_ovr");
  int offsets[$];
  tb_watchdog_cycles = 40000;
  steps.start_off();

  // NOTHING IN FLIGHT
  begin
    int unsigned apply_write;
    steps.start_commit();
    steps.write_ovr();
    steps.collide.apply("APPLY with nothing in flight", env.apb.last_end_cycle + 2);
    apply_write = env.apb.last_end_cycle;
    steps.write_ovr(apply_write + 2);
    steps.write_ovr(apply_write + 4);
    steps.check(apply_write + 1, "APPLY with nothing in flight");
    offsets = '{-3, 1, 3};
    steps.require_offsets(offsets, "APPLY with nothing in flight");
  end
  steps.collide.apply("writes after the first commit point");
  env.wait_swaps_seen(4000);

  // BEHIND A DRAIN
  // The mode commit has its point C in the clock after its write and loads at C + 53. An APPLY
  // written in the drain waits for its end, so its commit point is C + 129 once the mode commit
  // has swapped. The first pass writes on the odd clocks around it and the second on the even.
  for (int pass = 0; pass < 2; pass++) begin
    mode_e mode = (pass == 0) ? MODE_8WAY : MODE_16WAY;
    string what = $sformatf("APPLY in the drain to %s", mode.name());
    int unsigned drain_point;
    int unsigned point;
    int unsigned swap_clock;
    env.vif.wait_cycles(200);
    steps.watch_swaps();
    steps.collide.set_ctrl(1'b0, mode, 1'b0);
    steps.collide.apply($sformatf("commit to %s", mode.name()));
    drain_point = env.apb.last_end_cycle + 1;
    point = drain_point + MODE_DRAIN_CLOCKS + 1;
    steps.start_commit();
    steps.collide.apply(what, drain_point + 60);
    for (int k = -3 + pass; k <= 3; k += 2) steps.write_ovr(point + k);
    env.wait_swaps_seen(4000);
    swap_clock = steps.swap_after(drain_point);
    tb_check(swap_clock < point, $sformatf(
             "%s: the mode commit swapped in clock %0d, after its drain, which ends in %0d",
             what,
             swap_clock,
             point - 1
             ));
    if (swap_clock >= point) point = swap_clock + 1;
    steps.check(point, what);
  end
  offsets = '{-1, 0, 1};
  steps.require_offsets(offsets, "APPLY in a drain");
  steps.collide.apply("writes after the last commit point");
  env.wait_swaps_seen(4000);
  steps.collide.check_status("commit_off_ovr end");
endtask

// Calibration off: an APPLY two or three clocks after another, which waits for the first one's
// swap, with an OVR_* write on every transfer until well after that swap.
task automatic test_commit_behind_ovr(tic_env env);
  tic_idle_ovr_steps steps = new(env, "commit_behind_ovr");
  int offsets[$] = '{-1, 0, 1};
  tb_watchdog_cycles = 40000;
  steps.start_off();
  for (int pass = 0; pass < 2; pass++) begin
    steps.behind_build(pass, $sformatf("APPLY behind a build, pass %0d", pass));
    env.vif.wait_cycles(100);
  end
  steps.require_offsets(offsets, "APPLY behind a build");
  steps.collide.apply("writes after the last commit point");
  env.wait_swaps_seen(4000);
  steps.collide.check_status("commit_behind_ovr end");
endtask

// While an interference train holds the framer off: an APPLY with nothing in flight, and an APPLY
// behind the build of another.
task automatic test_commit_held_ovr(tic_env env);
  localparam int PULSES = 60;
  localparam int SPACING = 200;
  tic_idle_ovr_steps steps = new(env, "commit_held_ovr");
  tic_hold_steps hold = new(env, steps.cal);
  int offsets[$];
  int unsigned at;

  tb_watchdog_cycles = 120000;
  steps.cal.setup(12, 0.6, 0.002, 0.0005, 0.001);
  steps.collide.note();
  env.release_core("core release with calibration");
  steps.cal.wait_updates(2);

  // EVERY STAGE IN OVERRIDE
  steps.collide.write(ADDR_STAGE, {26'h0, STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE});
  steps.collide.random_gains();
  steps.collide.random_offsets();
  steps.collide.apply("every stage in override");
  env.wait_swaps_seen(6000);
  steps.cal.wait_updates(1);
  steps.cal.check_store("every stage in override");

  // DISTURBANCE OVER THREE BATCH PERIODS
  at = hold.next_accum(1000);
  for (int k = 0; k < PULSES; k++) env.drv.pulse_interf(at + SPACING * k, 1);
  hold.wait_abort("interference train", at);
  tb_check(env.sb.held, "model framer not held");
  env.vif.wait_cycles(300);

  // NOTHING IN FLIGHT
  begin
    int unsigned apply_write;
    steps.start_commit();
    steps.write_ovr();
    steps.collide.apply("APPLY while held", env.apb.last_end_cycle + 2);
    apply_write = env.apb.last_end_cycle;
    tb_check(env.vif.framer_hold === 1'b1, "APPLY while held: the framer is not held");
    steps.write_ovr(apply_write + 2);
    steps.write_ovr(apply_write + 4);
    steps.check(apply_write + 1, "APPLY while held");
    offsets = '{-3, 1, 3};
    steps.require_offsets(offsets, "APPLY while held");
  end

  // BEHIND A BUILD
  for (int pass = 0; pass < 2; pass++) begin
    env.vif.wait_cycles(100);
    tb_check(env.vif.framer_hold === 1'b1, $sformatf("pass %0d: the framer is not held", pass));
    steps.behind_build(pass, $sformatf("APPLY while held behind a build, pass %0d", pass));
  end
  offsets = '{-1, 0, 1};
  steps.require_offsets(offsets, "APPLY while held behind a build");
  tb_check(env.sb.held && env.vif.framer_hold === 1'b1 && env.vif.cycle < at + SPACING * PULSES,
           "the hold ended before the last check");
  steps.collide.apply("writes after the last commit point while held");
  env.wait_swaps_seen(4000);

  // RESUME
  steps.cal.wait_updates(1);
  tb_check(steps.cal.last().accum_first > at + SPACING * (PULSES - 1),
           "model batch overlaps the train");
  steps.cal.check_store("first update after the disturbance");
  steps.cal.check_final("commit_held_ovr end");
endtask
