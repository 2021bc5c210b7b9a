// OVR_* AROUND THE COMMIT POINT OF A MODE CHANGE
// Every stage is in override while calibrating, and four commits alternate the mode at guard
// starts. Each has OVR_GAIN writes of three even channels placed on clocks around its commit
// point C. The store load of a mode change comes in the drain at C + 53 with the OVR_* values of
// that clock, so a write whose access clock is C + 52 or earlier is taken and a later one stays
// in the register file for the next commit. Each direction has a write in C + 52 and one in
// C + 53, on separate commits because writes are two clocks apart.
class tic_mode_ovr_case;
  mode_e mode;
  int offsets[3];  // access clocks of the writes, from C
endclass

task automatic test_commit_mode_ovr(tic_env env);
  tic_drain_steps steps = new(env, "commit_mode_ovr");
  tic_collide_steps collide = steps.collide;
  tic_mode_ovr_case cases[4];
  int channels[3] = '{2, 4, 6};

  tb_watchdog_cycles = 200000;
  foreach (cases[k]) cases[k] = new();
  cases[0].mode = MODE_8WAY;
  cases[0].offsets = '{-2, 0, DRAIN_LOAD_CLOCK - 1};
  cases[1].mode = MODE_16WAY;
  cases[1].offsets = '{1, DRAIN_LOAD_CLOCK, 100};
  cases[2].mode = MODE_8WAY;
  cases[2].offsets = '{40, DRAIN_LOAD_CLOCK, 140};
  cases[3].mode = MODE_16WAY;
  cases[3].offsets = '{-1, DRAIN_LOAD_CLOCK - 1, DRAIN_LOAD_CLOCK + 1};

  steps.start(MODE_16WAY);
  steps.cal.wait_updates(1);
  collide.write(ADDR_STAGE, {26'h0, STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE});
  collide.random_gains();
  collide.random_offsets();
  collide.apply("every stage in override");
  steps.settle();
  steps.cal.check_store("every stage in override");

  foreach (cases[k]) begin
    string what = $sformatf("commit %0d to %s", k, cases[k].mode.name());
    int unsigned point;
    gain_t previous_gain[3];
    gain_t written[3];
    store_t model;
    logic [31:0] value;
    bounds_t bounds = env.requested().bounds;

    steps.settle();
    for (int i = 0; i < 3; i++) previous_gain[i] = gain_t'(env.image[ADDR_OVR_GAIN+4*channels[i]]);
    steps.commit_mode(cases[k].mode, what, point);
    for (int i = 0; i < 3; i++) begin
      string label = $sformatf("%s, OVR_GAIN[%0d] at C %0d", what, channels[i],
                               cases[k].offsets[i]);
      do written[i] = env.random_param(bounds).gain; while (written[i] == previous_gain[i]);
      collide.write(ADDR_OVR_GAIN + 4 * channels[i], 32'($signed(written[i])),
                    point + cases[k].offsets[i], label);
    end
    steps.check_point(point, what);
    collide.after_point(point);
    env.wait_swaps_seen(4000);

    // MODEL AND STORE
    model = env.sb.model_store();
    for (int i = 0; i < 3; i++) begin
      int m = channels[i];
      bit taken = cases[k].offsets[i] < DRAIN_LOAD_CLOCK;
      gain_t expected = ref_clamp_gain(taken ? written[i] : previous_gain[i], env.sb.applied.bounds);
      string label = $sformatf("%s, OVR_GAIN[%0d] at C %0d", what, m, cases[k].offsets[i]);
      collide.expect_model(model[m].gain == expected, 1'b1, {label, ", model store"});
      env.apb.read(12'(ADDR_LIVE_GAIN + 4 * m), value);
      tb_check(gain_t'(value) == expected, $sformatf(
               "%s: LIVE_GAIN %0d, expected %0d (%s)",
               label,
               int'(gain_t'(value)),
               int'(expected),
               taken ? "written up to C + 52, taken" : "written from C + 53 on, not taken"
               ));
    end
    steps.cal.check_store(what);
    env.cal_checkpoint(what);
  end
  collide.check_all("override writes end");
endtask
