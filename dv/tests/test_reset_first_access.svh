// CAPTURE AND CORE ACCESSES AT THE END OF EACH RESET
// With the pin driven high in clock r, the first clock after a reset is r + 3. Each probe gets a
// reset of its own. After the core reset a CAP_DATA read set up in r + 2 is refused without wait
// states and one set up in r + 3 is served with five. After the register file reset LIVE_*,
// CAP_STATUS and CAP_DATA set up in r + 3 read the store and the capture unit as they were before
// it, since the core kept running. A COMMIT.CAPTURE set up in r + 3 of a core reset starts a
// capture in its access clock t = r + 4. Input clocks in the reset give no beat slot, so raw word
// 0 is the beat of input clock r + 3, taken in t + 2.
localparam int FIRST_ACCESS_SYNC = 3;  // pin to domain, both edges
localparam int FIRST_ACCESS_CORE_LOW = 6;
localparam int FIRST_ACCESS_APB_LOW = 6;

class tic_first_access_steps extends tic_capture_steps;

  int unsigned release_clock;

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  task automatic core_pulse(string what);
    env.vif.drive_point();
    env.vif.rst_n = 1'b0;
    env.sb.core_reset(env.vif.cycle);
    env.vif.wait_cycles(FIRST_ACCESS_CORE_LOW - 1);
    env.release_core(what);
    release_clock = env.vif.cycle;
  endtask

  task automatic apb_pulse();
    env.apb_reset_pulse(FIRST_ACCESS_APB_LOW);
    release_clock = env.vif.cycle;
  endtask

  task automatic select(cap_ram_e ram, int word, int slice);
    cap_sel_t sel;
    sel.ram   = ram;
    sel.word  = CAP_ADDR_W'(word);
    sel.slice = CAP_SLICE_IDX_W'(slice);
    env.apb.write(ADDR_CAP_ADDR, 32'(sel));
  endtask

  // one transfer set up in release clock + offset, with its number of wait states
  task automatic access_at(int offset, bit write, logic [11:0] addr, logic [31:0] wdata,
                           output logic [31:0] data, output bit err, output int waits);
    int unsigned p = release_clock + offset;
    tb_check(env.vif.cycle + 1 <= p, $sformatf(
             "%s: too late for a transfer set up in release clock + %0d", name, offset));
    while (env.vif.cycle + 1 < p) env.vif.wait_cycles(1);
    env.apb.transfer(write, addr, wdata, write ? 4'hF : 4'h0, data, err);
    waits = int'(env.apb.last_end_cycle) - int'(p) - 1;
  endtask

  // CAP_DATA set up in release clock + offset, refused without wait states or served with five
  task automatic cap_data_probe(int offset, bit refused, cap_ram_e ram, bit check_data,
                                logic [31:0] expected, string what);
    logic [31:0] data;
    bit err;
    int waits;
    access_at(offset, 1'b0, ADDR_CAP_DATA, 32'h0, data, err, waits);
    tb_check(err == refused && waits == (refused ? 0 : CAP_FAST_WAITS), $sformatf(
             "%s: %s, CAP_DATA of RAM %0d set up in release clock + %0d, pslverr %0d after %0d wait states, expected %0d after %0d",
             name,
             what,
             ram,
             offset,
             err,
             waits,
             refused,
             refused ? 0 : CAP_FAST_WAITS
             ));
    if (!refused && check_data)
      tb_check(data == expected, $sformatf(
               "%s: %s, CAP_DATA reads 0x%08h, expected 0x%08h", name, what, data, expected));
  endtask

  // A capture from trigger clock t right after a core release. Raw word a is the beat of input
  // clock first_data + a, taken in w_0 + a.
  task automatic check_release_capture(int unsigned t, string what);
    int unsigned first_data = release_clock + FIRST_ACCESS_SYNC;
    int unsigned first_word = (t > first_data + CAP_RAW_AHEAD) ? t : first_data + CAP_RAW_AHEAD;
    int unsigned last_busy;
    int unsigned first_done;
    cap_expect_t cap;
    int words[$] = '{0, 1, 2, 3, 4, $urandom_range(5, 254), 255};
    cap_word_t word0;
    expect_status(1'b1, 1'b0, 1'b0, 3'b001, {what, ", in clock t + 1"});
    poll_end(t, MODE_16WAY, last_busy, first_done);
    while (env.vif.cycle <= first_word + CAP_TAP_DELAY + CAP_WORDS + 2) env.vif.wait_cycles(1);
    snapshot(t - LATENCY - 4, first_word + CAP_TAP_DELAY + CAP_WORDS);
    cap.trigger = t;
    cap.first = first_word;
    cap.last = first_word + CAP_TAP_DELAY + CAP_WORDS - 1;
    for (int a = 0; a < CAP_WORDS; a++) begin
      int unsigned input_clock = first_word + a - CAP_RAW_AHEAD;
      int unsigned out = first_word + CAP_TAP_DELAY + a;
      cap.raw[a] = raw_beat(input_clock, MODE_16WAY);
      cap.corrected[a] = (tvalid_at.exists(out) && tvalid_at[out]) ? tdata_at[out] : 'x;
    end
    check_end(cap, last_busy, first_done, 1'b0, what);
    expect_status(1'b0, 1'b1, 1'b0, 3'b001, what);
    read_word(CAP_RAM_RAW, 0, word0);
    if (word0 !== cap.raw[0])
      for (int unsigned c = first_data; c <= first_data + 8; c++)
        if (raw_beat(c, MODE_16WAY) == word0)
          tb_fail($sformatf(
                  "%s: %s, raw word 0 is the beat of input clock release + %0d, expected release + %0d",
                  name,
                  what,
                  c - release_clock,
                  first_word - CAP_RAW_AHEAD - release_clock
                  ));
    check_words(cap, words, what);
  endtask

endclass

task automatic test_reset_first_access(tic_env env);
  tic_first_access_steps steps = new(env, "reset_first_access");
  cap_expect_t cap;
  cap_status_t status_before;
  cap_status_t status_after;
  store_t store;
  logic [31:0] data;
  bit err;
  int waits;
  int unsigned trigger;
  int channel;

  tb_watchdog_cycles = 160000;
  capture_setup(env, MODE_16WAY);
  steps.set_ctrl(CAP_HOST);

  // CORE RESET
  steps.select(CAP_RAM_NONE, 17, 3);
  steps.core_pulse("core release, CAP_DATA in its last clock");
  steps.cap_data_probe(FIRST_ACCESS_SYNC - 1, 1'b1, CAP_RAM_NONE, 1'b0, 32'h0,
                       "last clock of the core reset");
  env.wait_swaps_seen(1000);

  steps.core_pulse("core release, empty CAP_DATA in the first clock after it");
  steps.cap_data_probe(FIRST_ACCESS_SYNC, 1'b0, CAP_RAM_NONE, 1'b1, 32'h0,
                       "first clock after the core reset, no buffer");
  env.wait_swaps_seen(1000);

  // the buffers are undefined after a core reset, so only the timing is checked
  steps.select(CAP_RAM_RAW, 5, 1);
  steps.core_pulse("core release, raw CAP_DATA in the first clock after it");
  steps.cap_data_probe(FIRST_ACCESS_SYNC, 1'b0, CAP_RAM_RAW, 1'b0, 32'h0,
                       "first clock after the core reset, raw buffer");
  env.wait_swaps_seen(1000);

  // REGISTER FILE RESET
  // a capture with known words, and the store as the model has it
  steps.trigger(trigger);
  steps.finish_capture(trigger, MODE_16WAY, cap, "host capture before the register file resets");
  steps.status(status_before);
  env.wait_quiet(300);
  store   = env.sb.live_store();
  channel = $urandom_range(0, NUM_CHANNELS - 1);

  steps.apb_pulse();
  steps.access_at(FIRST_ACCESS_SYNC, 1'b0, 12'(ADDR_LIVE_GAIN + 4 * channel), 32'h0, data, err,
                  waits);
  tb_check(!err && waits == 0 && data == 32'($signed(store[channel].gain)), $sformatf(
           "reset_first_access: LIVE_GAIN[%0d] in the first clock after the register file reset, pslverr %0d, %0d wait states, value %0d, expected %0d",
           channel,
           err,
           waits,
           $signed(
               data
           ),
           int'(store[channel].gain)
           ));
  env.wait_swaps_seen(2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)) + 2000);

  steps.apb_pulse();
  steps.access_at(FIRST_ACCESS_SYNC, 1'b0, ADDR_CAP_STATUS, 32'h0, data, err, waits);
  status_after = cap_status_t'(data[$bits(cap_status_t)-1:0]);
  tb_check(!err && waits == 0 && status_after == status_before, $sformatf(
           "reset_first_access: CAP_STATUS in the first clock after the register file reset, pslverr %0d, %0d wait states, 0x%08h, expected 0x%08h",
           err,
           waits,
           data,
           32'(status_before)
           ));
  env.wait_swaps_seen(2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)) + 2000);

  // CAP_ADDR is back at raw word 0 slice 0, and the buffers keep the capture
  steps.apb_pulse();
  steps.cap_data_probe(FIRST_ACCESS_SYNC, 1'b0, CAP_RAM_RAW, 1'b1, cap.raw[0][CAP_SLICE_W-1:0],
                       "first clock after the register file reset, raw word 0");
  env.wait_swaps_seen(2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)) + 2000);
  env.vif.wait_cycles(200);
endtask

// COMMIT.CAPTURE set up in the first clock after the core reset
task automatic test_core_release_capture(tic_env env);
  tic_first_access_steps steps = new(env, "core_release_capture");
  logic [31:0] data;
  bit err;
  int waits;
  int unsigned trigger;

  tb_watchdog_cycles = 60000;
  capture_setup(env, MODE_16WAY);
  steps.set_ctrl(CAP_HOST);
  steps.core_pulse("core release, COMMIT.CAPTURE in the first clock after it");
  steps.access_at(FIRST_ACCESS_SYNC, 1'b1, ADDR_COMMIT, 32'h1 << COMMIT_CAPTURE, data, err, waits);
  trigger = env.apb.last_end_cycle;
  tb_check(!err && waits == 0, $sformatf(
           "core_release_capture: COMMIT.CAPTURE in the first clock after the core reset, pslverr %0d, %0d wait states",
           err,
           waits
           ));
  steps.check_release_capture(trigger, "capture triggered in the first clock after the core reset");
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(200);
endtask
