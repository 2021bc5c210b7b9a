// HOST REQUESTS AT THE END OF A CAPTURE AND AT MODE_DONE
// A host capture with trigger clock t ends in clock e = t + 305 in 16-way mode: BUSY is set up to
// e, DONE from e + 1, and IRQ_STATUS.CAPTURE_DONE from e + 2, so its event is that of clock
// e + 1. A mode commit written in clock W with nothing in flight and calibration off has its
// commit point C = W + 1, and MODE_DONE is the event of clock C + 129. Triggers, W1C writes and
// IRQ_ENABLE writes are placed on these clocks, and irq_o is the registered OR of the status
// and the enables of the clock before.
localparam int END_CAPTURE_CLOCKS = CAP_TAP_DELAY + CAP_WORDS - 1;  // t to e
localparam logic [31:0] END_CAPTURE_DONE = 32'h1 << IRQ_CAPTURE_DONE;
localparam logic [31:0] END_MODE_DONE = 32'h1 << IRQ_MODE_DONE;
localparam logic [31:0] END_COMMIT_DONE = 32'h1 << IRQ_COMMIT_DONE;

// a CAP_DATA read during a fill
typedef struct {
  bit corrected;
  int word;
  int slice;
  int unsigned setup;
  int unsigned complete;
  logic [31:0] data;
} end_read_t;

class tic_end_steps;

  tic_env env;
  tic_capture_steps cap;
  string name;

  function new(tic_env env, string name);
    this.env = env;
    this.name = name;
    cap = new(env, name);
  endfunction

  // a transfer whose access clock is complete, with the bus idle or the last transfer ended
  task automatic access_at(int unsigned complete, bit write, logic [11:0] addr, logic [31:0] wdata,
                           output logic [31:0] rdata, input string what);
    bit err;
    if (env.vif.cycle + 2 > complete) begin
      tb_fail($sformatf("%s: %s, too late for an access in clock %0d", name, what, complete));
      rdata = 'x;
      return;
    end
    while (env.vif.cycle + 2 < complete) env.vif.wait_cycles(1);
    env.apb.transfer(write, addr, wdata, write ? 4'hF : 4'h0, rdata, err);
    tb_check(!err && env.apb.last_end_cycle == complete, $sformatf(
             "%s: %s, access in clock %0d with pslverr %0d, expected clock %0d",
             name,
             what,
             env.apb.last_end_cycle,
             err,
             complete
             ));
  endtask

  function void expect_cap(logic [31:0] value, bit busy, bit done, bit missed, logic [2:0] source,
                           string what);
    cap_status_t seen = cap_status_t'(value[$bits(cap_status_t)-1:0]);
    tb_check(
        seen.busy == busy && seen.done == done && seen.missed == missed && seen.source == source,
        $sformatf(
        "%s: %s, CAP_STATUS busy %0d done %0d missed %0d source %03b, expected %0d %0d %0d %03b",
        name,
        what,
        seen.busy,
        seen.done,
        seen.missed,
        seen.source,
        busy,
        done,
        missed,
        source
        ));
  endfunction

  // irq_o from clock first on, one character of the pattern per clock
  task automatic expect_irq(int unsigned first, string pattern, string what);
    while (env.vif.cycle <= first + pattern.len()) env.vif.wait_cycles(1);
    for (int i = 0; i < pattern.len(); i++)
      tb_check(env.mon.irq_at[first+i] === (pattern[i] == "1"), $sformatf(
               "%s: %s, irq_o %b in clock %0d, expected %s",
               name,
               what,
               env.mon.irq_at[first+i],
               first + i,
               pattern.substr(
                   i, i
               )
               ));
  endtask

  task automatic trigger(output int unsigned t);
    cap.trigger(t);
  endtask

endclass

