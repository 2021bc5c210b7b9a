// CAPTURE AT THE TOP
// Expected raw words are the converted input beats that the testbench drove, expected corrected
// words are the output beats of the same slots, which the scoreboard matches to the model, and
// expected history records are the model's banks. Input codes are random, so every beat is
// distinct. Clocks follow "Capture" in the interface specification: a trigger in clock t takes
// raw word a in clock w_a and corrected word a, the output of that clock, in w_a + 50.
localparam int CAP_TAP_DELAY = 50;  // corrected tap behind the raw tap
localparam int CAP_RAW_AHEAD = LATENCY - CAP_TAP_DELAY;  // input clock to raw tap
localparam int CAP_FAST_WAITS = 5;  // CAP_DATA read that takes its buffer at once
localparam int CAP_SLIP_DELAY = INGEST_LATENCY + 4;  // glitched input clock to trigger clock
localparam int CAP_READ_WAIT_MAX = 600;
localparam logic [31:0] CAP_HOST = 32'h1;
localparam logic [31:0] CAP_ABORT = 32'h2;
localparam logic [31:0] CAP_SLIP = 32'h4;
localparam logic [31:0] CAP_HISTORY = 32'h8;

typedef logic [CAP_WORD_W-1:0] cap_word_t;

// one capture as the testbench expects it
typedef struct {
  int unsigned trigger;  // trigger clock t
  int unsigned first;  // clock w_0 of raw word 0
  int unsigned last;  // clock e of corrected word 255
  cap_word_t raw[CAP_WORDS];
  cap_word_t corrected[CAP_WORDS];
} cap_expect_t;

