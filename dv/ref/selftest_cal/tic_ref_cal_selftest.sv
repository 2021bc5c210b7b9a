module tic_ref_cal_selftest;

  import tic_pkg::*;
  import tic_reg_pkg::*;
  import tic_ref_pkg::*;
  import tic_src_pkg::*;
  import tic_selftest_pkg::*;
  import tic_qual_pkg::*;
  import tic_ref_cal_pkg::*;

  localparam longint INTERVAL = 300;  // phase LSB per 16-way sample in the hand cases

  function automatic applied_t default_applied(mode_e mode);
    return reset_applied(mode, 1'b1);
  endfunction

  // BATCH, MU and CONV at their reset values
  function automatic batch_cfg_t default_cfg();
    batch_cfg_t cfg;
    cfg.depth_log2 = DEPTH_LOG2_W'(DEPTH_LOG2_DEFAULT);
    cfg.duty = '0;
    cfg.mu_gain = 4'd1;
    cfg.mu_offset = 4'd1;
    cfg.mu_skew = 4'd0;
    cfg.leak_gain = '0;
    cfg.leak_offset = '0;
    cfg.leak_skew = '0;
    cfg.conv_thresh = 16'd64;
    return cfg;
  endfunction

  function automatic beat_t make_beat(mode_e mode, lanes_t data, bit guard, bit first, bit last);
    beat_t beat = '0;
    beat.side.valid = 1'b1;
    beat.side.slot = 1'b1;
    beat.side.mode = mode;
    beat.side.guard = guard;
    beat.side.batch_first = first;
    beat.side.batch_last = last;
    beat.data = data;
    return beat;
  endfunction

  function automatic lanes_t all_lanes(longint value);
    lanes_t data;
    for (int lane = 0; lane < NUM_LANES; lane++) data[lane] = sample_t'(value);
    return data;
  endfunction

  // phase words of one clock, channel m at base + INTERVAL m + late[m]
  function automatic phase_vec_t phases(mode_e mode, longint base, longint late[NUM_CHANNELS],
                                        bit valid = 1'b1, bit first = 1'b0);
    phase_vec_t vec;
    vec.valid = valid;
    vec.mode  = mode;
    vec.first = first;
    for (int m = 0; m < NUM_CHANNELS; m++)
    vec.phase[m] = phase_t'((base + INTERVAL * m + late[m]) & (PHASE_SPAN - 1));
    return vec;
  endfunction

  function automatic chan_sums_t zeros();
    chan_sums_t value;
    foreach (value[m]) value[m] = 0;
    return value;
  endfunction

  // accumulation clocks with constant lateness, after one guard clock; returns the closing result
  function automatic bit run_batch(tic_ref_skew_est est, mode_e mode, ref longint base,
                                   input longint late[NUM_CHANNELS], input int clocks,
                                   output ref_skew_result_t result, input int invalid_at = -100,
                                   input longint scale = 1);
    bit closed = 0;
    for (int t = -1; t < clocks; t++) begin
      phase_vec_t vec = phases(mode, base, late, t != invalid_at);
      if (scale != 1)
        for (int m = 0; m < NUM_CHANNELS; m++)
        vec.phase[m] = phase_t'((base + scale * INTERVAL * m + late[m]) & (PHASE_SPAN - 1));
      closed = est.push_clock(vec, t >= 0, t == clocks - 1, 1'b0, result);
      base += scale * INTERVAL * NUM_CHANNELS;
    end
    return closed;
  endfunction

  // DIVIDER
  task automatic test_divider();
    ref_div_t q;
    q = ref_div(1, 4);
    check(q.quot == 32768 && !q.ovf, "div 1/4");
    q = ref_div(1, 1 << 18);
    check_eq(q.quot, 1, "div tie 0.5 away from zero");
    q = ref_div(-1, 1 << 18);
    check_eq(q.quot, -1, "div tie -0.5 away from zero");
    q = ref_div(3, 1 << 18);
    check_eq(q.quot, 2, "div tie 1.5");
    q = ref_div(-5, 1 << 18);
    check_eq(q.quot, -3, "div tie -2.5");
    q = ref_div(1, 3);
    check_eq(q.quot, 43691, "div 1/3 rounds up");
    q = ref_div(-1, 3);
    check_eq(q.quot, -43691, "div -1/3 rounds down");
    q = ref_div(5, 3 << 18);
    check_eq(q.quot, 1, "div 5/6 LSB");
    q = ref_div(1, 1);
    check(q.quot == 131071 && q.ovf, "div 1 saturates with overflow");
    q = ref_div(-1, 1);
    check(q.quot == -131072 && !q.ovf, "div -1 fits");
    q = ref_div(-3, 2);
    check(q.quot == -131072 && q.ovf, "div -1.5 saturates with overflow");
    q = ref_div((longint'(1) <<< 18) - 2, longint'(1) <<< 18);
    check(q.quot == 131071 && !q.ovf, "div one LSB below one");
    q = ref_div((longint'(1) <<< 18) - 1, longint'(1) <<< 18);
    check(q.quot == 131071 && q.ovf, "div half an LSB below one rounds up and overflows");
    q = ref_div((longint'(1) <<< 48) - 1, longint'(1) <<< 48);
    check(q.quot == 131071 && q.ovf, "div rounds up to one and overflows");
    q = ref_div(-((longint'(1) <<< 48) - 1), (longint'(1) <<< 49) - 1);
    check(q.quot == -65536 && !q.ovf, "div at full width");
    q = ref_div(7, 0);
    check(q.quot == 131071 && q.ovf, "div by zero, positive");
    q = ref_div(-7, 0);
    check(q.quot == -131072 && q.ovf, "div by zero, negative");
    q = ref_div(0, 0);
    check(q.ovf, "div zero by zero");
    q = ref_div(0, 9);
    check(q.quot == 0 && !q.ovf, "div zero");
  endtask

  // GAIN AND OFFSET STATISTICS
  task automatic test_stats_16();
    tic_ref_cal_stats stats = new();
    ref_stats_t result;
    lanes_t data = all_lanes(0);
    longint values[5] = '{10, 11, 12, 13, 14};
    bit closed;

    // lane 3 runs 10 (guard) then 11 to 14 with a bubble in between
    data[3] = sample_t'(values[0]);
    data[5] = -16'sd7;
    void'(stats.push_beat(make_beat(MODE_16WAY, data, 1, 0, 0), result));
    for (int i = 1; i < 5; i++) begin
      data[3] = sample_t'(values[i]);
      data[5] = sample_t'(-7 + 4 * i);
      closed  = stats.push_beat(make_beat(MODE_16WAY, data, 0, i == 1, i == 4), result);
      check(closed == (i == 4), $sformatf("16-way close on batch_last only, beat %0d", i));
      if (i == 2) void'(stats.push_beat('0, result));
    end
    check_eq(result.highpass[3], 1, "highpass is the floor of the whole sum, 4 / 4");
    check_eq(result.highpass[5], 16, "highpass of steps of 4");
    check_eq(result.broadband[3], 121 + 144 + 169 + 196, "broadband");
    check_eq(result.offset[3], 50, "offset sum");
    check_eq(result.offset[5], -28 + 40, "negative offset sum");
    check_eq(result.samples[3], 4, "bubbles are not counted");
    check_eq(result.highpass[0], 0, "constant lane");
  endtask

  task automatic test_stats_8();
    tic_ref_cal_stats stats = new();
    ref_stats_t result;
    lanes_t data = all_lanes(0);
    bit closed;

    // channel 0 runs 100, 7 (guard beat), 10, 16 (accumulated beat)
    data[0] = 16'sd100;
    data[8] = 16'sd7;
    data[1] = 16'sd50;
    data[9] = 16'sd50;
    void'(stats.push_beat(make_beat(MODE_8WAY, data, 1, 0, 0), result));
    data[0] = 16'sd10;
    data[8] = 16'sd16;
    data[1] = 16'sd52;
    data[9] = 16'sd48;
    closed  = stats.push_beat(make_beat(MODE_8WAY, data, 0, 1, 1), result);
    check(closed, "8-way close");
    check_eq(result.highpass[0], (9 + 36) / 4,
             "8-way highpass uses lane j + 8 of the previous beat");
    check_eq(result.highpass[2], (4 + 16) / 4, "8-way highpass of channel 2");
    check_eq(result.broadband[0], 100 + 256, "8-way broadband");
    check_eq(result.offset[0], 26, "8-way offset sum");
    check_eq(result.samples[0], 2, "two samples per channel per beat");
    check_eq(result.samples[1], 0, "odd channels have no samples");
  endtask

  // SKEW ESTIMATOR
  // Only the first slip clock of an accumulated batch is an abort cause, and a slip in the
  // guard is none.
  task automatic test_slip_cause();
    tic_ref_skew_est est = new();
    ref_skew_result_t result;
    longint late[NUM_CHANNELS];
    longint base = 64000 - 2 * INTERVAL * NUM_CHANNELS;
    int causes[4];
    phase_vec_t vec;
    foreach (late[m]) late[m] = 0;
    void'(run_batch(est, MODE_16WAY, base, late, 2, result));
    check_eq(est.reference_interval(), INTERVAL, "reference before the slip cause");

    // guard clock with a slip, then accumulated clocks with slips at 1 and 3
    foreach (causes[t]) causes[t] = 0;
    for (int t = -1; t < 4; t++) begin
      late[3] = (t == -1 || t == 1 || t == 3) ? INTERVAL : 0;
      vec = phases(MODE_16WAY, base, late, 1'b1);
      void'(est.push_clock(vec, t >= 0, t == 3, 1'b0, result));
      if (t == -1) check(!est.slip_cause, "a guard slip is no abort cause");
      else causes[t] = int'(est.slip_cause);
      base += INTERVAL * NUM_CHANNELS;
    end
    check(causes[0] == 0 && causes[1] == 1 && causes[2] == 0 && causes[3] == 0,
          "only the first slip clock of the batch is a cause");
    check_eq(result.slips, 2, "two slip clocks");
  endtask

  task automatic test_skew_windows();
    tic_ref_skew_est est = new();
    ref_skew_result_t result;
    longint late[NUM_CHANNELS];
    longint base = 64000 - 2 * INTERVAL * NUM_CHANNELS;
    bit closed;
    foreach (late[m]) late[m] = 0;

    // wrap between channels 5 and 6 in the accumulated clock
    closed = run_batch(est, MODE_16WAY, base, late, 1, result);
    check(closed && result.ok, "single clock batch closes");
    check_eq(result.interval[6], INTERVAL, "wrap between two channels of one clock");
    check_eq(result.interval[0], INTERVAL, "channel 0 from channel 15 of the previous clock");
    check_eq(result.total, INTERVAL * NUM_CHANNELS, "total");
    check_eq(est.reference_interval(), INTERVAL, "reference from a clean batch");

    // an invalid clock skips itself and the next one, and keeps the reference
    closed = run_batch(est, MODE_16WAY, base, late, 4, result, 1, 2);
    check(closed, "batch with an invalid clock closes");
    check_eq(result.skipped, 2 * NUM_CHANNELS, "skipped differences");
    check_eq(result.accepted, 0, "doubled intervals slip against the reference");
    check_eq(result.slips, 2, "slip clocks");
    check(!result.ok, "a slip clears ok");
    closed = run_batch(est, MODE_16WAY, base, late, 4, result, 1);
    check_eq(result.accepted, 2 * NUM_CHANNELS, "accepted differences around the skip");
    check_eq(result.skipped, 2 * NUM_CHANNELS, "skipped again");
    check(result.ok, "skipped clocks keep ok");
    check_eq(est.reference_interval(), INTERVAL, "one slip batch keeps the reference");

    // window edges
    late[3] = INTERVAL >>> SLIP_WINDOW_SHIFT;
    closed  = run_batch(est, MODE_16WAY, base, late, 2, result);
    check(result.slips == 0 && result.accepted == 2 * NUM_CHANNELS, "both window edges pass");
    check_eq(result.interval[3], 2 * (INTERVAL + late[3]), "upper edge");
    check_eq(result.interval[4], 2 * (INTERVAL - late[3]), "lower edge");
    late[3] = (INTERVAL >>> SLIP_WINDOW_SHIFT) + 1;
    closed  = run_batch(est, MODE_16WAY, base, late, 2, result);
    check_eq(result.slips, 2, "one above the upper edge slips");
    late[3] = -((INTERVAL >>> SLIP_WINDOW_SHIFT) + 1);
    closed  = run_batch(est, MODE_16WAY, base, late, 2, result);
    check_eq(result.slips, 2, "one below the lower edge slips");
    check_eq(est.reference_interval(), 0, "two slip batches in a row clear the reference");
    test_slip_cause();

    // no reference, anything goes, and the new mean is taken
    late[3] = 120;
    closed  = run_batch(est, MODE_16WAY, base, late, 2, result);
    check(result.slips == 0 && result.ok, "no window without a reference");
    check_eq(est.reference_interval(), INTERVAL, "mean interval");

    // a skipped clock blocks the reference update
    late[3] = 0;
    closed  = run_batch(est, MODE_16WAY, base, late, 4, result, 2, 2);
    check_eq(result.slips, 2, "doubled intervals slip");
    est.clear_reference();
    closed = run_batch(est, MODE_16WAY, base, late, 4, result, 2, 2);
    check(result.ok && result.skipped == 2 * NUM_CHANNELS, "doubled intervals, one skip");
    check_eq(est.reference_interval(), 0, "no update from a batch with a skip");
    closed = run_batch(est, MODE_16WAY, base, late, 4, result, -100, 2);
    check_eq(est.reference_interval(), 2 * INTERVAL, "update from a batch with nothing skipped");

    // NOMINAL range
    est.clear_reference();
    est.nominal_min = 2 * INTERVAL - 10;
    est.nominal_max = 2 * INTERVAL + 10;
    late[3] = 10;
    closed = run_batch(est, MODE_16WAY, base, late, 2, result, -100, 2);
    check_eq(result.slips, 0, "NOMINAL edges pass");
    late[3] = 11;
    closed  = run_batch(est, MODE_16WAY, base, late, 2, result, -100, 2);
    check_eq(result.slips, 2, "outside NOMINAL slips");
  endtask

  task automatic test_skew_abort_mode();
    tic_ref_skew_est est = new();
    ref_skew_result_t result;
    longint late[NUM_CHANNELS];
    longint base = 1000;
    bit closed;
    foreach (late[m]) late[m] = 0;

    closed = run_batch(est, MODE_16WAY, base, late, 2, result);
    check_eq(est.reference_interval(), INTERVAL, "reference before a mode change");
    void'(est.push_clock(phases(MODE_16WAY, base, late), 1'b1, 1'b0, 1'b0, result));
    check(!est.push_clock(phases(MODE_16WAY, base + 4800, late), 1'b1, 1'b1, 1'b1, result),
          "abort wins over batch_last");
    void'(est.push_clock(phases(MODE_8WAY, base, late, 1'b1, 1'b1), 1'b0, 1'b0, 1'b0, result));
    check_eq(est.reference_interval(), 0, "a mode change clears the reference");

    // an aborted batch with a slip counts in the run of slipped batches
    est = new();
    closed = run_batch(est, MODE_16WAY, base, late, 2, result);
    check_eq(est.reference_interval(), INTERVAL, "reference before the slipped batches");
    late[4] = 200;
    void'(est.push_clock(phases(MODE_16WAY, base, late), 1'b1, 1'b0, 1'b0, result));
    base += INTERVAL * NUM_CHANNELS;
    late[4] = 0;
    check_eq(est.slips_so_far(), 1, "slip before the abort");
    void'(est.push_clock(phases(MODE_16WAY, base, late), 1'b1, 1'b0, 1'b1, result));
    base += INTERVAL * NUM_CHANNELS;
    check_eq(est.reference_interval(), INTERVAL, "one aborted slipped batch keeps the reference");
    late[4] = 200;
    closed  = run_batch(est, MODE_16WAY, base, late, 2, result);
    check(closed && result.slips != 0, "second batch slips");
    check_eq(est.reference_interval(), 0, "the second slipped batch in a row clears the reference");
  endtask

  task automatic test_sequencer();
    tic_ref_skew_est est = new();
    ref_skew_result_t result;
    ref_div_req_t req[];
    chan_sums_t step;
    store_t store = ref_neutral_store();
    longint late[NUM_CHANNELS];
    longint base = 5000;
    bit ovf;
    foreach (late[m]) late[m] = 0;

    // 16-way, channel 3 late by 6 LSB over 4 clocks
    late[3] = 6;
    void'(run_batch(est, MODE_16WAY, base, late, 4, result));
    check_eq(result.interval[3], 4 * 306, "late channel interval");
    check_eq(result.interval[4], 4 * 294, "its successor");
    ref_skew_requests(result, req);
    check_eq(req.size(), 16, "16 requests");
    check_eq(req[3].num, 720, "numerator of the late channel");
    check_eq(req[0].num, -48, "numerator of channel 0");
    check_eq(req[15].num, -48, "numerator of channel 15");
    check_eq(req[3].den, 38400, "denominator 2 S");
    ref_skew_steps(result, store, 0, step, ovf);
    check_eq(step[3], 2458, "skew target, 0.01875 Ts");
    check_eq(step[7], -164, "skew target of the others");
    check(!ovf, "no overflow");
    ref_skew_steps(result, store, 1, step, ovf);
    check_eq(step[3], 1229, "skew step at mu 1/2");
    check_eq(step[7], -82, "negative skew step at mu 1/2");
    store[3].skew = 2458;
    store[7].skew = -101;
    ref_skew_steps(result, store, 1, step, ovf);
    check_eq(step[3], 0, "no step at the target");
    check_eq(step[7], -31, "rnd(-63, 1) is -31");

    // 8-way, channel 4 late by 6 LSB, odd channels carry garbage
    est = new();
    late[3] = 0;
    late[4] = 6;
    for (int m = 1; m < NUM_CHANNELS; m += 2) late[m] = 977 * m;
    void'(run_batch(est, MODE_8WAY, base, late, 4, result));
    check_eq(result.interval[4], 4 * 606, "8-way late channel");
    check_eq(result.interval[0], 4 * 600, "8-way channel 0 from channel 14");
    check_eq(result.accepted, 32, "8 differences per clock");
    check_eq(est.reference_interval(), INTERVAL, "8-way reference per 16-way sample");
    ref_skew_requests(result, req);
    check_eq(req.size(), 8, "8 requests");
    check_eq(req[2].channel, 4, "rank 2 is channel 4");
    check_eq(req[2].num, 336, "8-way numerator");
    check_eq(req[5].num, -48, "8-way numerator of the others");
    check_eq(req[2].den, 19200, "denominator S");
    store = ref_neutral_store();
    store[2].skew = 9;
    store[3].skew = 1000;
    ref_skew_steps(result, store, 0, step, ovf);
    check_eq(step[4], 2294 + 1, "8-way target plus the even mean");
    check_eq(step[2], -328 + 1 - 9, "8-way step of a stored channel");
    check_eq(step[3], 0, "odd channels get no step");

    // 8-way window is twice the reference
    late[4] = (2 * INTERVAL) >>> SLIP_WINDOW_SHIFT;
    void'(run_batch(est, MODE_8WAY, base, late, 2, result));
    check_eq(result.slips, 0, "8-way window edge around 2R");
    late[4] = ((2 * INTERVAL) >>> SLIP_WINDOW_SHIFT) + 1;
    void'(run_batch(est, MODE_8WAY, base, late, 2, result));
    check_eq(result.slips, 2, "8-way beyond the edge");
  endtask

  // UPDATE ARITHMETIC
  task automatic test_steps();
    chan_sums_t power = zeros();
    chan_sums_t sums = zeros();
    chan_sums_t step;
    bit ovf;

    check_eq(ref_rnd(1024, 11), 1, "rnd tie up");
    check_eq(ref_rnd(-1024, 11), 0, "rnd negative tie up");
    check_eq(ref_rnd(-1025, 11), -1, "rnd below the tie");
    check_eq(ref_rnd(-5, 0), -5, "rnd with no shift");

    foreach (power[m]) power[m] = 1000;
    power[1] = 1100;
    ref_gain_steps(MODE_16WAY, power, 1, step, ovf);
    check_eq(step[1], -1531, "gain step, E = 12247");
    check_eq(step[0], 98, "gain step, E = -782");
    check(!ovf, "gain without overflow");
    ref_gain_steps(MODE_16WAY, power, 0, step, ovf);
    check_eq(step[1], -3062, "gain step at mu 1");
    check_eq(step[0], 195, "rnd(-782, 2) is -195");
    ref_gain_steps(MODE_16WAY, zeros(), 1, step, ovf);
    check(ovf, "no power overflows the gain division");

    // 8-way reference over the even channels only
    power[1] = 999999;
    power[2] = 1080;
    ref_gain_steps(MODE_8WAY, power, 1, step, ovf);
    check_eq(step[1], 0, "odd channel ignored");
    check_eq(step[2], -1136, "8-way gain step, P_ref 1010, E = 9084");

    sums[2] = (longint'(10) <<< 14) + 5;
    step = ref_offset_steps(MODE_16WAY, sums, 14, 1);
    check_eq(step[2], -75, "offset step of the channel");
    check_eq(step[0], 5, "offset step of the others, S_ref floored");
    sums[2] = -((longint'(10) <<< 14) + 5);
    step = ref_offset_steps(MODE_16WAY, sums, 14, 1);
    check_eq(step[2], 75, "negative offset sum");
    check_eq(step[0], -5, "negative S_ref floors down");
    step = ref_offset_steps(MODE_16WAY, sums, 12, 0);
    check_eq(step[2], 600, "offset shift k + mu - 4 = 8");

    check_eq(ref_candidate(65536, 1000, GAIN_ONE, 4, GAIN_W), 66473, "gain leakage");
    check_eq(ref_candidate(-90, -10, 0, 3, OFFSET_W), -88, "offset leakage");
    check_eq(ref_candidate(5, 2, 0, 1, SKEW_W), 3, "skew leakage by half");
    check_eq(ref_candidate(65536, 1000, GAIN_ONE, 0, GAIN_W), 66536, "no leakage at 0");
    check_eq(ref_candidate(131000, 1000, GAIN_ONE, 0, GAIN_W), 131071, "gain saturates");
    check_eq(ref_candidate(-131000, -1000, 0, 0, SKEW_W), -131072, "skew saturates");
  endtask

  function automatic ref_skew_result_t flat_skew(mode_e mode, bit ok);
    ref_skew_result_t result;
    int count = ref_active_count(mode);
    for (int m = 0; m < NUM_CHANNELS; m++)
    result.interval[m] = ref_channel_active(mode, m) ? 1000 * count : 0;
    result.total = 1000 * count * count;
    result.accepted = count * 1000;
    result.skipped = 0;
    result.slips = ok ? 0 : 1;
    result.ok = ok;
    result.mode = mode;
    return result;
  endfunction

  task automatic test_update();
    applied_t applied = default_applied(MODE_16WAY);
    batch_cfg_t cfg = default_cfg();
    ref_stats_t stats = ref_stats_zero();
    store_t store = ref_neutral_store();
    store_t next;
    bank_t bank;
    ref_update_t update;

    for (int m = 0; m < NUM_CHANNELS; m++) stats.highpass[m] = 1000;
    stats.highpass[1] = 2000;
    stats.offset[0] = 131072;
    stats.offset[1] = -131072;
    store[5].skew = 40;

    // every parameter
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), '0);
    check(update.en[0] == 3'b111, "every stage enabled");
    check_eq(update.gain_step[1], -14471, "large gain step");
    check_eq(update.gain_step[0], 956, "gain step of the others");
    check_eq(update.offset_step[0], -64, "offset step at CONV");
    check_eq(update.skew_step[5], -40, "skew back to the target");
    check(!update.converged, "a large gain step is not converged");
    next = ref_cal_apply(store, update, applied);
    check_eq(next[1].gain, 65536 - 4096, "slew limits the gain");
    check_eq(next[0].gain, 65536 + 956, "gain updated");
    check_eq(next[0].offset, -64, "offset updated");
    check_eq(next[5].skew, 0, "skew updated");
    bank = ref_build_bank(next, applied);
    check_eq(bank[1].gain, 61440, "bank follows the store");

    // convergence at CONV and one above
    stats.highpass[1] = 1000;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), '0);
    check(update.converged, "steps of 64 and 40 converge");
    store[5].skew = 64;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), '0);
    check(update.converged, "every step at CONV converges");
    store[5].skew = 65;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), '0);
    check(!update.converged, "skew step of 65 is not converged");
    stats.offset[0] = 65 * 2048;
    stats.offset[1] = -65 * 2048;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 0), '0);
    check(update.en[5] == 3'b011, "no skew without an ok result");
    check(!update.converged, "offset step of 65 is not converged");
    stats.offset[0] = 0;
    stats.offset[1] = 0;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 0), '0);
    check(update.converged, "a rejected skew step does not count");
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 0), 3'b011);
    check(update.en[0] == 3'b000 && update.converged, "an update of nothing is converged");
    check(update.rejected, "rejected gain and offset make the batch rejected");
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), '0);
    check(!update.rejected, "a clean batch is not rejected");

    // enable rules
    applied.stages.gain = STAGE_FREEZE;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), 3'b010);
    check(update.en[3] == 3'b100, "frozen gain and rejected offset");
    next = ref_cal_apply(store, update, applied);
    check(next[5].gain == store[5].gain && next[5].skew == 0, "only the skew moves");
    applied.stages.gain = STAGE_AUTO;
    applied.stages.skew = STAGE_OVERRIDE;
    for (int m = 0; m < NUM_CHANNELS; m++) stats.highpass[m] = 0;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), '0);
    check(update.gain_ovf && update.en[3] == 3'b010, "gain overflow and skew override");
    check(update.rejected, "a gain overflow in automatic mode rejects the batch");
    applied.stages.gain = STAGE_FREEZE;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 0), '0);
    check(!update.rejected, "overflow and skew result of stages not in automatic mode");
    applied.stages.gain = STAGE_AUTO;
    applied.stages.skew = STAGE_BYPASS;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), '0);
    check(update.en[3][2] == 1'b0, "bypassed skew");

    // 8-way leaves the odd channels alone
    applied = default_applied(MODE_8WAY);
    for (int m = 0; m < NUM_CHANNELS; m++) stats.highpass[m] = 1000;
    stats.offset[3] = 5000000;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_8WAY, 1), '0);
    check(update.en[2] == 3'b111 && update.en[3] == 3'b000, "8-way enables even channels only");
    check_eq(update.offset_step[3], 0, "odd offset sum ignored");

    // leakage through the update
    applied = default_applied(MODE_16WAY);
    cfg.leak_gain = 4'd4;
    store = ref_neutral_store();
    store[2].gain = 65536 + 1000;
    update = ref_cal_update(store, applied, cfg, stats, flat_skew(MODE_16WAY, 1), '0);
    check_eq(update.cand[2].gain, 66473, "leakage after a zero step");
    check_eq(update.gain_step[2], 0, "the step excludes leakage");
  endtask

  // STATE MACHINE
  task automatic test_fsm();
    tic_ref_cal_fsm  fsm = new();
    ref_cal_events_t events;
    check(fsm.state == CAL_OFF, "off after reset");
    fsm.restart();
    events = fsm.update(1, 0);
    check(fsm.state == CAL_ACQUIRE && events == '0, "one converged update stays in acquire");
    events = fsm.update(0, 0);
    events = fsm.update(1, 0);
    check(fsm.state == CAL_ACQUIRE, "a run broken by an unconverged update");
    events = fsm.update(1, 0);
    check(fsm.state == CAL_TRACK && events.entered_track, "two converged updates reach track");
    events = fsm.update(0, 0);
    check(fsm.state == CAL_TRACK && events == '0, "track keeps an unconverged update");
    check(fsm.track_limit(), "track limit in track");
    events = fsm.update(1, 1);
    check(fsm.state == CAL_HOLD && events.entered_hold, "a rejected batch holds");
    check(fsm.track_limit(), "track limit in a hold from track");
    events = fsm.update(1, 1);
    check(fsm.state == CAL_HOLD && events == '0, "hold entered once");
    check(fsm.track_limit(), "track limit after a second rejected batch");
    events = fsm.abort();
    check(fsm.track_limit(), "track limit kept through an abort in hold");
    events = fsm.update(0, 0);
    check(fsm.state == CAL_TRACK && events.entered_track, "hold returns to track");

    // a short cut through hold from acquire must not reach track
    fsm.restart();
    check(!fsm.track_limit(), "no track limit in acquire");
    events = fsm.update(1, 0);
    events = fsm.update(1, 1);
    check(fsm.state == CAL_HOLD, "hold from acquire");
    check(!fsm.track_limit(), "no track limit in a hold from acquire");
    events = fsm.update(1, 0);
    check(fsm.state == CAL_ACQUIRE && fsm.run == 1, "back to acquire with a run of one");
    events = fsm.update(1, 0);
    check(fsm.state == CAL_TRACK && events.entered_track, "track after one more");
    fsm.disable_cal();
    check(!fsm.track_limit(), "no track limit while off");
    events = fsm.update(1, 0);
    check(fsm.state == CAL_OFF && events == '0, "off ignores updates");
  endtask


  // ABORTS IN THE STATE MACHINE
  task automatic test_fsm_abort();
    tic_ref_cal_fsm  fsm = new();
    ref_cal_events_t events;
    events = fsm.abort();
    check(fsm.state == CAL_OFF && events == '0, "off ignores an abort");
    fsm.restart();
    events = fsm.update(1, 0);
    events = fsm.abort();
    check(fsm.state == CAL_HOLD && events.entered_hold && fsm.run == 0, "abort in acquire holds");
    events = fsm.abort();
    check(fsm.state == CAL_HOLD && events == '0, "a second abort enters hold once");
    events = fsm.update(1, 0);
    check(fsm.state == CAL_ACQUIRE && !events.entered_track, "abort hold returns to acquire");
    events = fsm.update(1, 0);
    check(fsm.state == CAL_TRACK && events.entered_track, "two converged updates after the hold");
    events = fsm.abort();
    check(fsm.track_limit(), "track limit in an abort hold from track");
    fsm.restart();
    check(fsm.state == CAL_ACQUIRE && !fsm.track_limit(), "a mode change ends the track limit");
    events = fsm.update(1, 0);
    events = fsm.update(1, 0);
    events = fsm.abort();
    events = fsm.update(0, 0);
    check(fsm.state == CAL_TRACK && events.entered_track, "abort hold returns to track");
  endtask

  // ROLLBACK
  task automatic test_rollback();
    applied_t applied = default_applied(MODE_16WAY);
    store_t   store = ref_neutral_store();
    store_t   last_good = ref_neutral_store();
    store_t   result;
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      store[m].gain = gain_t'(65536 + 100 * m);
      store[m].offset = offset_t'(-50 * m);
      store[m].skew = skew_t'(30 * m);
      last_good[m].gain = gain_t'(65536 - 2000 * m);
      last_good[m].offset = offset_t'(7 * m);
      last_good[m].skew = skew_t'(-3000 * m);
    end
    applied.stages = '{skew: STAGE_AUTO, offset: STAGE_OVERRIDE, gain: STAGE_FREEZE};
    applied.bounds.gain_min = gain_t'(65536 - 10000);
    applied.bounds.skew_min = skew_t'(-20000);
    result = ref_rollback(store, last_good, applied);
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      check_eq(result[m].gain, store[m].gain, $sformatf("frozen gain of channel %0d kept", m));
      check_eq(result[m].offset, store[m].offset, $sformatf("override offset of channel %0d kept", m
               ));
      check_eq(result[m].skew, (-3000 * m < -20000) ? -20000 : -3000 * m, $sformatf(
               "automatic skew of channel %0d restored and clamped", m));
    end
    // skews of channels 7 to 15 lie below the bound
    check_eq(ref_rollback_clamp_count(store, last_good, applied), 9, "rollback clamp count");
    applied.stages = '{skew: STAGE_BYPASS, offset: STAGE_AUTO, gain: STAGE_AUTO};
    result = ref_rollback(store, last_good, applied);
    check_eq(result[5].gain, 65536 - 10000, "automatic gain clamped to its bound");
    check_eq(result[5].offset, 35, "automatic offset restored");
    check_eq(result[5].skew, store[5].skew, "bypassed skew kept");
  endtask

  // BATCH-END REJECTS
  task automatic test_spread();
    qual_cfg_t cfg = '0;
    chan_sums_t highpass, offset, interval;
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      highpass[m] = 1000000;
      offset[m]   = 0;
      interval[m] = 5000;
    end
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b1, highpass, offset, interval) == 0,
          "every limit off");

    // gain: (max - min) 256 C > GAIN sum, at the edge of GAIN = 1
    cfg.spread_gain = 8'd1;
    highpass[3] = 1000000 + 3907;
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b1, highpass, offset, interval) == 0,
          "gain spread below the limit");
    highpass[3] = 1000000 + 3908;
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b1, highpass, offset, interval) == 3'b001,
          "gain spread above the limit");
    highpass[3] = 1000000;

    // offset: max - min > OFFSET 16 2^k
    cfg.spread_offset = 8'd2;
    offset[0] = 2 * 16 * 4096;
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b0, highpass, offset, interval) == 0,
          "offset spread at the limit");
    offset[0] = 2 * 16 * 4096 + 1;
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b0, highpass, offset, interval) == 3'b010,
          "offset spread above the limit");

    // offset in track: (max - min) 16 > OFFSET_TRACK 2^k, only with the track limit
    cfg.spread_offset = 8'd0;
    cfg.spread_offset_track = 8'd64;
    offset[0] = 4 * 4096;
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b1, highpass, offset, interval) == 0,
          "offset track spread at the limit");
    offset[0] = 4 * 4096 + 1;
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b1, highpass, offset, interval) == 3'b010,
          "offset track spread above the limit");
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b0, highpass, offset, interval) == 0,
          "offset track limit off");

    // 8-way mode looks only at the even channels
    offset[0] = 0;
    offset[5] = 1000000;
    check(ref_spread_reject(MODE_8WAY, cfg, 12, 1'b1, highpass, offset, interval) == 0,
          "odd channel ignored in 8-way mode");
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b1, highpass, offset, interval) == 3'b010,
          "odd channel counted in 16-way mode");
    offset[5] = 0;

    // skew
    cfg.spread_skew = 8'd4;
    interval[15] = 5000 + 78;
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b1, highpass, offset, interval) == 0,
          "skew spread below the limit");
    interval[15] = 5000 + 79;
    check(ref_spread_reject(MODE_16WAY, cfg, 12, 1'b1, highpass, offset, interval) == 3'b100,
          "skew spread above the limit");
  endtask

  // SAMPLE AND SUB-BLOCK CAUSES
  task automatic test_qual_check();
    tic_ref_qual_check qual = new();
    qual_cfg_t cfg = '0;
    ref_qual_beat_t result;
    lanes_t g;
    int blocks = 0;

    // impulses on |x - x_prev| > 2 THRESH, none on the first beat
    cfg.impulse_thresh = 16'd100;
    cfg.impulse_limit = 16'd3;
    g = all_lanes(0);
    g[4] = 500;
    result = qual.push_beat(MODE_16WAY, cfg, g, '0, '0, '0, 1'b0, 1'b1, 1'b1);
    check(result.impulse == '0, "no impulse without a predecessor");
    g[4]   = 300;
    g[6]   = 201;
    result = qual.push_beat(MODE_16WAY, cfg, g, '0, '0, '0, 1'b0, 1'b0, 1'b1);
    check(result.impulse == 16'h0040 && result.causes == '0, "impulse above 2 THRESH only");
    g[4]   = 0;
    g[6]   = 0;
    result = qual.push_beat(MODE_16WAY, cfg, g, '0, '0, '0, 1'b0, 1'b0, 1'b1);
    check(result.impulses == 2 && result.causes[CAUSE_IMPULSE],
          "the third impulse reaches the limit");

    // 8-way predecessor: lane j + 8 follows lane j of its own beat
    qual.restart();
    g = all_lanes(0);
    g[8] = 1000;
    result = qual.push_beat(MODE_8WAY, cfg, g, '0, '0, '0, 1'b0, 1'b0, 1'b0);
    check(result.impulse == 16'h0100, "8-way lane 8 against lane 0");

    // sample causes and clip count
    qual.restart();
    cfg = '0;
    cfg.clip_limit = 16'd2;
    result = qual.push_beat(MODE_16WAY, cfg, all_lanes(10), 16'h0001, 16'h0002, 16'h0004, 1'b0,
                            1'b1, 1'b1);
    check(result.causes == cause_mask_t'((1 << CAUSE_INTERF) | (1 << CAUSE_INVALID)),
          "interference and invalid, one clip below the limit");
    result = qual.push_beat(MODE_16WAY, cfg, all_lanes(10), 16'h0100, '0, '0, 1'b0, 1'b0, 1'b1);
    check(result.causes == cause_mask_t'(1 << CAUSE_CLIP), "second clip reaches the limit");
    result = qual.push_beat(MODE_16WAY, cfg, all_lanes(10), 16'h0100, '0, '0, 1'b0, 1'b0, 1'b0);
    check(result.causes == '0, "clips outside the accumulation do not count");

    // a sub-block's own clip count outside any batch makes it dirty without a cause
    qual.restart();
    result = qual.push_beat(MODE_16WAY, cfg, all_lanes(10), 16'h0001, '0, '0, 1'b1, 1'b0, 1'b0);
    check(!result.block_hit && result.causes == '0, "one guard clip below the limit");
    result = qual.push_beat(MODE_16WAY, cfg, all_lanes(10), 16'h0002, '0, '0, 1'b0, 1'b0, 1'b0);
    check(result.block_hit && result.causes == '0, "second guard clip dirties the sub-block");
    result = qual.push_beat(MODE_16WAY, cfg, all_lanes(10), 16'h0002, '0, '0, 1'b0, 1'b0, 1'b0);
    check(!result.block_hit, "the sub-block is dirty once");

    // tone at fs/16 is constant per channel and fails the tone test, a moving signal passes
    qual.restart();
    cfg = '0;
    cfg.tone_fraction = 4'd1;
    cfg.tone_shift = 4'd4;
    for (int b = 0; b < SUBBLOCK_SAMPLES; b++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) g[lane] = sample_t'(100 * (lane - 8));
      result = qual.push_beat(MODE_16WAY, cfg, g, '0, '0, '0, b == 0, 1'b0, 1'b0);
      if (result.block_done) blocks++;
    end
    check(blocks == 1 && result.block_done && result.causes[CAUSE_TONE], "constant channels fail");
    for (int b = 0; b < SUBBLOCK_SAMPLES; b++) begin
      for (int lane = 0; lane < NUM_LANES; lane++)
      g[lane] = sample_t'((b % 2 == 0) ? 1000 + lane : -1000 - lane);
      result = qual.push_beat(MODE_16WAY, cfg, g, '0, '0, '0, 1'b0, 1'b0, 1'b0);
    end
    check(result.block_done && !result.block_failed, "alternating channels pass");

    // power floor over the active channels, 8-way sub-blocks of 128 beats
    qual.restart();
    cfg = '0;
    cfg.power_floor = 24'd100;
    blocks = 0;
    for (int b = 0; b < SUBBLOCK_SAMPLES / 2; b++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) g[lane] = sample_t'((b % 2 == 0) ? 10 : -10);
      result = qual.push_beat(MODE_8WAY, cfg, g, '0, '0, '0, b == 0, 1'b0, 1'b0);
      if (result.block_done) blocks++;
    end
    check(blocks == 1 && result.block_done && !result.causes[CAUSE_POWER], "power at the floor");
    for (int b = 0; b < SUBBLOCK_SAMPLES / 2; b++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) g[lane] = sample_t'((b % 2 == 0) ? 9 : -9);
      result = qual.push_beat(MODE_8WAY, cfg, g, '0, '0, '0, 1'b0, 1'b0, 1'b0);
    end
    check(result.block_done && result.causes[CAUSE_POWER], "power below the floor");
  endtask

  // END TO END
  // Converter with random mismatch, ingest and gocorr into the loop, from reset. Only the active
  // channels are compared.
  task automatic test_loop(mode_e mode, longint unsigned seed, int batches, real gain_tol,
                           real offset_tol_lsb, real skew_tol);
    localparam int TONE_BIN = 2457;  // odd bin of the 16384-point window, 0.30 of Nyquist
    tic_src_tone tone = new(0.89, real'(TONE_BIN) / 16384.0, 0.4);
    tic_conv_model conv = new(seed, tone, 300.0);
    tic_rng rng = new(seed + 1);
    tic_ref_cal_loop loop = new(default_applied(mode), default_cfg());
    tic_ref_batch_sched sched = new(mode, DEPTH_LOG2_DEFAULT);
    tic_ref_ingest ingest = new();
    int count = ref_active_count(mode);
    bit paired = 1;
    real gain_rel[NUM_CHANNELS], offset_lsb[NUM_CHANNELS], skew_ts[NUM_CHANNELS];
    real gain_mean, offset_mean, skew_mean, true_skew_mean;
    real worst_gain, worst_offset, worst_skew;
    real first_gain = 0.0;
    longint clock = 0;

    conv.randomize_errors(0.03, 0.01, 0.1);
    conv.noise_rms = 0.5;
    conv.osc.nominal = 300.0 * (1.0 + rng.uniform_range(-0.02, 0.02));
    conv.osc.jitter_rms = 1.0;
    conv.osc.rate_step_rms = 300.0 * 1e-4 / $sqrt(16640.0);

    while (loop.batches < batches) begin
      ref_clock_t clock_in;
      ref_beat_in_t beat_in;
      beat_t beat;
      phase_vec_t vec;
      ref_batch_mark_t mark = sched.step();
      clock_in.adc_valid = 1'b1;
      clock_in.interf = 1'b0;
      conv.step(clock_in.code, clock_in.ovr, vec.phase);
      beat = '0;
      if (ingest.push_clock(mode, clock_in, beat_in)) begin
        paired &= mark.beat;
        beat = make_beat(
            mode,
            ref_gocorr_beat(
                beat_in.x, loop.bank
            ),
            mark.guard,
            mark.batch_first,
            mark.batch_last
        );
      end
      vec.valid = 1'b1;
      vec.mode  = mode;
      vec.first = clock == 0;
      clock++;
      if (!loop.push_clock(beat, vec, mark)) continue;

      // residual mismatch after the update, relative to the channel mean
      gain_mean = 0.0;
      offset_mean = 0.0;
      skew_mean = 0.0;
      true_skew_mean = 0.0;
      for (int i = 0; i < count; i++) begin
        int  m = ref_active_channel(mode, i);
        real g = real'(loop.store[m].gain) / 65536.0;
        gain_rel[m] = g * (1.0 + conv.channel[m].gain_error);
        offset_lsb[m] = g * conv.channel[m].offset * 32768.0 + real'(loop.store[m].offset) / 16.0;
        skew_ts[m] = real'(loop.store[m].skew) / 131072.0;
        gain_mean += gain_rel[m] / count;
        offset_mean += offset_lsb[m] / count;
        skew_mean += skew_ts[m] / count;
        true_skew_mean += conv.channel[m].skew / count;
      end
      worst_gain   = 0.0;
      worst_offset = 0.0;
      worst_skew   = 0.0;
      for (int i = 0; i < count; i++) begin
        int  m = ref_active_channel(mode, i);
        real e_gain = magnitude(gain_rel[m] / gain_mean - 1.0);
        real e_offset = magnitude(offset_lsb[m] - offset_mean);
        real e_skew = magnitude(skew_ts[m] - skew_mean - conv.channel[m].skew + true_skew_mean);
        if (e_gain > worst_gain) worst_gain = e_gain;
        if (e_offset > worst_offset) worst_offset = e_offset;
        if (e_skew > worst_skew) worst_skew = e_skew;
      end
      if (loop.batches == 1) begin
        first_gain = worst_gain;
        check(!loop.converged, "first update is not converged");
      end
      $display("INFO %0s batch %0d: gain %0.2e, offset %0.2f LSB, skew %0.2e Ts, converged %0d",
               (mode == MODE_8WAY) ? "8-way" : "16-way", loop.batches, worst_gain, worst_offset,
               worst_skew, loop.converged);
      check(loop.last_skew.ok && loop.last_skew.slips == 0, "no slip in a clean batch");
      check(loop.bank == ref_build_bank(loop.store, loop.applied), "bank built from the store");
    end

    check(paired, "schedule and ingest pair the same clocks");
    check(worst_gain < gain_tol, $sformatf("residual gain %0.2e below %0.1e", worst_gain, gain_tol
          ));
    check(worst_offset < offset_tol_lsb, $sformatf(
          "residual offset %0.2f below %0.1f LSB", worst_offset, offset_tol_lsb));
    check(worst_skew < skew_tol, $sformatf(
          "residual skew %0.2e below %0.1e Ts", worst_skew, skew_tol));
    check(worst_gain < first_gain / 8.0, "gain residual shrinks by mu = 1/2 per update");
    check(loop.converged, "converged after the last update");
  endtask

  // DUTY CYCLE
  // Each letter is one period: a completes, i is abandoned, r has a rejected update in its guard.
  // The expected pattern lists A for active and I for idle periods.
  task automatic duty_run(int duty, string steps, string expected, string what);
    tic_ref_duty framer = new();
    string seen = "";
    for (int k = 0; k < steps.len(); k++) begin
      bit active = framer.guard_start(duty);
      if (steps[k] == "r") active |= framer.retry(1'b1, 1'b0);
      seen = {seen, active ? "A" : "I"};
      if (steps[k] == "i") framer.period_abandoned();
      else framer.period_end();
    end
    check(seen == expected, $sformatf("duty %s: %s, expected %s", what, seen, expected));
  endtask

  task automatic test_duty();
    duty_run(0, "aaaa", "AAAA", "0 runs every period");
    duty_run(3, "aaaaaaaaa", "AIIIAIIIA", "3 from the enable");
    duty_run(3, "aaiaaaa", "AIIIIAI", "3, abandoned idle period not counted");
    duty_run(3, "iaaaaa", "AAIIIA", "3, abandoned active period retried");
    duty_run(3, "aaraaaaa", "AIAIIIAI", "3, retry turns the idle guard active");
    duty_run(3, "aaaara", "AIIIAI", "3, retry in an active period changes nothing");
    duty_run(15, "aaa", "AII", "15 from the enable");
  endtask

  // ABORT AND HOLD
  // Beats arrive one per clock from clock 0 in sub-blocks of 256. Each event is "c" for a sample
  // cause, "t" for a failed tone test of the sub-block that the beat closes, "h" for a sub-block
  // count reaching its limit, or "o" for calibration off in that clock. The run returns the
  // clocks of the aborts and the hold ends.
  typedef struct {
    int unsigned beat;
    byte kind;
  } hold_event_t;

  function automatic string hold_run(hold_event_t events[$], int unsigned clocks);
    tic_ref_hold model = new();
    string seen = "";
    for (int unsigned t = 0; t < clocks; t++) begin
      cause_mask_t causes = '0;
      cause_mask_t block_causes = '0;
      bit hit = 0;
      bit off = 0;
      bit done = t % SUBBLOCK_SAMPLES == SUBBLOCK_SAMPLES - 1;
      ref_hold_step_t step;
      foreach (events[i]) begin
        if (events[i].beat != t) continue;
        case (events[i].kind)
          "c": causes[CAUSE_INTERF] = 1;
          "t": block_causes[CAUSE_TONE] = 1;
          "h": hit = 1;
          default: off = 1;
        endcase
      end
      model.push_beat(t, causes, hit, done, done ? block_causes : '0);
      step = model.step(t, !off);
      if (step.abort) seen = {seen, $sformatf("A%0d ", t)};
      if (step.hold_end) seen = {seen, $sformatf("E%0d ", t)};
    end
    return seen;
  endfunction

  task automatic test_hold();
    hold_event_t events[$];

    // a sample cause at beat 10, the next sub-block is clean
    events = '{'{10, "c"}};
    check(hold_run(events, 1200) == "A15 E522 ", {"one cause: ", hold_run(events, 1200)});

    // causes while held raise no abort, and a cause on the last beat of the dirty sub-block
    events = '{'{10, "c"}, '{255, "c"}};
    check(hold_run(events, 1200) == "A15 E522 ", {"two causes: ", hold_run(events, 1200)});

    // a cause in the next sub-block that is raised by the clean result keeps the hold
    events = '{'{10, "c"}, '{517, "c"}};
    check(hold_run(events, 1200) == "A15 E1034 ", {"next sub-block, beat 6: ",
                                                     hold_run(events, 1200)});

    // a cause raised one clock after the clean result is a new abort
    events = '{'{10, "c"}, '{518, "c"}};
    check(hold_run(events, 1200) == "A15 E522 A523 E1034 ", {"next sub-block, beat 7: ",
                                                              hold_run(events, 1200)});

    // a failed tone test aborts 11 clocks after the sub-block, and the next one ends the hold
    events = '{'{255, "t"}};
    check(hold_run(events, 1200) == "A266 E522 ", {"tone: ", hold_run(events, 1200)});

    // a sub-block count at its limit makes the sub-block dirty without an abort
    events = '{'{10, "c"}, '{300, "h"}};
    check(hold_run(events, 1200) == "A15 E778 ", {"sub-block count: ", hold_run(events, 1200)});

    // calibration off ends the hold at once and stops aborts
    events = '{'{10, "c"}, '{100, "o"}, '{200, "c"}, '{205, "o"}, '{300, "c"}};
    check(hold_run(events, 1200) == "A15 A305 E778 ", {"off: ", hold_run(events, 1200)});
  endtask

  initial begin
    test_divider();
    test_stats_16();
    test_stats_8();
    test_skew_windows();
    test_skew_abort_mode();
    test_sequencer();
    test_steps();
    test_update();
    test_fsm();
    test_fsm_abort();
    test_rollback();
    test_spread();
    test_qual_check();
    test_duty();
    test_hold();
    // Gain and offset halve at mu = 1/2, so seven updates leave at most 1/128 of the largest
    // initial spread (6 % and 2 % of full scale), and skew is one batch's estimate, within a
    // few times the 6e-5 Ts rms of the float model's worst channel.
    test_loop(MODE_16WAY, 7680, 7, 5e-4, 6.0, 2e-4);
    test_loop(MODE_8WAY, 7681, 7, 5e-4, 6.0, 2e-4);
    report("calibration model");
    $finish;
  end

endmodule
