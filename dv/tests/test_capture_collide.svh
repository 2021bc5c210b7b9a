// The bank that becomes active in swap clock t is stamped on the beat that leaves ingest in that
// clock, so the first output beat of the new epoch is in clock t + 50. Every swap clock below is
// found that way from m_axis_tuser_o.
localparam int CAP_COLLIDE_STAMP_DELAY = GOCORR_LATENCY + SKEWCORR_LATENCY;
localparam int CAP_COLLIDE_TAKE_LEAD = 2;  // setup clock to the first clock a read can take its RAM
localparam int CAP_COLLIDE_ANSWER = 4;  // clock that takes the RAM to the clock with pready_o
localparam int CAP_COLLIDE_IDLE_SWAP = 128;  // write to swap with calibration off
localparam int CAP_COLLIDE_FIRST_OFFSET = -2;  // p + 2 - t, the read's first take clock against t
localparam int CAP_COLLIDE_LAST_OFFSET = HIST_RECORD_WORDS + 1;
localparam int CAP_COLLIDE_OFFSETS = CAP_COLLIDE_LAST_OFFSET - CAP_COLLIDE_FIRST_OFFSET + 1;
localparam int CAP_COLLIDE_TRIES = 4;
localparam int CAP_COLLIDE_DEPTH = 12;  // batch depth of the calibration part

