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
  int unsigned aborts;
  int updates;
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
  env.sb.event_total(tic_scoreboard::EV_REJECT, env.vif.cycle, least, most);
  tb_check(most == 0, "model rejected a batch before the slip, stimulus is wrong");

  // SLIP IN THE NEXT BATCH
  // The batch in progress still gives its update at the next guard, the slipped one none.
  slip_cycle = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + 2000;
  updates = env.sb.update_log.size() + 1;
  aborts = env.sb.aborts_seen;
  fork
    cal_phase_jump(env, slip_cycle, 7, JUMP);
  join_none
  while (env.sb.aborts_seen == aborts && env.sb.model_cycle < slip_cycle + 2 * GUARD_CLOCKS)
    env.vif.wait_cycles(1);
  tb_check(env.sb.aborts_seen == aborts + 1, $sformatf(
           "model took %0d aborts after the slip in input cycle %0d, expected 1",
           env.sb.aborts_seen - aborts,
           slip_cycle
           ));
  tb_check(env.sb.update_log.size() == updates, $sformatf(
           "model applied %0d updates by the abort, expected %0d", env.sb.update_log.size(), updates
           ));
  record = cal.last();
  tb_check(record.accum_last < slip_cycle, $sformatf(
           "the batch before the slip ends in input cycle %0d, after the slip in %0d",
           record.accum_last,
           slip_cycle
           ));
  tb_check(env.sb.state() == CAL_HOLD, $sformatf(
           "model in %s after the slip abort", env.sb.state().name()));
  cal.read_live(live);
  foreach (live[m]) begin
    tb_check(live[m].skew == record.store_after[m].skew, $sformatf(
             "channel %0d skew moved from %0d to %0d after an aborted batch",
             m,
             int'(record.store_after[m].skew),
             int'(live[m].skew)
             ));
  end
  cal.compare_store(live, "slip abort");
  cal.check_state("after the slip abort");
  cal.check_counter(CNT_SLIP, "after the slip abort");
  cal.check_counter(CNT_REJECT, "after the slip abort");
  cal.check_counter(CNT_ABORT_SLIP, "after the slip abort");
  env.sb.event_total(tic_scoreboard::EV_SLIP, env.vif.cycle, least, most);
  tb_check(least == 1 && most == 1, $sformatf(
           "model counted %s slips in the run, stimulus is wrong", range_text(least, most)));
  env.sb.event_total(tic_scoreboard::EV_ABORT_SLIP, env.vif.cycle, least, most);
  tb_check(least == 1 && most == 1, $sformatf(
           "model counted %s slip aborts in the run, expected 1", range_text(least, most)));
  env.sb.event_total(tic_scoreboard::EV_REJECT, env.vif.cycle, least, most);
  tb_check(most == 0, $sformatf(
           "model counted %s rejected batches in the run, expected none", range_text(least, most)));
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(irq[IRQ_SLIP] && irq[IRQ_HOLD] && irq[IRQ_ABORT], $sformatf(
           "after the slip abort: IRQ_STATUS 0x%03h, expected SLIP, HOLD and ABORT set", irq));

  // NEXT CLEAN BATCH RETURNS TO TRACK
  cal.wait_updates(1);
  record = cal.last();
  tb_check(record.accum_first > slip_cycle, $sformatf(
           "the first update after the abort is of the batch from input cycle %0d, before the slip",
           record.accum_first
           ));
  tb_check(record.skew.ok && env.sb.state() == CAL_TRACK, "model did not return to track");
  cal.check_state("after the clean batch");
  cal.check_store("after the clean batch");
  cal.check_final("slip end");
endtask
