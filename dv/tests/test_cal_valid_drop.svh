task automatic test_cal_valid_drop(tic_env env);
  localparam int DEPTH = 12;
  tic_cal_steps cal = new(env);
  int unsigned drop_at[3];

  // small gain and offset errors, so the loop tracks before the drops
  cal.setup(DEPTH, 0.6, 0.002, 0.0005, 0.05);
  env.release_core("core release with calibration");
  for (int k = 0; k < 8 && env.sb.state() != CAL_TRACK; k++) cal.wait_updates(1);
  tb_check(env.sb.state() == CAL_TRACK, "model never reached track, stimulus is wrong");
  cal.check_state("before the drops");
  cal.check_store("before the drops");

  // one clock low in the middle, in the last guard clock and in the last accumulated clock
  drop_at = '{GUARD_CLOCKS + 1500, GUARD_CLOCKS - 1, GUARD_CLOCKS + (1 << DEPTH) - 1};

  // With qualification connected invalid input aborts the batch, so the drop must count no
  // slip, abort once and let the loop return to track.
  if (tic_scoreboard::qual_connected) begin
    foreach (drop_at[i]) begin
      string what = $sformatf("valid drop at batch offset %0d", drop_at[i]);
      int unsigned aborts = env.sb.aborts_seen;
      int unsigned at = env.sb.next_guard(env.vif.cycle) + drop_at[i];
      env.drv.drop_valid(at, 1);
      while (env.sb.aborts_seen == aborts && env.vif.cycle < at + 2 * GUARD_CLOCKS)
      env.vif.wait_cycles(1);
      tb_check(env.sb.aborts_seen == aborts + 1, $sformatf("%s: model took no abort", what));
      for (int k = 0; k < 4 && (env.sb.state() != CAL_TRACK || env.sb.held); k++)
      cal.wait_updates(1);
      tb_check(env.sb.state() == CAL_TRACK, $sformatf("%s: model did not return to track", what));
      cal.check_store(what);
      cal.check_counter(CNT_SLIP, what);
      cal.check_counter(CNT_ABORT_INVALID, what);
      tb_check(env.sb.events[tic_scoreboard::EV_SLIP].size() == 0, $sformatf(
               "%s: model counted a slip", what));
      cal.check_state(what);
    end
    cal.check_final("valid drop end");
    return;
  end

  foreach (drop_at[i]) begin
    string what = $sformatf("valid drop at batch offset %0d", drop_at[i]);
    cal_record_t record;
    int unsigned at = env.sb.next_guard(env.vif.cycle) + drop_at[i];
    env.drv.drop_valid(at, 1);
    cal.wait_updates(2);
    record = cal.last();
    tb_check(record.accum_first <= at + 1 && at <= record.accum_last, $sformatf(
             "%s: drop in input cycle %0d is not next to the batch from %0d to %0d",
             what,
             at,
             record.accum_first,
             record.accum_last
             ));
    tb_check(record.skew.skipped > 0, $sformatf("%s: model skipped nothing", what));
    tb_check(record.skew.ok && record.skew.slips == 0, $sformatf(
             "%s: model counted %0d slips", what, record.skew.slips));
    tb_check(record.update.en[0] == 3'b111, $sformatf(
             "%s: model update enables %b", what, record.update.en[0]));
    cal.check_store(what);
    cal.check_counter(CNT_SLIP, what);
    tb_check(env.sb.events[tic_scoreboard::EV_SLIP].size() == 0, $sformatf(
             "%s: model counted a slip", what));
    cal.check_counter(CNT_BATCH, what);
    tb_check(env.sb.state() == CAL_TRACK, $sformatf("%s: model left track", what));
    cal.check_state(what);
  end
  cal.check_final("valid drop end");
endtask
