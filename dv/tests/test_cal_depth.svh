// full-scale square wave that flips sign every clock, the largest highpass power per channel
class tic_cal_src_square extends tic_source;

  real amplitude;

  function new(real amplitude);
    this.amplitude = amplitude;
  endfunction

  virtual function real value(real t);
    longint clock = longint'($floor(t / real'(NUM_CHANNELS)));
    return (clock % 2 == 0) ? amplitude : -amplitude;
  endfunction

endclass

task automatic test_cal_depth(tic_env env);
  localparam int DEPTH_SHORT = 12;
  localparam int DEPTH_LONG = 18;
  localparam longint SUM_LIMIT = longint'(1) <<< 48;
  tic_cal_steps cal = new(env);
  tic_cal_src_square square = new(0.97);
  int stuck = $urandom_range(0, 15);
  int unsigned guard;
  cal_record_t record;

  // one 2^18 batch alone is 262,400 clocks
  if (tb_watchdog_cycles < 300000) tb_watchdog_cycles = 300000;
  cal.setup(DEPTH_SHORT, 0.5, 0.01, 0.002, 0.05);
  env.drv.set_source(square);
  // the stuck channel starts with a low gain and a high offset, so its store ends up above one
  // and below zero and the stuck code stays at -32768 after correction
  env.drv.conv.set_channel(stuck, -0.01, 0.002, 0.02);
  env.release_core("core release with calibration");

  // DEPTH 2^12
  for (int k = 0; k < 2; k++) begin
    cal.wait_updates(1);
    cal.check_store($sformatf("depth 2^12 update %0d", k));
  end

  // DEPTH 2^18 WITH ONE CHANNEL STUCK AT CODE 0
  cal.wait_offset(GUARD_CLOCKS + 1000);
  env.write_reg(ADDR_BATCH, DEPTH_LONG);
  cal.wait_guard(guard);
  env.drv.conv.set_channel(stuck, -1.0, -1.0, 0.0);
  cal.wait_model(guard);
  cal.wait_updates(0);
  tb_check(env.sb.guard_at == guard && env.sb.batch_period == GUARD_CLOCKS + (1 << DEPTH_LONG),
           $sformatf(
           "model batch from input cycle %0d with period %0d, expected 2^18 from %0d",
           env.sb.guard_at,
           env.sb.batch_period,
           guard
           ));
  cal.check_store("update of the last 2^12 batch");
  cal.wait_updates(1, GUARD_CLOCKS + 1000);
  record = cal.last();
  tb_check(record.cfg.depth_log2 == DEPTH_LONG, "model update is not from the 2^18 batch");
  tb_check(record.stats.broadband[stuck] >= SUM_LIMIT, $sformatf(
           "stuck channel %0d broadband sum %0d does not reach 2^48, stimulus is wrong",
           stuck,
           record.stats.broadband[stuck]
           ));
  for (int m = 0; m < NUM_CHANNELS; m++)
    if (m != stuck)
      tb_check(record.stats.highpass[m] * 4 >= SUM_LIMIT, $sformatf(
               "channel %0d squared difference sum %0d stays below 2^48, stimulus is wrong",
               m,
               record.stats.highpass[m] * 4
               ));
  $display("depth 2^18: stuck channel %0d broadband %0d, highpass of channel %0d %0d", stuck,
           record.stats.broadband[stuck], (stuck + 1) % 16, record.stats.highpass[(stuck+1)%16]);
  cal.check_store("update of the 2^18 batch");
  cal.check_final("depth end");
endtask
