// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off VARHIDDEN
// verilator lint_off DECLFILENAME
package tic_ref_pkg;

  import tic_pkg::*;
  import tic_filter_pkg::*;

  // FORMAT LIMITS AND SHIFTS
  localparam int SHIFT_ON_X = COEF_FRAC - FILT_FRAC;  // filter input x has no fraction bits
  localparam int SHIFT_ON_SIG = COEF_FRAC + SIG_FRAC - FILT_FRAC;
  localparam int STAGE_SHIFT = PROD_FRAC - SIG_FRAC;
  localparam int OUT_SHIFT = PROD_FRAC;
  localparam int CASCADE_STEPS = 4;

  typedef struct packed {
    logic adc_valid;
    codes_t code;
    lane_mask_t ovr;
    logic interf;  // synchronized flag for the samples of this clock
  } ref_clock_t;

  typedef struct packed {
    lanes_t x;
    lane_mask_t clip;
    lane_mask_t invalid;
    lane_mask_t interf;
  } ref_beat_in_t;

  // SATURATION AND CLAMP
  function automatic longint ref_sat(longint value, int width);
    longint hi = (longint'(1) <<< (width - 1)) - 1;
    longint lo = -(longint'(1) <<< (width - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  function automatic bit ref_saturates(longint value, int width);
    return ref_sat(value, width) != value;
  endfunction

  function automatic longint ref_clamp(longint value, longint lo, longint hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  function automatic longint ref_round_shift(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // CONVERSION
  function automatic sample_t ref_convert(code_t code, bit adc_valid);
    if (!adc_valid) return '0;
    return sample_t'((int'(code) - CODE_MID) * (1 << CODE_SHIFT));
  endfunction

  function automatic bit ref_clip(code_t code, bit ovr, bit adc_valid);
    return adc_valid && (ovr || code == '0 || code == '1);
  endfunction

  function automatic ref_beat_in_t ref_ingest_16(ref_clock_t clock_in);
    ref_beat_in_t beat;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      beat.x[lane] = ref_convert(clock_in.code[lane], clock_in.adc_valid);
      beat.clip[lane] = ref_clip(clock_in.code[lane], clock_in.ovr[lane], clock_in.adc_valid);
      beat.invalid[lane] = !clock_in.adc_valid;
      beat.interf[lane] = clock_in.interf;
    end
    return beat;
  endfunction

  // first fills lanes 0 to 7, second fills lanes 8 to 15, both from the even channels
  function automatic ref_beat_in_t ref_ingest_8(ref_clock_t first, ref_clock_t second);
    ref_beat_in_t beat;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ref_clock_t clock_in = (lane < NUM_LANES / 2) ? first : second;
      int channel = int'(lane_channel(MODE_8WAY, lane));
      beat.x[lane] = ref_convert(clock_in.code[channel], clock_in.adc_valid);
      beat.clip[lane] = ref_clip(clock_in.code[channel], clock_in.ovr[channel], clock_in.adc_valid);
      beat.invalid[lane] = !clock_in.adc_valid;
      beat.interf[lane] = clock_in.interf;
    end
    return beat;
  endfunction

  // GAIN AND OFFSET
  function automatic sample_t ref_gocorr(sample_t x, gain_t g, offset_t o);
    longint acc = longint'(x) * longint'(g) + (longint'(o) <<< (GAIN_FRAC - OFFSET_FRAC));
    return sample_t'(ref_sat(ref_round_shift(acc, GAIN_FRAC), SAMPLE_W));
  endfunction

  function automatic lanes_t ref_gocorr_beat(lanes_t x, bank_t bank);
    lanes_t g;
    for (int lane = 0; lane < NUM_LANES; lane++)
    g[lane] = ref_gocorr(x[lane], bank[lane].gain, bank[lane].offset);
    return g;
  endfunction

  // BANK BUILDER
  function automatic skew_t ref_halve_skew(skew_t rs);
    return skew_t'((longint'(rs) + 1) >>> 1);
  endfunction

  function automatic skew_t ref_q(skew_t r);
    return skew_t'(ref_sat(ref_round_shift(longint'(r) * longint'(r), Q_SHIFT), SKEW_W));
  endfunction

  function automatic skew_t ref_c(skew_t r, skew_t q);
    longint prod = longint'(r) * longint'(q) * longint'(THIRD_MUL);
    return skew_t'(ref_sat(ref_round_shift(prod, C_SHIFT), SKEW_W));
  endfunction

  function automatic gain_t ref_clamp_gain(gain_t value, bounds_t bounds);
    return gain_t'(ref_clamp(value, bounds.gain_min, bounds.gain_max));
  endfunction

  function automatic offset_t ref_clamp_offset(offset_t value, bounds_t bounds);
    return offset_t'(ref_clamp(value, bounds.offset_min, bounds.offset_max));
  endfunction

  function automatic skew_t ref_clamp_skew(skew_t value, bounds_t bounds);
    return skew_t'(ref_clamp(value, bounds.skew_min, bounds.skew_max));
  endfunction

  function automatic chan_param_t ref_clamp_param(chan_param_t value, bounds_t bounds);
    chan_param_t result;
    result.gain   = ref_clamp_gain(value.gain, bounds);
    result.offset = ref_clamp_offset(value.offset, bounds);
    result.skew   = ref_clamp_skew(value.skew, bounds);
    return result;
  endfunction

  function automatic lane_coef_t ref_build_lane(chan_param_t param, applied_t applied);
    lane_coef_t coef;
    skew_t rs;
    coef.gain = (applied.stages.gain == STAGE_BYPASS) ? GAIN_ONE :
        ref_clamp_gain(param.gain, applied.bounds);
    coef.offset = (applied.stages.offset == STAGE_BYPASS) ? OFFSET_ZERO :
        ref_clamp_offset(param.offset, applied.bounds);
    rs = (applied.stages.skew == STAGE_BYPASS) ? SKEW_ZERO :
        ref_clamp_skew(param.skew, applied.bounds);
    coef.r = (applied.mode == MODE_8WAY) ? ref_halve_skew(rs) : rs;
    coef.q = ref_q(coef.r);
    coef.c = ref_c(coef.r, coef.q);
    return coef;
  endfunction

  function automatic bank_t ref_build_bank(store_t store, applied_t applied);
    bank_t bank;
    for (int lane = 0; lane < NUM_LANES; lane++)
    bank[lane] = ref_build_lane(store[lane_channel(applied.mode, lane)], applied);
    return bank;
  endfunction

  function automatic bank_t ref_neutral_bank();
    bank_t bank;
    for (int lane = 0; lane < NUM_LANES; lane++) bank[lane] = neutral_lane_coef();
    return bank;
  endfunction

  function automatic store_t ref_neutral_store();
    store_t store;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) store[channel] = neutral_chan_param();
    return store;
  endfunction

  // STORE RULES
  function automatic store_t ref_apply_commit(store_t store, applied_t applied_new, store_t ovr);
    store_t result;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      chan_param_t value = store[channel];
      if (applied_new.stages.gain == STAGE_OVERRIDE) value.gain = ovr[channel].gain;
      if (applied_new.stages.offset == STAGE_OVERRIDE) value.offset = ovr[channel].offset;
      if (applied_new.stages.skew == STAGE_OVERRIDE) value.skew = ovr[channel].skew;
      result[channel] = ref_clamp_param(value, applied_new.bounds);
    end
    return result;
  endfunction

  // values the commit had to clamp, after the override load
  function automatic int ref_commit_clamp_count(store_t store, applied_t applied_new, store_t ovr);
    store_t result = ref_apply_commit(store, applied_new, ovr);
    int count = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      chan_param_t value = store[channel];
      if (applied_new.stages.gain == STAGE_OVERRIDE) value.gain = ovr[channel].gain;
      if (applied_new.stages.offset == STAGE_OVERRIDE) value.offset = ovr[channel].offset;
      if (applied_new.stages.skew == STAGE_OVERRIDE) value.skew = ovr[channel].skew;
      count += int'(value.gain != result[channel].gain);
      count += int'(value.offset != result[channel].offset);
      count += int'(value.skew != result[channel].skew);
    end
    return count;
  endfunction

  function automatic longint ref_slew_clamp(longint present, longint cand, longint slew, longint lo,
                                            longint hi);
    return ref_clamp(present + ref_clamp(cand - present, -slew, slew), lo, hi);
  endfunction

  // en bit 0 gain, 1 offset, 2 skew
  function automatic chan_param_t ref_auto_update(chan_param_t present, chan_param_t cand,
                                                  bit [2:0] en, bounds_t bounds, slew_t slew);
    chan_param_t result = present;
    if (en[0])
      result.gain = gain_t'(ref_slew_clamp(
          present.gain, cand.gain, slew.gain, bounds.gain_min, bounds.gain_max
      ));
    if (en[1])
      result.offset = offset_t'(ref_slew_clamp(
          present.offset, cand.offset, slew.offset, bounds.offset_min, bounds.offset_max
      ));
    if (en[2])
      result.skew = skew_t'(ref_slew_clamp(
          present.skew, cand.skew, slew.skew, bounds.skew_min, bounds.skew_max
      ));
    return result;
  endfunction

  // enabled values whose candidate was changed by the slew limit or the bounds
  function automatic int ref_auto_clamp_count(chan_param_t present, chan_param_t cand, bit [2:0] en,
                                              bounds_t bounds, slew_t slew);
    chan_param_t result = ref_auto_update(present, cand, en, bounds, slew);
    return int'(en[0] && result.gain != cand.gain) + int'(en[1] && result.offset != cand.offset) +
        int'(en[2] && result.skew != cand.skew);
  endfunction

  // FILTERS
  typedef enum int {
    FILTER_D1,
    FILTER_D2,
    FILTER_D3,
    FILTER_D,
    FILTER_E2,
    FILTER_E3
  } ref_filter_e;

  function automatic int ref_d1_coef(int k);
    return D1_COEF[k-1];
  endfunction

  function automatic int ref_d2_coef(int k);
    return D2_COEF[k-1];
  endfunction

  function automatic int ref_d3_coef(int k);
    return D3_COEF[k-1];
  endfunction

  function automatic int ref_d_coef(int k);
    return D_COEF[k-1];
  endfunction

  function automatic int ref_e2_coef(int k);
    return (k == 0) ? E2_CENTER : E2_COEF[k-1];
  endfunction

  function automatic int ref_e3_coef(int k);
    return E3_COEF[k-1];
  endfunction

  function automatic int ref_filter_half(ref_filter_e filter);
    case (filter)
      FILTER_D1: return D1_HALF;
      FILTER_D2: return D2_HALF;
      FILTER_D3: return D3_HALF;
      FILTER_D:  return D_HALF;
      FILTER_E2: return E2_HALF;
      default:   return E3_HALF;
    endcase
  endfunction

  // tap k of a filter, k = 0 is the centre tap (nonzero for E2 only)
  function automatic int ref_filter_coef(ref_filter_e filter, int k);
    if (k == 0) return (filter == FILTER_E2) ? E2_CENTER : 0;
    case (filter)
      FILTER_D1: return ref_d1_coef(k);
      FILTER_D2: return ref_d2_coef(k);
      FILTER_D3: return ref_d3_coef(k);
      FILTER_D:  return ref_d_coef(k);
      FILTER_E2: return ref_e2_coef(k);
      default:   return ref_e3_coef(k);
    endcase
  endfunction

  // differentiator of cascade step 1 to 4
  function automatic ref_filter_e ref_step_diff(int step);
    case (step)
      1: return FILTER_D1;
      2: return FILTER_D2;
      3: return FILTER_D3;
      default: return FILTER_D;
    endcase
  endfunction

  // samples after n that step needs from the previous step's output
  function automatic int ref_step_reach(int step);
    int reach = ref_filter_half(ref_step_diff(step));
    if (step >= 2 && E2_HALF > reach) reach = E2_HALF;
    if (step == CASCADE_STEPS && E3_HALF > reach) reach = E3_HALF;
    return reach;
  endfunction

  // CASCADE
  // Level 0 holds x and levels 1 to 3 hold s1 to s3. Samples before the first slot read as zero.
  class tic_ref_stream;

    localparam int RING = 1024;
    localparam int KEEP_SLOTS = 8192;

    protected longint sig_ring[CASCADE_STEPS][RING];
    protected longint r_ring[RING];
    protected longint q_ring[RING];
    protected longint c_ring[RING];
    protected bit valid_ring[RING];

    protected longint top;  // samples pushed
    protected longint next_out[1:CASCADE_STEPS];  // next sample of each step
    protected lanes_t y_slot;
    protected int sat_slot;

    protected lanes_t out_y[longint];
    protected int out_sat[longint];
    protected bit out_valid[longint];

    function new();
      reset();
    endfunction

    function void reset();
      top = 0;
      for (int step = 1; step <= CASCADE_STEPS; step++) next_out[step] = 0;
      sat_slot = 0;
      out_y.delete();
      out_sat.delete();
      out_valid.delete();
      for (int i = 0; i < RING; i++) begin
        for (int level = 0; level < CASCADE_STEPS; level++) sig_ring[level][i] = 0;
        valid_ring[i] = 0;
      end
    endfunction

    function void push_slot(bit valid, lanes_t g, bank_t bank);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int at = int'(top % RING);
        sig_ring[0][at] = valid ? longint'(g[lane]) : 0;
        r_ring[at] = bank[lane].r;
        q_ring[at] = bank[lane].q;
        c_ring[at] = bank[lane].c;
        valid_ring[at] = valid;
        top++;
      end
      advance();
    endfunction

    // append bubbles until every slot pushed so far has its output
    function void flush();
      longint target = top;
      while (next_out[CASCADE_STEPS] < target) push_slot(1'b0, '0, ref_neutral_bank());
    endfunction

    function longint slots_pushed();
      return top / NUM_LANES;
    endfunction

    function longint slots_done();
      return next_out[CASCADE_STEPS] / NUM_LANES;
    endfunction

    function bit slot_ready(longint slot);
      return out_y.exists(slot);
    endfunction

    // y and saturated count of a slot, 0 while the slot waits for look-ahead
    function bit get_slot(longint slot, output lanes_t y, output int sat_count);
      y = '0;
      sat_count = 0;
      if (!out_y.exists(slot)) return 0;
      y = out_y[slot];
      sat_count = out_sat[slot];
      return 1;
    endfunction

    function bit slot_valid(longint slot);
      return out_valid.exists(slot) && out_valid[slot];
    endfunction

    // slots that must follow a slot before its output is known
    static function int lag_slots();
      int reach = 0;
      for (int step = 1; step <= CASCADE_STEPS; step++) reach += ref_step_reach(step);
      return (NUM_LANES - 1 + reach) / NUM_LANES;
    endfunction

    protected function longint sig_at(int level, longint n);
      return (n < 0) ? 0 : sig_ring[level][int'(n%RING)];
    endfunction

    // rounded output of a filter on level 0 (x) or on s1 to s3
    protected function longint filter_out(ref_filter_e filter, int level, longint n);
      bit even = filter == FILTER_E2;
      longint sum = longint'(ref_filter_coef(filter, 0)) * sig_at(level, n);
      for (int k = 1; k <= ref_filter_half(filter); k++) begin
        longint ahead = sig_at(level, n + k);
        longint behind = sig_at(level, n - k);
        sum += longint'(ref_filter_coef(filter, k)) * (even ? ahead + behind : ahead - behind);
      end
      return ref_sat(ref_round_shift(sum, (level == 0) ? SHIFT_ON_X : SHIFT_ON_SIG), FILT_W);
    endfunction

    // exact sum a of a step, every filter on the previous step's output
    protected function longint step_sum(int step, longint n);
      int at = int'(n % RING);
      int level = step - 1;
      longint acc = (sig_ring[0][at] <<< PROD_FRAC) - r_ring[at] * filter_out(
          ref_step_diff(step), level, n
      );
      if (step >= 2) acc -= q_ring[at] * filter_out(FILTER_E2, level, n);
      if (step == CASCADE_STEPS) acc -= c_ring[at] * filter_out(FILTER_E3, level, n);
      return acc;
    endfunction

    // CASCADE STEPS
    protected function void advance();
      for (int step = 1; step < CASCADE_STEPS; step++) begin
        longint ready = (step == 1) ? top : next_out[step-1];
        while (next_out[step] + ref_step_reach(
            step
        ) < ready) begin
          longint n = next_out[step];
          int at = int'(n % RING);
          longint s = ref_sat(ref_round_shift(step_sum(step, n), STAGE_SHIFT), SIG_W);
          sig_ring[step][at] = valid_ring[at] ? s : 0;
          next_out[step]++;
        end
      end

      while (next_out[CASCADE_STEPS] + ref_step_reach(
          CASCADE_STEPS
      ) < next_out[CASCADE_STEPS-1]) begin
        longint n = next_out[CASCADE_STEPS];
        int at = int'(n % RING);
        int lane = int'(n % NUM_LANES);
        longint y = ref_round_shift(step_sum(CASCADE_STEPS, n), OUT_SHIFT);
        y_slot[lane] = sample_t'(ref_sat(y, SAMPLE_W));
        if (valid_ring[at] && ref_saturates(y, SAMPLE_W)) sat_slot++;
        if (lane == NUM_LANES - 1) begin
          longint slot = n / NUM_LANES;
          out_y[slot] = y_slot;
          out_sat[slot] = sat_slot;
          out_valid[slot] = valid_ring[at];
          if (out_y.exists(slot - KEEP_SLOTS)) begin
            out_y.delete(slot - KEEP_SLOTS);
            out_sat.delete(slot - KEEP_SLOTS);
            out_valid.delete(slot - KEEP_SLOTS);
          end
          sat_slot = 0;
        end
        next_out[CASCADE_STEPS]++;
      end
    endfunction

  endclass

  // WHOLE PATH
  function automatic logic [TDATA_W-1:0] ref_tdata(lanes_t y);
    logic [TDATA_W-1:0] tdata;
    for (int lane = 0; lane < NUM_LANES; lane++) tdata[lane*SAMPLE_W+:SAMPLE_W] = y[lane];
    return tdata;
  endfunction

  // beats from ingest, through gocorr and the cascade, one per beat slot
  class tic_ref_path;

    tic_ref_stream stream;

    function new();
      stream = new();
    endfunction

    function void reset();
      stream.reset();
    endfunction

    function void push_beat(bit valid, lanes_t x, bank_t bank);
      lanes_t g = valid ? ref_gocorr_beat(x, bank) : '0;
      stream.push_slot(valid, g, bank);
    endfunction

    function void flush();
      stream.flush();
    endfunction

    function bit get_tdata(longint slot, output logic [TDATA_W-1:0] tdata, output int sat_count);
      lanes_t y;
      bit ready = stream.get_slot(slot, y, sat_count);
      tdata = ref_tdata(y);
      return ready;
    endfunction

  endclass

  // clocks to beats, with the 8-way pairing
  class tic_ref_ingest;

    protected bit have_first;
    protected ref_clock_t first;

    function new();
      restart();
    endfunction

    // after a reset or a mode change
    function void restart();
      have_first = 0;
    endfunction

    function bit push_clock(mode_e mode, ref_clock_t clock_in, output ref_beat_in_t beat);
      beat = '0;
      if (mode == MODE_16WAY) begin
        beat = ref_ingest_16(clock_in);
        return 1;
      end
      if (!have_first) begin
        first = clock_in;
        have_first = 1;
        return 0;
      end
      have_first = 0;
      beat = ref_ingest_8(first, clock_in);
      return 1;
    endfunction

  endclass

  // level at edge t marks the samples captured at edge t + 2
  class tic_ref_interf_sync;

    protected bit stage[2];

    function new();
      reset();
    endfunction

    function void reset();
      stage[0] = 0;
      stage[1] = 0;
    endfunction

    function bit step(bit level);
      bit flag = stage[1];
      stage[1] = stage[0];
      stage[0] = level;
      return flag;
    endfunction

  endclass

  // QUALIFICATION
  function automatic bit ref_slot_clean(bit valid, lane_mask_t clip, lane_mask_t invalid,
                                        lane_mask_t interf);
    return valid && clip == '0 && invalid == '0 && interf == '0;
  endfunction

  // slots before the first push count as bubbles
  class tic_ref_qual;

    protected bit clean[longint];
    protected bit coef_ok[longint];
    protected longint pushed;
    protected longint done;
    protected bit out_qual[longint];

    function new();
      reset();
    endfunction

    function void reset();
      clean.delete();
      coef_ok.delete();
      out_qual.delete();
      pushed = 0;
      done   = 0;
    endfunction

    function void push_slot(bit valid, lane_mask_t clip, lane_mask_t invalid, lane_mask_t interf,
                            bit coef_ok_slot);
      clean[pushed]   = ref_slot_clean(valid, clip, invalid, interf);
      coef_ok[pushed] = coef_ok_slot;
      pushed++;
      while (done + QUAL_REACH_BEATS < pushed) begin
        bit qual = coef_ok[done];
        for (longint slot = done - QUAL_REACH_BEATS; slot <= done + QUAL_REACH_BEATS; slot++)
        if (slot < 0 || !clean[slot]) qual = 0;
        out_qual[done] = qual;
        if (clean.exists(done - QUAL_REACH_BEATS)) begin
          clean.delete(done - QUAL_REACH_BEATS);
          coef_ok.delete(done - QUAL_REACH_BEATS);
        end
        if (out_qual.exists(done - 8192)) out_qual.delete(done - 8192);
        done++;
      end
    endfunction

    function void flush();
      longint target = pushed;
      while (done < target) push_slot(1'b0, '0, '0, '0, 1'b0);
    endfunction

    function bit get_qual(longint slot, output bit qual);
      qual = 0;
      if (!out_qual.exists(slot)) return 0;
      qual = out_qual[slot];
      return 1;
    endfunction

  endclass

  function automatic logic [TUSER_W-1:0] ref_tuser(bit qual, logic [EPOCH_W-1:0] epoch);
    return {epoch, {NUM_LANES{qual}}};
  endfunction

endpackage
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on VARHIDDEN
// verilator lint_on DECLFILENAME
