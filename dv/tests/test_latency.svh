// Finds the input clock of recent output beats by their marker codes and checks the distance.
task automatic measure_latency(tic_env env, string what, bit eight_way);
  int unsigned now = env.vif.cycle;
  int found = 0;
  for (int unsigned t = now - 120; t < now - 20; t++) begin
    int match = -1;
    if (!env.mon.tvalid_at[t]) continue;
    for (int unsigned c = t - 100; c < t - 1; c++) begin
      bit same = 1'b1;
      for (int lane = 0; lane < 16; lane++) begin
        int channel = eight_way ? 2 * (lane % 8) : lane;
        int unsigned at = (eight_way && lane < 8) ? c - 1 : c;
        logic [15:0] x = 16'((int'(env.mon.code_at[at][channel*12+:12]) - 2048) * 16);
        if (env.mon.tdata_at[t][lane*16+:16] !== x) same = 1'b0;
      end
      if (same) begin
        tb_check(match < 0, $sformatf("%s: marker of cycle %0d found twice", what, t));
        match = int'(c);
      end
    end
    if (match < 0) tb_fail($sformatf("%s: output beat of cycle %0d matches no input", what, t));
    else
      tb_check(t - match == LATENCY, $sformatf(
               "%s: latency %0d clocks, expected %0d", what, t - match, LATENCY));
    found++;
  end
  tb_check(found >= (eight_way ? 40 : 80), $sformatf("%s: only %0d beats measured", what, found));
  $display("%s: latency measured on %0d beats", what, found);
endtask

task automatic test_latency(tic_env env);
  localparam int SPEC_LATENCY = 53;  // doc/interface.rst, Latency
  tb_check(LATENCY == SPEC_LATENCY, $sformatf(
           "tic_pkg LATENCY is %0d, the interface specification gives %0d", LATENCY, SPEC_LATENCY));
  env.drv.kind = tic_adc_driver::SRC_MARKER;
  env.start();
  env.set_ctrl(1'b0, MODE_16WAY);
  env.set_stages(STAGE_BYPASS, STAGE_BYPASS, STAGE_BYPASS);
  env.release_core();
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(150);
  measure_latency(env, "16-way", 1'b0);

  env.core_reset_pulse(6);
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(150);
  measure_latency(env, "16-way after core reset", 1'b0);

  env.apb_reset_pulse(6);
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(150);
  measure_latency(env, "16-way after register reset", 1'b0);

  // back to host control, then 8-way
  env.set_ctrl(1'b0, MODE_16WAY);
  env.set_stages(STAGE_BYPASS, STAGE_BYPASS, STAGE_BYPASS);
  env.core_reset_pulse(6);
  env.wait_swaps_seen(1000);
  env.set_ctrl(1'b0, MODE_8WAY);
  env.commit("8-way");
  env.wait_commit_done("8-way", 1000);
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(150);
  measure_latency(env, "8-way", 1'b1);

  env.core_reset_pulse(6);
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(150);
  measure_latency(env, "8-way after core reset", 1'b1);
endtask
