// Unit test of tic_qual against a model of the qualification rules.
module tb_qual;

  import tic_pkg::*;
  import tic_qual_pkg::*;

  // TIMING OF THE RULES
  // A beat driven in iteration i is sampled at the next edge, and an output read in iteration j
  // belongs to the beat driven in iteration j - latency.
  localparam int QUAL_LATENCY = SKEWCORR_LATENCY;
  localparam int EVENT_LATENCY = 5;
  localparam int VERDICT_LATENCY = 11;
  localparam int COUNT_LATENCY = 4;
  localparam int FRAMER_DELAY = 6;  // framer decision to the beat at the gocorr output
  localparam int RESTART_BOUND = 522;  // last disturbed beat to the end of the hold
  localparam int REJECT_BOUND = 96;
  localparam int REACH = QUAL_REACH_BEATS;
  localparam int DEPTH_LOG2 = DEPTH_LOG2_MIN;
  localparam int FLAG_CLOCKS = 60000;
  localparam int MAX_CLOCKS = 400000;
  localparam int POWER_W = 49;
  localparam int OFFSET_SUM_W = 34;
  localparam int SKEW_SUM_W = 48;

  typedef logic [NUM_CHANNELS-1:0][POWER_W-1:0] power_vec_t;
  typedef logic [NUM_CHANNELS-1:0][OFFSET_SUM_W-1:0] offset_vec_t;
  typedef logic [NUM_CHANNELS-1:0][SKEW_SUM_W-1:0] skew_vec_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  beat_t beat = '0;
  cal_state_e cal_state = CAL_OFF;  // next state, as core control computes it
  cal_state_e cal_state_q;  // its flop, which drives the unit
  batch_cfg_t batch_cfg = '0;
  qual_cfg_t qual_cfg = '0;
  logic slip = 1'b0;
  logic gain_valid = 1'b0;
  power_vec_t highpass_sum = '0;
  logic offset_valid = 1'b0;
  offset_vec_t offset_sum = '0;
  logic skew_valid = 1'b0;
  skew_vec_t skew_sum = '0;
  lane_mask_t qual;
  logic abort;
  logic hold;
  cause_mask_t cause;
  logic [4:0] impulse_count;
  logic reject_valid;
  part_mask_t reject;

  tic_qual dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .beat_i         (beat),
      .cal_state_i    (cal_state_q),
      .calibrating_i  (cal_state_q != CAL_OFF),
      .batch_cfg_i    (batch_cfg),
      .qual_cfg_i     (qual_cfg),
      .slip_i         (slip),
      .gain_valid_i   (gain_valid),
      .highpass_sum_i (highpass_sum),
      .offset_valid_i (offset_valid),
      .offset_sum_i   (offset_sum),
      .skew_valid_i   (skew_valid),
      .skew_sum_i     (skew_sum),
      .qual_o         (qual),
      .abort_o        (abort),
      .hold_o         (hold),
      .cause_o        (cause),
      .impulse_count_o(impulse_count),
      /* verilator lint_off PINCONNECTEMPTY */  // the squares serve tic_gain_est
      .square_side_o  (),
      .diff_sq_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .reject_valid_o (reject_valid),
      .reject_o       (reject)
  );

  always #1 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_state_q <= CAL_OFF;
    end else begin
      cal_state_q <= cal_state;
    end
  end

  // LOGS
  beat_t beat_log[MAX_CLOCKS];
  logic rst_log[MAX_CLOCKS];
  cal_state_e cal_log[MAX_CLOCKS];
  lane_mask_t impulse_log[MAX_CLOCKS];

  int passed = 0;
  int failed = 0;

  function automatic void check(logic ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s", what);
    end
  endfunction

  // STIMULUS
  typedef enum int {
    SIG_ZERO,
    SIG_NOISE,
    SIG_TONE,
    SIG_OFF,
    SIG_QUIET,
    SIG_SPIKES,
    SIG_PATTERN
  } signal_e;

  signal_e signal = SIG_ZERO;
  int tone_k = 1;
  real tone_phase = 0.3;
  int clip_left = 0;
  int interf_left = 0;
  int invalid_left = 0;
  logic slip_next = 1'b0;
  int spike_lane = 3;
  int quiet_amplitude = 66;
  int spike_count = 0;
  logic [NUM_CHANNELS-1:0][15:0] chan_offset;
  int pattern_start = 0;  // beat number of the sample ahead of the sub-block
  int pattern_before[NUM_CHANNELS];
  int pattern_level[NUM_CHANNELS];
  int pattern_last[NUM_CHANNELS];
  int last_disturbed = -1;

  mode_e mode = MODE_16WAY;
  mode_e mode_next = MODE_16WAY;
  cal_state_e cal_next = CAL_OFF;
  int reset_left = 8;
  logic pair_second = 1'b0;
  int drain_left = 0;
  logic coef_ok = 1'b1;
  int bad_per_mille = 10;
  logic flag_phase = 1'b1;  // random sideband only, data zero

  function automatic lane_mask_t sparse_mask(int per_mille);
    if (($urandom % 1000) < per_mille) return lane_mask_t'(1 << ($urandom % NUM_LANES));
    return '0;
  endfunction

  function automatic sample_t noise(int amplitude);
    return sample_t'(int'($urandom % (2 * amplitude + 1)) - amplitude);
  endfunction

  // lanes of a beat formed at index beat_number, with 16-way sample numbering
  function automatic lanes_t signal_lanes(int beat_number);
    lanes_t lanes;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int channel = int'(lane_channel(mode, lane));
      case (signal)
        SIG_NOISE: lanes[lane] = sample_t'(int'(signed'(chan_offset[channel])) + int'(noise(6000)));
        SIG_TONE: begin
          real angle = 2.0 * 3.14159265358979 * tone_k * channel / 16.0 + tone_phase;
          lanes[lane] = sample_t'(int'($rtoi(10000.0 * $cos(angle))) + int'(noise(4)));
        end
        SIG_OFF: lanes[lane] = noise(2);
        SIG_QUIET: lanes[lane] = noise(quiet_amplitude);
        SIG_SPIKES: begin
          lanes[lane] = noise(200);
          if (lane == spike_lane && (beat_number % 8) == 0 && spike_count > 0) begin
            lanes[lane] = sample_t'(20000);
          end
        end
        SIG_PATTERN: begin
          int offset = beat_number - pattern_start;
          lanes[lane] = sample_t'(int'(signed'(chan_offset[channel])) + int'(noise(6000)));
          if (offset == 0) lanes[lane] = sample_t'(pattern_before[channel]);
          else if (offset > 0 && offset < SUBBLOCK_SAMPLES) lanes[lane] = sample_t'(pattern_level[channel]);
          else if (offset == SUBBLOCK_SAMPLES) lanes[lane] = sample_t'(pattern_last[channel]);
        end
        default: lanes[lane] = '0;
      endcase
    end
    return lanes;
  endfunction

  // FRAMER
  // Marks beats as tic_framer does, reading hold and abort FRAMER_DELAY clocks ahead of qual.
  typedef enum int {
    FRAME_IDLE,
    FRAME_GUARD,
    FRAME_ACCUM
  } frame_e;

  frame_e frame_state = FRAME_IDLE;
  int frame_count = 0;
  int batches_done = 0;
  int batches_started = 0;

  task automatic frame_beat(ref beat_t value, input logic hold_now, input logic abort_now);
    logic stop = (cal_state == CAL_OFF) || hold_now || (drain_left > 0);
    frame_e now = (stop || abort_now) ? FRAME_IDLE : frame_state;
    int guard_beats = (value.side.mode == MODE_8WAY) ? GUARD_CLOCKS / 2 : GUARD_CLOCKS;
    int accum_beats = (value.side.mode == MODE_8WAY) ? (1 << DEPTH_LOG2) / 2 : (1 << DEPTH_LOG2);
    logic advance = value.side.slot && value.side.valid;
    value.side.batch_stop = frame_state == FRAME_ACCUM && now == FRAME_IDLE;
    frame_state = now;
    if (!advance) return;
    case (now)
      FRAME_IDLE: begin
        if (!stop) begin
          value.side.guard = 1'b1;
          frame_state = FRAME_GUARD;
          frame_count = 1;
          batches_started++;
        end
      end
      FRAME_GUARD: begin
        value.side.guard = 1'b1;
        if (frame_count == guard_beats - 1) begin
          frame_state = FRAME_ACCUM;
          frame_count = 0;
        end else begin
          frame_count++;
        end
      end
      default: begin
        value.side.batch_first = (frame_count == 0);
        if (frame_count == accum_beats - 1) begin
          value.side.batch_last = 1'b1;
          frame_state = FRAME_IDLE;
          frame_count = 0;
        end else begin
          frame_count++;
        end
      end
    endcase
  endtask

  // BEAT GENERATION
  beat_t gen_beat[MAX_CLOCKS];
  logic gen_slip[MAX_CLOCKS];
  logic gen_slip_early[MAX_CLOCKS];  // 8-way, with the first clock of the pair
  int gen_number = 0;

  task automatic generate_beat(int index, logic hold_now, logic abort_now);
    beat_t value = '0;
    logic slot;

    // modes change halfway through a drain, as the core does them
    if (drain_left == QUAL_LATENCY) begin
      if (!flag_phase) mode = mode_next;
      else if (($urandom % 2) == 0) mode = (mode == MODE_16WAY) ? MODE_8WAY : MODE_16WAY;
    end
    if (flag_phase) begin
      if (drain_left == 0 && ($urandom % 3000) == 0) drain_left = 2 * QUAL_LATENCY + ($urandom % 40);
      if (($urandom % (coef_ok ? 2000 : 300)) == 0) coef_ok = ~coef_ok;
      if (($urandom % 2000) == 0) bad_per_mille = 1 + ($urandom % 20);
    end

    if (mode == MODE_16WAY) begin
      slot = 1'b1;
    end else begin
      slot = pair_second;
      pair_second = ~pair_second;
    end

    value.side.slot = slot;
    value.side.mode = mode;
    value.side.epoch = 8'($urandom);
    value.side.bank_sel = 1'($urandom);
    value.side.coef_ok = coef_ok;
    if (slot) begin
      value.side.valid = (drain_left == 0) &&
          (!flag_phase || (($urandom % 1000) >= bad_per_mille / 2));
      if (value.side.valid) begin
        if (flag_phase) begin
          value.side.clip = sparse_mask(bad_per_mille / 2);
          value.side.invalid = sparse_mask(bad_per_mille / 4);
          value.side.interf = sparse_mask(bad_per_mille / 4);
        end else begin
          gen_number++;
          value.data = signal_lanes(gen_number);
          if (spike_count > 0 && (gen_number % 8) == 0) begin
            spike_count--;
            last_disturbed = index;
          end
          if (clip_left > 0) begin
            value.side.clip = lane_mask_t'(1 << ($urandom % NUM_LANES));
            clip_left--;
            last_disturbed = index;
          end
          if (interf_left > 0) begin
            value.side.interf = '1;
            interf_left--;
            last_disturbed = index;
          end
          if (invalid_left > 0) begin
            value.side.invalid = (mode == MODE_8WAY) ? lane_mask_t'(16'hFF00) : '1;
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              if (value.side.invalid[lane]) value.data[lane] = '0;
            end
            invalid_left--;
            last_disturbed = index;
          end
        end
      end
    end else if (flag_phase) begin
      // flags between slots are not beats and must be ignored
      value.side.coef_ok = 1'($urandom);
      value.side.clip = sparse_mask(100);
      value.side.interf = sparse_mask(100);
    end

    if (drain_left > 0) begin
      drain_left--;
      if (drain_left == 0) pair_second = 1'b0;
    end

    frame_beat(value, hold_now, abort_now);
    gen_beat[index] = value;
    gen_slip[index] = 1'b0;
    gen_slip_early[index] = 1'b0;
    if (slip_next && value.side.valid && !value.side.guard &&
        (value.side.batch_first || value.side.batch_last || frame_state == FRAME_ACCUM)) begin
      gen_slip[index] = 1'b1;
      gen_slip_early[index] = (mode == MODE_8WAY) && 1'($urandom);
      slip_next = 1'b0;
      last_disturbed = index;
    end
  endtask

  // MODEL: SAMPLE FLAGS AND HIGHPASS
  lanes_t m_prev;
  logic m_history = 1'b0;
  mode_e m_history_mode = MODE_16WAY;

  function automatic void model_reset();
    m_history = 1'b0;
  endfunction

  // difference of each lane to its channel's previous sample, 0 when that is unknown
  function automatic void model_diffs(beat_t value, output int diffs[NUM_LANES]);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int earlier;
      logic known;
      if (value.side.mode == MODE_8WAY && lane >= NUM_LANES / 2) begin
        earlier = int'(value.data[lane-NUM_LANES/2]);
        known = 1'b1;
      end else begin
        earlier = (value.side.mode == MODE_8WAY) ? int'(m_prev[lane+NUM_LANES/2]) :
            int'(m_prev[lane]);
        known = m_history && m_history_mode == value.side.mode;
      end
      diffs[lane] = (known && value.side.valid) ? int'(value.data[lane]) - earlier : 0;
    end
  endfunction

  function automatic void model_history(beat_t value);
    if (value.side.valid) begin
      m_prev = value.data;
      m_history = 1'b1;
      m_history_mode = value.side.mode;
    end else if (value.side.slot) begin
      m_history = 1'b0;
    end
  endfunction

  function automatic logic is_bad(int clock);
    beat_side_t side = beat_log[clock].side;
    return !side.valid || (|side.clip) || (|side.invalid) || (|side.interf) ||
        (|impulse_log[clock]);
  endfunction

  function automatic logic window_bad(int center, int direction);
    int clock = center;
    int found = 0;
    while (found < REACH) begin
      clock += direction;
      if (clock < 0) return 1'b1;
      if (!rst_log[clock]) return 1'b1;
      if (beat_log[clock].side.slot) begin
        found++;
        if (is_bad(clock)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A reset driven before the output's edge clears it, and one driven with the beat drops it.
  function automatic logic expected_qual(int clock);
    int center = clock - QUAL_LATENCY;
    if (center < 0) return 1'b0;
    for (int step = center; step < clock; step++) begin
      if (!rst_log[step]) return 1'b0;
    end
    if (!beat_log[center].side.valid || !beat_log[center].side.coef_ok) return 1'b0;
    if (is_bad(center)) return 1'b0;
    return !window_bad(center, -1) && !window_bad(center, 1);
  endfunction

  // MODEL: EVENTS OF EACH BEAT
  typedef struct {
    logic present;
    cause_mask_t causes;  // batch causes of the beat
    logic dirty;  // sample events, batch or sub-block count limits
    logic sub_dirty;  // some beat of the sub-block that this beat ends was dirty
    logic sub_start;  // the beat restarts the sub-block, a bubble included
    logic sub_last;
    logic verdict;  // the beat ends a sub-block with a test result
    logic tone;
    logic power;
    logic in_batch;
    int impulses;
  } beat_events_t;

  beat_events_t events_log[MAX_CLOCKS];

  // batch window, counts and sub-blocks in arrival order
  logic m_open = 1'b0;
  logic m_guard_prev = 1'b0;
  int m_batch_clip = 0;
  int m_batch_impulse = 0;
  int m_sub_clip = 0;
  int m_sub_impulse = 0;
  int m_sub_count = 0;
  longint m_hp[NUM_LANES];
  longint m_bb[NUM_LANES];
  logic m_bad = 1'b0;
  longint m_done_hp[NUM_LANES];  // sums of the last finished sub-block
  longint m_done_bb[NUM_LANES];
  int m_done_clock = -1;
  logic m_done_tone = 1'b0;
  int m_lone_clip_hits = 0;  // batch clip hits in a beat whose sub-block count stays below

  function automatic int popcount(lane_mask_t mask);
    int total = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) total += int'(mask[lane]);
    return total;
  endfunction

  function automatic int saturate(int count);
    return (count > 65535) ? 65535 : count;
  endfunction

  function automatic logic hit(int prior, int next, int limit);
    return limit != 0 && prior < limit && next >= limit;
  endfunction

  // tone and power tests of one sub-block, from the rules in the unit's documentation
  function automatic void subblock_tests(mode_e sub_mode, output logic tone, output logic power);
    longint total = 0;
    int channels = (sub_mode == MODE_8WAY) ? NUM_CHANNELS / 2 : NUM_CHANNELS;
    tone = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      longint hp;
      longint bb;
      if (sub_mode == MODE_8WAY && channel % 2 == 1) continue;
      if (sub_mode == MODE_8WAY) begin
        hp = m_hp[channel/2] + m_hp[channel/2+8];
        bb = m_bb[channel/2] + m_bb[channel/2+8];
      end else begin
        hp = m_hp[channel];
        bb = m_bb[channel];
      end
      total += bb;
      if (qual_cfg.tone_fraction != 0 &&
          (hp << qual_cfg.tone_shift) < 4 * longint'(qual_cfg.tone_fraction) * bb) begin
        tone = 1'b1;
      end
    end
    power = qual_cfg.power_floor != 0 &&
        total < longint'(qual_cfg.power_floor) * SUBBLOCK_SAMPLES * channels;
  endfunction

  // batches that reached their last beat, waiting for their reject
  typedef struct {
    int last_clock;
    mode_e batch_mode;
    logic bad;
    part_mask_t expected;
    logic has_gain;
    logic has_offset;
    logic has_skew;
    offset_vec_t offsets;
  } batch_t;

  batch_t batches[$];
  mode_e m_batch_mode = MODE_16WAY;

  task automatic model_arrival(int clock);
    beat_t value = beat_log[clock];
    beat_events_t record = '{default: '0};
    int diffs[NUM_LANES];
    lane_mask_t impulses = '0;
    logic accum;
    logic sub_start;
    int clips;
    int prior;

    if (!rst_log[clock]) begin
      model_reset();
      m_open = 1'b0;
      m_guard_prev = 1'b0;
      m_sub_count = 0;
      impulse_log[clock] = '0;
      events_log[clock] = record;
      return;
    end

    model_diffs(value, diffs);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int limit = 2 * int'(qual_cfg.impulse_thresh);
      impulses[lane] = value.side.valid && qual_cfg.impulse_thresh != 0 &&
          (diffs[lane] > limit || diffs[lane] < -limit);
    end
    impulse_log[clock] = impulses;
    model_history(value);
    record.present = 1'b1;
    record.impulses = popcount(impulses);

    // batch window
    accum = value.side.valid && !value.side.batch_stop &&
        (value.side.batch_first || (m_open && !value.side.guard));
    if (value.side.batch_stop) m_open = 1'b0;
    else if (value.side.valid) m_open = accum && !value.side.batch_last;
    else if (value.side.slot) m_open = 1'b0;
    record.in_batch = accum;

    // counts
    clips = popcount(value.side.clip);
    if (accum) begin
      if (value.side.batch_first) begin
        m_batch_clip = 0;
        m_batch_impulse = 0;
        m_bad = 1'b0;
        m_batch_mode = value.side.mode;
      end
      prior = m_batch_clip;
      m_batch_clip = saturate(m_batch_clip + clips);
      record.causes[CAUSE_CLIP] = hit(prior, m_batch_clip, int'(qual_cfg.clip_limit));
      prior = m_batch_impulse;
      m_batch_impulse = saturate(m_batch_impulse + record.impulses);
      record.causes[CAUSE_IMPULSE] = hit(prior, m_batch_impulse, int'(qual_cfg.impulse_limit));
      record.causes[CAUSE_SLIP] = gen_slip[clock];
    end
    record.causes[CAUSE_INTERF] = value.side.valid && (value.side.interf != '0);
    record.causes[CAUSE_INVALID] = value.side.valid && (value.side.invalid != '0);

    // sub-blocks
    sub_start = value.side.valid &&
        ((value.side.guard && !m_guard_prev) || value.side.batch_first);
    if (value.side.slot) m_guard_prev = value.side.guard;
    record.sub_start = sub_start || (value.side.slot && !value.side.valid);
    if (value.side.slot && !value.side.valid) begin
      m_sub_count = 0;
      m_sub_clip = 0;
      m_sub_impulse = 0;
    end
    if (sub_start) begin
      m_sub_count = 0;
      m_sub_clip = 0;
      m_sub_impulse = 0;
    end
    record.dirty = record.causes != '0;
    if (value.side.valid) begin
      prior = m_sub_clip;
      m_sub_clip = saturate(m_sub_clip + clips);
      if (hit(prior, m_sub_clip, int'(qual_cfg.clip_limit))) record.dirty = 1'b1;
      else if (record.causes[CAUSE_CLIP]) m_lone_clip_hits++;
      prior = m_sub_impulse;
      m_sub_impulse = saturate(m_sub_impulse + record.impulses);
      if (hit(prior, m_sub_impulse, int'(qual_cfg.impulse_limit))) record.dirty = 1'b1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (m_sub_count == 0) begin
          m_hp[lane] = 0;
          m_bb[lane] = 0;
        end
        m_hp[lane] += longint'(diffs[lane]) * longint'(diffs[lane]);
        m_bb[lane] += longint'(value.data[lane]) * longint'(value.data[lane]);
      end
      m_sub_count++;
      if (m_sub_count == ((value.side.mode == MODE_8WAY) ? SUBBLOCK_SAMPLES / 2 :
                                                              SUBBLOCK_SAMPLES)) begin
        record.sub_last = 1'b1;
        record.verdict = 1'b1;
        subblock_tests(value.side.mode, record.tone, record.power);
        m_done_hp = m_hp;
        m_done_bb = m_bb;
        m_done_clock = clock;
        m_done_tone = record.tone;
        m_sub_count = 0;
        m_sub_clip = 0;
        m_sub_impulse = 0;
      end
    end

    // batch verdict
    if (accum && ((record.causes != '0) || (record.verdict && (record.tone || record.power)))) begin
      m_bad = 1'b1;
    end
    if (accum && value.side.batch_last) begin
      batch_t done;
      done.last_clock = clock;
      done.batch_mode = m_batch_mode;
      done.bad = m_bad;
      done.expected = {m_bad, m_bad, m_bad};
      done.has_gain = 1'b0;
      done.has_offset = 1'b0;
      done.has_skew = 1'b0;
      batches.push_back(done);
    end
    events_log[clock] = record;
  endtask

  // MODEL: HOLD AND ABORT
  // Runs in output order, one clock behind the registers it predicts.
  logic m_hold = 1'b0;
  logic m_cur_dirty = 1'b0;  // since the last sub-block ended
  logic m_block_dirty = 1'b0;  // in the sub-block in progress, which a restart drops
  logic m_done_dirty = 1'b0;

  task automatic expected_outputs(int clock, output logic exp_abort, output logic exp_hold,
                                  output cause_mask_t exp_cause);
    beat_events_t sample = '{default: '0};
    beat_events_t ending = '{default: '0};
    cause_mask_t found;
    logic calibrating;
    logic release_now;
    logic marks;

    if (clock >= EVENT_LATENCY) sample = events_log[clock-EVENT_LATENCY];
    if (clock >= VERDICT_LATENCY) ending = events_log[clock-VERDICT_LATENCY];
    calibrating = clock >= 1 && cal_log[clock-1] != CAL_OFF;

    found = sample.causes;
    if (ending.verdict) begin
      found[CAUSE_TONE] = ending.tone;
      found[CAUSE_POWER] = ending.power;
    end
    marks = sample.dirty;
    release_now = ending.verdict && !ending.tone && !ending.power && !ending.sub_dirty &&
        !m_cur_dirty && !marks;

    exp_abort = calibrating && !m_hold && (found != '0);
    exp_cause = exp_abort ? found : '0;
    if (!calibrating) m_hold = 1'b0;
    else if (found != '0) m_hold = 1'b1;
    else if (release_now) m_hold = 1'b0;
    exp_hold = m_hold;

    // the sub-block's dirty flag joins its last beat, for its verdict
    if (sample.sub_start) m_block_dirty = 1'b0;
    if (sample.sub_last) begin
      events_log[clock-EVENT_LATENCY].sub_dirty = m_block_dirty || marks;
      m_cur_dirty = 1'b0;
      m_block_dirty = 1'b0;
    end else begin
      m_cur_dirty = m_cur_dirty || marks;
      m_block_dirty = m_block_dirty || marks;
    end
  endtask

  // MODEL: SPREADS
  function automatic logic relative_spread(longint unsigned values[NUM_CHANNELS], mode_e batch_mode,
                                           int limit);
    longint unsigned high = 0;
    longint unsigned low = '1;
    longint unsigned total = 0;
    int channels = (batch_mode == MODE_8WAY) ? 8 : 16;
    int shift = (batch_mode == MODE_8WAY) ? 11 : 12;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (batch_mode == MODE_8WAY && channel % 2 == 1) continue;
      if (values[channel] > high) high = values[channel];
      if (values[channel] < low) low = values[channel];
      total += values[channel];
    end
    if (channels == 0) return 1'b0;
    return limit != 0 && ((high - low) << shift) > longint'(limit) * total;
  endfunction

  // The offset track limit applies in track and in a hold entered from track.
  function automatic logic track_limit_at(int at);
    for (int c = at; c >= 0; c--) begin
      if (!rst_log[c]) return 1'b0;
      if (cal_log[c] != CAL_HOLD) return cal_log[c] == CAL_TRACK;
    end
    return 1'b0;
  endfunction

  function automatic logic offset_spread_rejects(offset_vec_t values, mode_e batch_mode,
                                                 logic track);
    longint high = -(longint'(1) << 40);
    longint low = longint'(1) << 40;
    longint spread;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      longint value = longint'(signed'(values[channel]));
      if (batch_mode == MODE_8WAY && channel % 2 == 1) continue;
      if (value > high) high = value;
      if (value < low) low = value;
    end
    spread = high - low;
    return (qual_cfg.spread_offset != 0 &&
            spread > (longint'(qual_cfg.spread_offset) << (DEPTH_LOG2 + 4))) ||
        (track && qual_cfg.spread_offset_track != 0 &&
         spread * 16 > (longint'(qual_cfg.spread_offset_track) << DEPTH_LOG2));
  endfunction

  // STATISTICS
  // Drawn per batch around a level, with a chosen spread in 1/256 of the level.
  int gain_spread_256 = 4;
  int skew_spread_256 = 2;
  int offset_spread_lsb16 = 4;  // in 1/16 LSB of the channel means

  function automatic power_vec_t draw_levels(longint unsigned level, int spread_256);
    power_vec_t values;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      longint unsigned step = (level * longint'(spread_256)) / 256;
      longint unsigned offset_value = (step == 0) ? 0 : longint'({$urandom, $urandom}) % (step + 1);
      values[channel] = POWER_W'(level + offset_value);
    end
    values[$urandom % NUM_CHANNELS] = POWER_W'(level);
    values[$urandom % NUM_CHANNELS] = POWER_W'(level + (level * longint'(spread_256)) / 256);
    return values;
  endfunction

  int stat_gain_at = -1;
  int stat_offset_at = -1;
  int stat_skew_at = -1;
  int last_skew_pulse = -1;
  int worst_reject = 0;

  task automatic drive_statistics(int clock);
    gain_valid = 1'b0;
    offset_valid = 1'b0;
    skew_valid = 1'b0;
    if (clock == stat_offset_at) begin
      offset_valid = 1'b1;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        int mean16 = int'($urandom % (offset_spread_lsb16 + 1));
        if (channel == 5) mean16 = 0;
        if (channel == 6) mean16 = offset_spread_lsb16;
        offset_sum[channel] = OFFSET_SUM_W'((longint'(mean16) - 40) * 256);
      end
    end
    if (clock == stat_gain_at) begin
      gain_valid = 1'b1;
      highpass_sum = draw_levels(longint'(1) << 40, gain_spread_256);
    end
    if (clock == stat_skew_at) begin
      skew_valid = 1'b1;
      last_skew_pulse = clock;
      begin
        power_vec_t drawn = draw_levels(longint'(1) << 30, skew_spread_256);
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          skew_sum[channel] = drawn[channel][SKEW_SUM_W-1:0];
        end
      end
    end
  endtask

  // expectations of the oldest waiting batch, taken when its statistics are driven
  function automatic void note_statistics(int clock);
    for (int entry = 0; entry < batches.size(); entry++) begin
      longint unsigned values[NUM_CHANNELS];
      if (gain_valid && !batches[entry].has_gain && clock > batches[entry].last_clock) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) values[channel] = 64'(highpass_sum[channel]);
        if (relative_spread(values, batches[entry].batch_mode, int'(qual_cfg.spread_gain))) begin
          batches[entry].expected[PART_GAIN] = 1'b1;
        end
        batches[entry].has_gain = 1'b1;
      end
      if (skew_valid && !batches[entry].has_skew && clock > batches[entry].last_clock) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) values[channel] = 64'(skew_sum[channel]);
        if (relative_spread(values, batches[entry].batch_mode, int'(qual_cfg.spread_skew))) begin
          batches[entry].expected[PART_SKEW] = 1'b1;
        end
        batches[entry].has_skew = 1'b1;
      end
      if (offset_valid && !batches[entry].has_offset && clock > batches[entry].last_clock) begin
        batches[entry].offsets = offset_sum;
        batches[entry].has_offset = 1'b1;
      end
    end
  endfunction

  // RUN
  int clock = 0;
  int aborts[NUM_CAUSES];
  int holds_ended = 0;
  int worst_restart = 0;
  int rejects_seen = 0;
  int rejected_parts[NUM_PARTS];
  int hold_track_rejects[2] = '{0, 0};  // offset parts rejected by the track limit in hold, by mode
  int whole_rejects = 0;
  int qualified = 0;
  int unqualified = 0;
  int impulses_seen = 0;
  logic hold_prev = 1'b0;

  // CLOCK PROCESS
  // step() hands its clocks to this one process and waits for them, because Verilator inlines
  // a task at every call, and the per-clock model inlined at all 33 calls made 29 MB of C++.
  int steps_left = 0;

  task automatic step(int clocks);
    steps_left = clocks;
    wait (steps_left == 0);
  endtask

  initial begin
    forever begin
      logic exp_abort;
      logic exp_hold;
      cause_mask_t exp_cause;
      logic exp_qual;
      int exp_impulses;

      wait (steps_left > 0);
      @(posedge clk);
      #0.25;

      // outputs of this clock
      expected_outputs(clock, exp_abort, exp_hold, exp_cause);
      check(abort === exp_abort && hold === exp_hold && cause === exp_cause,
            $sformatf("clock %0d: abort %b hold %b cause %b, expected %b %b %b", clock, abort,
                      hold, cause, exp_abort, exp_hold, exp_cause));
      exp_impulses = (clock >= COUNT_LATENCY) ? events_log[clock-COUNT_LATENCY].impulses : 0;
      check(int'(impulse_count) == exp_impulses,
            $sformatf("clock %0d: impulse count %0d, expected %0d", clock, impulse_count, exp_impulses));
      impulses_seen += int'(impulse_count);
      exp_qual = expected_qual(clock);
      check(qual === {NUM_LANES{exp_qual}},
            $sformatf("clock %0d: qual %h, expected %b", clock, qual, exp_qual));
      if (clock >= QUAL_LATENCY && beat_log[clock-QUAL_LATENCY].side.valid) begin
        if (exp_qual) qualified++;
        else unqualified++;
      end
      for (int cause_index = 0; cause_index < NUM_CAUSES; cause_index++) begin
        if (cause[cause_index]) aborts[cause_index]++;
      end
      if (hold_prev && !hold) begin
        holds_ended++;
        if (last_disturbed >= 0 && clock - last_disturbed > worst_restart) begin
          worst_restart = clock - last_disturbed;
        end
        check(last_disturbed < 0 || clock - last_disturbed <= RESTART_BOUND,
              $sformatf("clock %0d: hold ended %0d clocks after the last disturbed beat", clock,
                        clock - last_disturbed));
      end
      hold_prev = hold;
      if (reject_valid) begin
        rejects_seen++;
        if (batches.size() == 0) begin
          check(1'b0, $sformatf("clock %0d: reject without a batch", clock));
        end else begin
          automatic batch_t done = batches.pop_front();
          // offset parts that only the track limit rejects, in hold
          if (done.has_offset && !done.expected[PART_OFFSET] &&
              cal_log[done.last_clock+4] == CAL_HOLD &&
              offset_spread_rejects(done.offsets, done.batch_mode, 1'b1) &&
              !offset_spread_rejects(done.offsets, done.batch_mode, 1'b0)) begin
            hold_track_rejects[done.batch_mode] += int'(track_limit_at(done.last_clock + 4));
          end
          // the tight limit follows the state with which the last beat left the event stage
          if (done.has_offset && offset_spread_rejects(done.offsets, done.batch_mode,
                                                       track_limit_at(done.last_clock + 4))) begin
            done.expected[PART_OFFSET] = 1'b1;
          end
          check(clock - done.last_clock <= REJECT_BOUND && done.has_gain && done.has_offset &&
                done.has_skew && reject === done.expected,
                $sformatf("clock %0d: reject %b after %0d clocks, expected %b", clock, reject,
                          clock - done.last_clock, done.expected));
          check(clock - last_skew_pulse == ((done.batch_mode == MODE_8WAY) ? 8 : 16) + 7,
                $sformatf("clock %0d: reject %0d clocks after the skew statistics", clock,
                          clock - last_skew_pulse));
          if (clock - done.last_clock > worst_reject) worst_reject = clock - done.last_clock;
          for (int part = 0; part < NUM_PARTS; part++) begin
            if (reject[part]) rejected_parts[part]++;
          end
          if (reject === '1) whole_rejects++;
        end
      end
      if (batches.size() > 0 && clock - batches[0].last_clock > REJECT_BOUND) begin
        check(1'b0, $sformatf("clock %0d: no reject for the batch ending at %0d", clock,
                              batches[0].last_clock));
        void'(batches.pop_front());
      end

      // inputs of the next clock
      if (flag_phase) begin
        if (reset_left > 0) begin
          reset_left--;
        end else if (($urandom % 8000) == 0) begin
          reset_left = 2 + ($urandom % 8);
        end
      end else begin
        reset_left = 0;
      end
      rst_n = (reset_left == 0);
      cal_state = cal_next;
      generate_beat(clock + FRAMER_DELAY, hold, abort);
      beat = gen_beat[clock];
      slip = (gen_slip[clock+1] && !gen_slip_early[clock+1]) ||
          (gen_slip[clock+2] && gen_slip_early[clock+2]);
      if (beat.side.valid && beat.side.batch_last) begin
        automatic int channels = (beat.side.mode == MODE_8WAY) ? 8 : 16;
        stat_offset_at = clock + 4;
        stat_gain_at = clock + 6;
        stat_skew_at = clock + 3 + channels;
        batches_done++;
      end
      drive_statistics(clock);
      beat_log[clock] = beat;
      rst_log[clock] = rst_n;
      cal_log[clock] = cal_state;
      model_arrival(clock);
      note_statistics(clock);
      clock++;
      steps_left--;
    end
  end

  // wait until the hold ends and a batch completes, at most a few batch periods
  task automatic settle(string label);
    int start_done = batches_done;
    int waited = 0;
    while ((hold || batches_done < start_done + 1) && waited < 4 * 4352) begin
      step(1);
      waited++;
    end
    check(!hold && batches_done > start_done, $sformatf("%s: no batch completed after it", label));
  endtask

  // the next generated beat lands at this position of a 16-way sub-block, modulo its length
  task automatic wait_position(int position);
    int waited = 0;
    while (m_sub_count != position % SUBBLOCK_SAMPLES && waited < 4 * SUBBLOCK_SAMPLES) begin
      step(1);
      waited++;
    end
  endtask

  // uniform noise of +-66 has a mean x^2 of 1474 and +-50 one of 850, against a floor of 1000
  task automatic quiet_phase(string label, int amplitude, logic expect_abort);
    int power_aborts = aborts[CAUSE_POWER];
    disturb_mid_batch(label);
    quiet_amplitude = amplitude;
    signal = SIG_QUIET;
    step(1500);
    last_disturbed = clock + FRAMER_DELAY - 1;
    signal = SIG_NOISE;
    settle(label);
    check((aborts[CAUSE_POWER] > power_aborts) == expect_abort,
          $sformatf("%s: %0d power aborts", label, aborts[CAUSE_POWER] - power_aborts));
  endtask

  // The batch count reaches the clip limit in a sub-block whose own count stays below it, so
  // only the batch hit makes that sub-block dirty and the hold must outlast its result.
  task automatic clip_across_subblocks(string label);
    int lone_hits = m_lone_clip_hits;
    int clip_aborts = aborts[CAUSE_CLIP];
    int ahead = int'(qual_cfg.clip_limit) - 20;
    disturb_mid_batch(label);
    wait_position(SUBBLOCK_SAMPLES - FRAMER_DELAY - ahead);
    clip_left = 2 * ahead;
    settle(label);
    check(m_lone_clip_hits > lone_hits && aborts[CAUSE_CLIP] == clip_aborts + 1,
          $sformatf("%s: %0d lone clip hits, %0d clip aborts", label, m_lone_clip_hits - lone_hits,
                    aborts[CAUSE_CLIP] - clip_aborts));
  endtask

  // One 16-way sub-block of a constant level c per channel behind a predecessor of -3c, which
  // gives sum (x - x_prev)^2 = 16 c^2 against sum x^2 = 256 c^2, exactly the tone limit at F = 1
  // and S = 6. One channel can take other values, with the margin 4 F P_bb - 2^S P_hp they give.
  task automatic tone_limit_phase(string label, int odd_channel, int odd_before, int odd_level,
                                  int odd_last, longint odd_margin);
    int tone_aborts = aborts[CAUSE_TONE];
    int start;
    logic expect_tone = odd_margin > 0;
    check(qual_cfg.tone_fraction == 4'd1 && qual_cfg.tone_shift == 4'd6,
          $sformatf("%s: pattern built for F = 1 and S = 6", label));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pattern_level[channel] = 1500 + 50 * channel;
      pattern_before[channel] = -3 * pattern_level[channel];
      pattern_last[channel] = pattern_level[channel];
    end
    if (odd_channel >= 0) begin
      pattern_before[odd_channel] = odd_before;
      pattern_level[odd_channel] = odd_level;
      pattern_last[odd_channel] = odd_last;
    end

    // the predecessor lands on the last beat of a sub-block
    disturb_mid_batch(label);
    wait_position(SUBBLOCK_SAMPLES - FRAMER_DELAY - 1);
    start = clock;
    pattern_start = gen_number + 1;
    signal = SIG_PATTERN;
    step(SUBBLOCK_SAMPLES + FRAMER_DELAY + 1);
    signal = SIG_NOISE;

    check(m_done_clock == start + FRAMER_DELAY + SUBBLOCK_SAMPLES,
          $sformatf("%s: sub-block ended at clock %0d, expected %0d", label, m_done_clock,
                    start + FRAMER_DELAY + SUBBLOCK_SAMPLES));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      longint margin = 4 * longint'(qual_cfg.tone_fraction) * m_done_bb[channel] -
          (m_done_hp[channel] << qual_cfg.tone_shift);
      longint wanted = (channel == odd_channel) ? odd_margin : 0;
      check(margin == wanted, $sformatf("%s: channel %0d margin %0d, expected %0d", label, channel,
                                        margin, wanted));
    end
    check(m_done_tone == expect_tone, $sformatf("%s: model tone %b", label, m_done_tone));

    step(VERDICT_LATENCY + 2);
    check(aborts[CAUSE_TONE] == tone_aborts + int'(expect_tone),
          $sformatf("%s: %0d tone aborts, expected %0d", label, aborts[CAUSE_TONE] - tone_aborts,
                    int'(expect_tone)));
    if (expect_tone) begin
      last_disturbed = start + FRAMER_DELAY + SUBBLOCK_SAMPLES;
      settle(label);
    end
  endtask

  // Every slip here lands on an accumulated beat, and only the first one of a batch aborts. A
  // late slip lands after the framer has closed its batch, which is then rejected as a whole.
  task automatic slip_phase(string label, int slips, logic late);
    int slip_aborts = aborts[CAUSE_SLIP];
    int whole = whole_rejects;
    if (late) begin
      int wait_clocks = 0;
      while (!(frame_state == FRAME_ACCUM && frame_count == (1 << DEPTH_LOG2) - 2) &&
             wait_clocks < 20000) begin
        step(1);
        wait_clocks++;
      end
      $display("%s at clock %0d", label, clock);
    end else begin
      disturb_mid_batch(label);
    end
    for (int index = 0; index < slips; index++) begin
      int waited = 0;
      slip_next = 1'b1;
      while (slip_next && waited < 4) begin
        step(1);
        waited++;
      end
      check(!slip_next, $sformatf("%s: slip %0d not placed", label, index));
    end
    // let the abort arrive, since a late slip's batch completes before it
    step(FRAMER_DELAY + EVENT_LATENCY + 1);
    settle(label);
    check(aborts[CAUSE_SLIP] == slip_aborts + 1,
          $sformatf("%s: %0d slip aborts, expected 1", label, aborts[CAUSE_SLIP] - slip_aborts));
    check(whole_rejects == whole + int'(late),
          $sformatf("%s: %0d batches rejected as a whole, expected %0d", label,
                    whole_rejects - whole, int'(late)));
  endtask

  // A clip limit written in the last sub-block of a batch reaches tic_qual four clocks before
  // the next guard's first beat, as tic_core_cfg passes it. That beat carries one clip, which
  // reaches the new limit of 1, so the guard's sub-block is dirty. The batch's last sub-block
  // is quiet and fails the power test, and the hold that its result raises in the guard must
  // then outlast the guard's sub-block and end with the next one.
  task automatic guard_limit_phase(string label);
    int accum_beats = 1 << DEPTH_LOG2;
    int old_limit = int'(qual_cfg.clip_limit);
    int power_aborts = aborts[CAUSE_POWER];
    int clip_aborts = aborts[CAUSE_CLIP];
    int guard_at;
    int wait_clocks = 0;
    while (!(frame_state == FRAME_ACCUM && frame_count == accum_beats - SUBBLOCK_SAMPLES) &&
           wait_clocks < 20000) begin
      step(1);
      wait_clocks++;
    end
    $display("%s at clock %0d", label, clock);
    quiet_amplitude = 50;
    signal = SIG_QUIET;
    step(SUBBLOCK_SAMPLES);
    check(frame_state == FRAME_IDLE && !hold, $sformatf("%s: batch not ended", label));
    last_disturbed = clock + FRAMER_DELAY - 1;
    signal = SIG_NOISE;
    clip_left = 1;
    step(1);
    guard_at = clock + FRAMER_DELAY - 1;
    check(gen_beat[guard_at].side.guard && gen_beat[guard_at].side.clip != '0,
          $sformatf("%s: no clip on the guard's first beat", label));
    step(guard_at - 4 - clock);
    qual_cfg.clip_limit = 16'd1;
    step(4 + SUBBLOCK_SAMPLES + VERDICT_LATENCY + 2);
    check(hold && aborts[CAUSE_POWER] == power_aborts + 1 && aborts[CAUSE_CLIP] == clip_aborts,
          $sformatf("%s: hold %b, %0d power and %0d clip aborts after the guard's sub-block", label,
                    hold, aborts[CAUSE_POWER] - power_aborts, aborts[CAUSE_CLIP] - clip_aborts));
    step(SUBBLOCK_SAMPLES);
    check(!hold, $sformatf("%s: hold still high after the next sub-block", label));
    settle(label);
    qual_cfg.clip_limit = 16'(old_limit);
  endtask

  task automatic disturb_mid_batch(string label);
    int wait_clocks = 0;
    // start in the middle of an accumulating batch
    while (!(frame_state == FRAME_ACCUM && frame_count > 1000) && wait_clocks < 20000) begin
      step(1);
      wait_clocks++;
    end
    $display("%s at clock %0d", label, clock);
  endtask

  initial begin
    for (int index = 0; index < NUM_CAUSES; index++) aborts[index] = 0;
    for (int index = 0; index < NUM_PARTS; index++) rejected_parts[index] = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      chan_offset[channel] = 16'(int'($urandom % 1001) - 500);
    end
    for (int index = 0; index < FRAMER_DELAY + 2; index++) begin
      gen_beat[index] = '0;
      gen_slip[index] = 1'b0;
      gen_slip_early[index] = 1'b0;
    end

    // PER-SAMPLE FLAG WINDOW
    // Random sideband with resets and mode changes, calibration off and no impulse threshold.
    step(FLAG_CLOCKS);
    $display("flag window: %0d qualified, %0d not qualified", qualified, unqualified);
    check(qualified > 1000 && unqualified > 1000, "flag window coverage");

    // QUALIFICATION
    flag_phase = 1'b0;
    mode_next = MODE_16WAY;
    drain_left = 2 * QUAL_LATENCY;
    coef_ok = 1'b1;
    signal = SIG_NOISE;
    qual_cfg.clip_limit = 16'd50;
    qual_cfg.impulse_thresh = 16'd7000;
    qual_cfg.impulse_limit = 16'd20;
    qual_cfg.tone_fraction = 4'd1;
    qual_cfg.tone_shift = 4'd6;
    qual_cfg.power_floor = 24'd1000;
    qual_cfg.spread_gain = 8'd26;
    qual_cfg.spread_offset = 8'd8;
    qual_cfg.spread_skew = 8'd13;
    qual_cfg.spread_offset_track = 8'd16;
    batch_cfg.depth_log2 = DEPTH_LOG2_W'(DEPTH_LOG2);
    step(400);
    cal_next = CAL_ACQUIRE;
    step(2 * 4352);

    disturb_mid_batch("clip burst");
    clip_left = 80;
    step(200);
    settle("clip burst");

    disturb_mid_batch("impulse train");
    signal = SIG_SPIKES;
    spike_count = 40;
    step(600);
    signal = SIG_NOISE;
    settle("impulse train");

    disturb_mid_batch("interference pulse");
    interf_left = 3;
    settle("interference pulse");

    disturb_mid_batch("invalid clock");
    invalid_left = 1;
    settle("invalid clock");

    // an event early in the sub-block after a clean one keeps the hold through its result
    disturb_mid_batch("interference after a clean sub-block");
    wait_position(SUBBLOCK_SAMPLES - FRAMER_DELAY + 100);
    interf_left = 1;
    step(SUBBLOCK_SAMPLES);
    wait_position(SUBBLOCK_SAMPLES - FRAMER_DELAY + 3);
    interf_left = 1;
    settle("interference after a clean sub-block");

    clip_across_subblocks("clip limit across a sub-block boundary");

    slip_phase("slip", 1, 1'b0);
    slip_phase("second slip while held", 2, 1'b0);
    slip_phase("late slip", 1, 1'b1);

    disturb_mid_batch("tone at fs/16");
    signal = SIG_TONE;
    tone_k = 1;
    step(1500);
    last_disturbed = clock + FRAMER_DELAY - 1;
    signal = SIG_NOISE;
    settle("tone at fs/16");

    disturb_mid_batch("tone at 3 fs/16");
    signal = SIG_TONE;
    tone_k = 3;
    tone_phase = 1.1;
    step(700);
    last_disturbed = clock + FRAMER_DELAY - 1;
    signal = SIG_NOISE;
    settle("tone at 3 fs/16");

    // Sums exactly at the tone limit pass. The second case has one LSB more of sum x^2 on
    // channel 9 (1916 behind -5747, last 1863), the third one LSB less of the squared
    // differences on channel 4 (1510 behind -4523, last 1294).
    tone_limit_phase("sub-block at the tone limit", -1, 0, 0, 0, 0);
    tone_limit_phase("sum x^2 one LSB above the tone limit", 9, -5747, 1916, 1863,
                     4 * longint'(qual_cfg.tone_fraction));
    tone_limit_phase("squared differences one LSB below the tone limit", 4, -4523, 1510, 1294,
                     longint'(1) << qual_cfg.tone_shift);

    disturb_mid_batch("input off");
    signal = SIG_OFF;
    step(2000);
    last_disturbed = clock + FRAMER_DELAY - 1;
    signal = SIG_NOISE;
    settle("input off");

    // quiet input just above and just below the floor
    quiet_phase("quiet input above the floor", 66, 1'b0);
    quiet_phase("quiet input below the floor", 50, 1'b1);

    guard_limit_phase("clip limit taken at a guard start");

    // a cause in the last beats of a batch, after the framer has closed it
    begin
      automatic int wait_clocks = 0;
      while (!(frame_state == FRAME_ACCUM && frame_count == (1 << DEPTH_LOG2) - 2) &&
             wait_clocks < 20000) begin
        step(1);
        wait_clocks++;
      end
      $display("late interference at clock %0d", clock);
      interf_left = 1;
      settle("late interference");
    end

    // spreads
    gain_spread_256 = 40;
    step(2 * 4352);
    gain_spread_256 = 4;
    skew_spread_256 = 30;
    step(2 * 4352);
    skew_spread_256 = 2;
    offset_spread_lsb16 = 48;  // 3 LSB, within the loose limit, beyond the tight one
    step(2 * 4352);
    cal_next = CAL_TRACK;
    step(3 * 4352);
    offset_spread_lsb16 = 4;
    step(2 * 4352);
    offset_spread_lsb16 = 3000;  // beyond the loose limit in track too
    step(2 * 4352);

    // a hold entered from track keeps the track limit, one entered from acquire does not
    offset_spread_lsb16 = 4;
    step(4352);
    cal_next = CAL_HOLD;
    offset_spread_lsb16 = 48;
    step(3 * 4352);
    cal_next = CAL_ACQUIRE;
    step(2 * 4352);
    cal_next = CAL_HOLD;
    step(2 * 4352);
    offset_spread_lsb16 = 4;
    cal_next = CAL_ACQUIRE;

    // 8-WAY MODE
    drain_left = 2 * QUAL_LATENCY;
    mode_next = MODE_8WAY;
    step(3 * 4352);
    disturb_mid_batch("8-way clip burst");
    clip_left = 80;
    step(200);
    settle("8-way clip burst");
    disturb_mid_batch("8-way interference");
    interf_left = 2;
    settle("8-way interference");
    disturb_mid_batch("8-way input off");
    signal = SIG_OFF;
    step(1200);
    last_disturbed = clock + FRAMER_DELAY - 1;
    signal = SIG_NOISE;
    settle("8-way input off");
    quiet_phase("8-way quiet input above the floor", 66, 1'b0);
    quiet_phase("8-way quiet input below the floor", 50, 1'b1);
    slip_phase("8-way slip", 1, 1'b0);
    slip_phase("8-way second slip while held", 2, 1'b0);
    gain_spread_256 = 40;
    step(2 * 4352);
    gain_spread_256 = 4;
    cal_next = CAL_TRACK;
    step(4352);
    cal_next = CAL_HOLD;
    offset_spread_lsb16 = 48;
    step(2 * 4352);
    offset_spread_lsb16 = 4;
    cal_next = CAL_ACQUIRE;

    // calibration off clears a hold
    disturb_mid_batch("hold cleared by calibration off");
    interf_left = 1;
    step(20);
    cal_next = CAL_OFF;
    step(600);
    cal_next = CAL_ACQUIRE;
    step(4352);

    $display("aborts by clip %0d, impulse %0d, interference %0d, invalid %0d, slip %0d, tone %0d, power %0d",
             aborts[CAUSE_CLIP], aborts[CAUSE_IMPULSE], aborts[CAUSE_INTERF], aborts[CAUSE_INVALID],
             aborts[CAUSE_SLIP], aborts[CAUSE_TONE], aborts[CAUSE_POWER]);
    $display("holds ended %0d, worst restart %0d clocks (bound %0d)", holds_ended, worst_restart,
             RESTART_BOUND);
    $display("batches started %0d, completed %0d, rejects %0d (gain %0d, offset %0d, skew %0d)",
             batches_started, batches_done, rejects_seen, rejected_parts[PART_GAIN],
             rejected_parts[PART_OFFSET], rejected_parts[PART_SKEW]);
    $display("worst reject %0d clocks after the batch's last beat (bound %0d)", worst_reject,
             REJECT_BOUND);
    $display("impulses %0d, qualified %0d, not qualified %0d", impulses_seen, qualified, unqualified);
    for (int index = 0; index < NUM_CAUSES; index++) begin
      check(aborts[index] >= 1, $sformatf("cause %0d seen %0d times", index, aborts[index]));
    end
    for (int index = 0; index < NUM_PARTS; index++) begin
      check(rejected_parts[index] >= 2, $sformatf("part %0d rejected %0d times", index,
                                                  rejected_parts[index]));
    end
    check(rejects_seen >= 20 && rejects_seen == batches_done - batches.size(), "every batch rejected or passed once");
    foreach (hold_track_rejects[index])
      check(hold_track_rejects[index] >= 1, $sformatf(
            "%0d offset parts rejected by the track limit in hold in mode %0d",
            hold_track_rejects[index], index));
    check(holds_ended >= 10, "holds ended");
    $display("tb_qual: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_qual failed");
    $finish;
  end

endmodule
