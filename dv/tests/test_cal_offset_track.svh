// A weak tone at fs/16 in track passes the tone test, shows as a spread of the channel means
// and is rejected by the offset track limit instead of being learned as channel offsets.
task automatic test_cal_offset_track(tic_env env);
  localparam int DEPTH = 12;
  localparam real WEAK = 0.005;
  tic_cal_steps cal = new(env);
  tic_src_tone main_tone;
  tic_src_tone weak_tone;
  tic_src_sum both;
  cal_record_t record;
  store_t live;
  int updates;
  int unsigned guard;

  tb_watchdog_cycles = 140000;
  cal.setup(DEPTH, 0.6, 0.002, 0.0005, 0.001);
  // a whole number of cycles per channel and batch, so each channel's mean is zero
  main_tone = new(0.6, tic_src_tone::coherent_freq(4951, 16 << DEPTH), 0.3);
  weak_tone = new(WEAK, 1.0 / 16.0, 0.7);
  both = new();
  both.add(main_tone);
  both.add(weak_tone);
  env.drv.set_source(main_tone);
  env.write_reg(ADDR_QUAL_TONE, 32'h0000_0401);  // F = 1, S = 4
  env.write_reg(ADDR_QUAL_SPREAD, 32'h4000_0000);  // OFFSET_TRACK 64, 4 LSB
  env.release_core("core release with the offset track limit");
  for (updates = 0; updates < 8 && env.sb.state() != CAL_TRACK; updates++) cal.wait_updates(1);
  tb_check(env.sb.state() == CAL_TRACK, "model never reached track, stimulus is wrong");
  cal.wait_updates(1);
  record = cal.last();
  tb_check(record.qual_rejected == 3'b000, $sformatf(
           "model rejects %b before the weak tone, stimulus is wrong", record.qual_rejected));

  // WEAK TONE AT FS/16
  // from a guard start on, so the first batch with the tone is whole and starts in track
  cal.wait_guard(guard);
  env.drv.set_source(both);
  cal.wait_updates(2);
  record = cal.last();
  tb_check(record.qual_rejected == 3'b010, $sformatf(
           "model rejects %b in the first whole batch with the tone, expected the offset part",
           record.qual_rejected
           ));
  tb_check(record.store_after != record.store_before, "model changed nothing, stimulus is weak");
  cal.read_live(live);
  cal.compare_store(live, "batch with the weak tone");
  foreach (live[m])
    tb_check(live[m].offset == record.store_before[m].offset, $sformatf(
             "channel %0d learned the tone as offset %0d from %0d",
             m,
             int'(live[m].offset),
             int'(record.store_before[m].offset)
             ));
  tb_check(env.sb.state() == CAL_HOLD, "model did not enter hold");
  cal.check_state("weak tone");
  cal.check_final("weak tone");

  // TONE GONE
  env.drv.set_source(main_tone);
  for (updates = 0; updates < 6 && env.sb.state() != CAL_TRACK; updates++) cal.wait_updates(1);
  tb_check(env.sb.state() == CAL_TRACK, "model did not return to track");
  cal.check_store("after the tone");
  cal.check_final("offset track end");
endtask