class tic_capture_steps;

  tic_env env;
  string name;

  // INPUT AND OUTPUT SNAPSHOT
  logic [191:0] code_at[int unsigned];
  logic [255:0] tdata_at[int unsigned];
  bit tvalid_at[int unsigned];

  function new(tic_env env, string name);
    this.env = env;
    this.name = name;
  endfunction

  // copies the monitor's history of a span before it is dropped
  function void snapshot(int unsigned first, int unsigned last);
    code_at.delete();
    tdata_at.delete();
    tvalid_at.delete();
    for (int unsigned k = first; k <= last; k++) begin
      if (!env.mon.tvalid_at.exists(k)) continue;
      code_at[k]   = env.mon.code_at[k];
      tdata_at[k]  = env.mon.tdata_at[k];
      tvalid_at[k] = env.mon.tvalid_at[k];
    end
  endfunction

  // converted beat of the slot whose last input clock is c, as in "Sample stream"
  function cap_word_t raw_beat(int unsigned c, mode_e mode);
    cap_word_t word;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int channel = (mode == MODE_8WAY) ? 2 * (lane % 8) : lane;
      int unsigned at = (mode == MODE_8WAY && lane < 8) ? c - 1 : c;
      int code = code_at.exists(at) ? int'(code_at[at][channel*CODE_W+:CODE_W]) : CODE_MID;
      word[lane*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'((code - CODE_MID) * 16);
    end
    return word;
  endfunction

  // REGISTER ACCESS
  task automatic set_ctrl(logic [31:0] value);
    env.apb.write(ADDR_CAP_CTRL, value);
  endtask

  task automatic trigger(output int unsigned cycle);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_CAPTURE);
    cycle = env.apb.last_end_cycle;
  endtask

  task automatic status(output cap_status_t value);
    logic [31:0] data;
    env.apb.read(ADDR_CAP_STATUS, data);
    value = cap_status_t'(data[$bits(cap_status_t)-1:0]);
  endtask

  // one slice, with its wait states
  task automatic read_slice(cap_ram_e ram, int word, int slice, output logic [31:0] data,
                            output int waits, input bit expect_err = 1'b0);
    cap_sel_t sel;
    int unsigned start;
    bit err;
    sel.ram = ram;
    sel.word = CAP_ADDR_W'(word);
    sel.slice = CAP_SLICE_IDX_W'(slice);
    env.apb.write(ADDR_CAP_ADDR, 32'(sel));
    start = env.apb.last_end_cycle;
    env.apb.try_read(ADDR_CAP_DATA, data, err);
    // a transfer takes a setup and an access clock when it has no wait states
    waits = int'(env.apb.last_end_cycle - start) - 2;
    if (err != expect_err)
      tb_fail($sformatf(
              "%s: CAP_DATA read of RAM %0d word %0d slice %0d, pslverr %0d, expected %0d",
              name,
              ram,
              word,
              slice,
              err,
              expect_err
              ));
  endtask

  task automatic read_word(cap_ram_e ram, int word, output cap_word_t value);
    for (int slice = 0; slice < CAP_SLICES; slice++) begin
      logic [31:0] data;
      int waits;
      read_slice(ram, word, slice, data, waits);
      value[slice*CAP_SLICE_W+:CAP_SLICE_W] = data;
    end
  endtask

  // the empty selection never waits for a buffer
  task automatic check_fast_read();
    logic [31:0] data;
    int waits;
    read_slice(CAP_RAM_NONE, 17, 3, data, waits);
    tb_check(data == 32'h0, $sformatf("%s: CAP_ADDR.RAM = 3 reads 0x%08h", name, data));
    tb_check(waits == CAP_FAST_WAITS, $sformatf(
             "%s: CAP_ADDR.RAM = 3 read with %0d wait states, expected %0d",
             name,
             waits,
             CAP_FAST_WAITS
             ));
  endtask

  // CAPTURE
  // Waits until the capture of a trigger clock has ended and keeps the stream of its span. In
  // 8-way mode w_0 is t or t + 1, whichever is a beat slot at the output 50 clocks on.
  task automatic finish_capture(int unsigned t, mode_e mode, output cap_expect_t cap,
                                input string what);
    int step = (mode == MODE_8WAY) ? 2 : 1;
    cap_word_t word0;
    cap.trigger = t;
    cap.first = t;
    while (env.vif.cycle <= t + CAP_TAP_DELAY + 2) env.vif.wait_cycles(1);
    if (mode == MODE_8WAY && !(env.mon.tvalid_at.exists(t + CAP_TAP_DELAY) &&
                               env.mon.tvalid_at[t+CAP_TAP_DELAY]))
      cap.first = t + 1;
    cap.last = cap.first + CAP_TAP_DELAY + (CAP_WORDS - 1) * step;
    while (env.vif.cycle <= cap.last + 2) env.vif.wait_cycles(1);
    snapshot(t - LATENCY - 4, cap.last + 1);
    for (int a = 0; a < CAP_WORDS; a++) begin
      int unsigned out = cap.first + CAP_TAP_DELAY + a * step;
      cap.raw[a] = raw_beat(out - LATENCY, mode);
      if (!tvalid_at.exists(out) || !tvalid_at[out])
        tb_fail($sformatf("%s: %s, no output beat in cycle %0d for word %0d", name, what, out, a));
      cap.corrected[a] = tdata_at.exists(out) ? tdata_at[out] : 'x;
    end

    // where word 0 really is, when it is not where it should be
    read_word(CAP_RAM_RAW, 0, word0);
    if (word0 !== cap.raw[0]) begin
      int found = -1;
      for (int unsigned c = t - 16; c <= t + 16; c++)
        if (raw_beat(c, mode) == word0) found = int'(c);
      tb_fail($sformatf(
              "%s: %s, raw word 0 is the beat of input clock %0d, expected %0d (trigger clock %0d)",
              name,
              what,
              found,
              cap.first - CAP_RAW_AHEAD,
              t
              ));
    end
  endtask

  task automatic check_words(cap_expect_t cap, int words[$], string what);
    foreach (words[i]) begin
      cap_word_t raw, corrected;
      read_word(CAP_RAM_RAW, words[i], raw);
      read_word(CAP_RAM_CORR, words[i], corrected);
      tb_check(raw === cap.raw[words[i]], $sformatf(
               "%s: %s, raw word %0d is %h, expected %h",
               name,
               what,
               words[i],
               raw,
               cap.raw[words[i]]
               ));
      tb_check(corrected === cap.corrected[words[i]], $sformatf(
               "%s: %s, corrected word %0d is %h, expected %h",
               name,
               what,
               words[i],
               corrected,
               cap.corrected[words[i]]
               ));
    end
  endtask

  task automatic check_all_words(cap_expect_t cap, string what);
    int words[$];
    for (int a = 0; a < CAP_WORDS; a++) words.push_back(a);
    check_words(cap, words, what);
  endtask

  task automatic check_some_words(cap_expect_t cap, string what);
    check_words(cap, '{0, 1, 2, $urandom_range(3, 252), 253, 254, 255}, what);
  endtask

  task automatic expect_status(bit busy, bit done, bit missed, logic [2:0] source, string what);
    cap_status_t value;
    status(value);
    tb_check(value.busy == busy && value.done == done && value.missed == missed &&
                 value.source == source, $sformatf(
             "%s: %s, CAP_STATUS busy %0d done %0d missed %0d source %03b, expected %0d %0d %0d %03b",
             name,
             what,
             value.busy,
             value.done,
             value.missed,
             value.source,
             busy,
             done,
             missed,
             source
             ));
  endtask

  // Polls CAP_STATUS until DONE, and returns the setup clocks of the last read with BUSY and
  // the first with DONE. A read returns the value of its setup clock.
  task automatic poll_end(int unsigned t, mode_e mode, output int unsigned last_busy,
                          output int unsigned first_done);
    int step = (mode == MODE_8WAY) ? 2 : 1;
    int unsigned limit = t + CAP_TAP_DELAY + CAP_WORDS * step + 40;
    cap_status_t value;
    last_busy  = 0;
    first_done = 0;
    while (env.vif.cycle < limit && first_done == 0) begin
      status(value);
      if (value.busy) last_busy = env.apb.last_end_cycle - 1;
      if (value.done) first_done = env.apb.last_end_cycle - 1;
      tb_check(!(value.busy && value.done), $sformatf("%s: BUSY and DONE together", name));
    end
  endtask

  // BUSY up to clock e of the last corrected word, DONE from e + 1, CAPTURE_DONE from e + 2,
  // and irq_o one clock later when it is enabled.
  function void check_end(cap_expect_t cap, int unsigned last_busy, int unsigned first_done,
                          bit irq_enabled, string what);
    tb_check(last_busy <= cap.last && first_done > cap.last && first_done - last_busy <= 2,
             $sformatf(
             "%s: %s, BUSY last read in clock %0d and DONE first in %0d, the last corrected word is taken in %0d",
             name,
             what,
             last_busy,
             first_done,
             cap.last
             ));
    if (irq_enabled)
      tb_check(env.mon.irq_at[cap.last+2] === 1'b0 && env.mon.irq_at[cap.last+3] === 1'b1,
               $sformatf(
               "%s: %s, irq_o %b%b in clocks e + 2 and e + 3, expected 01",
               name,
               what,
               env.mon.irq_at[cap.last+2],
               env.mon.irq_at[cap.last+3]
               ));
  endfunction

endclass

// SETUP
// Calibration off, random host values, random codes, so the stream is bit-exact against the
// model and every beat is distinct.
task automatic capture_setup(tic_env env, mode_e mode);
  env.drv.kind = tic_adc_driver::SRC_RANDOM;
  env.apb.wait_limit = CAP_READ_WAIT_MAX;
  host_setup(env, mode);
  if (mode == MODE_8WAY) env.drv.scramble_odd = 1'b1;
endtask

// HOST TRIGGER, 16-WAY
task automatic test_capture(tic_env env);
  tic_capture_steps steps = new(env, "capture");
  cap_expect_t first;
  cap_expect_t second;
  cap_expect_t third;
  int unsigned trigger;
  int unsigned ignored;
  int unsigned last_busy;
  int unsigned first_done;
  logic [31:0] data;
  logic [31:0] irq;
  int waits;

  tb_watchdog_cycles = 200000;
  capture_setup(env, MODE_16WAY);
  steps.expect_status(1'b0, 1'b0, 1'b0, 3'b000, "after reset");
  steps.check_fast_read();

  // TRIGGER DISABLED
  steps.set_ctrl(CAP_ABORT | CAP_SLIP);
  steps.trigger(trigger);
  env.vif.wait_cycles(20);
  steps.expect_status(1'b0, 1'b0, 1'b0, 3'b000, "host trigger while disabled");

  // HOST CAPTURE, EVERY WORD OF BOTH BUFFERS
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_CAPTURE_DONE);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  steps.set_ctrl(CAP_HOST);
  steps.trigger(trigger);
  steps.expect_status(1'b1, 1'b0, 1'b0, 3'b001, "host capture running");
  steps.poll_end(trigger, MODE_16WAY, last_busy, first_done);
  steps.finish_capture(trigger, MODE_16WAY, first, "host capture");
  steps.check_end(first, last_busy, first_done, 1'b1, "host capture");
  steps.expect_status(1'b0, 1'b1, 1'b0, 3'b001, "host capture done");
  env.apb.read(ADDR_IRQ_STATUS, irq);
  tb_check(irq[IRQ_CAPTURE_DONE], "capture: CAPTURE_DONE not set");
  env.apb.write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CAPTURE_DONE);
  env.vif.wait_cycles(3);
  tb_check(env.vif.irq === 1'b0, "capture: irq_o high after CAPTURE_DONE was cleared");
  steps.check_all_words(first, "host capture");

  // TRIGGER WHILE BUSY IS MISSED, DONE AND MISSED CLEAR AT THE NEXT START
  steps.trigger(trigger);
  env.vif.wait_cycles(100);
  steps.trigger(ignored);
  steps.poll_end(trigger, MODE_16WAY, last_busy, first_done);
  steps.finish_capture(trigger, MODE_16WAY, second, "capture with a missed trigger");
  steps.check_end(second, last_busy, first_done, 1'b0, "capture with a missed trigger");
  steps.expect_status(1'b0, 1'b1, 1'b1, 3'b001, "after a missed trigger");
  steps.check_some_words(second, "capture with a missed trigger");

  // READS DURING THE FILL
  // The corrected buffer takes no word in the 50 clocks after the start, so a read there is
  // served at once with the last capture's word. A raw read waits for the clock after raw
  // word 255 and returns the new word.
  steps.trigger(trigger);
  steps.expect_status(1'b1, 1'b0, 1'b0, 3'b001, "start after a missed trigger");
  steps.read_slice(CAP_RAM_CORR, 200, 6, data, waits);
  tb_check(waits == CAP_FAST_WAITS && data == second.corrected[200][6*CAP_SLICE_W+:CAP_SLICE_W],
           $sformatf(
           "capture: corrected read before the first corrected word took %0d wait states and returned 0x%08h, expected 0x%08h",
           waits,
           data,
           second.corrected[200][6*CAP_SLICE_W+:CAP_SLICE_W]
           ));
  steps.read_slice(CAP_RAM_RAW, 7, 2, data, waits);
  tb_check(env.apb.last_end_cycle == trigger + CAP_WORDS + 4, $sformatf(
           "capture: raw read during the fill completed in clock %0d, expected %0d",
           env.apb.last_end_cycle,
           trigger + CAP_WORDS + 4
           ));
  steps.read_slice(CAP_RAM_CORR, 9, 1, data, waits);
  tb_check(env.apb.last_end_cycle == trigger + CAP_TAP_DELAY + CAP_WORDS + 4, $sformatf(
           "capture: corrected read during the fill completed in clock %0d, expected %0d",
           env.apb.last_end_cycle,
           trigger + CAP_TAP_DELAY + CAP_WORDS + 4
           ));
  steps.finish_capture(trigger, MODE_16WAY, third, "capture with waiting reads");
  tb_check(data == third.corrected[9][CAP_SLICE_W+:CAP_SLICE_W], $sformatf(
           "capture: corrected read during the fill returned 0x%08h, expected 0x%08h",
           data,
           third.corrected[9][CAP_SLICE_W+:CAP_SLICE_W]
           ));
  steps.check_some_words(third, "capture with waiting reads");
  env.vif.wait_cycles(200);
endtask

// 8-WAY: CONTENTS AND READS DURING THE FILL
task automatic test_capture_8way(tic_env env);
  tic_capture_steps steps = new(env, "capture_8way");
  cap_expect_t first;
  cap_expect_t second;
  int unsigned trigger;
  int unsigned last_busy;
  int unsigned first_done;
  logic [31:0] data;
  logic [31:0] early;
  int waits;

  tb_watchdog_cycles = 200000;
  capture_setup(env, MODE_8WAY);
  steps.check_fast_read();
  steps.set_ctrl(CAP_HOST);
  steps.trigger(trigger);
  steps.poll_end(trigger, MODE_8WAY, last_busy, first_done);
  steps.finish_capture(trigger, MODE_8WAY, first, "8-way capture");
  steps.check_end(first, last_busy, first_done, 1'b0, "8-way capture");
  steps.expect_status(1'b0, 1'b1, 1'b0, 3'b001, "8-way capture done");
  steps.check_all_words(first, "8-way capture");

  // a read during an 8-way fill takes the next clock without a slot
  steps.trigger(trigger);
  env.vif.wait_cycles(40);
  steps.read_slice(CAP_RAM_RAW, 200, 1, data, waits);
  tb_check(waits == CAP_FAST_WAITS || waits == CAP_FAST_WAITS + 1, $sformatf(
           "capture_8way: raw read during the fill took %0d wait states", waits));
  tb_check(data == first.raw[200][CAP_SLICE_W+:CAP_SLICE_W], $sformatf(
           "capture_8way: raw word 200 during the fill is 0x%08h, expected 0x%08h of the last capture",
           data,
           first.raw[200][CAP_SLICE_W+:CAP_SLICE_W]
           ));
  steps.read_slice(CAP_RAM_RAW, 0, 5, early, waits);
  steps.finish_capture(trigger, MODE_8WAY, second, "8-way capture with reads during the fill");
  tb_check(early == second.raw[0][5*CAP_SLICE_W+:CAP_SLICE_W], $sformatf(
           "capture_8way: raw word 0 during the fill is 0x%08h, expected 0x%08h of the new capture",
           early,
           second.raw[0][5*CAP_SLICE_W+:CAP_SLICE_W]
           ));
  steps.check_some_words(second, "8-way capture with reads during the fill");
  env.vif.wait_cycles(200);
endtask

// HISTORY RING
// Every swap of a commit writes one record of the new active bank, which the model predicts.
task automatic test_capture_history(tic_env env);
  tic_capture_steps steps = new(env, "capture_history");
  cap_status_t value;
  int records;
  int next;
  int most_waits = 0;

  tb_watchdog_cycles = 200000;
  capture_setup(env, MODE_16WAY);
  steps.check_fast_read();
  steps.status(value);
  tb_check(value.hist_next == 0 && !value.hist_full, "capture_history: ring not empty after reset");
  steps.set_ctrl(CAP_HISTORY);

  next = 0;
  for (records = 0; records < HIST_RECORDS + 6; records++) begin
    int epoch;
    randomize_ovr(env, 1, 10);
    env.commit($sformatf("history commit %0d", records));

    // reads of the record being written wait at most four clocks for its end
    while (env.sb.pending.size() != 0) begin
      logic [31:0] data;
      int waits;
      steps.read_slice(CAP_RAM_HISTORY, HIST_RECORD_WORDS * next + (records % HIST_RECORD_WORDS),
                       records % CAP_SLICES, data, waits);
      if (waits > most_waits) most_waits = waits;
      tb_check(waits <= CAP_FAST_WAITS + HIST_RECORD_WORDS, $sformatf(
               "capture_history: history read near a swap took %0d wait states", waits));
    end
    env.wait_swaps_seen(1000);
    epoch = env.sb.last_epoch;
    steps.status(value);
    next = (next + 1) % HIST_RECORDS;
    tb_check(int'(value.hist_next) == next && value.hist_full == (records + 1 >= HIST_RECORDS),
             $sformatf(
             "capture_history: after %0d records HIST_NEXT %0d HIST_FULL %0d, expected %0d %0d",
             records + 1,
             value.hist_next,
             value.hist_full,
             next,
             records + 1 >= HIST_RECORDS
             ));
    // the newest record, every lane
    if (records % 7 == 0 || records >= HIST_RECORDS - 1) begin
      int r;
      bank_t bank;
      r = (next + HIST_RECORDS - 1) % HIST_RECORDS;
      if (!env.sb.bank_of_epoch.exists(epoch)) begin
        tb_fail($sformatf("capture_history: the model has no bank of epoch %0d", epoch));
        continue;
      end
      bank = env.sb.bank_of_epoch[epoch];
      for (int k = 0; k < HIST_RECORD_WORDS; k++) begin
        cap_word_t word;
        steps.read_word(CAP_RAM_HISTORY, HIST_RECORD_WORDS * r + k, word);
        for (int i = 0; i < HIST_LANES_PER_WORD; i++) begin
          int lane;
          hist_lane_t field;
          lane  = HIST_LANES_PER_WORD * k + i;
          field = word[HIST_LANE_W*i+:HIST_LANE_W];
          tb_check(field.gain == bank[lane].gain && field.offset == bank[lane].offset &&
                       field.r == bank[lane].r && int'(field.epoch) == epoch, $sformatf(
                   "capture_history: record %0d lane %0d holds gain %0d offset %0d r %0d epoch %0d, expected %0d %0d %0d %0d",
                   r,
                   lane,
                   int'(field.gain),
                   int'(field.offset),
                   int'(field.r),
                   int'(field.epoch),
                   int'(bank[lane].gain),
                   int'(bank[lane].offset),
                   int'(bank[lane].r),
                   epoch
                   ));
        end
      end
    end
  end

  $display("capture_history: at most %0d wait states on history reads near a swap", most_waits);

  // with the history off a swap writes nothing
  steps.set_ctrl(32'h0);
  random_commit(env, "commit without history");
  steps.status(value);
  tb_check(int'(value.hist_next) == next, "capture_history: a record written with HISTORY clear");
  env.vif.wait_cycles(200);
endtask

// CORE RESET DURING A CAPTURE AND A WAITING READ
task automatic test_capture_reset(tic_env env);
  tic_capture_steps steps = new(env, "capture_reset");
  cap_expect_t after_reset;
  int unsigned trigger;
  int unsigned last_busy;
  int unsigned first_done;
  logic [31:0] data;
  int waits;

  tb_watchdog_cycles = 200000;
  capture_setup(env, MODE_16WAY);
  steps.check_fast_read();
  steps.set_ctrl(CAP_HOST | CAP_HISTORY);
  steps.trigger(trigger);

  // the raw read waits for the fill, the core enters reset under it
  fork
    begin
      env.vif.wait_cycles(30);
      env.vif.drive_point();
      env.vif.rst_n = 1'b0;
      env.sb.core_reset(env.vif.cycle);
    end
  join_none
  steps.read_slice(CAP_RAM_RAW, 9, 0, data, waits, 1'b1);
  tb_check(waits >= 20 && waits <= 40, $sformatf(
           "capture_reset: a read during the fill ended after %0d wait states, the core reset came after 28",
           waits));

  // IN RESET
  while (env.vif.rst_n !== 1'b0) env.vif.wait_cycles(1);
  env.vif.wait_cycles(4);
  env.apb.read(ADDR_CAP_STATUS, data, 1'b1);
  steps.read_slice(CAP_RAM_CORR, 3, 3, data, waits, 1'b1);
  tb_check(waits == 0, $sformatf("capture_reset: CAP_DATA in reset took %0d wait states", waits));
  env.apb.read_check(ADDR_CAP_CTRL, CAP_HOST | CAP_HISTORY, 32'hF, "CAP_CTRL in core reset");
  env.apb.read_check(ADDR_CAP_ADDR, 32'(cap_sel_t'({CAP_RAM_CORR, 8'd3, 3'd3})), 32'h1FFF,
                     "CAP_ADDR in core reset");

  // AFTER THE RELEASE
  env.release_core("core release after a capture");
  env.vif.wait_cycles(8);
  steps.expect_status(1'b0, 1'b0, 1'b0, 3'b000, "after the core reset");
  env.wait_swaps_seen(1000);
  steps.trigger(trigger);
  steps.poll_end(trigger, MODE_16WAY, last_busy, first_done);
  steps.finish_capture(trigger, MODE_16WAY, after_reset, "capture after the core reset");
  steps.check_end(after_reset, last_busy, first_done, 1'b0, "capture after the core reset");
  steps.expect_status(1'b0, 1'b1, 1'b0, 3'b001, "capture after the core reset");
  steps.check_some_words(after_reset, "capture after the core reset");
  env.vif.wait_cycles(200);
endtask

// SLIP TRIGGER
// A phase glitch in an accumulated clock is marked as a slip, which starts a capture with only
// the slip trigger enabled. The slip reaches the capture unit four clocks after the glitched
// beat has left ingest. The host trigger is disabled and must not start one.
task automatic test_capture_slip(tic_env env);
  localparam int DEPTH = 12;
  tic_capture_steps steps = new(env, "capture_slip");
  tic_cal_steps cal = new(env);
  cap_expect_t cap;
  int unsigned glitch_at;
  int unsigned ignored;
  int unsigned last_busy;
  int unsigned first_done;
  longint least, most;

  tb_watchdog_cycles = 120000;
  env.apb.wait_limit = CAP_READ_WAIT_MAX;
  cal.setup(DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.release_core("core release with calibration");
  cal.wait_updates(2);
  steps.check_fast_read();
  steps.set_ctrl(CAP_SLIP);
  steps.trigger(ignored);
  env.vif.wait_cycles(20);
  steps.expect_status(1'b0, 1'b0, 1'b0, 3'b000, "host trigger with only SLIP enabled");

  env.wait_quiet(200);
  glitch_at = env.sb.next_guard(env.vif.cycle) + GUARD_CLOCKS + 1500;
  env.drv.glitch_phase(glitch_at, 5, 1500);
  while (env.vif.cycle < glitch_at + CAP_SLIP_DELAY) env.vif.wait_cycles(1);
  steps.poll_end(glitch_at + CAP_SLIP_DELAY, MODE_16WAY, last_busy, first_done);
  steps.finish_capture(glitch_at + CAP_SLIP_DELAY, MODE_16WAY, cap, "slip capture");
  steps.check_end(cap, last_busy, first_done, 1'b0, "slip capture");
  steps.expect_status(1'b0, 1'b1, 1'b0, 3'b100, "slip capture done");
  steps.check_some_words(cap, "slip capture");
  // the slip aborts its batch, so no update carries it
  cal.wait_updates(1);
  env.sb.event_total(tic_scoreboard::EV_ABORT_SLIP, env.vif.cycle, least, most);
  tb_check(least == 1 && most == 1, $sformatf(
           "capture_slip: model saw %s slip aborts, stimulus is wrong", range_text(least, most)));
  env.vif.wait_cycles(200);
endtask
