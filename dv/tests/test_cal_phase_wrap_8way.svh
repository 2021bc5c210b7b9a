// Phase words at the pins, scanned for wraps between consecutive active channels of 8-way mode.
// Position j < 7 is a wrap from channel 2j to channel 2j + 2 in one clock, position 7 one from
// channel 14 to the next clock's channel 0.
class tic_cal_wrap_count_8way;

  tic_env env;
  phases_t phase_at[int unsigned];
  int wraps[NUM_CHANNELS/2];

  function new(tic_env env);
    this.env = env;
    foreach (wraps[i]) wraps[i] = 0;
  endfunction

  task automatic run();
    forever begin
      env.vif.drive_point();
      env.vif.sample_point();
      phase_at[env.vif.cycle] = env.vif.osc_phase;
    end
  endtask

  function void scan(int unsigned first, int unsigned last);
    for (int unsigned c = first; c <= last; c++) begin
      if (!phase_at.exists(c)) continue;
      if (phase_at.exists(c - 1) && phase_at[c][0] < phase_at[c-1][NUM_CHANNELS-2]) wraps[7]++;
      for (int j = 0; j < NUM_CHANNELS / 2 - 1; j++)
        if (phase_at[c][2*j+2] < phase_at[c][2*j]) wraps[j]++;
    end
    foreach (phase_at[c]) if (c < last) phase_at.delete(c);
  endfunction

endclass

task automatic test_cal_phase_wrap_8way(tic_env env);
  localparam int DEPTH = 12;
  localparam int UPDATES = 4;
  tic_cal_steps cal = new(env);
  tic_rng osc_rng = new(64'h0A5E_2049_0008);
  tic_cal_wrap_count_8way wrap_count = new(env);

  // With 2049 LSB per 16-way sample the wrap moves by 32 LSB every two clocks, so it crosses
  // every gap between even channels in each batch. The odd channels sample far from their
  // place and carry random codes, which the 8-way loop must ignore.
  env.drv.conv.osc = new(osc_rng, 2049.0, 0.0, 1.5, real'($urandom_range(0, 65535)));
  cal.setup(DEPTH, 0.6, 0.01, 0.002, 0.05);
  for (int m = 1; m < NUM_CHANNELS; m += 2)
    env.drv.conv.channel[m].skew = (m % 4 == 1) ? 0.4 : -0.4;
  env.drv.scramble_odd = 1'b1;
  fork
    wrap_count.run();
  join_none
  env.set_ctrl(1'b1, MODE_8WAY);
  env.write_reg(ADDR_NOMINAL, {16'd2300, 16'd1800});
  env.release_core("core release with 8-way calibration");

  for (int k = 0; k < UPDATES; k++) begin
    string what = $sformatf("8-way phase wrap update %0d", k);
    cal_record_t record;
    cal.wait_updates(1);
    record = cal.last();
    wrap_count.scan(record.accum_first, record.accum_last);
    tb_check(record.skew.mode == MODE_8WAY, $sformatf("%s: model batch not in 8-way mode", what));
    tb_check(record.skew.ok && record.skew.slips == 0, $sformatf(
             "%s: model saw %0d slips, stimulus is wrong", what, record.skew.slips));
    tb_check(record.update.en[0][2], $sformatf("%s: model did not update skew", what));
    tb_check(cal_moved(record, 2), $sformatf("%s: no skew value moved", what));
    cal.check_store(what);
    cal.check_counter(CNT_SLIP, what);
    tb_check(env.sb.events[tic_scoreboard::EV_SLIP].size() == 0, $sformatf(
             "%s: model counted a slip", what));
  end

  foreach (wrap_count.wraps[j])
    tb_check(wrap_count.wraps[j] > 0, $sformatf(
             "no accumulated clock wrapped after active channel %0d, stimulus is wrong", 2 * j));
  $display("8-way phase wraps per position: %p", wrap_count.wraps);
  cal.check_final("8-way phase wrap end");
endtask