// TRIGGERS IN e - 1, e AND e + 1
task automatic test_capture_end_trigger(tic_env env);
  tic_end_steps steps = new(env, "capture_end_trigger");
  cap_expect_t first;
  cap_expect_t second;
  logic [31:0] value;
  int unsigned t;
  int unsigned e;

  tb_watchdog_cycles = 60000;
  capture_setup(env, MODE_16WAY);
  steps.cap.set_ctrl(CAP_HOST);
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  env.write_reg(ADDR_IRQ_ENABLE, END_CAPTURE_DONE);

  // READS AT THE END OF A FILL
  // A read set up in p takes its buffer in the first clock s from p + 2 on in which the buffer
  // takes no word, and completes in s + 4. The raw buffer takes its last word in t + 255 and the
  // corrected one in e, so a read set up from four clocks before either end to one clock after
  // it completes in the fifth clock after the end or in p + 6, whichever is later.
  for (int k = 0; k < 12; k++) begin
    bit corrected = (k >= 6);
    int offset = (k % 6) - 4;
    int word = $urandom_range(0, CAP_WORDS - 1);
    int slice = $urandom_range(0, CAP_SLICES - 1);
    int unsigned last;
    int unsigned p;
    int unsigned complete;
    cap_sel_t sel;
    cap_word_t expected;
    string buffer = pick_text(corrected, "corrected", "raw");
    string what = $sformatf("%s read set up %0d clocks from its last word", buffer, offset);
    steps.trigger(t);
    last = corrected ? t + END_CAPTURE_CLOCKS : t + CAP_WORDS - 1;
    p = last + offset;
    sel.ram = corrected ? CAP_RAM_CORR : CAP_RAM_RAW;
    sel.word = CAP_ADDR_W'(word);
    sel.slice = CAP_SLICE_IDX_W'(slice);
    steps.access_at(p - 1, 1'b1, ADDR_CAP_ADDR, 32'(sel), value, what);
    env.apb.read(ADDR_CAP_DATA, value);
    complete = ((p + 2 > last + 1) ? p + 2 : last + 1) + 4;
    tb_check(env.apb.last_end_cycle == complete, $sformatf(
             "capture_end_trigger: %s, completed in clock %0d, expected %0d (setup %0d, last word %0d)",
             what,
             env.apb.last_end_cycle,
             complete,
             p,
             last
             ));
    steps.cap.finish_capture(t, MODE_16WAY, first, what);
    expected = corrected ? first.corrected[word] : first.raw[word];
    tb_check(value == expected[slice*CAP_SLICE_W+:CAP_SLICE_W], $sformatf(
             "capture_end_trigger: %s, word %0d slice %0d is 0x%08h, expected 0x%08h",
             what,
             word,
             slice,
             value,
             expected[slice*CAP_SLICE_W+:CAP_SLICE_W]
             ));
    env.vif.wait_cycles(10);
  end
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);

  // STATUS READS AROUND e
  // CAP_STATUS set up in e and e + 1, IRQ_STATUS in e + 1 and e + 2
  for (int k = 0; k < 2; k++) begin
    string what = pick_text(
        k == 0, "CAP_STATUS set up in e and e + 1", "IRQ_STATUS set up in e + 1 and e + 2"
    );
    steps.trigger(t);
    e = t + END_CAPTURE_CLOCKS;
    if (k == 0) begin
      steps.access_at(e + 1, 1'b0, ADDR_CAP_STATUS, '0, value, what);
      steps.expect_cap(value, 1'b1, 1'b0, 1'b0, 3'b001, {what, ", in e"});
      env.apb.read(ADDR_CAP_STATUS, value);
      steps.expect_cap(value, 1'b0, 1'b1, 1'b0, 3'b001, {what, ", in e + 1"});
    end else begin
      steps.access_at(e + 2, 1'b0, ADDR_IRQ_STATUS, '0, value, what);
      tb_check(value[9:0] == 10'h0, $sformatf(
               "capture_end_trigger: %s, IRQ_STATUS 0x%03h in e + 1", what, value[9:0]));
      env.apb.read(ADDR_IRQ_STATUS, value);
      tb_check(value[9:0] == END_CAPTURE_DONE[9:0], $sformatf(
               "capture_end_trigger: %s, IRQ_STATUS 0x%03h in e + 2", what, value[9:0]));
    end
    env.vif.wait_cycles(10);
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  end

  // d of 2 is a trigger in e with HOST cleared during the capture, which is not a trigger at all
  for (int d = -1; d <= 2; d++) begin
    int at = (d == 2) ? 0 : d;
    bit enabled = (d != 2);
    string what = (d == 2) ? "trigger in e with HOST cleared" : $sformatf(
        "second trigger in e %s %0d", pick_text(d < 0, "-", "+"), (d < 0) ? -d : d
    );
    steps.trigger(t);
    e = t + END_CAPTURE_CLOCKS;
    if (!enabled) steps.cap.set_ctrl(32'h0);
    steps.access_at(e + at - 2, 1'b0, ADDR_CAP_STATUS, '0, value, what);
    steps.expect_cap(value, 1'b1, 1'b0, 1'b0, 3'b001, {what, ", read set up before the trigger"});
    steps.access_at(e + at, 1'b1, ADDR_COMMIT, 32'h1 << COMMIT_CAPTURE, value, what);
    env.apb.read(ADDR_CAP_STATUS, value);
    if (at < 0) steps.expect_cap(value, 1'b1, 1'b0, 1'b1, 3'b001, {what, ", read set up in e"});
    else if (at == 0)
      steps.expect_cap(value, 1'b0, 1'b1, enabled, 3'b001, {what, ", read set up in e + 1"});
    else steps.expect_cap(value, 1'b1, 1'b0, 1'b0, 3'b001, {what, ", read set up in e + 2"});
    env.apb.read(ADDR_IRQ_STATUS, value);
    tb_check(value[9:0] == END_CAPTURE_DONE[9:0], $sformatf(
             "capture_end_trigger: %s, IRQ_STATUS 0x%03h in clock %0d, expected CAPTURE_DONE alone",
             what,
             value[9:0],
             env.apb.last_end_cycle - 1
             ));

    // The corrected buffer takes no word in the 50 clocks after the new start, so it is read at
    // once, and its word 255 is the output of clock e, the last word of the capture before.
    if (at > 0) begin
      logic [31:0] data;
      int waits;
      int slice = $urandom_range(0, CAP_SLICES - 1);
      steps.cap.read_slice(CAP_RAM_CORR, CAP_WORDS - 1, slice, data, waits);
      tb_check(
          waits == CAP_FAST_WAITS && env.mon.tvalid_at[e] &&
                   data == env.mon.tdata_at[e][slice*CAP_SLICE_W+:CAP_SLICE_W],
          $sformatf(
          "capture_end_trigger: %s, corrected word 255 slice %0d read with %0d wait states is 0x%08h, the output of clock e is 0x%08h",
          what,
          slice,
          waits,
          data,
          env.mon.tdata_at[e][slice*CAP_SLICE_W+:CAP_SLICE_W]
          ));
    end
    steps.expect_irq(e + 1, "0011", what);

    if (at <= 0) begin
      // the capture in progress goes on unchanged and keeps MISSED
      steps.cap.finish_capture(t, MODE_16WAY, first, what);
      steps.cap.check_some_words(first, what);
      steps.cap.expect_status(1'b0, 1'b1, enabled, 3'b001, {what, ", after the capture"});
    end else begin
      // a new capture with trigger clock e + 1, and the end event of the last one kept
      steps.cap.finish_capture(e + 1, MODE_16WAY, second, what);
      steps.cap.check_some_words(second, what);
      steps.cap.expect_status(1'b0, 1'b1, 1'b0, 3'b001, {what, ", after the new capture"});
    end
    if (!enabled) steps.cap.set_ctrl(CAP_HOST);
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    env.vif.wait_cycles(20);
  end

  // 8-WAY, TRIGGERS IN e AND e + 1
  // Word 0 is taken in t or t + 1, whichever is a beat slot 50 clocks on, and the slots repeat
  // every other clock, so the slot of t + 50 is that of t - 2.
  env.set_ctrl(1'b0, MODE_8WAY);
  env.commit("to 8-way mode");
  env.wait_swaps_seen(1000);
  env.drv.scramble_odd = 1'b1;
  env.vif.wait_cycles(LATENCY + 20);
  for (int d = 0; d <= 1; d++) begin
    string what = $sformatf("8-way, second trigger in e + %0d", d);
    int unsigned w0;
    steps.trigger(t);
    w0 = env.mon.tvalid_at[t-2] ? t : t + 1;
    e  = w0 + CAP_TAP_DELAY + 2 * (CAP_WORDS - 1);
    steps.access_at(e + d, 1'b1, ADDR_COMMIT, 32'h1 << COMMIT_CAPTURE, value, what);
    env.apb.read(ADDR_CAP_STATUS, value);
    if (d == 0) steps.expect_cap(value, 1'b0, 1'b1, 1'b1, 3'b001, {what, ", read set up in e + 1"});
    else steps.expect_cap(value, 1'b1, 1'b0, 1'b0, 3'b001, {what, ", read set up in e + 2"});
    if (d == 0) begin
      steps.cap.finish_capture(t, MODE_8WAY, first, what);
      tb_check(first.last == e, $sformatf(
               "capture_end_trigger: %s, the test placed e in clock %0d, the capture ends in %0d",
               what,
               e,
               first.last
               ));
      steps.cap.check_some_words(first, what);
      steps.cap.expect_status(1'b0, 1'b1, 1'b1, 3'b001, {what, ", after the capture"});
    end else begin
      steps.cap.finish_capture(e + 1, MODE_8WAY, second, what);
      steps.cap.check_some_words(second, what);
      steps.cap.expect_status(1'b0, 1'b1, 1'b0, 3'b001, {what, ", after the new capture"});
    end
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    env.vif.wait_cycles(20);
  end

  // 8-WAY READS DURING A FILL
  // Each buffer takes a word every other clock, so a read set up in p takes its buffer in p + 2,
  // or in p + 3 when p + 2 is the clock of a word of that buffer, and completes four clocks
  // later. A word taken before that clock holds the new capture's beat, any other word the
  // previous capture's.
  begin
    end_read_t   reads[$];
    int unsigned w0;
    steps.trigger(t);
    w0 = env.mon.tvalid_at[t-2] ? t : t + 1;
    while (env.vif.cycle < w0 + CAP_TAP_DELAY + 2 * CAP_WORDS + 4) begin
      end_read_t r;
      cap_sel_t sel;
      int unsigned setup;
      env.vif.wait_cycles($urandom_range(0, 1));
      r.corrected = $urandom_range(0, 1);
      r.word = $urandom_range(0, CAP_WORDS - 1);
      r.slice = $urandom_range(0, CAP_SLICES - 1);
      sel.ram = r.corrected ? CAP_RAM_CORR : CAP_RAM_RAW;
      sel.word = CAP_ADDR_W'(r.word);
      sel.slice = CAP_SLICE_IDX_W'(r.slice);
      env.apb.write(ADDR_CAP_ADDR, 32'(sel));
      r.setup = env.apb.last_end_cycle + 1;
      env.apb.read(ADDR_CAP_DATA, r.data);
      r.complete = env.apb.last_end_cycle;
      reads.push_back(r);
    end
    steps.cap.finish_capture(t, MODE_8WAY, first, "8-way reads during a fill");
    tb_check(first.first == w0, $sformatf(
             "capture_end_trigger: 8-way reads during a fill, raw word 0 in clock %0d, the test placed it in %0d",
             first.first,
             w0
             ));
    foreach (reads[i]) begin
      end_read_t r = reads[i];
      int unsigned start = r.corrected ? w0 + CAP_TAP_DELAY : w0;
      int unsigned taken = start + 2 * r.word;
      int unsigned s = r.setup + 2;
      bit fresh;
      cap_word_t word;
      if (s >= start && s <= start + 2 * (CAP_WORDS - 1) && (s - start) % 2 == 0) s++;
      fresh = taken < s;
      if (r.corrected) word = fresh ? first.corrected[r.word] : second.corrected[r.word];
      else word = fresh ? first.raw[r.word] : second.raw[r.word];
      tb_check(r.complete == s + 4 && r.data == word[r.slice*CAP_SLICE_W+:CAP_SLICE_W], $sformatf(
               "capture_end_trigger: 8-way %s read of word %0d slice %0d set up in clock %0d (first word in %0d) completed in %0d with 0x%08h, expected %0d with 0x%08h of the %s capture",
               pick_text(
                   r.corrected, "corrected", "raw"
               ),
               r.word,
               r.slice,
               r.setup,
               start,
               r.complete,
               r.data,
               s + 4,
               word[r.slice*CAP_SLICE_W+:CAP_SLICE_W],
               pick_text(
                   fresh, "new", "previous"
               )
               ));
    end
    $display("capture_end_trigger: %0d reads during an 8-way fill", reads.size());
  end
  env.vif.wait_cycles(200);
endtask

// W1C AND IRQ_ENABLE AROUND CAPTURE_DONE AND MODE_DONE
task automatic test_irq_w1c_edge(tic_env env);
  tic_end_steps steps = new(env, "irq_w1c_edge");
  logic [31:0] value;
  int unsigned t;
  int unsigned e;
  int unsigned w;
  int unsigned c;

  tb_watchdog_cycles = 60000;
  capture_setup(env, MODE_16WAY);
  steps.cap.set_ctrl(CAP_HOST);
  env.write_reg(ADDR_IRQ_ENABLE, END_CAPTURE_DONE);

  // W1C OF EVERY BIT IN e, e + 1 AND e + 2
  // COMMIT_DONE of the release commit is pending, and the W1C of all bits must clear it.
  for (int k = 0; k <= 2; k++) begin
    string what = $sformatf("W1C in e + %0d", k);
    bit kept = (k < 2);
    env.apb.read(ADDR_IRQ_STATUS, value);
    tb_check(value[9:0] == END_COMMIT_DONE[9:0], $sformatf(
             "irq_w1c_edge: %s, IRQ_STATUS 0x%03h before the capture, expected COMMIT_DONE alone",
             what,
             value[9:0]
             ));
    steps.trigger(t);
    e = t + END_CAPTURE_CLOCKS;
    steps.access_at(e + k, 1'b1, ADDR_IRQ_STATUS, 32'h3FF, value, what);
    env.vif.wait_cycles(4);
    env.apb.read(ADDR_IRQ_STATUS, value);
    tb_check(value[9:0] == (kept ? END_CAPTURE_DONE[9:0] : 10'h0), $sformatf(
             "irq_w1c_edge: %s, IRQ_STATUS 0x%03h after the W1C, expected 0x%03h",
             what,
             value[9:0],
             kept ? END_CAPTURE_DONE[9:0] : 10'h0
             ));
    if (kept) steps.expect_irq(e + 1, "001111", what);
    else steps.expect_irq(e + 1, "001000", what);

    // a plain commit sets COMMIT_DONE for the next round
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    random_commit(env, $sformatf("commit after the %s", what));
    env.vif.wait_cycles(10);
  end
  env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);

  // IRQ_ENABLE WRITTEN IN e + 1 AND e + 2
  // set in e + 1: irq_o from e + 3; set in e + 2: from e + 4; cleared in e + 2: high in e + 3
  // alone; cleared in e + 1: never high
  for (int k = 0; k < 4; k++) begin
    bit set = (k < 2);
    int unsigned at;
    string what = $sformatf(
        "IRQ_ENABLE %s in e + %0d", pick_text(set, "set", "cleared"), 1 + k % 2
    );
    env.write_reg(ADDR_IRQ_ENABLE, set ? 32'h0 : END_CAPTURE_DONE);
    steps.trigger(t);
    e  = t + END_CAPTURE_CLOCKS;
    at = e + 1 + (k % 2);
    steps.access_at(at, 1'b1, ADDR_IRQ_ENABLE, set ? END_CAPTURE_DONE : 32'h0, value, what);
    env.image[ADDR_IRQ_ENABLE] = set ? END_CAPTURE_DONE : 32'h0;
    case (k)
      0: steps.expect_irq(e + 1, "00111", what);
      1: steps.expect_irq(e + 1, "00011", what);
      2: steps.expect_irq(e + 1, "00000", what);
      default: steps.expect_irq(e + 1, "00100", what);
    endcase
    env.apb.read_check(ADDR_IRQ_STATUS, END_CAPTURE_DONE, 32'h3FF, {what, ", IRQ_STATUS"});
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
  end

  // MODE_DONE, W1C IN C + 129 AND C + 130
  env.write_reg(ADDR_IRQ_ENABLE, END_MODE_DONE);
  for (int k = 0; k < 2; k++) begin
    mode_e mode = (k == 0) ? MODE_8WAY : MODE_16WAY;
    string what = $sformatf("W1C of MODE_DONE in C + %0d", 129 + k);
    int unsigned first_new = 0;
    env.wait_swaps_seen(1000);
    env.vif.wait_cycles(200);
    env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    env.set_ctrl(1'b0, mode);
    env.commit_write(w);
    env.commit_expect(what, w);
    c = w + 1;
    steps.access_at(c + 129 + k, 1'b1, ADDR_IRQ_STATUS, END_MODE_DONE, value, what);
    env.apb.read(ADDR_IRQ_STATUS, value);
    tb_check(value[IRQ_MODE_DONE] == (k == 0), $sformatf(
             "irq_w1c_edge: %s, MODE_DONE %0d after the W1C, expected %0d",
             what,
             value[IRQ_MODE_DONE],
             k == 0
             ));
    if (k == 0) steps.expect_irq(c + 130, "0111", what);
    else steps.expect_irq(c + 130, "0100", what);

    // C from the output: the first beat of the new mode comes in C + 183 or C + 182
    while (env.vif.cycle < w + 400) env.vif.wait_cycles(1);
    for (int unsigned x = w + 100; x < w + 400 && first_new == 0; x++)
    if (env.mon.tvalid_at[x]) first_new = x;
    tb_check(first_new == c + ((k == 0) ? 183 : 182), $sformatf(
             "irq_w1c_edge: %s, first beat of the new mode in clock %0d, C = %0d gives %0d",
             what,
             first_new,
             c,
             c + ((k == 0) ? 183 : 182)
             ));
    env.wait_swaps_seen(1000);
  end

  // COMMIT_DONE, READ SET UP AND W1C IN x - 1, x AND x + 1
  // The event of a commit's swap in clock t is that of clock x = t + 1. The swap clock comes from
  // the output, where the new bank's first beat leaves in t + 50, and the probes are placed by the
  // delay of the first commit, so they are repeated until every offset has been met.
  begin
    int delay = -1;
    bit met[2][3];
    int tries = 0;
    env.write_reg(ADDR_IRQ_ENABLE, END_COMMIT_DONE);
    while (tries < 40 && !(met[0][0] && met[0][1] && met[0][2] && met[1][0] && met[1][1] &&
                           met[1][2])) begin
      int offset = tries % 3 - 1;
      bit clear = (tries / 3) % 2;
      int unsigned planned;
      int unsigned probe_at = 0;
      int unsigned clear_at;
      int unsigned read_at;
      int unsigned x;
      int seen_offset;
      bit expected;
      longint least, most;
      bit probed;
      string what;
      tries++;
      env.wait_swaps_seen(1000);
      env.vif.wait_cycles(20);
      env.apb.write(ADDR_IRQ_STATUS, 32'h3FF);
      clear_at = env.apb.last_end_cycle;
      randomize_ovr(env, 4);
      env.commit_write(w);
      env.commit_expect($sformatf("COMMIT_DONE probe %0d", tries), w);
      planned = w + delay + 1;
      probed = delay >= 0 && env.vif.cycle + 3 <= planned + offset;
      if (probed) begin
        if (clear) begin
          steps.access_at(planned + offset, 1'b1, ADDR_IRQ_STATUS, END_COMMIT_DONE, value,
                          "COMMIT_DONE W1C");
          probe_at = env.apb.last_end_cycle;
          clear_at = probe_at;
          env.vif.wait_cycles(20);
          env.apb.read(ADDR_IRQ_STATUS, value);
        end else begin
          steps.access_at(planned + offset + 1, 1'b0, ADDR_IRQ_STATUS, '0, value,
                          "COMMIT_DONE read");
          probe_at = env.apb.last_end_cycle - 1;
        end
      end
      read_at = env.apb.last_end_cycle;
      env.wait_swaps_seen(1000);
      tb_check(env.sb.swap_first != 0 && env.sb.swap_first == env.sb.swap_last, $sformatf(
               "irq_w1c_edge: swap of COMMIT_DONE probe %0d not placed on the output, clocks %0d to %0d",
               tries,
               env.sb.swap_first,
               env.sb.swap_last
               ));
      x = env.sb.swap_first + 1;
      if (delay < 0) begin
        delay = int'(env.sb.swap_first - w);
        $display("irq_w1c_edge: commit written in clock %0d swaps in clock %0d", w,
                 env.sb.swap_first);
        continue;
      end
      if (!probed) continue;
      seen_offset = int'(probe_at) - int'(x);
      if (seen_offset >= -1 && seen_offset <= 1) met[clear][seen_offset+1] = 1'b1;
      expected = clear ? seen_offset <= 0 : seen_offset >= 1;
      what = $sformatf(
          "COMMIT_DONE %s in clock %0d, x = %0d", pick_text(clear, "W1C", "read set up"), probe_at, x
      );
      tb_check(value[IRQ_COMMIT_DONE] == expected, $sformatf(
               "irq_w1c_edge: %s, IRQ_STATUS 0x%03h, COMMIT_DONE expected %0d",
               what,
               value[9:0],
               expected
               ));
      while (env.sb.model_cycle < read_at + 20) env.vif.wait_cycles(1);
      env.sb.event_bounds(tic_scoreboard::EV_COMMIT_DONE, clear_at + 1, read_at, least, most);
      tb_check(least == most && least == longint'(expected), $sformatf(
               "irq_w1c_edge: %s, the model has %s COMMIT_DONE events for the read in clock %0d",
               what,
               range_text(
                   least, most
               ),
               read_at
               ));
      if (!clear || seen_offset <= 0) steps.expect_irq(x, "0011", what);
      else steps.expect_irq(x, "00100", what);
    end
    tb_check(met[0][0] && met[0][1] && met[0][2] && met[1][0] && met[1][1] && met[1][2],
             $sformatf("irq_w1c_edge: COMMIT_DONE probes did not meet every offset in %0d commits",
                       tries));
  end
  env.vif.wait_cycles(200);
endtask
