// Moves every phase word from one channel of one clock on by size, as a slipped oscillator
// would. Runs after the driver on each falling edge.
task automatic cal_phase_jump(tic_env env, int unsigned cycle, int first_channel, int size);
  forever begin
    env.vif.drive_point();
    #1ps;
    if (env.vif.cycle >= cycle)
      for (int m = 0; m < NUM_CHANNELS; m++)
      if (env.vif.cycle > cycle || m >= first_channel)
        env.vif.osc_phase[m*PHASE_W+:PHASE_W] += PHASE_W'(size);
  end
endtask

task automatic test_cal_slip(tic_env env);
  localparam int DEPTH = 12;
  localparam int JUMP = 6000;
  tic_cal_steps cal = new(env);
  int unsigned slip_cycle;
  cal_record_t record;
  store_t live;
  logic [31:0] irq;
  longint least, most;

  // errors small enough to pass CONV at once, so the loop reaches track early
  cal.setup(DEPTH, 0.6, 0.0005, 0.0, 0.0002);
  env.release_core("core release with calibration");
  for (int k = 0; k < 6 && env.sb.state() != CAL_TRACK; k++) cal.wait_updates(1);
  tb_check(env.sb.state() == CAL_TRACK, "model never reached track, stimulus is wrong");
  cal.check_state("before the slip");
  cal.check_store("before the slip");

  // SLIP IN THE NEXT BATCH
  slip_cycle = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + 2000;
  fork
    cal_phase_jump(env, slip_cycle, 7, JUMP);
  join_none
  cal.wait_updates(2);
  record = cal.last();
  tb_check(record.accum_first < slip_cycle && slip_cycle <= record.accum_last, $sformatf(
           "the slip in input cycle %0d is not in the batch from %0d to %0d",
           slip_cycle,
           record.accum_first,
           record.accum_last
           ));
  tb_check(record.skew.slips == 1 && !record.skew.ok, $sformatf(
           "model saw %0d slip clocks in the slip batch, stimulus is wrong", record.skew.slips));
  tb_check(record.update.rejected, "model did not reject the slip batch");
  tb_check(env.sb.state() == CAL_HOLD, "model did not go to hold");
  cal.read_live(live);
  foreach (live[m]) begin
    tb_check(live[m].skew == record.store_before[m].skew, $sformatf(
             "channel %0d skew moved from %0d to %0d in a batch with a slip",
             m,
             int'(record.store_before[m].skew),
             int'(live[m].skew)
             ));
  end
  cal.compare_store(live, "slip batch");
  cal.check_state("after the slip batch");
  cal.check_counter(CNT_SLIP, "after the slip batch");
  cal.check_counter(CNT_REJECT, "after the slip batch");
  env.sb.event_total(tic_scoreboard::EV_SLIP, env.vif.cycle, least, most);
  tb_check(least == 1 && most == 1, $sformatf(
           "model counted %s slips in the run, stimulus is wrong", range_text(least, most)));
  env.sb.event_total(tic_scoreboard::EV_REJECT, env.vif.cycle, least, most);
  tb_check(least == 1 && most == 1, $sformatf(
           "model counted %s rejected batches in the run, expected 1", range_text(least, most)));
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(irq[IRQ_SLIP] && irq[IRQ_HOLD], $sformatf(
           "after the slip batch: IRQ_STATUS 0x%03h, expected SLIP and HOLD set", irq));

  // NEXT CLEAN BATCH RETURNS TO TRACK
  cal.wait_updates(1);
  record = cal.last();
  tb_check(record.skew.ok && env.sb.state() == CAL_TRACK, "model did not return to track");
  cal.check_state("after the clean batch");
  cal.check_store("after the clean batch");
  cal.check_final("slip end");
endtask
