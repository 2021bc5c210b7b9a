// An abort under ROLLBACK_AUTO gives a pending commit to 8-way mode its commit point, so the
// abort's rollback waits for the end of the drain. The commit turns calibration off, or keeps it
// on with the hold high in drain_rollback_cal. A COMMIT.APPLY written in the drain, after the
// drain's store load, changes the stages, the gain bounds and OVR_GAIN. The rollback and that
// commit act at the clock after the drain in one build and one swap, with the stages and bounds
// of the new commit (see "Commits" in doc/interface.rst).
localparam int DRAIN_ROLLBACK_DEPTH = 12;
localparam int DRAIN_ROLLBACK_WATCH = 600;  // clocks after the abort in which swaps are taken
localparam int DRAIN_ROLLBACK_WRITES = 80;  // writes start this many clocks after the abort

task automatic test_drain_rollback(tic_env env, string name);
  tic_cal_steps cal = new(env);
  bit cal_en = (name == "drain_rollback_cal");
  int unsigned at;
  int unsigned abort_clock;
  int unsigned apply_cycle;
  int unsigned swap_clock[$];
  int unsigned rollbacks;
  int unsigned aborts;
  int unsigned swaps_before;
  store_t loaded;
  store_t good;
  store_t ovr;
  store_t model;
  bounds_t bounds;
  logic [31:0] irq;
  logic [31:0] status;
  bit watched;

  tb_watchdog_cycles = 100000;
  env.log_images = 1'b1;
  cal.setup(DRAIN_ROLLBACK_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.set_ctrl(1'b1, MODE_16WAY, 1'b1);
  env.release_core("core release with automatic rollback");
  cal.wait_updates(3);

  // MODE COMMIT WAITING FOR ITS GUARD
  cal.wait_updates(1, GUARD_CLOCKS + 600);
  env.set_ctrl(cal_en, MODE_8WAY, 1'b1);
  env.commit($sformatf("%s: mode commit pending at the abort", name));
  env.cal_checkpoint($sformatf("%s: before the abort", name));

  // ABORT
  rollbacks = env.sb.rollbacks_modelled;
  aborts = env.sb.aborts_seen;
  swaps_before = env.sb.swaps_expected;
  at = env.vif.cycle + 300;
  tb_check(at + 200 < env.sb.next_guard(env.vif.cycle), $sformatf(
           "%s: pulse at input cycle %0d too close to the guard, stimulus is wrong", name, at));
  env.drv.pulse_interf(at, 2);
  while (env.vif.framer_abort !== 1'b1) begin
    if (env.vif.cycle > at + 2 * GUARD_CLOCKS) begin
      tb_fail($sformatf(
              "%s: no abort at the framer within %0d clocks of the pulse", name, 2 * GUARD_CLOCKS));
      return;
    end
    env.vif.wait_cycles(1);
  end
  abort_clock = env.vif.cycle;
  fork
    begin
      repeat (DRAIN_ROLLBACK_WATCH) begin
        env.vif.wait_cycles(1);
        if (env.vif.coef_swap === 1'b1) swap_clock.push_back(env.vif.cycle);
      end
      watched = 1'b1;
    end
  join_none

  // COMMIT WRITTEN IN THE DRAIN
  // The drain's load has taken OVR_* in C + 53, so these writes reach only the new commit. The
  // gain stage goes to override with values partly outside narrower bounds, offset is frozen and
  // skew stays automatic, which makes the three ways of taking a value differ.
  env.vif.wait_cycles(abort_clock + DRAIN_ROLLBACK_WRITES - env.vif.cycle);
  env.set_stages(STAGE_OVERRIDE, STAGE_FREEZE, STAGE_AUTO);
  bounds = env.requested().bounds;
  bounds.gain_min = gain_t'(62000);
  bounds.gain_max = gain_t'(69000);
  env.write_reg(ADDR_GAIN_MIN, 32'($signed(bounds.gain_min)));
  env.write_reg(ADDR_GAIN_MAX, 32'($signed(bounds.gain_max)));
  for (int m = 0; m < NUM_CHANNELS; m += 2)
    env.write_reg(ADDR_OVR_GAIN + 4 * m, 32'($signed(env.random_param(bounds, 40).gain)));
  env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
  apply_cycle = env.apb.last_end_cycle;
  env.commit_expect($sformatf("%s: commit written in the drain", name), apply_cycle);
  $display("%s: abort at the framer in clock %0d, APPLY written in clock %0d", name, abort_clock,
           apply_cycle);
  tb_check(
      apply_cycle > abort_clock + DRAIN_LOAD_CLOCK &&
               apply_cycle <= abort_clock + MODE_DRAIN_CLOCKS,
      $sformatf(
      "%s: APPLY in clock %0d, not inside the drain after its load, stimulus is wrong",
      name,
      apply_cycle
      ));
  loaded = env.sb.store;
  wait (watched);
  env.wait_swaps_seen(4000);

  // STIMULUS
  tb_check(env.sb.aborts_seen == aborts + 1, $sformatf(
           "%s: model took %0d aborts, stimulus is wrong", name, env.sb.aborts_seen - aborts));
  tb_check(env.sb.drain_end == abort_clock + MODE_DRAIN_CLOCKS, $sformatf(
           "%s: model drain ends in clock %0d, the abort in clock %0d should start it",
           name,
           env.sb.drain_end,
           abort_clock
           ));
  tb_check(env.sb.rollbacks_modelled == rollbacks + 1, $sformatf(
           "%s: model has %0d rollbacks after the abort, stimulus is wrong",
           name,
           env.sb.rollbacks_modelled - rollbacks
           ));
  tb_check(env.sb.swaps_expected == swaps_before + 2, $sformatf(
           "%s: model has %0d swaps after the abort, expected the mode commit and one swap after the drain",
           name,
           env.sb.swaps_expected - swaps_before
           ));

  // SWAPS
  $display("%s: u_coef swaps %p", name, swap_clock);
  tb_check(swap_clock.size() == 2, $sformatf(
           "%s: %0d swaps of u_coef within %0d clocks of the abort, expected 2",
           name,
           swap_clock.size(),
           DRAIN_ROLLBACK_WATCH
           ));
  if (swap_clock.size() == 2)
    tb_check(
        swap_clock[1] > env.sb.drain_end &&
                 swap_clock[1] <= env.sb.drain_end + COMMIT_IDLE_CLOCKS + INGEST_LATENCY,
        $sformatf(
        "%s: the swap after the drain in clock %0d, the drain ends in clock %0d",
        name,
        swap_clock[1],
        env.sb.drain_end
        ));

  // STORE
  // Gain takes the clamped override, offset keeps its value and skew takes last-good, each
  // clamped to the bounds of the new commit.
  model = env.sb.model_store();
  good  = env.sb.last_good;
  ovr   = env.ovr_values();
  for (int m = 0; m < NUM_CHANNELS; m++) begin
    chan_param_t expected;
    expected.gain = ovr[m].gain;
    expected.offset = loaded[m].offset;
    expected.skew = good[m].skew;
    expected = ref_clamp_param(expected, env.sb.applied.bounds);
    tb_check(model[m] == expected, $sformatf(
             "%s: channel %0d model store %s, the rule gives %s",
             name,
             m,
             param_text(
                 model[m]
             ),
             param_text(
                 expected
             )
             ));
  end
  cal.check_store($sformatf("%s: store after the swap", name));

  // COUNTERS AND INTERRUPTS
  // The checkpoint holds the counter steps and the interrupt bits since the one before the abort
  // to the model's windows, and the bits of the collision must be among them.
  env.vif.wait_cycles(2 * GUARD_CLOCKS);
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(
      irq[IRQ_ABORT] && irq[IRQ_ROLLBACK] && irq[IRQ_COMMIT_DONE] && irq[IRQ_MODE_DONE], $sformatf(
      "%s: IRQ_STATUS 0x%03h, ABORT, ROLLBACK, COMMIT_DONE and MODE_DONE must be set", name, irq));
  env.cal_checkpoint($sformatf("%s: after the swap", name));
  env.apb.read(ADDR_STATUS, status);
  tb_check(!status[3] && int'(status[15:8]) == env.sb.swaps_expected % 256, $sformatf(
           "%s: STATUS 0x%08h, expected the epoch of %0d swaps and no commit pending",
           name,
           status,
           env.sb.swaps_expected
           ));
endtask
