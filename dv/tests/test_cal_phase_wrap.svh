// phase words at the pins, kept until the batch that holds them has been scanned for wraps
class tic_cal_wrap_count;

  tic_env env;
  phases_t phase_at[int unsigned];
  int wraps[16];  // 0 to 14 inside a clock, 15 from channel 15 to the next clock's channel 0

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

  // counts the wraps in the accumulated clocks of a batch and drops the clocks before it
  function void scan(int unsigned first, int unsigned last);
    for (int unsigned c = first; c <= last; c++) begin
      if (!phase_at.exists(c)) continue;
      if (phase_at.exists(c - 1) && phase_at[c][0] < phase_at[c-1][NUM_CHANNELS-1]) wraps[15]++;
      for (int m = 0; m < NUM_CHANNELS - 1; m++) if (phase_at[c][m+1] < phase_at[c][m]) wraps[m]++;
    end
    foreach (phase_at[c]) if (c < last) phase_at.delete(c);
  endfunction

endclass

task automatic test_cal_phase_wrap(tic_env env);
  localparam int DEPTH = 12;
  localparam int UPDATES = 4;
  tic_cal_steps cal = new(env);
  tic_rng osc_rng = new(64'h0A5E_2049);
  tic_cal_wrap_count wrap_count = new(env);

  // 2049 LSB per sample moves the wrap by 32 LSB every two clocks, so every channel pair and
  // the step from channel 15 to the next clock's channel 0 see a wrap in each batch
  env.drv.conv.osc = new(osc_rng, 2049.0, 0.0, 1.5, real'($urandom_range(0, 65535)));
  cal.setup(DEPTH, 0.6, 0.01, 0.002, 0.05);
  fork
    wrap_count.run();
  join_none
  env.write_reg(ADDR_NOMINAL, {16'd2300, 16'd1800});
  env.release_core("core release with calibration");

  for (int k = 0; k < UPDATES; k++) begin
    string what = $sformatf("phase wrap update %0d", k);
    cal_record_t record;
    cal.wait_updates(1);
    record = cal.last();
    wrap_count.scan(record.accum_first, record.accum_last);
    tb_check(record.skew.ok && record.skew.slips == 0, $sformatf(
             "%s: model saw %0d slips, stimulus is wrong", what, record.skew.slips));
    tb_check(record.update.en[0][2], $sformatf("%s: model did not update skew", what));
    tb_check(cal_moved(record, 2), $sformatf("%s: no skew value moved", what));
    cal.check_store(what);
    cal.check_counter(CNT_SLIP, what);
    tb_check(env.sb.events[tic_scoreboard::EV_SLIP].size() == 0, $sformatf(
             "%s: model counted a slip", what));
  end

  foreach (wrap_count.wraps[m])
    tb_check(wrap_count.wraps[m] > 0, $sformatf(
             "no accumulated clock wrapped after channel %0d, stimulus is wrong", m));
  $display("phase wraps per position: %p", wrap_count.wraps);
  cal.check_final("phase wrap end");
endtask
