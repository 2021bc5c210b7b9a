// CAPTURE ACROSS A MODE SWITCH
// A host capture is started 100 clocks before the commit point C of a mode change with
// calibration off, so its 256 words hold the last beats of the old mode, the drain and the first
// beats of the new mode. The words of the old mode follow the rule of their mode from w_0, and
// the beats of the new mode start with the first one after the drain (input clock C + 129, or
// the pair C + 129 and C + 130) and follow in order on the slots of the new mode. Bubbles are
// stored as zero. "Capture" in doc/interface.rst does not say how many beat slots the drain
// gives, so their number is only printed and held within the 64 and 129 slots of the two modes.
// Every corrected word of a beat is the output of the clock that beat leaves in, and the history
// record of each mode commit holds the model's bank for the new mode.
localparam int CAPTURE_MODE_LEAD = 100;  // trigger clock before C
localparam int CAPTURE_MODE_FEWEST = MODE_DRAIN_CLOCKS / 2;
localparam int CAPTURE_MODE_MOST = MODE_DRAIN_CLOCKS + 1;

class tic_capture_mode_steps extends tic_capture_steps;

  tic_cal_steps cal;
  tic_collide_steps collide;

  function new(tic_env env, string name);
    super.new(env, name);
    cal = new(env);
    collide = new(env, cal);
  endfunction

  // the raw and corrected words of one beat slot, whose last input clock is c
  task automatic check_beat(int a, int unsigned c, mode_e mode, cap_word_t raw, string what);
    cap_word_t corrected;
    int unsigned out = c + LATENCY;
    tb_check(raw === raw_beat(c, mode), $sformatf(
             "%s: %s, raw word %0d is %h, expected the beat of input clock %0d (%s) %h",
             name,
             what,
             a,
             raw,
             c,
             mode.name(),
             raw_beat(c, mode)
             ));
    read_word(CAP_RAM_CORR, a, corrected);
    tb_check(tvalid_at.exists(out) && tvalid_at[out], $sformatf(
             "%s: %s, no output beat in clock %0d for word %0d", name, what, out, a));
    tb_check(tdata_at.exists(out) && corrected === tdata_at[out], $sformatf(
             "%s: %s, corrected word %0d is %h, expected the output of clock %0d %h",
             name,
             what,
             a,
             corrected,
             out,
             tdata_at.exists(out) ? tdata_at[out] : 'x
             ));
  endtask

  // The newest history record holds the bank of the mode commit's swap, built for the new mode.
  task automatic check_newest_record(string what);
    cap_status_t value;
    int record;
    int epoch = env.sb.last_epoch;
    bank_t bank;
    status(value);
    record = (int'(value.hist_next) + HIST_RECORDS - 1) % HIST_RECORDS;
    if (!env.sb.bank_of_epoch.exists(epoch)) begin
      tb_fail($sformatf("%s: %s, the model has no bank of epoch %0d", name, what, epoch));
      return;
    end
    bank = env.sb.bank_of_epoch[epoch];
    for (int k = 0; k < HIST_RECORD_WORDS; k++) begin
      cap_word_t word;
      read_word(CAP_RAM_HISTORY, HIST_RECORD_WORDS * record + k, word);
      for (int i = 0; i < HIST_LANES_PER_WORD; i++) begin
        int lane = HIST_LANES_PER_WORD * k + i;
        hist_lane_t field = word[HIST_LANE_W*i+:HIST_LANE_W];
        tb_check(field.gain == bank[lane].gain && field.offset == bank[lane].offset &&
                     field.r == bank[lane].r && int'(field.epoch) == epoch, $sformatf(
                 "%s: %s, record %0d lane %0d holds gain %0d offset %0d r %0d epoch %0d, expected %0d %0d %0d %0d",
                 name, what, record, lane, int'(field.gain), int'(field.offset), int'(field.r),
                 int'(field.epoch), int'(bank[lane].gain), int'(bank[lane].offset),
                 int'(bank[lane].r), epoch));
      end
    end
    $display("%s: %s, record %0d of epoch %0d read", name, what, record, epoch);
  endtask

  // In 8-way mode pair_cut puts C on the first clock of a pair.
  task automatic across(mode_e mode, bit pair_cut, string what);
    mode_e old_mode = (mode == MODE_8WAY) ? MODE_16WAY : MODE_8WAY;
    int old_step = (old_mode == MODE_8WAY) ? 2 : 1;
    int new_step = (mode == MODE_8WAY) ? 2 : 1;
    int unsigned t;
    int unsigned point;
    int unsigned first;
    int unsigned last_old;
    int unsigned first_new;
    int unsigned origin = env.sb.segment_first_clock;
    int unsigned last_busy;
    int unsigned first_done;
    cap_word_t raw[CAP_WORDS];
    int a = 0;
    int bubbles = 0;
    int old_words = 0;

    // TRIGGER, THEN THE MODE COMMIT
    collide.set_ctrl(1'b0, mode, 1'b0);
    t = env.vif.cycle + 10;
    if (old_mode == MODE_8WAY && ((t + CAPTURE_MODE_LEAD - origin) % 2 == 0) != pair_cut) t++;
    collide.idle_to(t, what);
    begin
      int unsigned target = t;
      trigger(t);
      collide.check_clock(target, {what, ", COMMIT.CAPTURE"});
    end
    collide.apply(what, t + CAPTURE_MODE_LEAD - 1);
    point = t + CAPTURE_MODE_LEAD;
    last_old = point;
    if (old_mode == MODE_8WAY && (point - origin) % 2 == 0) last_old = point - 1;
    first_new = point + MODE_DRAIN_CLOCKS + 1 + ((mode == MODE_8WAY) ? 1 : 0);
    poll_end(t, MODE_8WAY, last_busy, first_done);
    tb_check(first_done != 0, $sformatf("%s: %s, capture not done", name, what));
    while (env.vif.cycle < first_new + LATENCY + 2 * CAP_WORDS) env.vif.wait_cycles(1);
    snapshot(t - LATENCY - 4, env.vif.cycle - 1);
    expect_status(1'b0, 1'b1, 1'b0, 3'b001, what);

    // WORD 0 ON THE RULE OF THE OLD MODE
    first = t;
    if (old_mode == MODE_8WAY && !(tvalid_at.exists(t + CAP_TAP_DELAY) && tvalid_at[t+CAP_TAP_DELAY]))
      first = t + 1;
    for (int k = 0; k < CAP_WORDS; k++) read_word(CAP_RAM_RAW, k, raw[k]);

    // OLD MODE
    for (int unsigned c = first - CAP_RAW_AHEAD; c <= last_old && a < CAP_WORDS; c += old_step)
    begin
      check_beat(a, c, old_mode, raw[a], {what, ", old mode"});
      a++;
      old_words++;
    end

    // DRAIN
    while (a < CAP_WORDS && raw[a] == '0) begin
      a++;
      bubbles++;
    end
    $display("%s: %s, C = %0d, trigger in C - %0d, %0d words of the old mode, %0d bubble words, %0d words of the new mode",
             name, what, point, CAPTURE_MODE_LEAD, old_words, bubbles, CAP_WORDS - a);
    tb_check(bubbles >= CAPTURE_MODE_FEWEST && bubbles <= CAPTURE_MODE_MOST, $sformatf(
             "%s: %s, %0d bubble words in the drain, expected %0d to %0d",
             name,
             what,
             bubbles,
             CAPTURE_MODE_FEWEST,
             CAPTURE_MODE_MOST
             ));

    // NEW MODE, IN ORDER FROM THE FIRST BEAT AFTER THE DRAIN
    for (int unsigned c = first_new; a < CAP_WORDS; c += new_step) begin
      check_beat(a, c, mode, raw[a], {what, ", new mode"});
      a++;
    end
    env.wait_swaps_seen(4000);
    check_newest_record({what, ", history record of the mode commit"});
  endtask

endclass

task automatic test_capture_mode_switch(tic_env env);
  tic_capture_mode_steps steps = new(env, "capture_mode_switch");
  tb_watchdog_cycles = 400000;
  env.log_images = 1'b1;
  capture_setup(env, MODE_16WAY);
  env.drv.scramble_odd = 1'b1;
  steps.set_ctrl(CAP_HOST | CAP_HISTORY);
  env.vif.wait_cycles(100);
  steps.across(MODE_8WAY, 1'b0, "16 to 8");
  env.wait_swaps_seen(4000);
  env.vif.wait_cycles(200);
  steps.across(MODE_16WAY, 1'b0, "8 to 16, C the second clock of a pair");
  env.wait_swaps_seen(4000);
  env.vif.wait_cycles(200);
  steps.across(MODE_8WAY, 1'b0, "16 to 8, second pass");
  env.wait_swaps_seen(4000);
  env.vif.wait_cycles(200);
  steps.across(MODE_16WAY, 1'b1, "8 to 16, C the first clock of a pair");
  env.wait_swaps_seen(4000);
endtask
