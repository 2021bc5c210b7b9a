// Self-checking unit testbench of tic_ingest with a cycle model of the stream.
module tb_ingest;

  import tic_pkg::*;

  localparam int COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int HISTORY = 8;
  localparam int MAX_REPORTS = 20;

  typedef struct {
    bit         rst_n;
    bit         adc_valid;
    codes_t     code;
    lane_mask_t ovr;
    phases_t    phase;
    bit         interf;
    bit         drain;
    mode_e      mode;
    bit         cal_en;
    bit         hold;
    bit         abort;
    bit         retry;
    batch_cfg_t cfg;
  } cycle_rec_t;

  // expected ingest output before framing, for the clock three cycles on
  typedef struct {
    beat_t              beat;
    bit                 drain;
    phase_vec_t         phase;
    logic [COUNT_W-1:0] clip_count;
  } stage_exp_t;

  // DUT
  logic clk;
  logic rst_n;
  logic adc_valid;
  codes_t adc_code;
  lane_mask_t adc_ovr;
  phases_t osc_phase;
  logic ext_interf;
  mode_e mode;
  logic drain;
  logic cal_en;
  batch_cfg_t batch_cfg;
  logic hold;
  logic abort;
  logic retry;
  beat_t beat;
  phase_vec_t phase_vec;
  logic guard_start;
  batch_cfg_t batch_cfg_out;
  logic est_en;
  logic [COUNT_W-1:0] clip_count;

  tic_ingest dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_valid_i  (adc_valid),
      .adc_code_i   (adc_code),
      .adc_ovr_i    (adc_ovr),
      .osc_phase_i  (osc_phase),
      .ext_interf_i (ext_interf),
      .mode_i       (mode),
      .drain_i      (drain),
      .cal_en_i     (cal_en),
      .batch_cfg_i  (batch_cfg),
      .hold_i       (hold),
      .abort_i      (abort),
      .retry_i      (retry),
      .beat_o       (beat),
      .phase_o      (phase_vec),
      .guard_start_o(guard_start),
      .batch_cfg_o  (batch_cfg_out),
      .est_en_o     (est_en),
      .clip_count_o (clip_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS KNOBS
  bit knob_rst_n;
  bit knob_drain;
  mode_e knob_mode;
  bit knob_cal_en;
  bit knob_hold;
  bit knob_abort;  // one clock, cleared after use
  bit knob_retry;  // one clock, cleared after use
  int knob_duty;  // requested DUTY, or -1 for a new random value every clock
  int knob_retry_permille;
  int knob_depth;
  int knob_invalid_permille;
  int knob_ovr_permille;
  int knob_forced_clip_permille;
  int knob_interf_permille;
  bit knob_random_codes;

  // HISTORY AND MODEL STATE
  cycle_rec_t rec[HISTORY];
  stage_exp_t stage_exp[HISTORY];
  int cycle;
  int errors;
  int reports;

  bit model_live;
  bit model_pair_open;
  bit model_prev_drain;
  sample_t [NUM_LANES/2-1:0] stash_data;
  lane_mask_t stash_clip;
  lane_mask_t stash_invalid;
  lane_mask_t stash_interf;
  bit stash_drain;

  int frame_pos;  // slot beats since the batch started, -1 when idle
  batch_cfg_t frame_cfg;

  // duty cycle, from the rules of the calibration document
  bit period_active;  // the period in progress (or the last one) is an active batch
  bit active_due;  // the next period starts active
  int idle_run;  // idle periods completed since the last active batch
  int linger;  // clocks left of the estimator enable
  bit expect_est_en;

  // COVERAGE
  int cover_last[2][DEPTH_LOG2_MAX+1];
  int cover_abort_guard[2];
  int cover_abort_accum[2];
  int cover_hold_accum[2];
  int cover_guard_start[2];
  int cover_interf_beats;
  int cover_invalid_beats;
  int cover_clip_samples;
  int cover_cut_pair_clips;  // clips of a first pair clock that a drain drops
  int cover_continuity[2];
  int cover_latch_change;
  int cover_active_periods;
  int cover_idle_periods;
  int cover_retry_guard;
  int cover_retry_due;
  int cover_abandoned_active;
  int cover_gate_closed;
  int cover_duty_max;

  // tag continuity across consecutive valid beats
  bit chain_known;
  int chain_anchor;
  mode_e chain_mode;
  int chain_cycle;
  int tag_check_from;
  bit est_en_prev;

  function automatic int slot_of(int at);
    return at % HISTORY;
  endfunction

  function automatic sample_t convert(code_t code);
    return sample_t'((int'(code) - 2048) * 16);
  endfunction

  function automatic code_t tag_code(int at, int chan);
    return code_t'((at * NUM_CHANNELS + chan) % 4096);
  endfunction

  function automatic cycle_rec_t idle_rec();
    cycle_rec_t r;
    r.rst_n = 1'b0;
    r.adc_valid = 1'b0;
    r.code = '0;
    r.ovr = '0;
    r.phase = '0;
    r.interf = 1'b0;
    r.drain = 1'b0;
    r.mode = MODE_16WAY;
    r.cal_en = 1'b0;
    r.hold = 1'b0;
    r.abort = 1'b0;
    r.retry = 1'b0;
    r.cfg = '0;
    return r;
  endfunction

  function automatic stage_exp_t empty_stage();
    stage_exp_t e;
    e.beat = '0;
    e.drain = 1'b0;
    e.phase = '0;
    e.clip_count = '0;
    return e;
  endfunction

  // INPUT DRAW
  function automatic void draw_inputs(output cycle_rec_t r);
    r.rst_n = knob_rst_n;
    r.adc_valid = ($urandom_range(999) >= knob_invalid_permille);
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      r.code[chan] = knob_random_codes ? code_t'($urandom) : tag_code(cycle, chan);
      if ($urandom_range(999) < knob_forced_clip_permille) begin
        r.code[chan] = ($urandom_range(1) == 0) ? code_t'(0) : code_t'(4095);
      end
      r.ovr[chan]   = ($urandom_range(999) < knob_ovr_permille);
      r.phase[chan] = phase_t'($urandom);
    end
    if ($urandom_range(999) < knob_interf_permille) begin
      r.interf = !rec[slot_of(cycle-1)].interf;
    end else begin
      r.interf = rec[slot_of(cycle-1)].interf;
    end
    r.drain = knob_drain;
    r.mode = knob_mode;
    r.cal_en = knob_cal_en;
    r.hold = knob_hold;
    r.abort = knob_abort;
    r.retry = knob_retry || ($urandom_range(999) < knob_retry_permille);
    r.cfg.depth_log2 = DEPTH_LOG2_W'(knob_depth);
    r.cfg.duty = (knob_duty < 0) ? 4'($urandom) : 4'(knob_duty);
    r.cfg.mu_gain = 4'($urandom);
    r.cfg.mu_offset = 4'($urandom);
    r.cfg.mu_skew = 4'($urandom);
    r.cfg.leak_gain = 4'($urandom);
    r.cfg.leak_offset = 4'($urandom);
    r.cfg.leak_skew = 4'($urandom);
    r.cfg.conv_thresh = 16'($urandom);
  endfunction

  function automatic void apply_inputs(input cycle_rec_t r);
    rst_n = r.rst_n;
    adc_valid = r.adc_valid;
    adc_code = r.code;
    adc_ovr = r.ovr;
    osc_phase = r.phase;
    ext_interf = r.interf;
    drain = r.drain;
    mode = r.mode;
    cal_en = r.cal_en;
    hold = r.hold;
    abort = r.abort;
    retry = r.retry;
    batch_cfg = r.cfg;
  endfunction

  // CAPTURE MODEL
  // Runs on the inputs of one clock and gives what ingest shows three clocks
  // later, before batch markers.
  function automatic void model_capture(input int at);
    cycle_rec_t r;
    stage_exp_t e;
    bit restart;
    bit second;
    bit is_8way;
    bit interf;
    sample_t [NUM_CHANNELS-1:0] value;
    lane_mask_t clip;

    r = rec[slot_of(at)];
    e = empty_stage();

    if (!r.rst_n) begin
      model_live = 1'b0;
      model_pair_open = 1'b0;
      model_prev_drain = 1'b0;
      stage_exp[slot_of(at)] = e;
      return;
    end

    restart = !model_live || (model_prev_drain && !r.drain);
    is_8way = (r.mode == MODE_8WAY);
    second = is_8way && model_pair_open && !restart;
    model_pair_open = is_8way && !second;
    model_live = 1'b1;
    model_prev_drain = r.drain;

    // level at edge at - 2 reaches the samples captured at edge at
    interf = (at >= 2) && rec[slot_of(at-2)].interf && rec[slot_of(at-2)].rst_n &&
        rec[slot_of(at-1)].rst_n;

    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      value[chan] = r.adc_valid ? convert(r.code[chan]) : sample_t'(0);
      clip[chan]  = r.adc_valid && (r.ovr[chan] || r.code[chan] == 0 || r.code[chan] == 4095);
    end

    e.drain = r.drain;
    e.phase.valid = r.adc_valid;
    e.phase.mode = r.mode;
    e.phase.first = restart;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      e.phase.phase[chan] = (is_8way && chan % 2 == 1) ? phase_t'(0) : r.phase[chan];
    end

    e.beat.side.mode = r.mode;
    if (!is_8way) begin
      e.beat.side.slot  = 1'b1;
      e.beat.side.valid = !r.drain;
      if (!r.drain) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          e.beat.data[lane] = value[lane];
          e.beat.side.clip[lane] = clip[lane];
          e.beat.side.invalid[lane] = !r.adc_valid;
          e.beat.side.interf[lane] = interf;
        end
      end
    end else if (!second) begin
      for (int lane = 0; lane < NUM_LANES / 2; lane++) begin
        stash_data[lane] = value[2*lane];
        stash_clip[lane] = clip[2*lane];
        stash_invalid[lane] = !r.adc_valid;
        stash_interf[lane] = interf;
      end
      stash_drain = r.drain;
    end else begin
      e.beat.side.slot  = 1'b1;
      e.beat.side.valid = !r.drain;
      if (!r.drain) begin
        for (int lane = 0; lane < NUM_LANES / 2; lane++) begin
          e.beat.data[lane] = stash_data[lane];
          e.beat.side.clip[lane] = stash_clip[lane];
          e.beat.side.invalid[lane] = stash_invalid[lane];
          e.beat.side.interf[lane] = stash_interf[lane];
          e.beat.data[lane+8] = value[2*lane];
          e.beat.side.clip[lane+8] = clip[2*lane];
          e.beat.side.invalid[lane+8] = !r.adc_valid;
          e.beat.side.interf[lane+8] = interf;
        end
      end else if (!stash_drain && stash_clip[NUM_LANES/2-1:0] != '0) begin
        cover_cut_pair_clips++;
      end
    end

    // CNT_CLIP counts the clip flags of the beats that carry data
    e.clip_count = COUNT_W'($countones(e.beat.side.clip));

    stage_exp[slot_of(at)] = e;
  endfunction

  // FRAMER MODEL
  // Controls of clock n - 1 act on the beat shown in clock n.
  function automatic void model_frame(input stage_exp_t e, input cycle_rec_t control,
                                      inout beat_t expect_beat, output bit expect_guard_start);
    int guard_beats;
    int accum_beats;
    bit is_8way;
    bit stop;

    bit start;

    expect_guard_start = 1'b0;
    is_8way = (e.beat.side.mode == MODE_8WAY);
    stop = !control.cal_en || control.hold || e.drain;
    guard_beats = is_8way ? GUARD_CLOCKS / 2 : GUARD_CLOCKS;

    // an abandoned active batch is framed again at once, and a restart begins active
    if ((stop || control.abort) && frame_pos >= 0) begin
      if (frame_pos < guard_beats && control.abort && !stop) cover_abort_guard[is_8way]++;
      if (frame_pos >= guard_beats && control.abort && !stop) cover_abort_accum[is_8way]++;
      if (frame_pos >= guard_beats && control.hold) cover_hold_accum[is_8way]++;
      if (period_active) begin
        active_due = 1'b1;
        cover_abandoned_active++;
      end
    end
    expect_beat.side.batch_stop = (stop || control.abort) && frame_pos >= guard_beats;
    if (stop || control.abort) frame_pos = -1;
    if (!control.cal_en || e.drain) active_due = 1'b1;

    start = !stop && e.beat.side.slot && e.beat.side.valid && frame_pos < 0;
    if (start) begin
      frame_pos = 0;
      frame_cfg = control.cfg;
      expect_guard_start = 1'b1;
      cover_guard_start[is_8way]++;
      period_active = active_due || control.retry || idle_run >= int'(frame_cfg.duty);
      active_due = 1'b0;
      if (frame_cfg.duty == 4'd15 && idle_run == 15) cover_duty_max++;
    end else if (control.retry) begin
      // a retry turns an idle period active while it is still in its guard
      if (frame_pos >= 0 && frame_pos < guard_beats) begin
        if (!period_active) cover_retry_guard++;
        period_active = 1'b1;
      end else if (!(frame_pos >= guard_beats && period_active)) begin
        active_due = 1'b1;
        cover_retry_due++;
      end
    end

    if (!stop && e.beat.side.slot && e.beat.side.valid) begin
      accum_beats = (1 << frame_cfg.depth_log2) / (is_8way ? 2 : 1);
      expect_beat.side.guard = (frame_pos < guard_beats);
      expect_beat.side.batch_first = period_active && (frame_pos == guard_beats);
      expect_beat.side.batch_last = period_active && (frame_pos == guard_beats + accum_beats - 1);
      if (expect_beat.side.batch_last) cover_last[is_8way][frame_cfg.depth_log2]++;

      frame_pos++;
      if (frame_pos == guard_beats + accum_beats) begin
        frame_pos = -1;
        if (period_active) begin
          idle_run = 0;
          cover_active_periods++;
        end else begin
          idle_run++;
          cover_idle_periods++;
        end
      end
    end

    // ESTIMATOR ENABLE
    // open while an active period runs and for one guard length after it ends
    if (period_active && frame_pos >= 0) linger = GUARD_CLOCKS;
    else if (linger > 0) linger--;
    expect_est_en = linger > 0;
  endfunction

  // CHECK
  function automatic void report(input string what, input string detail);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("ERROR cycle %0d: %s %s", cycle, what, detail);
    end
  endfunction

  function automatic void check_tags();
    int anchor;
    int offset;
    int tag;
    bit found;
    bit is_8way;

    if (knob_random_codes || cycle < tag_check_from || !beat.side.slot) return;
    if (!beat.side.valid) begin
      chain_known = 1'b0;
      return;
    end

    is_8way = (beat.side.mode == MODE_8WAY);
    found   = 1'b0;
    anchor  = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (beat.side.invalid[lane] || beat.side.clip[lane]) continue;
      offset = is_8way ? ((lane / 8) * NUM_CHANNELS + 2 * (lane % 8)) : lane;
      tag = (int'(beat.data[lane]) / 16 + 2048) % 4096;
      if (!found) begin
        anchor = (tag - offset + 4096) % 4096;
        found  = 1'b1;
      end else if ((tag - offset + 4096) % 4096 != anchor) begin
        report("tag", $sformatf("lane %0d tag %0d breaks anchor %0d", lane, tag, anchor));
      end
    end

    if (!found) begin
      chain_known = 1'b0;
      return;
    end
    if (chain_known && chain_mode == beat.side.mode &&
        cycle - chain_cycle == (is_8way ? 2 : 1)) begin
      if (anchor != (chain_anchor + (is_8way ? 32 : 16)) % 4096) begin
        report("tag", $sformatf("beat anchor %0d after %0d", anchor, chain_anchor));
      end else begin
        cover_continuity[is_8way]++;
      end
    end
    chain_known  = 1'b1;
    chain_anchor = anchor;
    chain_mode   = beat.side.mode;
    chain_cycle  = cycle;
  endfunction

  function automatic void check_outputs();
    beat_t expect_beat;
    phase_vec_t expect_phase;
    logic [COUNT_W-1:0] expect_clip_count;
    bit expect_guard_start;
    bit live;
    bit framer_reset;
    stage_exp_t e;

    framer_reset = (cycle < 1) || !rec[slot_of(cycle-1)].rst_n;
    live = (cycle >= 3) && rec[slot_of(cycle-3)].rst_n && rec[slot_of(cycle-2)].rst_n &&
        !framer_reset;

    expect_beat = '0;
    expect_phase = '0;
    expect_clip_count = '0;
    expect_guard_start = 1'b0;

    if (framer_reset) begin
      frame_pos = -1;
      frame_cfg = '0;
      period_active = 1'b0;
      active_due = 1'b1;
      idle_run = 0;
      linger = 0;
      expect_est_en = 1'b0;
    end else begin
      e = live ? stage_exp[slot_of(cycle-3)] : empty_stage();
      expect_beat = e.beat;
      expect_phase = e.phase;
      expect_clip_count = e.clip_count;
      model_frame(e, rec[slot_of(cycle-1)], expect_beat, expect_guard_start);
    end

    if (beat !== expect_beat) begin
      report("beat", $sformatf(
             "got side %h data %h, expected side %h data %h",
             beat.side,
             beat.data,
             expect_beat.side,
             expect_beat.data
             ));
    end
    if (phase_vec !== expect_phase) begin
      report("phase", $sformatf("got %h expected %h", phase_vec, expect_phase));
    end
    if (clip_count !== expect_clip_count) begin
      report("clip_count", $sformatf("got %0d expected %0d", clip_count, expect_clip_count));
    end
    if (guard_start !== expect_guard_start) begin
      report("guard_start", $sformatf("got %b expected %b", guard_start, expect_guard_start));
    end
    if (batch_cfg_out !== frame_cfg) begin
      report("batch_cfg", $sformatf("got %h expected %h", batch_cfg_out, frame_cfg));
    end
    if (est_en !== expect_est_en) begin
      report("est_en", $sformatf("got %b expected %b", est_en, expect_est_en));
    end
    if (!framer_reset && !expect_est_en && cycle > 1 && est_en_prev) cover_gate_closed++;
    est_en_prev = est_en;

    if (beat.side.valid && beat.side.interf != '0) cover_interf_beats++;
    if (beat.side.valid && beat.side.invalid != '0) cover_invalid_beats++;
    cover_clip_samples += int'(clip_count);
    if (frame_pos >= 0 && batch_cfg_out != batch_cfg) cover_latch_change++;
    check_tags();
  endfunction

  // CLOCK
  // Outputs are checked and the next inputs driven at the falling edge. The
  // sequence below moves its knobs at the rising edge to stay clear of it.
  always @(negedge clk) begin
    cycle_rec_t r;
    cycle++;
    check_outputs();
    draw_inputs(r);
    rec[slot_of(cycle)] = r;
    apply_inputs(r);
    model_capture(cycle);
  end

  task automatic run(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic pulse_retry();
    knob_retry = 1'b1;
    run(1);
    knob_retry = 1'b0;
  endtask

  task automatic pulse_abort();
    knob_abort = 1'b1;
    run(1);
    knob_abort = 1'b0;
  endtask

  task automatic do_reset(input int clocks);
    knob_rst_n = 1'b0;
    run(clocks);
    knob_rst_n = 1'b1;
  endtask

  // mode_i may change only inside a drain
  task automatic do_drain(input int old_clocks, input mode_e next_mode, input int new_clocks);
    knob_drain = 1'b1;
    run(old_clocks);
    knob_mode = next_mode;
    run(new_clocks);
    knob_drain = 1'b0;
  endtask

  // whole batch periods at the requested depth
  task automatic run_batches(input int batches, input int extra);
    int guard_beats;
    int period;
    guard_beats = GUARD_CLOCKS;
    period = guard_beats + (1 << knob_depth);
    run(period * batches + extra);
  endtask

  task automatic noise(input int level);
    knob_invalid_permille = 5 * level;
    knob_ovr_permille = level;
    knob_forced_clip_permille = level;
    knob_interf_permille = 3 * level;
  endtask

  // random control traffic
  task automatic stress(input int clocks);
    int stop_cycle;
    int pick;
    stop_cycle = cycle + clocks;
    while (cycle < stop_cycle) begin
      pick = $urandom_range(99);
      case (pick)
        0: pulse_abort();
        1: begin
          knob_hold = 1'b1;
          run($urandom_range(300, 1));
          knob_hold = 1'b0;
        end
        2: begin
          knob_cal_en = 1'b0;
          run($urandom_range(50, 1));
          knob_cal_en = 1'b1;
        end
        3:
        do_drain($urandom_range(7, 1), ($urandom_range(1) == 0) ? MODE_16WAY : MODE_8WAY,
                 $urandom_range(7, 1));
        4: if ($urandom_range(9) == 0) do_reset($urandom_range(5, 1));
        5: knob_depth = $urandom_range(13, DEPTH_LOG2_MIN);
        6: knob_duty = ($urandom_range(1) == 0) ? -1 : $urandom_range(3);
        7: pulse_retry();
        default: run($urandom_range(400, 1));
      endcase
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle = 0;
    errors = 0;
    reports = 0;
    frame_pos = -1;
    frame_cfg = '0;
    chain_known = 1'b0;
    tag_check_from = 0;
    foreach (rec[i]) rec[i] = idle_rec();
    foreach (stage_exp[i]) stage_exp[i] = empty_stage();
    knob_rst_n = 1'b0;
    knob_drain = 1'b0;
    knob_mode = MODE_16WAY;
    knob_cal_en = 1'b1;
    knob_hold = 1'b0;
    knob_abort = 1'b0;
    knob_retry = 1'b0;
    knob_duty = 0;
    knob_retry_permille = 0;
    knob_depth = 12;
    knob_random_codes = 1'b0;
    noise(2);
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_code = '0;
    adc_ovr = '0;
    osc_phase = '0;
    ext_interf = 1'b0;
    mode = MODE_16WAY;
    drain = 1'b0;
    cal_en = 1'b0;
    hold = 1'b0;
    abort = 1'b0;
    retry = 1'b0;
    batch_cfg = '0;
    est_en_prev = 1'b0;

    // 16-way, depth 12
    $display("16-way depth 12");
    do_reset(4);
    run_batches(2, 100);
    run(1000);
    pulse_abort();
    run(100);
    pulse_abort();
    run(2000);
    knob_hold = 1'b1;
    run(700);
    knob_hold = 1'b0;
    run(3000);
    knob_cal_en = 1'b0;
    run(333);
    knob_cal_en = 1'b1;
    run(5000);
    do_drain(20, MODE_16WAY, 20);
    run(5000);

    // switch to 8-way, depth 12
    $display("8-way depth 12");
    do_drain(30, MODE_8WAY, 31);
    run_batches(2, 100);
    run(1500);
    pulse_abort();
    run(51);
    pulse_abort();
    run(3000);
    knob_hold = 1'b1;
    run(401);
    knob_hold = 1'b0;
    run(2000);
    // Both clocks before each drain clip on every channel, so the drains that start on the
    // second clock of a pair drop clips.
    for (int length = 1; length <= 6; length++) begin
      knob_ovr_permille = 1000;
      run(2);
      knob_ovr_permille = 2;
      knob_drain = 1'b1;
      run(length);
      knob_drain = 1'b0;
      run(length + 10);
    end
    knob_cal_en = 1'b0;
    run(77);
    knob_cal_en = 1'b1;
    run(3000);

    // back and forth, resets in 8-way mode
    $display("mode switches and resets");
    do_drain(1, MODE_16WAY, 1);
    run(300);
    do_drain(2, MODE_8WAY, 1);
    run(301);
    do_reset(4);
    run(500);
    do_reset(5);
    run(5000);
    knob_depth = 13;
    run(10000);

    // depth 18, latched depth must survive a change of the request
    $display("16-way depth 18");
    noise(1);
    knob_depth = 18;
    do_drain(10, MODE_16WAY, 10);
    run(400);
    knob_depth = 12;
    run(1 << 18);
    knob_depth = 18;
    run(5000);

    $display("8-way depth 18");
    do_drain(10, MODE_8WAY, 11);
    run(2000);
    pulse_abort();
    run(300);
    knob_depth = 12;
    run(1 << 18);
    knob_depth = 18;
    run(5000);

    // random codes, only the cycle model checks the data
    $display("random codes");
    knob_random_codes = 1'b1;
    noise(10);
    knob_depth = 12;
    do_drain(3, MODE_16WAY, 3);
    run(3000);
    do_drain(3, MODE_8WAY, 3);
    run(3000);
    knob_random_codes = 1'b0;
    tag_check_from = cycle + 5;

    // duty cycle, retries in every part of a period, aborts and holds between active batches
    $display("duty cycle");
    noise(1);
    knob_depth = 12;
    foreach (cover_last[mode_index]) begin
      do_drain(3, (mode_index == 0) ? MODE_16WAY : MODE_8WAY, 3);
      knob_duty = 2;
      run_batches(7, 0);
      for (int step = 0; step < 24; step++) begin
        run(700);
        pulse_retry();
      end
      pulse_abort();
      run(3000);
      knob_hold = 1'b1;
      run(500);
      knob_hold = 1'b0;
      run(9000);
      pulse_abort();
      run(100);
      knob_retry_permille = 2;
      knob_duty = 1;
      run_batches(8, 0);
      knob_retry_permille = 0;
    end
    knob_duty = 15;
    run_batches(17, 0);
    knob_duty = 0;

    $display("random control");
    noise(3);
    stress(300000);
    run(10);

    // COVERAGE GOALS
    foreach (cover_last[mode_index]) begin
      if (cover_last[mode_index][12] == 0 || cover_last[mode_index][18] == 0) begin
        report("coverage", $sformatf("mode %0d misses a whole batch at depth 12 or 18", mode_index
               ));
      end
      if (cover_abort_guard[mode_index] == 0 || cover_abort_accum[mode_index] == 0 ||
          cover_hold_accum[mode_index] == 0 || cover_continuity[mode_index] == 0) begin
        report("coverage", $sformatf("mode %0d misses abort, hold or continuity", mode_index));
      end
    end
    if (cover_interf_beats == 0 || cover_invalid_beats == 0 || cover_clip_samples == 0 ||
        cover_cut_pair_clips == 0 || cover_latch_change == 0) begin
      report("coverage", "flags or latch not exercised");
    end
    if (cover_active_periods == 0 || cover_idle_periods == 0 || cover_retry_guard == 0 ||
        cover_retry_due == 0 || cover_abandoned_active == 0 || cover_gate_closed == 0 ||
        cover_duty_max == 0) begin
      report("coverage", "duty cycle cases not exercised");
    end

    $display("batches 16-way: depth 12 %0d, 13 %0d, 18 %0d", cover_last[0][12], cover_last[0][13],
             cover_last[0][18]);
    $display("batches 8-way: depth 12 %0d, 13 %0d, 18 %0d", cover_last[1][12], cover_last[1][13],
             cover_last[1][18]);
    $display("guard starts %0d/%0d, aborts in guard %0d/%0d, in accumulation %0d/%0d",
             cover_guard_start[0], cover_guard_start[1], cover_abort_guard[0],
             cover_abort_guard[1], cover_abort_accum[0], cover_abort_accum[1]);
    $display("continuous beats %0d/%0d, interfered beats %0d, invalid beats %0d, clips %0d",
             cover_continuity[0], cover_continuity[1], cover_interf_beats, cover_invalid_beats,
             cover_clip_samples);
    $display("pairs cut by a drain with clips in the first clock %0d", cover_cut_pair_clips);
    $display("periods active %0d, idle %0d, retries in guard %0d, retries due %0d",
             cover_active_periods, cover_idle_periods, cover_retry_guard, cover_retry_due);
    $display("abandoned active %0d, gate closings %0d, idle runs of 15 %0d",
             cover_abandoned_active, cover_gate_closed, cover_duty_max);
    $display("%0d clocks, %0d errors", cycle, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
