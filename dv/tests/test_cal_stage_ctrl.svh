task automatic test_cal_stage_ctrl(tic_env env);
  localparam int DEPTH = 12;
  stage_ctrl_e plan[7][3] = '{
      '{STAGE_BYPASS, STAGE_AUTO, STAGE_AUTO},
      '{STAGE_AUTO, STAGE_FREEZE, STAGE_AUTO},
      '{STAGE_AUTO, STAGE_AUTO, STAGE_OVERRIDE},
      '{STAGE_FREEZE, STAGE_OVERRIDE, STAGE_BYPASS},
      '{STAGE_OVERRIDE, STAGE_BYPASS, STAGE_FREEZE},
      '{STAGE_BYPASS, STAGE_BYPASS, STAGE_BYPASS},
      '{STAGE_AUTO, STAGE_AUTO, STAGE_AUTO}
  };
  tic_cal_steps cal = new(env);
  logic [31:0] irq;

  cal.setup(DEPTH, 0.6, 0.02, 0.004, 0.06);
  // noise and jitter keep every automatic parameter moving after the skew has settled
  env.drv.conv.noise_rms = 0.5;
  env.drv.conv.osc.jitter_rms = 2.0;
  env.release_core("core release with calibration");
  cal.wait_updates(1);
  cal.check_store("all automatic");

  foreach (plan[i]) begin
    string what = $sformatf(
        "stages %s %s %s", plan[i][0].name(), plan[i][1].name(), plan[i][2].name()
    );
    store_t held;
    store_t live;
    env.wait_quiet(400);
    env.set_stages(plan[i][0], plan[i][1], plan[i][2]);
    randomize_ovr(env, 16);
    tb_check(env.sb.requests.size() == 0, $sformatf(
             "%s: an earlier commit has not reached a guard", what));
    env.commit(what);

    // the commit point loads the store, then the update of the batch before it
    cal.wait_updates(1);
    tb_check(cal.last().host, $sformatf("%s: model did not merge the commit", what));
    env.apb.read(ADDR_IRQ_STATUS, irq);
    tb_check(irq[IRQ_COMMIT_DONE], $sformatf("%s: COMMIT_DONE clear after the commit", what));
    env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_COMMIT_DONE);
    cal.read_live(held);
    cal.compare_store(held, {what, " commit"});

    // NO DRIFT WHILE NOT AUTOMATIC
    for (int k = 0; k < 1 + int'(i == 6); k++) begin
      cal.wait_updates(1);
      cal.read_live(live);
      cal.compare_store(live, $sformatf("%s update %0d", what, k));
      foreach (live[m]) begin
        if (plan[i][0] != STAGE_AUTO)
          tb_check(live[m].gain == held[m].gain, $sformatf(
                   "%s: channel %0d gain drifted from %0d to %0d",
                   what,
                   m,
                   int'(held[m].gain),
                   int'(live[m].gain)
                   ));
        if (plan[i][1] != STAGE_AUTO)
          tb_check(live[m].offset == held[m].offset, $sformatf(
                   "%s: channel %0d offset drifted from %0d to %0d",
                   what,
                   m,
                   int'(held[m].offset),
                   int'(live[m].offset)
                   ));
        if (plan[i][2] != STAGE_AUTO)
          tb_check(live[m].skew == held[m].skew, $sformatf(
                   "%s: channel %0d skew drifted from %0d to %0d",
                   what,
                   m,
                   int'(held[m].skew),
                   int'(live[m].skew)
                   ));
      end
      env.apb.read(ADDR_IRQ_STATUS, irq);
      tb_check(!irq[IRQ_COMMIT_DONE], $sformatf(
               "%s update %0d: COMMIT_DONE set by a swap without a commit", what, k));
      for (int p = 0; p < 3; p++)
      if (plan[i][p] == STAGE_AUTO)
        tb_check(cal_moved(cal.last(), p), $sformatf(
                 "%s: automatic parameter %0d did not move, stimulus is wrong", what, p));
    end

    // EVERY STAGE BYPASSED PASSES THE CONVERTED INPUT
    if (i == 5) begin
      int unsigned now = env.vif.cycle;
      int checked = 0;
      for (int unsigned t = now - 250; t < now; t++) begin
        if (!env.mon.tvalid_at[t]) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          logic [15:0] expected = 16'((int'(env.mon.code_at[t-LATENCY][lane*12+:12]) - 2048) * 16);
          tb_check(env.mon.tdata_at[t][lane*16+:16] === expected, $sformatf(
                   "%s: output cycle %0d lane %0d = 0x%04h, expected 0x%04h",
                   what,
                   t,
                   lane,
                   env.mon.tdata_at[t][lane*16+:16],
                   expected
                   ));
        end
        checked++;
      end
      tb_check(checked == 250, $sformatf("%s: %0d beats of 250 were valid", what, checked));
    end
  end
  cal.check_final("stage control end");
endtask