class tic_cap_collide_steps extends tic_capture_steps;

  // HISTORY RING AS THE MODEL HAS WRITTEN IT
  cap_word_t hist_word[CAP_WORDS];
  bit hist_known[CAP_WORDS];
  int hist_next;
  bit hist_full;

  // LAST COMMIT
  int epoch;  // epoch on the output
  int unsigned write_cycle;
  int unsigned swap_delay;  // write to swap of the first commit, which later ones aim at
  cap_expect_t previous;  // last capture of the raw and corrected buffers

  function new(tic_env env, string name);
    super.new(env, name);
  endfunction

  // record word k of the bank of an epoch, from the model
  function cap_word_t record_word(int rec_epoch, int k);
    cap_word_t word;
    bank_t bank;
    if (!env.sb.bank_of_epoch.exists(rec_epoch)) begin
      tb_fail($sformatf("%s: the model has no bank of epoch %0d", name, rec_epoch));
      return 'x;
    end
    bank = env.sb.bank_of_epoch[rec_epoch];
    for (int i = 0; i < HIST_LANES_PER_WORD; i++) begin
      hist_lane_t field;
      int lane = HIST_LANES_PER_WORD * k + i;
      field.gain = bank[lane].gain;
      field.offset = bank[lane].offset;
      field.r = bank[lane].r;
      field.epoch = EPOCH_W'(rec_epoch);
      word[HIST_LANE_W*i+:HIST_LANE_W] = field;
    end
    return word;
  endfunction

  static function logic [31:0] slice_of(cap_word_t word, int slice);
    return word[slice*CAP_SLICE_W+:CAP_SLICE_W];
  endfunction

  task automatic select(cap_ram_e ram, int word, int slice);
    cap_sel_t sel;
    sel.ram   = ram;
    sel.word  = CAP_ADDR_W'(word);
    sel.slice = CAP_SLICE_IDX_W'(slice);
    env.apb.write(ADDR_CAP_ADDR, 32'(sel));
  endtask

  // the next transfer has its setup phase in clock p, or ok is clear when p has passed
  task automatic wait_setup(int unsigned p, output bit ok);
    ok = (env.vif.cycle + 1 <= p);
    while (env.vif.cycle + 1 < p) env.vif.wait_cycles(1);
  endtask

  task automatic read_at(int unsigned p, output logic [31:0] data, output int unsigned done,
                         output bit ok);
    bit err;
    wait_setup(p, ok);
    if (!ok) return;
    env.apb.try_read(ADDR_CAP_DATA, data, err);
    done = env.apb.last_end_cycle;
    tb_check(!err, $sformatf("%s: CAP_DATA read with setup in clock %0d got PSLVERR", name, p));
  endtask

  // completion clock of a read with setup in clock p, against a record from clock t
  static function int unsigned expected_done(int unsigned p, int unsigned t, bit history);
    int unsigned s = p + CAP_COLLIDE_TAKE_LEAD;
    if (history && s >= t && s < t + HIST_RECORD_WORDS) s = t + HIST_RECORD_WORDS;
    return s + CAP_COLLIDE_ANSWER;
  endfunction

  // COMMITS
  task automatic commit_start(string what, int channels);
    randomize_ovr(env, channels);
    env.commit_write(write_cycle);
    env.commit_expect(what, write_cycle);
  endtask

  function int unsigned predicted_swap();
    return write_cycle + swap_delay;
  endfunction

  // epoch of the output beat of a clock, or -1 without one
  function int epoch_at(int unsigned at);
    if (!env.mon.tvalid_at.exists(at) || !env.mon.tvalid_at[at]) return -1;
    return int'(env.mon.tuser_at[at][23:16]);
  endfunction

  // first output beat of the next epoch from clock from on, as its swap clock
  task automatic find_swap(string what, int unsigned from, int unsigned limit,
                           output int unsigned t);
    int next_epoch = (epoch + 1) % 256;
    int unsigned at = from;
    t = 0;
    forever begin
      while (env.vif.cycle <= at) env.vif.wait_cycles(1);
      if (epoch_at(at) == next_epoch) begin
        t = at - CAP_COLLIDE_STAMP_DELAY;
        break;
      end
      if (at > limit) begin
        tb_fail($sformatf("%s: %s, no epoch %0d by clock %0d", name, what, next_epoch, at));
        break;
      end
      at++;
    end
    env.wait_swaps_seen(400);
    epoch = next_epoch;
  endtask

  // the model's ring takes the record of the swap just found
  function void take_record();
    for (int k = 0; k < HIST_RECORD_WORDS; k++) begin
      hist_word[HIST_RECORD_WORDS*hist_next+k]  = record_word(epoch, k);
      hist_known[HIST_RECORD_WORDS*hist_next+k] = 1'b1;
    end
    hist_next = (hist_next + 1) % HIST_RECORDS;
    if (hist_next == 0) hist_full = 1'b1;
  endfunction

  task automatic swap_seen(string what, output int unsigned t);
    find_swap(what, write_cycle + 1,
              write_cycle + CAP_COLLIDE_IDLE_SWAP + CAP_COLLIDE_STAMP_DELAY + 16, t);
    take_record();
  endtask

  // With only IRQ_ENABLE.ABORT set and IRQ_STATUS clear, irq_o rises two clocks after the
  // trigger clock of the abort.
  task automatic abort_trigger(string what, int unsigned from, int unsigned limit,
                               output int unsigned trigger);
    int unsigned at = from;
    trigger = 0;
    forever begin
      while (env.vif.cycle <= at) env.vif.wait_cycles(1);
      if (env.mon.irq_at.exists(at) && env.mon.irq_at[at] === 1'b1) begin
        trigger = at - 2;
        break;
      end
      if (at > limit) begin
        tb_fail($sformatf("%s: %s, no abort on irq_o by clock %0d", name, what, at));
        break;
      end
      at++;
    end
  endtask

  // CAP_STATUS reads back to back around the swap, HIST_NEXT steps in clock t + 4
  task automatic status_near_swap(string what, int first_offset);
    int unsigned setup[$];
    cap_status_t seen[$];
    int old_next = hist_next;
    bit old_full = hist_full;
    int unsigned t;
    bit ok;
    commit_start(what, 2);
    wait_setup(predicted_swap() + first_offset, ok);
    while (env.vif.cycle + 1 <= predicted_swap() + HIST_RECORD_WORDS + 2) begin
      logic [31:0] data;
      setup.push_back(env.vif.cycle + 1);
      env.apb.read(ADDR_CAP_STATUS, data);
      seen.push_back(cap_status_t'(data[$bits(cap_status_t)-1:0]));
    end
    swap_seen(what, t);
    foreach (setup[i]) begin
      bit stepped = setup[i] >= t + HIST_RECORD_WORDS;
      int next = stepped ? (old_next + 1) % HIST_RECORDS : old_next;
      bit full = old_full || (stepped && next == 0);
      tb_check(int'(seen[i].hist_next) == next && seen[i].hist_full == full, $sformatf(
               "%s: %s, CAP_STATUS with setup in clock %0d (swap in %0d) has HIST_NEXT %0d HIST_FULL %0d, expected %0d %0d",
               name,
               what,
               setup[i],
               t,
               seen[i].hist_next,
               seen[i].hist_full,
               next,
               full
               ));
    end
  endtask

  // One CAP_DATA read whose first take clock is offset clocks from the predicted swap. Returns
  // the offset that the swap really gave, or a value outside the range when the read could not
  // be placed.
  task automatic read_near_swap(string what, cap_ram_e ram, int word, int offset, int channels,
                                output int actual);
    int slice = $urandom_range(0, CAP_SLICES - 1);
    cap_word_t old_word;
    cap_word_t new_word;
    logic [31:0] data;
    logic [31:0] expected;
    int unsigned p;
    int unsigned done;
    int unsigned t;
    int unsigned take;
    int slot = hist_next;
    bit same;
    bit ok;
    select(ram, word, slice);
    if (ram == CAP_RAM_HISTORY) begin
      old_word = hist_word[word];
      tb_check(hist_known[word], $sformatf("%s: %s, word %0d holds no record yet", name, what, word
               ));
    end
    commit_start(what, channels);
    p = predicted_swap() + offset - CAP_COLLIDE_TAKE_LEAD;
    read_at(p, data, done, ok);
    swap_seen(what, t);
    actual = ok ? int'(p + CAP_COLLIDE_TAKE_LEAD) - int'(t) : CAP_COLLIDE_LAST_OFFSET + 100;
    if (!ok) begin
      tb_fail($sformatf("%s: %s, the bus was busy at setup clock %0d", name, what, p));
      return;
    end
    take = expected_done(p, t, ram == CAP_RAM_HISTORY) - CAP_COLLIDE_ANSWER;
    case (ram)
      CAP_RAM_RAW: expected = slice_of(previous.raw[word], slice);
      CAP_RAM_CORR: expected = slice_of(previous.corrected[word], slice);
      CAP_RAM_HISTORY: begin
        new_word = hist_word[word];
        expected = slice_of((take >= t) ? new_word : old_word, slice);
      end
      default: expected = 32'h0;
    endcase
    tb_check(done == take + CAP_COLLIDE_ANSWER && data === expected, $sformatf(
             "%s: %s, RAM %0d word %0d slice %0d read with setup in clock %0d, swap in clock %0d: completed in %0d with 0x%08h, expected %0d with 0x%08h",
             name,
             what,
             ram,
             word,
             slice,
             p,
             t,
             done,
             data,
             take + CAP_COLLIDE_ANSWER,
             expected
             ));
    // a read of the record being written counts only when the two answers differ
    same = slice_of(old_word, slice) === slice_of(new_word, slice);
    if (ram == CAP_RAM_HISTORY && word / HIST_RECORD_WORDS == slot && same)
      actual = CAP_COLLIDE_LAST_OFFSET + 100;
  endtask

  // completion clock of a raw read with setup in clock p, against a 16-way fill from clock t
  static function int unsigned raw_done(int unsigned p, int unsigned t);
    int unsigned s = p + CAP_COLLIDE_TAKE_LEAD;
    if (s >= t && s < t + CAP_WORDS) s = t + CAP_WORDS;
    return s + CAP_COLLIDE_ANSWER;
  endfunction

  // every word of the newest record against the model
  task automatic check_newest_record(string what);
    int r = (hist_next + HIST_RECORDS - 1) % HIST_RECORDS;
    for (int k = 0; k < HIST_RECORD_WORDS; k++) begin
      cap_word_t word;
      read_word(CAP_RAM_HISTORY, HIST_RECORD_WORDS * r + k, word);
      tb_check(word === hist_word[HIST_RECORD_WORDS*r+k], $sformatf(
               "%s: %s, record %0d word %0d is %h, expected %h",
               name,
               what,
               r,
               k,
               word,
               hist_word[HIST_RECORD_WORDS*r+k]
               ));
    end
  endtask

  // A host trigger whose access clock is the swap clock, then a history read and a raw read
  // back to back. Returns whether the trigger met the swap.
  task automatic start_at_swap(string what, output bit met);
    int hist = HIST_RECORD_WORDS * hist_next + $urandom_range(0, 3);
    int hist_slice = $urandom_range(0, CAP_SLICES - 1);
    int raw = $urandom_range(0, CAP_WORDS - 1);
    int raw_slice = $urandom_range(0, CAP_SLICES - 1);
    cap_word_t old_word = hist_word[hist];
    cap_expect_t cap;
    logic [31:0] hist_data;
    logic [31:0] raw_data;
    logic [31:0] hist_expected;
    logic [31:0] raw_expected;
    int unsigned hist_setup;
    int unsigned hist_end;
    int unsigned raw_setup;
    int unsigned raw_end;
    int unsigned raw_expected_end;
    int unsigned trigger;
    int unsigned t;
    int unsigned take;
    bit ok;
    bit err;
    select(CAP_RAM_HISTORY, hist, hist_slice);
    commit_start(what, 16);
    wait_setup(predicted_swap() - 1, ok);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_CAPTURE);
    trigger = env.apb.last_end_cycle;
    hist_setup = env.vif.cycle + 1;
    env.apb.try_read(ADDR_CAP_DATA, hist_data, err);
    hist_end = env.apb.last_end_cycle;
    tb_check(!err, $sformatf("%s: %s, history read got PSLVERR", name, what));
    select(CAP_RAM_RAW, raw, raw_slice);
    raw_setup = env.vif.cycle + 1;
    env.apb.try_read(ADDR_CAP_DATA, raw_data, err);
    raw_end = env.apb.last_end_cycle;
    tb_check(!err, $sformatf("%s: %s, raw read got PSLVERR", name, what));
    swap_seen(what, t);
    met = ok && trigger == t;
    finish_capture(trigger, MODE_16WAY, cap, what);

    take = expected_done(hist_setup, t, 1'b1) - CAP_COLLIDE_ANSWER;
    hist_expected = slice_of((take >= t) ? hist_word[hist] : old_word, hist_slice);
    raw_expected = slice_of(cap.raw[raw], raw_slice);
    tb_check(hist_end == take + CAP_COLLIDE_ANSWER && hist_data === hist_expected, $sformatf(
             "%s: %s, history word %0d slice %0d read with setup in clock %0d, swap and trigger in %0d and %0d: completed in %0d with 0x%08h, expected %0d with 0x%08h",
             name,
             what,
             hist,
             hist_slice,
             hist_setup,
             t,
             trigger,
             hist_end,
             hist_data,
             take + CAP_COLLIDE_ANSWER,
             hist_expected
             ));
    raw_expected_end = raw_done(raw_setup, trigger);
    tb_check(raw_end == raw_expected_end && raw_data === raw_expected, $sformatf(
             "%s: %s, raw word %0d slice %0d read with setup in clock %0d, trigger in %0d: completed in %0d with 0x%08h, expected %0d with 0x%08h",
             name,
             what,
             raw,
             raw_slice,
             raw_setup,
             trigger,
             raw_end,
             raw_data,
             raw_expected_end,
             raw_expected
             ));
    expect_status(1'b0, 1'b1, 1'b0, 3'b001, what);
    check_some_words(cap, what);
    check_newest_record(what);
    previous = cap;
  endtask

  // A swap while a raw read waits for a fill. Returns whether the swap fell in the wait.
  task automatic swap_in_raw_wait(string what, output bit met);
    int raw = $urandom_range(0, CAP_WORDS - 1);
    int raw_slice = $urandom_range(0, CAP_SLICES - 1);
    int old_next = hist_next;
    cap_expect_t cap;
    cap_status_t value;
    logic [31:0] raw_data;
    logic [31:0] raw_expected;
    int unsigned raw_setup;
    int unsigned raw_end;
    int unsigned raw_expected_end;
    int unsigned trigger;
    int unsigned t;
    bit err;
    select(CAP_RAM_RAW, raw, raw_slice);
    commit_start(what, 16);
    env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_CAPTURE);
    trigger   = env.apb.last_end_cycle;
    raw_setup = env.vif.cycle + 1;
    env.apb.try_read(ADDR_CAP_DATA, raw_data, err);
    raw_end = env.apb.last_end_cycle;
    tb_check(!err, $sformatf("%s: %s, raw read got PSLVERR", name, what));
    swap_seen(what, t);
    met = t > raw_setup + CAP_COLLIDE_TAKE_LEAD && t + HIST_RECORD_WORDS < raw_end - CAP_COLLIDE_ANSWER;
    finish_capture(trigger, MODE_16WAY, cap, what);
    raw_expected = slice_of(cap.raw[raw], raw_slice);
    raw_expected_end = raw_done(raw_setup, trigger);
    tb_check(raw_end == raw_expected_end && raw_data === raw_expected, $sformatf(
             "%s: %s, raw word %0d slice %0d read with setup in clock %0d, trigger in %0d, swap in %0d: completed in %0d with 0x%08h, expected %0d with 0x%08h",
             name,
             what,
             raw,
             raw_slice,
             raw_setup,
             trigger,
             t,
             raw_end,
             raw_data,
             raw_expected_end,
             raw_expected
             ));
    status(value);
    tb_check(int'(value.hist_next) == hist_next, $sformatf(
             "%s: %s, HIST_NEXT %0d after the record, expected %0d (from %0d)",
             name,
             what,
             value.hist_next,
             hist_next,
             old_next
             ));
    check_some_words(cap, what);
    check_newest_record(what);
    previous = cap;
  endtask

  // A CAP_CTRL write that turns HISTORY on or off with its access clock at an offset from the
  // predicted swap, then a history read behind it. A write takes effect at the end of its
  // access clock, so the swap writes a record only when HISTORY is set in clock t. Returns the
  // access clock's real offset from t.
  task automatic history_edge(string what, bit enable, int offset, output int actual);
    int word = HIST_RECORD_WORDS * hist_next + $urandom_range(0, HIST_RECORD_WORDS - 1);
    int slice = $urandom_range(0, CAP_SLICES - 1);
    int old_next = hist_next;
    cap_word_t old_word = hist_word[word];
    cap_status_t value;
    logic [31:0] data;
    logic [31:0] expected;
    int unsigned access;
    int unsigned setup;
    int unsigned done;
    int unsigned take;
    int unsigned t;
    bit recorded;
    bit ok;
    bit err;
    select(CAP_RAM_HISTORY, word, slice);
    commit_start(what, 16);
    wait_setup(predicted_swap() + offset - 1, ok);
    set_ctrl(enable ? (CAP_HOST | CAP_HISTORY) : CAP_HOST);
    access = env.apb.last_end_cycle;
    setup  = env.vif.cycle + 1;
    env.apb.try_read(ADDR_CAP_DATA, data, err);
    done = env.apb.last_end_cycle;
    tb_check(!err, $sformatf("%s: %s, history read got PSLVERR", name, what));
    find_swap(what, write_cycle + 1,
              write_cycle + CAP_COLLIDE_IDLE_SWAP + CAP_COLLIDE_STAMP_DELAY + 16, t);
    actual   = int'(access) - int'(t);
    recorded = enable ? (access < t) : (access >= t);
    if (recorded) take_record();

    take = expected_done(setup, t, recorded) - CAP_COLLIDE_ANSWER;
    expected = slice_of((recorded && take >= t) ? hist_word[word] : old_word, slice);
    tb_check(done == take + CAP_COLLIDE_ANSWER && data === expected, $sformatf(
             "%s: %s, CAP_CTRL write in clock %0d, swap in %0d, history word %0d slice %0d read with setup in %0d: completed in %0d with 0x%08h, expected %0d with 0x%08h",
             name,
             what,
             access,
             t,
             word,
             slice,
             setup,
             done,
             data,
             take + CAP_COLLIDE_ANSWER,
             expected
             ));
    status(value);
    tb_check(int'(value.hist_next) == hist_next, $sformatf(
             "%s: %s, CAP_CTRL write in clock %0d, swap in %0d: HIST_NEXT %0d, expected %0d (from %0d)",
             name,
             what,
             access,
             t,
             value.hist_next,
             hist_next,
             old_next
             ));
  endtask

