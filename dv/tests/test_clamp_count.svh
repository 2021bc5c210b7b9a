// CNT_CLAMP ON A VALUE THAT IS BOTH SLEWED AND CLAMPED
// One channel needs 3 % more gain, SLEW_GAIN is 300 and GAIN_MAX is 450 above unity. The first
// update is held by the slew limit alone, and every later one by the slew limit and then the
// bound, the store already holding the bound from the second on. Each such value counts once.
// Calibration is then disabled with the gain stage in override and an override value above the
// bound, and that commit and a second one without any change each count one clamp.
localparam int CLAMP_SLEW = 300;
localparam int CLAMP_HEADROOM = 450;
localparam int CLAMP_UPDATES = 4;

task automatic test_clamp_count(tic_env env);
  tic_cal_steps cal = new(env);
  int channel = 5;
  int ovr_channel = 9;
  longint gain_max = longint'(GAIN_ONE) + CLAMP_HEADROOM;
  logic [31:0] count;
  logic [31:0] previous;
  logic [31:0] value;
  store_t live;

  tb_watchdog_cycles = 200000;
  cal.setup(12, 0.5, 0.0, 0.0, 0.0);
  env.drv.conv.set_channel(channel, 1.0 / 1.03 - 1.0, 0.0, 0.0);
  env.write_reg(ADDR_SLEW_GAIN, CLAMP_SLEW);
  env.write_reg(ADDR_GAIN_MAX, 32'(gain_max));
  env.release_core("core release with calibration");
  env.wait_swaps_seen(2000);
  env.read_counter(CNT_CLAMP, previous);

  // AUTOMATIC UPDATES
  for (int k = 1; k <= CLAMP_UPDATES; k++) begin
    string what = $sformatf("update %0d", k);
    cal_record_t record;
    longint present;
    longint expected_gain;
    cal.wait_updates(1);
    record = cal.last();
    present = longint'(record.store_before[channel].gain);
    expected_gain = present + CLAMP_SLEW;
    if (expected_gain > gain_max) expected_gain = gain_max;
    tb_check(longint'(record.update.cand[channel].gain) > present + CLAMP_SLEW && record.clamps == 1,
             $sformatf("%s: candidate %0d from %0d with %0d clamps in the model, stimulus is wrong",
                       what, int'(record.update.cand[channel].gain), present, record.clamps));
    tb_check(longint'(record.store_after[channel].gain) == expected_gain, $sformatf(
             "%s: the model stores gain %0d, slew and bound give %0d",
             what,
             int'(record.store_after[channel].gain),
             expected_gain
             ));
    env.apb.read(12'(ADDR_LIVE_GAIN + 4 * channel), value);
    tb_check(longint'(gain_t'(value)) == expected_gain, $sformatf(
             "%s: LIVE_GAIN[%0d] %0d, expected %0d", what, channel, int'(gain_t'(value)),
             expected_gain));
    env.read_counter(CNT_CLAMP, count);
    tb_check(count - previous == 1, $sformatf(
             "%s: CNT_CLAMP rose by %0d, expected 1 (%s)",
             what,
             count - previous,
             (present + CLAMP_SLEW > gain_max) ? "slew limit and bound on one value" : "slew limit"
             ));
    previous = count;
    cal.check_store(what);
  end

  // OVERRIDE LOADS
  env.set_ctrl(1'b0, MODE_16WAY);
  env.set_stages(STAGE_OVERRIDE, STAGE_AUTO, STAGE_AUTO);
  cal.read_live(live);
  for (int m = 0; m < NUM_CHANNELS; m++) if (m != ovr_channel)
    env.write_reg(ADDR_OVR_GAIN + 4 * m, 32'($signed(live[m].gain)));
  env.write_reg(ADDR_OVR_GAIN + 4 * ovr_channel, 32'(gain_max + 1000));
  for (int k = 1; k <= 2; k++) begin
    string what = $sformatf("override commit %0d", k);
    env.read_counter(CNT_CLAMP, previous);
    env.commit(what);
    env.wait_commit_done(what, 20000);
    env.wait_swaps_seen(4000);
    env.read_counter(CNT_CLAMP, count);
    tb_check(env.sb.last_commit_clamps == 1, $sformatf(
             "%s: the model clamps %0d values, stimulus is wrong", what, env.sb.last_commit_clamps));
    tb_check(count - previous == 1, $sformatf(
             "%s: CNT_CLAMP rose by %0d, expected 1 for OVR_GAIN[%0d] above the bound%s",
             what,
             count - previous,
             ovr_channel,
             (k == 2) ? ", which the store already held" : ""));
    env.apb.read_check(12'(ADDR_LIVE_GAIN + 4 * ovr_channel), 32'(gain_max), '1, {
                       what, ", LIVE_GAIN"});
    env.check_live(what);
  end
  cal.check_final("clamp count end");
endtask
