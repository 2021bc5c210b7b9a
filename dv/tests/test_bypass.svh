task automatic test_bypass(tic_env env);
  stage_ctrl_e plan[5][3] = '{
      '{STAGE_BYPASS, STAGE_OVERRIDE, STAGE_OVERRIDE},
      '{STAGE_OVERRIDE, STAGE_BYPASS, STAGE_OVERRIDE},
      '{STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_BYPASS},
      '{STAGE_BYPASS, STAGE_BYPASS, STAGE_BYPASS},
      '{STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE}
  };
  use_tone(env, 0.8, 517);
  host_setup(env);
  foreach (plan[i]) begin
    string what = $sformatf("stages %0d %0d %0d", plan[i][0], plan[i][1], plan[i][2]);
    env.set_stages(plan[i][0], plan[i][1], plan[i][2]);
    randomize_ovr(env, 8);
    env.commit(what);
    env.wait_commit_done(what, 1000);
    env.wait_swaps_seen(1000);
    env.vif.wait_cycles(300);

    // with every stage bypassed the output is the converted input itself
    if (i == 3) begin
      int unsigned now = env.vif.cycle;
      int checked = 0;
      for (int unsigned t = now - 250; t < now; t++) begin
        if (!env.mon.tvalid_at[t]) continue;
        for (int lane = 0; lane < 16; lane++) begin
          logic [15:0] expected = 16'((int'(env.mon.code_at[t-LATENCY][lane*12+:12]) - 2048) * 16);
          tb_check(env.mon.tdata_at[t][lane*16+:16] === expected, $sformatf(
                   "bypass: cycle %0d lane %0d = 0x%04h, expected 0x%04h",
                   t,
                   lane,
                   env.mon.tdata_at[t][lane*16+:16],
                   expected
                   ));
        end
        tb_check(env.mon.tuser_at[t][15:0] == 16'h0, "bypass: qualified without override");
        checked++;
      end
      tb_check(checked == 250, $sformatf("bypass: %0d beats of 250 were valid", checked));
    end
  end
endtask
