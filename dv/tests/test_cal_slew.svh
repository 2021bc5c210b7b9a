task automatic test_cal_slew(tic_env env);
  localparam int DEPTH = 12;
  localparam int SLEW = 300;
  localparam int UPDATES = 16;
  localparam real NEEDED = 1.03;
  tic_cal_steps cal = new(env);
  int channel = $urandom_range(0, 15);
  int slewed = 0;
  gain_t gains[$];
  store_t live;
  real others = 0.0;
  real ratio;

  // only one channel is off, its gain has to rise by 3 %
  cal.setup(DEPTH, 0.5, 0.0, 0.0, 0.0);
  env.drv.conv.set_channel(channel, 1.0 / NEEDED - 1.0, 0.0, 0.0);
  env.write_reg(ADDR_SLEW_GAIN, SLEW);
  env.release_core("core release with calibration");

  for (int k = 0; k < UPDATES; k++) begin
    string  what = $sformatf("slew update %0d", k);
    longint previous = (k == 0) ? longint'(GAIN_ONE) : longint'(gains[$]);
    longint step;
    cal.wait_updates(1);
    cal.read_live(live);
    cal.compare_store(live, what);
    step = longint'(live[channel].gain) - previous;
    tb_check(step >= 0 && step <= SLEW, $sformatf(
             "%s: channel %0d gain moved by %0d, expected 0 to %0d", what, channel, step, SLEW));
    if (step == SLEW) slewed++;
    gains.push_back(live[channel].gain);
  end

  // APPROACH FROM BELOW WITHOUT OVERSHOOT
  tb_check(slewed >= 3, $sformatf("slew limit held only %0d updates, stimulus is wrong", slewed));
  foreach (gains[k])
    tb_check(longint'(gains[k]) <= longint'(gains[$]) + 2, $sformatf(
             "update %0d: channel %0d gain %0d overshoots the settled %0d",
             k,
             channel,
             gains[k],
             gains[$]
             ));
  foreach (live[m]) if (m != channel) others += real'(live[m].gain) / 15.0;
  ratio = real'(gains[$]) / others;
  tb_check(
      ratio > NEEDED - 0.001 && ratio < NEEDED + 0.001, $sformatf(
      "channel %0d settled at %.5f of the other channels, expected %.3f", channel, ratio, NEEDED));
  $display("channel %0d gains %p, settled ratio %.5f", channel, gains, ratio);
  cal.check_final("slew end");
endtask