endclass

task automatic test_capture_collide(tic_env env);
  tic_cap_collide_steps steps = new(env, "capture_collide");
  bit covered[CAP_COLLIDE_OFFSETS][HIST_RECORD_WORDS];
  bit other_covered[CAP_COLLIDE_OFFSETS];
  int in_window[cap_ram_e];
  int unsigned trigger;
  int unsigned t;
  int actual;

  tb_watchdog_cycles = 80000;
  capture_setup(env, MODE_16WAY);
  steps.epoch = env.sb.last_epoch;

  // RAW AND CORRECTED CONTENTS FOR LATER READS
  steps.set_ctrl(CAP_HOST);
  steps.trigger(trigger);
  steps.finish_capture(trigger, MODE_16WAY, steps.previous, "first capture");
  steps.set_ctrl(CAP_HOST | CAP_HISTORY);

  // FILL THE RING
  // The first swap sets the write-to-swap delay that later reads aim at. Every case is checked
  // against the swap clock that the output shows, so a different delay only costs coverage.
  steps.commit_start("first record", 16);
  steps.swap_seen("first record", t);
  steps.swap_delay = t - steps.write_cycle;
  $display("capture_collide: swap %0d clocks after the commit write", steps.swap_delay);
  tb_check(steps.swap_delay > CAP_COLLIDE_TAKE_LEAD - CAP_COLLIDE_FIRST_OFFSET + 2,
           "capture_collide: the swap leaves no room for a read before it");

  // other buffers and the empty selection do not wait for a record
  for (int i = 1; i < HIST_RECORDS; i++) begin
    string what = $sformatf("record %0d", i);
    int offset = (i / 4) % HIST_RECORD_WORDS;
    case (i % 4)
      0: steps.status_near_swap(what, 1 + (i / 4) % 2);
      1: begin
        steps.read_near_swap(what, CAP_RAM_NONE, $urandom_range(0, CAP_WORDS - 1), offset, 2,
                             actual);
        if (actual >= 0 && actual < HIST_RECORD_WORDS) in_window[CAP_RAM_NONE]++;
      end
      2: begin
        steps.read_near_swap(what, CAP_RAM_RAW, $urandom_range(0, CAP_WORDS - 1), offset, 2,
                             actual);
        if (actual >= 0 && actual < HIST_RECORD_WORDS) in_window[CAP_RAM_RAW]++;
      end
      default: begin
        steps.read_near_swap(what, CAP_RAM_CORR, $urandom_range(0, CAP_WORDS - 1), offset, 2,
                             actual);
        if (actual >= 0 && actual < HIST_RECORD_WORDS) in_window[CAP_RAM_CORR]++;
      end
    endcase
  end
  foreach (in_window[ram])
    $display("capture_collide: %0d reads of RAM %0d during a record", in_window[ram], ram);
  for (int ram = CAP_RAM_RAW; ram <= CAP_RAM_NONE; ram++)
    if (ram != CAP_RAM_HISTORY)
      tb_check(in_window.exists(cap_ram_e'(ram)), $sformatf(
               "capture_collide: no read of RAM %0d fell on a record", ram));
  tb_check(steps.hist_full && steps.hist_next == 0, "capture_collide: model ring did not wrap");

  // HISTORY READ AGAINST THE RECORD
  // Every offset of the first take clock from two before the record to two after it, reading
  // each word of the record being written, then a word of another record.
  for (int offset = CAP_COLLIDE_FIRST_OFFSET; offset <= CAP_COLLIDE_LAST_OFFSET; offset++) begin
    int index = offset - CAP_COLLIDE_FIRST_OFFSET;
    for (int k = 0; k < HIST_RECORD_WORDS; k++) begin
      int attempt = 0;
      while (attempt < CAP_COLLIDE_TRIES && !covered[index][k]) begin
        int word = HIST_RECORD_WORDS * steps.hist_next + k;
        steps.read_near_swap($sformatf("history read at offset %0d of word %0d", offset, k),
                             CAP_RAM_HISTORY, word, offset, 16, actual);
        if (actual >= CAP_COLLIDE_FIRST_OFFSET && actual <= CAP_COLLIDE_LAST_OFFSET)
          covered[actual-CAP_COLLIDE_FIRST_OFFSET][k] = 1'b1;
        attempt++;
      end
    end
  end
  for (int offset = CAP_COLLIDE_FIRST_OFFSET; offset <= CAP_COLLIDE_LAST_OFFSET; offset++) begin
    int attempt = 0;
    while (attempt < CAP_COLLIDE_TRIES && !other_covered[offset-CAP_COLLIDE_FIRST_OFFSET]) begin
      int other = (steps.hist_next + $urandom_range(1, HIST_RECORDS - 1)) % HIST_RECORDS;
      int word = HIST_RECORD_WORDS * other + $urandom_range(0, HIST_RECORD_WORDS - 1);
      steps.read_near_swap($sformatf("read of record %0d at offset %0d", other, offset),
                           CAP_RAM_HISTORY, word, offset, 2, actual);
      if (actual >= CAP_COLLIDE_FIRST_OFFSET && actual <= CAP_COLLIDE_LAST_OFFSET)
        other_covered[actual-CAP_COLLIDE_FIRST_OFFSET] = 1'b1;
      attempt++;
    end
  end
  for (int offset = CAP_COLLIDE_FIRST_OFFSET; offset <= CAP_COLLIDE_LAST_OFFSET; offset++) begin
    for (int k = 0; k < HIST_RECORD_WORDS; k++) begin
      tb_check(covered[offset-CAP_COLLIDE_FIRST_OFFSET][k], $sformatf(
               "capture_collide: no read of word %0d at offset %0d from its record", k, offset));
    end
    tb_check(other_covered[offset-CAP_COLLIDE_FIRST_OFFSET], $sformatf(
             "capture_collide: no read of another record at offset %0d", offset));
  end

  // HISTORY WRITTEN AROUND THE SWAP CLOCK
  // off before t, on in t, off in t, on before t, so HISTORY ends up set
  begin
    bit enables[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
    int offsets[4] = '{-1, 0, 0, -1};
    for (int i = 0; i < 4; i++) begin
      steps.history_edge($sformatf("HISTORY %0d written at offset %0d", enables[i], offsets[i]),
                         enables[i], offsets[i], actual);
      tb_check(actual == offsets[i], $sformatf(
               "capture_collide: CAP_CTRL write at offset %0d from the swap, aimed at %0d",
               actual,
               offsets[i]
               ));
    end
  end

  // RECORD AND CAPTURE START IN ONE CLOCK
  begin
    bit met = 1'b0;
    for (int attempt = 0; attempt < CAP_COLLIDE_TRIES && !met; attempt++) begin
      steps.start_at_swap($sformatf("host trigger in the swap clock, attempt %0d", attempt), met);
    end
    tb_check(met, "capture_collide: no host trigger fell in a swap clock");
    met = 1'b0;
    for (int attempt = 0; attempt < CAP_COLLIDE_TRIES && !met; attempt++) begin
      steps.swap_in_raw_wait($sformatf("swap during a raw read, attempt %0d", attempt), met);
    end
    tb_check(met, "capture_collide: no swap fell in the wait of a raw read");
  end

  // TRIGGER WHILE A READ WAITS
  // Only a core trigger can come while CAP_DATA holds the bus. With calibration running the
  // updates swap one batch period apart, so interference placed from the abort lag of a first
  // pulse gives an abort trigger one clock after an update's swap, while a history read waits.
  begin
    cap_expect_t cap;
    cap_word_t old_word;
    logic [31:0] data;
    logic [31:0] expected;
    int unsigned pulse;
    int unsigned lag;
    int unsigned t_first;
    int unsigned t_next;
    int unsigned predicted;
    int unsigned setup;
    int unsigned done;
    int unsigned take;
    int word;
    int slice;
    bit met = 1'b0;
    bit ok;

    env.write_reg(ADDR_BATCH, CAP_COLLIDE_DEPTH);
    env.write_reg(ADDR_IRQ_ENABLE, 32'h1 << IRQ_ABORT);
    steps.set_ctrl(CAP_ABORT | CAP_HISTORY);
    env.set_ctrl(1'b1, MODE_16WAY);
    env.commit_write(steps.write_cycle);
    env.commit_expect("calibration on", steps.write_cycle);
    steps.swap_seen("calibration on", t);

    // abort lag from a pulse in the first batch
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    pulse = env.vif.cycle + 1000;
    env.drv.pulse_interf(pulse, 1);
    steps.abort_trigger("first abort", pulse, pulse + 200, trigger);
    lag = trigger - pulse;
    $display("capture_collide: abort trigger %0d clocks after the interference", lag);
    steps.finish_capture(trigger, MODE_16WAY, cap, "abort capture");
    steps.expect_status(1'b0, 1'b1, 1'b0, 3'b010, "abort capture");
    steps.check_some_words(cap, "abort capture");

    // The first update after the hold, then the next one a batch period later. Each attempt
    // ends in an abort, so a missed attempt starts over after the next hold.
    for (int attempt = 0; attempt < 2 && !met; attempt++) begin
      steps.find_swap("first update", trigger, trigger + 6000, t_first);
      steps.take_record();
      predicted = t_first + GUARD_CLOCKS + (1 << CAP_COLLIDE_DEPTH);
      env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
      env.drv.pulse_interf(predicted + 1 - lag, 1);
      word = HIST_RECORD_WORDS * steps.hist_next + $urandom_range(0, HIST_RECORD_WORDS - 1);
      slice = $urandom_range(0, CAP_SLICES - 1);
      old_word = steps.hist_word[word];
      steps.select(CAP_RAM_HISTORY, word, slice);
      setup = predicted + 1 - CAP_COLLIDE_TAKE_LEAD;
      steps.read_at(setup, data, done, ok);
      tb_check(ok, "capture_collide: bus busy before the update's swap");
      steps.find_swap("next update", t_first + 1, predicted + 400, t_next);
      steps.take_record();
      steps.abort_trigger("abort during a read", predicted + 1 - lag, predicted + 400, trigger);
      $display("capture_collide: update swaps in clocks %0d and %0d, abort trigger in %0d",
               t_first, t_next, trigger);
      met = trigger >= setup + CAP_COLLIDE_TAKE_LEAD && trigger < t_next + HIST_RECORD_WORDS;
      take = tic_cap_collide_steps::expected_done(setup, t_next, 1'b1) - CAP_COLLIDE_ANSWER;
      expected = tic_cap_collide_steps::slice_of((take >= t_next) ? steps.hist_word[word] :
                                                 old_word, slice);
      tb_check(done == take + CAP_COLLIDE_ANSWER && data === expected, $sformatf(
               "capture_collide: history word %0d slice %0d read with setup in clock %0d, update swap in %0d, abort trigger in %0d: completed in %0d with 0x%08h, expected %0d with 0x%08h",
               word,
               slice,
               setup,
               t_next,
               trigger,
               done,
               data,
               take + CAP_COLLIDE_ANSWER,
               expected
               ));
      steps.finish_capture(trigger, MODE_16WAY, cap, "abort capture during a read");
      steps.expect_status(1'b0, 1'b1, 1'b0, 3'b010, "abort capture during a read");
      steps.check_some_words(cap, "abort capture during a read");
      steps.check_newest_record("update record during an abort");
    end
    tb_check(met, "capture_collide: no abort trigger came while a history read waited");
  end
  env.vif.wait_cycles(100);
endtask
