// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off VARHIDDEN
// verilator lint_off DECLFILENAME
package tic_ref_cal_pkg;

  import tic_pkg::*;
  import tic_qual_pkg::*;
  import tic_ref_pkg::*;

  // FORMATS
  localparam int POWER_SUM_W = 49;  // highpass and broadband sums, unsigned
  localparam int OFFSET_SUM_W = 34;
  localparam int INTERVAL_SUM_W = 48;
  localparam int DIV_NUM_W = 49;
  localparam int DIV_DEN_W = 49;
  localparam int QUOT_W = 18;
  localparam int QUOT_FRAC = 17;
  localparam int ACCUM_LIMIT_LOG2 = 18;  // samples per channel
  localparam longint PHASE_SPAN = longint'(1) <<< PHASE_W;
  localparam int GAIN_EST_SHIFT = 2;  // E is twice the relative error with one more fraction bit
  localparam int SLIP_WINDOW_SHIFT = 1;  // half width of the slip window, R' / 2

  typedef longint chan_sums_t[NUM_CHANNELS];

  // ACTIVE CHANNELS
  function automatic int ref_active_count(mode_e mode);
    return (mode == MODE_8WAY) ? NUM_CHANNELS / 2 : NUM_CHANNELS;
  endfunction

  // channel of rank i among the active channels
  function automatic int ref_active_channel(mode_e mode, int i);
    return (mode == MODE_8WAY) ? 2 * i : i;
  endfunction

  function automatic bit ref_channel_active(mode_e mode, int channel);
    return (mode == MODE_16WAY) || (channel % 2 == 0);
  endfunction

  function automatic int ref_log2(int value);
    int result = 0;
    while ((1 << (result + 1)) <= value) result++;
    return result;
  endfunction

  // ROUNDING
  function automatic longint ref_rnd(longint value, int shift);
    if (shift <= 0) return value;
    return ref_round_shift(value, shift);
  endfunction

  function automatic longint ref_abs(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // DIVIDER
  typedef struct packed {
    logic signed [QUOT_W-1:0] quot;
    logic ovf;
  } ref_div_t;

  // round(num 2^17 / den), ties away from zero. A zero denominator overflows toward the sign of num.
  function automatic ref_div_t ref_div(longint num, longint unsigned den);
    ref_div_t result;
    longint hi = (longint'(1) <<< (QUOT_W - 1)) - 1;
    longint lo = -(longint'(1) <<< (QUOT_W - 1));
    bit [127:0] magnitude = 128'((num < 0) ? -num : num);
    bit [127:0] wide_den = 128'(den);
    bit [127:0] quotient;
    longint value;
    if (den == 0) begin
      result.quot = (num < 0) ? QUOT_W'(lo) : QUOT_W'(hi);
      result.ovf  = 1'b1;
      return result;
    end
    quotient = ((magnitude << (QUOT_FRAC + 1)) + wide_den) / (wide_den << 1);
    if (quotient > 128'(2 * hi)) quotient = 128'(2 * hi);
    value = (num < 0) ? -longint'(quotient) : longint'(quotient);
    result.quot = QUOT_W'(ref_clamp(value, lo, hi));
    result.ovf = (value < lo) || (value > hi);
    return result;
  endfunction

  // GAIN AND OFFSET STATISTICS
  typedef struct {
    chan_sums_t highpass;  // floor(sum (x - x_prev)^2 / 4)
    chan_sums_t broadband;  // sum x^2
    chan_sums_t offset;  // sum x
    chan_sums_t samples;
  } ref_stats_t;

  function automatic ref_stats_t ref_stats_zero();
    ref_stats_t stats;
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      stats.highpass[m] = 0;
      stats.broadband[m] = 0;
      stats.offset[m] = 0;
      stats.samples[m] = 0;
    end
    return stats;
  endfunction

  // Lanes are taken in order, so in 8-way mode lane j + 8 sees lane j of its own beat as the
  // previous sample and lane j sees lane j + 8 of the beat before.
  class tic_ref_cal_stats;

    protected longint previous[NUM_CHANNELS];
    protected bit known[NUM_CHANNELS];
    protected bit accumulating;
    protected chan_sums_t square_sum;  // sum (x - x_prev)^2, divided by 4 at the close
    protected ref_stats_t stats;

    function new();
      restart();
    endfunction

    // after a reset or a mode change
    function void restart();
      for (int m = 0; m < NUM_CHANNELS; m++) begin
        previous[m] = 0;
        known[m] = 0;
        square_sum[m] = 0;
      end
      accumulating = 0;
      stats = ref_stats_zero();
    endfunction

    function void abort();
      accumulating = 0;
    endfunction

    // returns 1 with the sums on the batch_last beat
    function bit push_beat(beat_t beat, output ref_stats_t result);
      mode_e mode = beat.side.mode;
      result = stats;
      if (!beat.side.valid) return 0;

      if (beat.side.batch_first && !beat.side.guard) begin
        accumulating = 1;
        stats = ref_stats_zero();
        for (int m = 0; m < NUM_CHANNELS; m++) square_sum[m] = 0;
      end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int channel = int'(lane_channel(mode, lane));
        longint x = longint'(beat.data[lane]);
        if (accumulating && stats.samples[channel] < (longint'(1) <<< ACCUM_LIMIT_LOG2)) begin
          if (known[channel]) square_sum[channel] += (x - previous[channel]) ** 2;
          stats.broadband[channel] += x * x;
          stats.offset[channel] += x;
          stats.samples[channel]++;
        end
        previous[channel] = x;
        known[channel] = 1;
      end

      if (accumulating && beat.side.batch_last) begin
        for (int m = 0; m < NUM_CHANNELS; m++) stats.highpass[m] = square_sum[m] >>> 2;
        accumulating = 0;
        result = stats;
        return 1;
      end
      return 0;
    endfunction

  endclass

  // SKEW ESTIMATOR
  typedef struct {
    chan_sums_t interval;  // accepted interval sums per channel
    longint total;  // S
    longint accepted;  // differences
    longint skipped;  // differences
    longint slips;  // clocks
    bit ok;
    mode_e mode;
  } ref_skew_result_t;

  typedef struct {
    int channel;
    longint num;
    longint den;
  } ref_div_req_t;

  // difference modulo 2^16 passes the reference window and the NOMINAL range
  function automatic bit ref_interval_pass(longint diff, longint reference, mode_e mode,
                                           longint nominal_min, longint nominal_max);
    int scale = (mode == MODE_8WAY) ? 2 : 1;
    bit pass = 1;
    if (reference != 0) begin
      longint centre = scale * reference;
      longint reach = centre >>> SLIP_WINDOW_SHIFT;
      pass = diff >= centre - reach && diff <= centre + reach;
    end
    if (nominal_max != 0) pass = pass && diff >= scale * nominal_min && diff <= scale * nominal_max;
    return pass;
  endfunction

  // 2 (P_m C - m S) less its mean, with P_m the position of channel m counted from channel 0's
  // interval on, over 2 S in 16-way mode and S in 8-way mode
  function automatic void ref_skew_requests(ref_skew_result_t result, output ref_div_req_t req[]);
    int count = ref_active_count(result.mode);
    longint num[] = new[count];
    longint position = 0;
    longint num_sum = 0;
    longint mean;
    req = new[count];
    for (int i = 0; i < count; i++) begin
      position += result.interval[ref_active_channel(result.mode, i)];
      num[i] = 2 * (position * count - longint'(i) * result.total);
      num_sum += num[i];
    end
    mean = num_sum >>> ref_log2(count);
    for (int i = 0; i < count; i++) begin
      req[i].channel = ref_active_channel(result.mode, i);
      req[i].num = num[i] - mean;
      req[i].den = (result.mode == MODE_8WAY) ? result.total : 2 * result.total;
    end
  endfunction

  class tic_ref_skew_est;

    longint nominal_min;
    longint nominal_max;
    bit slip_cause;  // the last clock held the first slip of the batch, an abort cause

    protected longint reference;  // per 16-way sample, 0 for none
    protected bit slip_last_batch;
    protected bit have_previous;
    protected bit previous_valid;
    protected longint previous_phase;  // last active channel of the previous clock
    protected mode_e mode;
    protected bit accumulating;
    protected ref_skew_result_t acc;

    function new();
      nominal_min = 0;
      nominal_max = 0;
      slip_cause  = 0;
      reset();
    endfunction

    function void reset();
      reference = 0;
      slip_last_batch = 0;
      have_previous = 0;
      previous_valid = 0;
      previous_phase = 0;
      mode = MODE_16WAY;
      accumulating = 0;
      clear_sums();
    endfunction

    function void clear_reference();
      reference = 0;
    endfunction

    function longint reference_interval();
      return reference;
    endfunction

    // slip clocks of the batch in progress
    function longint slips_so_far();
      return accumulating ? acc.slips : 0;
    endfunction

    protected function void clear_sums();
      for (int m = 0; m < NUM_CHANNELS; m++) acc.interval[m] = 0;
      acc.total = 0;
      acc.accepted = 0;
      acc.skipped = 0;
      acc.slips = 0;
      acc.ok = 0;
      acc.mode = mode;
    endfunction

    // one clock, returns 1 with the result when batch_last closes an accumulation
    function bit push_clock(phase_vec_t phase_vec, bit accum, bit batch_last, bit abort,
                            output ref_skew_result_t result);
      int count = ref_active_count(phase_vec.mode);
      int last = ref_active_channel(phase_vec.mode, count - 1);
      bit skip;
      result = acc;
      slip_cause = 0;

      if (phase_vec.mode != mode) begin
        reference = 0;
        slip_last_batch = 0;
        have_previous = 0;
        mode = phase_vec.mode;
      end
      skip = !phase_vec.valid || !previous_valid || !have_previous || phase_vec.first;

      if (accum && !accumulating) begin
        accumulating = 1;
        clear_sums();
      end

      // DIFFERENCES
      if (accumulating && accum) begin
        if (skip) acc.skipped += count;
        else begin
          longint diff[NUM_CHANNELS];
          longint predecessor = previous_phase;
          bit slip = 0;
          for (int i = 0; i < count; i++) begin
            int channel = ref_active_channel(phase_vec.mode, i);
            longint phase = longint'(phase_vec.phase[channel]);
            diff[i] = (phase - predecessor) & (PHASE_SPAN - 1);
            if (!ref_interval_pass(diff[i], reference, phase_vec.mode, nominal_min, nominal_max))
              slip = 1;
            predecessor = phase;
          end
          if (slip) begin
            if (acc.slips == 0) slip_cause = 1;
            acc.slips++;
          end else begin
            for (int i = 0; i < count; i++) begin
              acc.interval[ref_active_channel(phase_vec.mode, i)] += diff[i];
              acc.total += diff[i];
            end
            acc.accepted += count;
          end
        end
      end

      previous_phase = longint'(phase_vec.phase[last]);
      previous_valid = phase_vec.valid;
      have_previous  = 1;

      // an aborted batch with a slip counts in the run of slipped batches
      if (abort) begin
        if (accumulating) begin
          if (acc.slips != 0 && slip_last_batch) reference = 0;
          slip_last_batch = acc.slips != 0;
        end
        accumulating = 0;
        return 0;
      end
      if (!(accumulating && accum && batch_last)) return 0;

      // CLOSE
      accumulating = 0;
      acc.ok = (acc.slips == 0) && (acc.accepted != 0);
      acc.mode = phase_vec.mode;
      if (acc.slips != 0 && slip_last_batch) reference = 0;
      else if (acc.skipped == 0 && acc.slips == 0 && acc.accepted != 0 &&
               acc.total / acc.accepted != 0)
        reference = (acc.total / acc.accepted) / ((phase_vec.mode == MODE_8WAY) ? 2 : 1);
      slip_last_batch = acc.slips != 0;
      result = acc;
      return 1;
    endfunction

  endclass

  // UPDATE
  typedef struct {
    bit [2:0] en[NUM_CHANNELS];  // bit 0 gain, 1 offset, 2 skew
    chan_sums_t gain_step;
    chan_sums_t offset_step;
    chan_sums_t skew_step;
    chan_param_t cand[NUM_CHANNELS];
    bit gain_ovf;
    bit skew_ovf;
    bit rejected;  // a stage in automatic mode had its parameter rejected
    bit converged;
  } ref_update_t;

  // gain steps from the highpass sums, ovf when any division overflows
  function automatic void ref_gain_steps(mode_e mode, chan_sums_t highpass, int mu_gain,
                                         output chan_sums_t step, output bit ovf);
    int count = ref_active_count(mode);
    longint power_sum = 0;
    longint power_ref;
    ovf = 0;
    for (int m = 0; m < NUM_CHANNELS; m++) step[m] = 0;
    for (int i = 0; i < count; i++) power_sum += highpass[ref_active_channel(mode, i)];
    power_ref = power_sum >>> ref_log2(count);
    for (int i = 0; i < count; i++) begin
      int m = ref_active_channel(mode, i);
      ref_div_t e = ref_div(highpass[m] - power_ref, longint'(power_ref));
      ovf |= e.ovf;
      step[m] = -ref_rnd(longint'(e.quot), GAIN_EST_SHIFT + mu_gain);
    end
  endfunction

  function automatic chan_sums_t ref_offset_steps(mode_e mode, chan_sums_t offset_sum,
                                                  int depth_log2, int mu_offset);
    chan_sums_t step;
    int count = ref_active_count(mode);
    longint total = 0;
    longint sum_ref;
    for (int m = 0; m < NUM_CHANNELS; m++) step[m] = 0;
    for (int i = 0; i < count; i++) total += offset_sum[ref_active_channel(mode, i)];
    sum_ref = total >>> ref_log2(count);
    for (int i = 0; i < count; i++) begin
      int m = ref_active_channel(mode, i);
      step[m] = -ref_rnd(offset_sum[m] - sum_ref, depth_log2 + mu_offset - OFFSET_FRAC);
    end
    return step;
  endfunction

  // skew targets from the quotients, ovf when any division overflows
  function automatic void ref_skew_steps(ref_skew_result_t result, store_t store, int mu_skew,
                                         output chan_sums_t step, output bit ovf);
    ref_div_req_t req[];
    longint even_sum = 0;
    longint base = 0;
    ovf = 0;
    for (int m = 0; m < NUM_CHANNELS; m++) step[m] = 0;
    if (result.mode == MODE_8WAY) begin
      for (int m = 0; m < NUM_CHANNELS; m += 2) even_sum += longint'(store[m].skew);
      base = even_sum >>> ref_log2(NUM_CHANNELS / 2);
    end
    ref_skew_requests(result, req);
    foreach (req[i]) begin
      ref_div_t target = ref_div(req[i].num, longint'(req[i].den));
      ovf |= target.ovf;
      step[req[i].channel] =
          ref_rnd(longint'(target.quot) + base - longint'(store[req[i].channel].skew), mu_skew);
    end
  endfunction

  // step, then leakage toward neutral, then saturation to the format
  function automatic longint ref_candidate(longint present, longint step, longint neutral,
                                           int leak_shift, int width);
    longint value = present + step;
    if (leak_shift > 0) value -= ref_rnd(value - neutral, leak_shift);
    return ref_sat(value, width);
  endfunction

  // rejected bit 0 gain, 1 offset, 2 skew, from batch qualification
  function automatic ref_update_t ref_cal_update(store_t store, applied_t applied, batch_cfg_t cfg,
                                                 ref_stats_t stats, ref_skew_result_t skew,
                                                 bit [2:0] rejected);
    ref_update_t update;
    mode_e mode = applied.mode;
    bit [2:0] param_en;

    ref_gain_steps(mode, stats.highpass, int'(cfg.mu_gain), update.gain_step, update.gain_ovf);
    update.offset_step =
        ref_offset_steps(mode, stats.offset, int'(cfg.depth_log2), int'(cfg.mu_offset));
    ref_skew_steps(skew, store, int'(cfg.mu_skew), update.skew_step, update.skew_ovf);
    if (!skew.ok) update.skew_ovf = 0;

    // ENABLES
    param_en[0] = applied.stages.gain == STAGE_AUTO && !rejected[0] && !update.gain_ovf;
    param_en[1] = applied.stages.offset == STAGE_AUTO && !rejected[1];
    param_en[2] = applied.stages.skew == STAGE_AUTO && !rejected[2] && skew.ok &&
        !update.skew_ovf && skew.mode == mode;

    // Only a stage in automatic mode can make the batch rejected.
    update.rejected = (applied.stages.gain == STAGE_AUTO && (rejected[0] || update.gain_ovf)) ||
        (applied.stages.offset == STAGE_AUTO && rejected[1]) ||
        (applied.stages.skew == STAGE_AUTO && (rejected[2] || !skew.ok || update.skew_ovf));

    // CANDIDATES AND CONVERGENCE
    update.converged = 1;
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      update.en[m]   = ref_channel_active(mode, m) ? param_en : 3'b000;
      update.cand[m] = store[m];
      if (update.en[m][0]) begin
        update.cand[m].gain = gain_t'(ref_candidate(store[m].gain, update.gain_step[m], GAIN_ONE,
                                                    int'(cfg.leak_gain), GAIN_W));
        update.converged &= ref_abs(update.gain_step[m]) <= longint'(cfg.conv_thresh);
      end
      if (update.en[m][1]) begin
        update.cand[m].offset =
            offset_t'(ref_candidate(store[m].offset, update.offset_step[m], OFFSET_ZERO,
                                    int'(cfg.leak_offset), OFFSET_W));
        update.converged &= ref_abs(update.offset_step[m]) <= longint'(cfg.conv_thresh);
      end
      if (update.en[m][2]) begin
        update.cand[m].skew = skew_t'(ref_candidate(store[m].skew, update.skew_step[m], SKEW_ZERO,
                                                    int'(cfg.leak_skew), SKEW_W));
        update.converged &= ref_abs(update.skew_step[m]) <= longint'(cfg.conv_thresh);
      end
    end
    return update;
  endfunction

  function automatic store_t ref_cal_apply(store_t store, ref_update_t update, applied_t applied);
    store_t result;
    for (int m = 0; m < NUM_CHANNELS; m++)
    result[m] =
        ref_auto_update(store[m], update.cand[m], update.en[m], applied.bounds, applied.slew);
    return result;
  endfunction

  // candidates changed by the slew limit or the bound clamp
  function automatic int ref_cal_clamp_count(store_t store, ref_update_t update, applied_t applied);
    int count = 0;
    for (int m = 0; m < NUM_CHANNELS; m++)
    count += ref_auto_clamp_count(
        store[m], update.cand[m], update.en[m], applied.bounds, applied.slew
    );
    return count;
  endfunction


  // ROLLBACK
  // automatic stages take last-good, every value passes the bound clamp, no slew limit
  function automatic store_t ref_rollback(store_t store, store_t last_good, applied_t applied);
    store_t result;
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      chan_param_t value = store[m];
      if (applied.stages.gain == STAGE_AUTO) value.gain = last_good[m].gain;
      if (applied.stages.offset == STAGE_AUTO) value.offset = last_good[m].offset;
      if (applied.stages.skew == STAGE_AUTO) value.skew = last_good[m].skew;
      result[m] = ref_clamp_param(value, applied.bounds);
    end
    return result;
  endfunction

  function automatic int ref_rollback_clamp_count(store_t store, store_t last_good,
                                                  applied_t applied);
    store_t result = ref_rollback(store, last_good, applied);
    int count = 0;
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      chan_param_t value = store[m];
      if (applied.stages.gain == STAGE_AUTO) value.gain = last_good[m].gain;
      if (applied.stages.offset == STAGE_AUTO) value.offset = last_good[m].offset;
      if (applied.stages.skew == STAGE_AUTO) value.skew = last_good[m].skew;
      count += int'(value.gain != result[m].gain);
      count += int'(value.offset != result[m].offset);
      count += int'(value.skew != result[m].skew);
    end
    return count;
  endfunction

  // BATCH-END REJECTS
  // spread of one statistic over the active channels
  function automatic longint ref_spread(mode_e mode, chan_sums_t value, output longint total);
    longint lo = 0;
    longint hi = 0;
    total = 0;
    for (int i = 0; i < ref_active_count(mode); i++) begin
      longint v = value[ref_active_channel(mode, i)];
      if (i == 0 || v < lo) lo = v;
      if (i == 0 || v > hi) hi = v;
      total += v;
    end
    return hi - lo;
  endfunction

  // bit 0 gain, 1 offset, 2 skew
  function automatic bit [2:0] ref_spread_reject(mode_e mode, qual_cfg_t cfg, int depth_log2,
                                                 bit track_limit, chan_sums_t highpass,
                                                 chan_sums_t offset, chan_sums_t interval);
    bit [2:0] rejected = '0;
    longint count = ref_active_count(mode);
    longint total;
    longint spread;

    spread = ref_spread(mode, highpass, total);
    if (cfg.spread_gain != 0 && spread * 256 * count > longint'(cfg.spread_gain) * total)
      rejected[PART_GAIN] = 1;

    spread = ref_spread(mode, offset, total);
    if (cfg.spread_offset != 0 && spread > (longint'(cfg.spread_offset) * 16) <<< depth_log2)
      rejected[PART_OFFSET] = 1;
    if (track_limit && cfg.spread_offset_track != 0 &&
        spread * 16 > longint'(cfg.spread_offset_track) <<< depth_log2)
      rejected[PART_OFFSET] = 1;

    spread = ref_spread(mode, interval, total);
    if (cfg.spread_skew != 0 && spread * 256 * count > longint'(cfg.spread_skew) * total)
      rejected[PART_SKEW] = 1;
    return rejected;
  endfunction

  // SAMPLE AND SUB-BLOCK CAUSES
  typedef struct {
    cause_mask_t causes;
    lane_mask_t impulse;
    int impulses;
    int clips;  // clipped samples counted in the batch
    bit block_done;  // the beat closed a sub-block
    bit block_hit;  // the sub-block's own clip or impulse count reached its batch limit
    bit block_failed;  // that sub-block failed its tone or power test
  } ref_qual_beat_t;

  function automatic int ref_popcount(lane_mask_t mask);
    int count = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) count += int'(mask[lane]);
    return count;
  endfunction

  // Impulses, causes and sub-block tests of tic_qual on the gocorr output, one valid beat at a
  // time. The predecessor follows the lane order of tic_ref_cal_stats.
  class tic_ref_qual_check;

    protected longint previous[NUM_CHANNELS];
    protected bit known[NUM_CHANNELS];
    protected longint diff_sum[NUM_CHANNELS];  // sum (x - x_prev)^2 over the sub-block
    protected longint power_sum[NUM_CHANNELS];  // sum x^2
    protected int block_beats;
    protected int block_clips;
    protected int block_impulses;
    protected bit accumulating;
    protected int clip_count;
    protected int impulse_count;

    function new();
      restart();
    endfunction

    // after a bubble, a reset or a mode change
    function void restart();
      for (int m = 0; m < NUM_CHANNELS; m++) begin
        previous[m] = 0;
        known[m] = 0;
      end
      accumulating = 0;
      clip_count = 0;
      impulse_count = 0;
      clear_block();
    endfunction

    protected function void clear_block();
      for (int m = 0; m < NUM_CHANNELS; m++) begin
        diff_sum[m]  = 0;
        power_sum[m] = 0;
      end
      block_beats = 0;
      block_clips = 0;
      block_impulses = 0;
    endfunction

    // the framer left the batch, no beat counts as accumulated
    function void end_batch();
      accumulating = 0;
    endfunction

    function int batch_clips();
      return clip_count;
    endfunction

    function int batch_impulses();
      return impulse_count;
    endfunction

    // tone and power tests of the finished sub-block, 1 when one fails
    protected function void block_tests(mode_e mode, qual_cfg_t cfg, output bit tone_fail,
                                        output bit power_fail);
      longint power = 0;
      int count = ref_active_count(mode);
      tone_fail  = 0;
      power_fail = 0;
      for (int i = 0; i < count; i++) begin
        int m = ref_active_channel(mode, i);
        power += power_sum[m];
        if (cfg.tone_fraction != 0 &&
            (diff_sum[m] <<< cfg.tone_shift) < 4 * longint'(cfg.tone_fraction) * power_sum[m])
          tone_fail = 1;
      end
      if (cfg.power_floor != 0 && power < longint'(cfg.power_floor) * SUBBLOCK_SAMPLES * count)
        power_fail = 1;
    endfunction

    // guard_first and accum_first restart the sub-block, accum marks an accumulated beat
    function ref_qual_beat_t push_beat(mode_e mode, qual_cfg_t cfg, lanes_t g, lane_mask_t clip,
                                       lane_mask_t invalid, lane_mask_t interf, bit guard_first,
                                       bit accum_first, bit accum);
      ref_qual_beat_t result;
      int block_length = (mode == MODE_8WAY) ? SUBBLOCK_SAMPLES / 2 : SUBBLOCK_SAMPLES;
      result.causes = '0;
      result.impulse = '0;
      result.impulses = 0;
      result.block_done = 0;
      result.block_failed = 0;
      result.block_hit = 0;

      if (guard_first || accum_first) clear_block();
      if (accum_first) begin
        accumulating = 1;
        clip_count = 0;
        impulse_count = 0;
      end
      if (!accum) accumulating = 0;

      // IMPULSES AND SUB-BLOCK SUMS
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int m = int'(lane_channel(mode, lane));
        longint x = longint'(g[lane]);
        longint diff = known[m] ? x - previous[m] : 0;
        if (cfg.impulse_thresh != 0 && ref_abs(diff) > 2 * longint'(cfg.impulse_thresh))
          result.impulse[lane] = 1;
        diff_sum[m] += diff * diff;
        power_sum[m] += x * x;
        previous[m] = x;
        known[m] = 1;
      end
      result.impulses = ref_popcount(result.impulse);

      // SAMPLE CAUSES
      if (interf != '0) result.causes[CAUSE_INTERF] = 1;
      if (invalid != '0) result.causes[CAUSE_INVALID] = 1;

      // BATCH COUNTS
      if (accumulating) begin
        int clips_before = clip_count;
        int impulses_before = impulse_count;
        clip_count += ref_popcount(clip);
        impulse_count += result.impulses;
        if (clip_count > 65535) clip_count = 65535;
        if (impulse_count > 65535) impulse_count = 65535;
        if (cfg.clip_limit != 0 && clip_count >= cfg.clip_limit && clips_before < cfg.clip_limit)
          result.causes[CAUSE_CLIP] = 1;
        if (cfg.impulse_limit != 0 && impulse_count >= cfg.impulse_limit &&
            impulses_before < cfg.impulse_limit)
          result.causes[CAUSE_IMPULSE] = 1;
      end
      result.clips = clip_count;

      // A sub-block is dirty on its own counts in a guard or a hold too, where no batch counts.
      begin
        int clips_before = block_clips;
        int impulses_before = block_impulses;
        block_clips += ref_popcount(clip);
        block_impulses += result.impulses;
        if (cfg.clip_limit != 0 && block_clips >= cfg.clip_limit && clips_before < cfg.clip_limit)
          result.block_hit = 1;
        if (cfg.impulse_limit != 0 && block_impulses >= cfg.impulse_limit &&
            impulses_before < cfg.impulse_limit)
          result.block_hit = 1;
      end

      // SUB-BLOCK
      block_beats++;
      if (block_beats == block_length) begin
        bit tone_fail, power_fail;
        block_tests(mode, cfg, tone_fail, power_fail);
        result.block_done = 1;
        result.block_failed = tone_fail || power_fail;
        result.causes[CAUSE_TONE] = tone_fail;
        result.causes[CAUSE_POWER] = power_fail;
        clear_block();
      end
      return result;
    endfunction

  endclass

  // ABORT AND HOLD
  // Clocks count on tic_qual's input, where a beat arrives as it leaves gocorr. A sample cause
  // raises the abort 5 clocks after its beat, and a sub-block's tone and power result comes 11
  // clocks after the sub-block's last beat.
  localparam int QUAL_CAUSE_CLOCKS = 5;
  localparam int QUAL_BLOCK_CLOCKS = 11;

  typedef struct {
    longint at;  // clock of the test result
    cause_mask_t causes;  // tone and power
    bit clean;
    longint block;
  } ref_block_result_t;

  typedef struct {
    bit abort;
    cause_mask_t causes;  // every cause of the abort's clock
    bit hold;  // level in the clock
    bit hold_end;  // the hold falls in the clock
  } ref_hold_step_t;

  // The abort is raised by the first cause while the state is not off, and the hold falls with
  // the result of a clean sub-block unless the sub-block after it has already raised a cause.
  class tic_ref_hold;

    bit hold;
    protected cause_mask_t sample_at[longint];
    protected ref_block_result_t results[$];
    protected longint block;  // sub-block in progress
    protected int block_beats;
    protected bit dirty[longint];
    protected longint first_event[longint];  // clock of a sub-block's first cause

    function new();
      reset();
    endfunction

    function void reset();
      hold = 0;
      sample_at.delete();
      results.delete();
      dirty.delete();
      first_event.delete();
      block = 0;
      block_beats = 0;
    endfunction

    // a guard or accumulation start or a bubble drops the partial sub-block
    function void restart_block();
      if (block_beats != 0) next_block();
    endfunction

    protected function void next_block();
      block++;
      block_beats = 0;
      if (dirty.exists(block - 4)) dirty.delete(block - 4);
      if (first_event.exists(block - 4)) first_event.delete(block - 4);
    endfunction

    // One beat at tic_qual's input. Sample causes include a slip and the batch's clip and impulse
    // limits, and block_hit is the sub-block's own clip or impulse count reaching a limit.
    function void push_beat(longint at, cause_mask_t causes, bit block_hit, bit block_done,
                            cause_mask_t block_causes);
      block_beats++;
      if (causes != '0 || block_hit) begin
        dirty[block] = 1;
        if (!first_event.exists(block)) first_event[block] = at + QUAL_CAUSE_CLOCKS;
      end
      if (causes != '0) begin
        if (!sample_at.exists(at + QUAL_CAUSE_CLOCKS)) sample_at[at+QUAL_CAUSE_CLOCKS] = '0;
        sample_at[at+QUAL_CAUSE_CLOCKS] |= causes;
      end
      if (block_done) begin
        ref_block_result_t result;
        result.at = at + QUAL_BLOCK_CLOCKS;
        result.causes = block_causes;
        result.clean = !dirty.exists(block) && block_causes == '0;
        result.block = block;
        results.push_back(result);
        next_block();
      end
    endfunction

    // one clock, in order, after every beat that can act in it has been pushed
    function ref_hold_step_t step(longint t, bit cal_on);
      ref_hold_step_t out = '{default: 0};
      bit have_result = 0;
      ref_block_result_t result;
      cause_mask_t causes = '0;

      if (sample_at.exists(t)) begin
        causes = sample_at[t];
        sample_at.delete(t);
      end
      while (results.size() != 0 && results[0].at <= t) begin
        result = results.pop_front();
        have_result = result.at == t;
      end
      if (have_result) causes |= result.causes;

      if (!cal_on) hold = 0;
      else begin
        if (causes != '0 && !hold) begin
          out.abort = 1;
          out.causes = causes;
          hold = 1;
        end
        if (have_result && hold && result.clean &&
            !(first_event.exists(result.block + 1) && first_event[result.block+1] <= t)) begin
          out.hold_end = 1;
          hold = 0;
        end
      end
      out.hold = hold;
      return out;
    endfunction

  endclass

  // STATE MACHINE
  typedef struct packed {
    logic entered_track;
    logic entered_hold;
  } ref_cal_events_t;

  class tic_ref_cal_fsm;

    cal_state_e state;
    cal_state_e resume;  // state that hold returns to
    int run;  // converged updates in a row

    function new();
      state  = CAL_OFF;
      resume = CAL_ACQUIRE;
      run    = 0;
    endfunction

    function void disable_cal();
      state = CAL_OFF;
      run   = 0;
    endfunction

    // enable, core reset with calibration enabled, or a mode change
    function void restart();
      state  = CAL_ACQUIRE;
      resume = CAL_ACQUIRE;
      run    = 0;
    endfunction

    // an aborted batch counts like a rejected one, without an update
    function ref_cal_events_t abort();
      ref_cal_events_t events = '0;
      if (state == CAL_OFF) return events;
      if (state != CAL_HOLD) begin
        resume = state;
        state = CAL_HOLD;
        events.entered_hold = 1;
      end
      run = 0;
      return events;
    endfunction

    function ref_cal_events_t update(bit converged, bit rejected);
      ref_cal_events_t events = '0;
      if (state == CAL_OFF) return events;
      if (rejected) begin
        if (state != CAL_HOLD) begin
          resume = state;
          state = CAL_HOLD;
          events.entered_hold = 1;
        end
        run = 0;
        return events;
      end

      // hold goes back first, and this update then counts like any other
      if (state == CAL_HOLD) begin
        state = resume;
        events.entered_track = state == CAL_TRACK;
      end
      run = converged ? run + 1 : 0;
      if (state == CAL_ACQUIRE && run >= 2) begin
        state = CAL_TRACK;
        events.entered_track = 1;
      end
      return events;
    endfunction

    // the offset track limit, in track and in a hold entered from track
    function bit track_limit();
      return state == CAL_TRACK || (state == CAL_HOLD && resume == CAL_TRACK);
    endfunction

  endclass

  // BATCH SCHEDULE
  typedef struct packed {
    logic guard_start;  // first clock of the guard
    logic accum;  // accumulation clock of skew_est
    logic clock_last;  // last accumulation clock
    logic beat;  // a beat completes this clock
    logic guard;
    logic batch_first;
    logic batch_last;
  } ref_batch_mark_t;

  // A beat completes every clock in 16-way mode and on the second clock of each pair in 8-way mode,
  // counting from the first clock of the schedule.
  class tic_ref_batch_sched;

    protected mode_e mode;
    protected int depth_log2;
    protected longint clock;

    function new(mode_e mode = MODE_16WAY, int depth_log2 = DEPTH_LOG2_DEFAULT);
      restart(mode, depth_log2);
    endfunction

    function void restart(mode_e mode, int depth_log2);
      this.mode = mode;
      this.depth_log2 = depth_log2;
      clock = 0;
    endfunction

    function longint period_clocks();
      return GUARD_CLOCKS + (longint'(1) <<< depth_log2);
    endfunction

    function ref_batch_mark_t step();
      ref_batch_mark_t mark;
      longint at = clock % period_clocks();
      longint first_beat_clock = GUARD_CLOCKS + ((mode == MODE_8WAY) ? 1 : 0);
      mark.guard_start = at == 0;
      mark.accum = at >= GUARD_CLOCKS;
      mark.clock_last = at == period_clocks() - 1;
      mark.beat = (mode == MODE_16WAY) || (clock % 2 == 1);
      mark.guard = mark.beat && at < GUARD_CLOCKS;
      mark.batch_first = mark.beat && at == first_beat_clock;
      mark.batch_last = mark.beat && mark.clock_last;
      clock++;
      return mark;
    endfunction

  endclass

  // DUTY CYCLE
  // Active and idle batch periods of the framer. The count holds the idle periods that reached
  // their last sample since the last active batch reached its last beat.
  class tic_ref_duty;

    bit active;  // the period in progress
    protected int idle_count;
    protected bit force_next;  // the next period is active whatever the count

    function new();
      restart();
    endfunction

    // enable, core reset or drain, so the first period is active
    function void restart();
      active = 0;
      idle_count = 0;
      force_next = 1;
    endfunction

    // decision at a guard start, with the DUTY latched there
    function bit guard_start(int duty);
      active = force_next || idle_count >= duty;
      force_next = 0;
      return active;
    endfunction

    // the period reached its last sample
    function void period_end();
      if (active) idle_count = 0;
      else if (idle_count < 15) idle_count++;
    endfunction

    // An abandoned idle period is not counted, an abandoned active one is retried.
    function void period_abandoned();
      if (active) force_next = 1;
    endfunction

    // rejected update, 1 when it turns the idle period in progress active
    function bit retry(bit in_guard, bit stopped);
      if (stopped || (!active && !in_guard)) force_next = 1;
      else if (!active) begin
        active = 1;
        return 1;
      end
      return 0;
    endfunction

  endclass

  // WHOLE LOOP
  // Statistics close on the beat with batch_last and the skew sums on the last accumulation clock.
  // The update runs once both have closed, and its bank corrects every later beat.
  class tic_ref_cal_loop;

    applied_t applied;
    batch_cfg_t cfg;
    bit [2:0] rejected;  // qualification result for the batch in progress
    store_t store;
    bank_t bank;
    bit converged;
    int converged_run;  // converged batches in a row
    int batches;
    ref_update_t last_update;
    ref_stats_t last_stats;
    ref_skew_result_t last_skew;
    tic_ref_cal_stats stats;
    tic_ref_skew_est skew_est;

    protected bit stats_ready;
    protected bit skew_ready;

    function new(applied_t applied, batch_cfg_t cfg);
      this.applied = applied;
      this.cfg = cfg;
      stats = new();
      skew_est = new();
      reset();
    endfunction

    function void reset();
      store = ref_neutral_store();
      bank = ref_neutral_bank();
      rejected = '0;
      converged = 0;
      converged_run = 0;
      batches = 0;
      stats_ready = 0;
      skew_ready = 0;
      stats.restart();
      skew_est.reset();
    endfunction

    function bit push_clock(beat_t beat, phase_vec_t phase_vec, ref_batch_mark_t mark);
      ref_stats_t batch_stats;
      ref_skew_result_t skew;
      if (stats.push_beat(beat, batch_stats)) begin
        last_stats  = batch_stats;
        stats_ready = 1;
      end
      if (skew_est.push_clock(phase_vec, mark.accum, mark.clock_last, 1'b0, skew)) begin
        last_skew  = skew;
        skew_ready = 1;
      end
      if (!(stats_ready && skew_ready)) return 0;

      stats_ready = 0;
      skew_ready = 0;
      last_update = ref_cal_update(store, applied, cfg, last_stats, last_skew, rejected);
      store = ref_cal_apply(store, last_update, applied);
      bank = ref_build_bank(store, applied);
      converged = last_update.converged;
      converged_run = converged ? converged_run + 1 : 0;
      rejected = '0;
      batches++;
      return 1;
    endfunction

  endclass

endpackage
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on VARHIDDEN
// verilator lint_on DECLFILENAME
