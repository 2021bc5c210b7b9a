module tic_ref_selftest;

  import tic_pkg::*;
  import tic_reg_pkg::*;
  import tic_filter_pkg::*;
  import tic_ref_pkg::*;
  import tic_src_pkg::*;
  import tic_selftest_pkg::*;

  function automatic applied_t default_applied(mode_e mode);
    return reset_applied(mode, 1'b0);
  endfunction

  function automatic chan_param_t param(longint gain, longint offset, longint skew);
    chan_param_t value;
    value.gain   = gain_t'(gain);
    value.offset = offset_t'(offset);
    value.skew   = skew_t'(skew);
    return value;
  endfunction

  function automatic bank_t uniform_skew_bank(longint rs, mode_e mode);
    store_t store = ref_neutral_store();
    for (int m = 0; m < NUM_CHANNELS; m++) store[m].skew = skew_t'(rs);
    return ref_build_bank(store, default_applied(mode));
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  // CONVERSION
  task automatic test_conversion();
    check_eq(ref_convert(12'd0, 1'b1), -32768, "code 0");
    check_eq(ref_convert(12'd4095, 1'b1), 32752, "code 4095");
    check_eq(ref_convert(12'd2048, 1'b1), 0, "code 2048");
    check_eq(ref_convert(12'd2049, 1'b1), 16, "code 2049");
    check_eq(ref_convert(12'd100, 1'b0), 0, "invalid code");
    check(ref_clip(12'd0, 1'b0, 1'b1), "clip at code 0");
    check(ref_clip(12'd4095, 1'b0, 1'b1), "clip at code 4095");
    check(ref_clip(12'd5, 1'b1, 1'b1), "clip by overrange");
    check(!ref_clip(12'd5, 1'b0, 1'b1), "no clip mid-range");
    check(!ref_clip(12'd0, 1'b1, 1'b0), "no clip while invalid");
  endtask

  // GAIN AND OFFSET
  task automatic test_gocorr();
    bit identity = 1;
    for (int x = -32768; x < 32768; x++)
      if (ref_gocorr(sample_t'(x), GAIN_ONE, OFFSET_ZERO) != sample_t'(x)) identity = 0;
    check(identity, "neutral gain and offset pass every sample");
    check_eq(ref_gocorr(16'sd1000, gain_t'(98304), '0), 1500, "gain 1.5");
    check_eq(ref_gocorr(16'sd1, gain_t'(32768), '0), 1, "half rounds up");
    check_eq(ref_gocorr(-16'sd1, gain_t'(32768), '0), 0, "minus half rounds up");
    check_eq(ref_gocorr(-16'sd3, gain_t'(32768), '0), -1, "minus 1.5 rounds up");
    check_eq(ref_gocorr(16'sd32000, gain_t'(73728), '0), 32767, "positive saturation");
    check_eq(ref_gocorr(-16'sd32768, gain_t'(73728), '0), -32768, "negative saturation");
    check_eq(ref_gocorr(16'sd0, GAIN_ONE, offset_t'(16)), 1, "offset one LSB");
    check_eq(ref_gocorr(16'sd0, GAIN_ONE, offset_t'(-16)), -1, "offset minus one LSB");
    check_eq(ref_gocorr(16'sd0, GAIN_ONE, offset_t'(8)), 1, "offset half LSB");
    check_eq(ref_gocorr(16'sd0, GAIN_ONE, offset_t'(-8)), 0, "offset minus half LSB");
    check_eq(ref_gocorr(16'sd0, GAIN_ONE, offset_t'(-9)), -1, "offset below minus half LSB");
    check_eq(ref_gocorr(16'sd100, GAIN_ONE, OFFSET_MIN_DEFAULT), -924, "offset at lower bound");
  endtask

  // Q AND C
  task automatic test_q_c();
    longint cases[10][3] = '{
        '{13107, 2621, 699},
        '{-13107, 2621, -699},
        '{6554, 655, 87},
        '{32768, 16384, 10923},
        '{-32768, 16384, -10923},
        '{131071, 131071, 131071},
        '{-131072, 131071, -131072},
        '{1, 0, 0},
        '{-1, 0, 0},
        '{200, 1, 0}
    };
    tic_rng rng = new(7);
    bit close = 1;
    foreach (cases[i]) begin
      skew_t r = skew_t'(cases[i][0]);
      skew_t q = ref_q(r);
      check_eq(q, cases[i][1], $sformatf("q of r %0d", cases[i][0]));
      check_eq(ref_c(r, q), cases[i][2], $sformatf("c of r %0d", cases[i][0]));
    end
    for (int i = 0; i < 2000; i++) begin
      longint r = longint'(rng.below(65537)) - 32768;
      real rt = real'(r) / 131072.0;
      real q_true = 2.0 * rt * rt * 131072.0;
      real c_true = 16.0 * rt * rt * rt / 3.0 * 131072.0;
      skew_t q = ref_q(skew_t'(r));
      skew_t c = ref_c(skew_t'(r), q);
      if (magnitude(real'(q) - q_true) > 0.5 || magnitude(real'(c) - c_true) > 1.0) close = 0;
    end
    check(close, "q within 0.5 LSB of 2 r^2 and c within 1 LSB of 16 r^3 / 3");
  endtask

  // BANK BUILDER
  task automatic test_bank();
    store_t store;
    applied_t applied;
    bank_t bank;

    check_eq(ref_halve_skew(skew_t'(3)), 2, "halve 3");
    check_eq(ref_halve_skew(skew_t'(-3)), -1, "halve -3");
    check_eq(ref_halve_skew(skew_t'(1)), 1, "halve 1");
    check_eq(ref_halve_skew(skew_t'(-1)), 0, "halve -1");
    check_eq(ref_halve_skew(skew_t'(-2)), -1, "halve -2");
    check_eq(ref_halve_skew(skew_t'(32768)), 16384, "halve 32768");

    for (int m = 0; m < NUM_CHANNELS; m++)
      store[m] = param(60000 + 100 * m, -1000 + 37 * m, -8000 + 1001 * m);
    applied = default_applied(MODE_16WAY);
    bank = ref_build_bank(store, applied);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check_eq(bank[lane].gain, 60000 + 100 * lane, $sformatf("16-way gain lane %0d", lane));
      check_eq(bank[lane].offset, -1000 + 37 * lane, $sformatf("16-way offset lane %0d", lane));
      check_eq(bank[lane].r, -8000 + 1001 * lane, $sformatf("16-way r lane %0d", lane));
      check_eq(bank[lane].q, ref_q(bank[lane].r), $sformatf("16-way q lane %0d", lane));
      check_eq(bank[lane].c, ref_c(bank[lane].r, bank[lane].q), $sformatf("16-way c lane %0d", lane
               ));
    end

    applied = default_applied(MODE_8WAY);
    bank = ref_build_bank(store, applied);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int m = 2 * (lane % 8);
      longint rs = -8000 + 1001 * m;
      check_eq(bank[lane].gain, 60000 + 100 * m, $sformatf("8-way gain lane %0d", lane));
      check_eq(bank[lane].offset, -1000 + 37 * m, $sformatf("8-way offset lane %0d", lane));
      check_eq(bank[lane].r, (rs + 1) >>> 1, $sformatf("8-way r lane %0d", lane));
      check_eq(bank[lane].q, ref_q(bank[lane].r), $sformatf("8-way q lane %0d", lane));
    end
    check(bank[3] == bank[11], "8-way lanes 3 and 11 share channel 6");

    store = ref_neutral_store();
    store[0] = param(80000, 20000, 40000);
    store[1] = param(50000, -20000, -40000);
    store[2] = param(GAIN_MAX_DEFAULT, OFFSET_MIN_DEFAULT, SKEW_MAX_DEFAULT);
    bank = ref_build_bank(store, default_applied(MODE_16WAY));
    check_eq(bank[0].gain, GAIN_MAX_DEFAULT, "gain clamped to max");
    check_eq(bank[0].offset, OFFSET_MAX_DEFAULT, "offset clamped to max");
    check_eq(bank[0].r, SKEW_MAX_DEFAULT, "skew clamped to max");
    check_eq(bank[0].q, 16384, "q at skew max");
    check_eq(bank[0].c, 10923, "c at skew max");
    check_eq(bank[1].gain, GAIN_MIN_DEFAULT, "gain clamped to min");
    check_eq(bank[1].offset, OFFSET_MIN_DEFAULT, "offset clamped to min");
    check_eq(bank[1].r, SKEW_MIN_DEFAULT, "skew clamped to min");
    check_eq(bank[2].gain, GAIN_MAX_DEFAULT, "gain at max kept");
    check_eq(bank[2].offset, OFFSET_MIN_DEFAULT, "offset at min kept");

    applied = default_applied(MODE_16WAY);
    applied.stages = '{skew: STAGE_BYPASS, offset: STAGE_BYPASS, gain: STAGE_BYPASS};
    bank = ref_build_bank(store, applied);
    check(bank == ref_neutral_bank(), "bypass of every stage gives a neutral bank");
    applied.stages = '{skew: STAGE_BYPASS, offset: STAGE_FREEZE, gain: STAGE_OVERRIDE};
    bank = ref_build_bank(store, applied);
    check_eq(bank[0].gain, GAIN_MAX_DEFAULT, "override gain still clamped");
    check_eq(bank[0].offset, OFFSET_MAX_DEFAULT, "frozen offset still clamped");
    check(bank[0].r == 0 && bank[0].q == 0 && bank[0].c == 0, "skew bypass zeroes r, q and c");
    check(ref_build_bank(ref_neutral_store(), default_applied(MODE_8WAY)) == ref_neutral_bank(),
          "neutral store builds a neutral bank");
  endtask

  // STORE RULES
  task automatic test_store();
    store_t   store = ref_neutral_store();
    store_t   ovr = ref_neutral_store();
    store_t   result;
    applied_t applied = default_applied(MODE_16WAY);
    chan_param_t present, cand, updated;
    bounds_t bounds = applied.bounds;
    slew_t   slew = applied.slew;

    store[0] = param(72000, 16000, 30000);
    ovr[0] = param(60000, 500, 50000);
    ovr[1] = param(65000, -500, -1234);
    applied.stages = '{skew: STAGE_OVERRIDE, offset: STAGE_FREEZE, gain: STAGE_AUTO};
    applied.bounds.gain_max = gain_t'(70000);
    applied.bounds.offset_min = offset_t'(-100);
    applied.bounds.offset_max = offset_t'(8000);
    result = ref_apply_commit(store, applied, ovr);
    check_eq(result[0].skew, SKEW_MAX_DEFAULT, "override skew enters through the clamp");
    check_eq(result[1].skew, -1234, "override skew loaded");
    check_eq(result[0].gain, 70000, "auto gain re-clamped to new max");
    check_eq(result[1].gain, 65536, "auto gain not loaded from override");
    check_eq(result[0].offset, 8000, "frozen offset re-clamped");
    check_eq(result[1].offset, 0, "frozen offset not loaded from override");
    check_eq(ref_commit_clamp_count(store, applied, ovr), 3, "values clamped by the commit");

    present = param(65536, 0, 0);
    cand = param(80000, -30000, 1000);
    updated = ref_auto_update(present, cand, 3'b111, bounds, slew);
    check_eq(updated.gain, 65536 + 4096, "gain step held to slew");
    check_eq(updated.offset, -16384, "offset step held to slew and bound");
    check_eq(updated.skew, 1000, "skew step within slew");
    check_eq(ref_auto_clamp_count(present, cand, 3'b111, bounds, slew), 2, "limited values");

    present = param(72000, 16000, 32000);
    cand = param(77000, 17000, 60000);
    updated = ref_auto_update(present, cand, 3'b111, bounds, slew);
    check_eq(updated.gain, GAIN_MAX_DEFAULT, "slew then clamp on gain");
    check_eq(updated.offset, OFFSET_MAX_DEFAULT, "slew then clamp on offset");
    check_eq(updated.skew, SKEW_MAX_DEFAULT, "slew then clamp on skew");

    present = param(65536, 100, -500);
    cand = param(60000, -16300, -33000);
    updated = ref_auto_update(present, cand, 3'b010, bounds, slew);
    check_eq(updated.gain, 65536, "disabled gain kept");
    check_eq(updated.offset, -16284, "offset step of exactly the slew");
    check_eq(updated.skew, -500, "disabled skew kept");
    check_eq(ref_auto_clamp_count(present, cand, 3'b010, bounds, slew), 1, "only enabled counted");
    slew.skew = skew_t'(0);
    updated   = ref_auto_update(present, cand, 3'b100, bounds, slew);
    check_eq(updated.skew, -500, "zero slew holds the value");
  endtask

  // CASCADE
  task automatic test_neutral_identity();
    tic_ref_stream stream = new();
    tic_rng rng = new(11);
    lanes_t pushed[$];
    bit valid[$];
    bit same = 1;
    int total_sat = 0;
    for (int slot = 0; slot < 400; slot++) begin
      lanes_t g;
      bit slot_valid = (slot % 37) > 3;
      for (int lane = 0; lane < NUM_LANES; lane++) g[lane] = sample_t'(rng.next64());
      pushed.push_back(g);
      valid.push_back(slot_valid);
      stream.push_slot(slot_valid, g, ref_neutral_bank());
    end
    stream.flush();
    foreach (pushed[slot]) begin
      lanes_t y;
      int sat_count;
      check(stream.get_slot(slot, y, sat_count), $sformatf("slot %0d ready", slot));
      if (valid[slot] && y != pushed[slot]) same = 0;
      total_sat += sat_count;
    end
    check(same, "neutral bank passes full-scale random samples exactly");
    check_eq(total_sat, 0, "no saturation with a neutral bank");
  endtask

  function automatic int larger(int a, int b);
    return (a > b) ? a : b;
  endfunction

  task automatic test_lag();
    tic_ref_stream stream = new();
    int lag = tic_ref_stream::lag_slots();
    int reach;
    lanes_t y;
    int sat_count;

    // sample 16 i + 15 waits for the look-ahead of all four steps
    reach = D1_HALF + larger(D2_HALF, E2_HALF) + larger(D3_HALF, E2_HALF) +
        larger(D_HALF, larger(E2_HALF, E3_HALF));
    check_eq(lag, (15 + reach) / 16, "look-ahead in slots");
    for (int slot = 0; slot < 20; slot++) stream.push_slot(1'b1, '0, ref_neutral_bank());
    check_eq(stream.slots_done(), 20 - lag, "slots done after 20 pushes");
    check(stream.get_slot(20 - lag - 1, y, sat_count), "last finished slot ready");
    check(!stream.get_slot(20 - lag, y, sat_count), "next slot still waits");
  endtask

  // SPARSE PROBES
  localparam int PROBE_SLOTS = 24;
  localparam longint PROBE_AT = 16 * 10 + 5;

  int filter_sat_seen = 0;
  int sig_sat_seen = 0;

  function automatic longint tap(ref_filter_e filter, int k);
    case (filter)
      FILTER_D1: return (k == 0) ? 0 : D1_COEF[k-1];
      FILTER_D2: return (k == 0) ? 0 : D2_COEF[k-1];
      FILTER_D3: return (k == 0) ? 0 : D3_COEF[k-1];
      FILTER_D:  return (k == 0) ? 0 : D_COEF[k-1];
      FILTER_E2: return (k == 0) ? E2_CENTER : E2_COEF[k-1];
      default:   return (k == 0) ? 0 : E3_COEF[k-1];
    endcase
  endfunction

  function automatic int half_of(ref_filter_e filter);
    case (filter)
      FILTER_D1: return D1_HALF;
      FILTER_D2: return D2_HALF;
      FILTER_D3: return D3_HALF;
      FILTER_D:  return D_HALF;
      FILTER_E2: return E2_HALF;
      default:   return E3_HALF;
    endcase
  endfunction

  // Rounded filter output at n for an input that is zero except at the listed samples. A sample
  // at n + j meets +tap(j) and one at n - j meets -tap(j), or +tap(j) on the even E2.
  function automatic longint sparse_filter(ref_filter_e filter, bit on_x, longint n, longint at[$],
                                           longint value[$]);
    int shift = on_x ? 14 : 16;
    longint sum = 0;
    longint rounded;
    foreach (at[i]) begin
      longint j = at[i] - n;
      longint distance = (j < 0) ? -j : j;
      if (distance <= half_of(filter)) begin
        longint sign = (j < 0 && filter != FILTER_E2) ? -1 : 1;
        sum += sign * tap(filter, int'(distance)) * value[i];
      end
    end
    rounded = (sum + (longint'(1) <<< (shift - 1))) >>> shift;
    if (ref_saturates(rounded, 20)) filter_sat_seen++;
    return ref_sat(rounded, 20);
  endfunction

  function automatic longint next_sig(longint x, longint terms);
    longint rounded = ((x <<< 19) - terms + (1 << 16)) >>> 17;
    if (ref_saturates(rounded, 19)) sig_sat_seen++;
    return ref_sat(rounded, 19);
  endfunction

  function automatic longint final_y(longint x, longint terms);
    return ref_sat(((x <<< 19) - terms + (1 << 18)) >>> 19, 16);
  endfunction

  // Input of a filter on neutral samples: x itself on step 1, s = 4x after it. One sample can be
  // given its own value.
  function automatic void neutral_input(longint x_all[longint], bit on_x, longint own_at,
                                        longint own_value, output longint at[$],
                                        output longint value[$]);
    at = {};
    value = {};
    foreach (x_all[n])
    if (n != own_at) begin
      at.push_back(n);
      value.push_back(on_x ? x_all[n] : 4 * x_all[n]);
    end
    at.push_back(own_at);
    value.push_back(own_value);
  endfunction

  function automatic longint x_of(longint x_all[longint], longint n);
    return x_all.exists(n) ? x_all[n] : 0;
  endfunction

  // Valid slots of x_all with r, q and c set only on the samples in active.
  task automatic run_sparse(longint x_all[longint], longint active[$], longint r[$], longint q[$],
                            longint c[$], output longint y_all[longint]);
    tic_ref_stream stream = new();
    y_all.delete();
    for (int slot = 0; slot < PROBE_SLOTS; slot++) begin
      lanes_t g;
      bank_t  bank = ref_neutral_bank();
      foreach (active[i])
      if (active[i] / 16 == slot) begin
        bank[active[i]%16].r = skew_t'(r[i]);
        bank[active[i]%16].q = skew_t'(q[i]);
        bank[active[i]%16].c = skew_t'(c[i]);
      end
      for (int lane = 0; lane < NUM_LANES; lane++)
      g[lane] = sample_t'(x_of(x_all, 16 * slot + lane));
      stream.push_slot(1'b1, g, bank);
    end
    stream.flush();
    for (int slot = 0; slot < PROBE_SLOTS; slot++) begin
      lanes_t y;
      int sat_count;
      check(stream.get_slot(slot, y, sat_count), "probe slot ready");
      for (int lane = 0; lane < NUM_LANES; lane++) y_all[16*slot+lane] = y[lane];
    end
  endtask

  // samples with a neutral bank must come out as their input
  function automatic bit others_pass(longint y_all[longint], longint x_all[longint],
                                     longint active[$]);
    foreach (y_all[n]) begin
      bit is_active = 0;
      foreach (active[i]) if (active[i] == n) is_active = 1;
      if (!is_active && y_all[n] != x_of(x_all, n)) return 0;
    end
    return 1;
  endfunction

  // r on one sample only: s1 to s3 stay 4x around it, so y there shows D alone
  task automatic test_d_impulse();
    longint height = 30000;
    longint r = 131071;
    longint active[$] = '{PROBE_AT};
    bit passing = 1;
    for (int k = -D_HALF - 2; k <= D_HALF + 2; k++) begin
      longint x_all[longint];
      longint y_all[longint];
      longint filtered;
      x_all[PROBE_AT+k] = height;
      filtered = sparse_filter(FILTER_D, 0, PROBE_AT, '{PROBE_AT + k}, '{4 * height});
      run_sparse(x_all, active, '{r}, '{0}, '{0}, y_all);
      check_eq(y_all[PROBE_AT], final_y(x_of(x_all, PROBE_AT), r * filtered), $sformatf(
               "D tap at offset %0d", k));
      if (!others_pass(y_all, x_all, active)) passing = 0;
    end
    check(passing, "D probe leaves the other samples alone");
  endtask

  // D at its 20-bit limit, with neighbours of full scale signed like the taps
  task automatic test_filter_limit();
    longint active[$] = '{PROBE_AT};
    longint r = 13107;
    longint x_all[longint];
    longint y_all[longint];
    longint at[$], value[$];
    int seen = filter_sat_seen;
    for (int k = 1; k <= D_HALF; k++) begin
      longint sign = (D_COEF[k-1] < 0) ? -1 : 1;
      x_all[PROBE_AT+k] = sign * 32767;
      x_all[PROBE_AT-k] = -sign * 32767;
    end
    neutral_input(x_all, 0, PROBE_AT, 0, at, value);
    run_sparse(x_all, active, '{r}, '{0}, '{0}, y_all);
    check_eq(y_all[PROBE_AT], final_y(0, r * sparse_filter(FILTER_D, 0, PROBE_AT, at, value)),
             "D output held at its 20-bit limit");
    check(filter_sat_seen > seen, "the D probe reaches the filter limit");
    check(others_pass(y_all, x_all, active), "limit probe leaves the other samples alone");
  endtask

  // q on one sample only: the E2 centre tap feeds each step's s back into the next one
  task automatic test_e2_impulse();
    longint height = 8000;
    longint q = 131071;
    longint active[$] = '{PROBE_AT};
    bit passing = 1;
    for (int k = -E2_HALF - 2; k <= E2_HALF + 2; k++) begin
      longint x_all[longint];
      longint y_all[longint];
      longint x = (k == 0) ? height : 0;
      longint s = 4 * x;
      x_all[PROBE_AT+k] = height;
      for (int step = 2; step <= 4; step++) begin
        longint at[$], value[$];
        longint filtered;
        neutral_input(x_all, 0, PROBE_AT, s, at, value);
        filtered = sparse_filter(FILTER_E2, 0, PROBE_AT, at, value);
        s = (step < 4) ? next_sig(x, q * filtered) : final_y(x, q * filtered);
      end
      run_sparse(x_all, active, '{0}, '{q}, '{0}, y_all);
      check_eq(y_all[PROBE_AT], s, $sformatf("E2 tap at offset %0d", k));
      if (!others_pass(y_all, x_all, active)) passing = 0;
    end
    check(passing, "E2 probe leaves the other samples alone");
  endtask

  // c on every lane: s3 = 4x, so y = x - c E3(s3) shows every E3 tap with its sign
  task automatic test_e3_impulse();
    tic_ref_stream stream = new();
    bank_t bank = ref_neutral_bank();
    longint height = 1000;
    longint c = 65536;
    int impulse_slot = 10;
    int impulse_lane = 5;
    longint y_all[longint];
    for (int lane = 0; lane < NUM_LANES; lane++) bank[lane].c = skew_t'(c);
    for (int slot = 0; slot < 20; slot++) begin
      lanes_t g = '0;
      if (slot == impulse_slot) g[impulse_lane] = sample_t'(height);
      stream.push_slot(1'b1, g, bank);
    end
    stream.flush();
    for (int slot = 0; slot < 20; slot++) begin
      lanes_t y;
      int sat_count;
      void'(stream.get_slot(slot, y, sat_count));
      for (int lane = 0; lane < NUM_LANES; lane++) y_all[16*slot+lane] = y[lane];
    end
    for (int k = -E3_HALF - 2; k <= E3_HALF + 2; k++) begin
      longint n = 16 * impulse_slot + impulse_lane + k;
      longint expected;
      if (k == 0) expected = height;
      else if (k < -E3_HALF || k > E3_HALF) expected = 0;
      else begin
        // at n0 - j the tap sees +height at u[n + j], at n0 + j it sees -height at u[n - j]
        longint filter_tap = (k < 0) ? E3_COEF[-k-1] * height : -E3_COEF[k-1] * height;
        longint filtered = (filter_tap + 8192) >>> 14;
        expected = (-c * filtered + 262144) >>> 19;
      end
      check_eq(y_all[n], expected, $sformatf("E3 tap at offset %0d", k));
    end
  endtask

  // With r on two neighbouring samples a and b, y at b reads s3 at a, which reads s2 at b, which
  // reads s1 at a. That chain carries D1 and D3 taps around a and D2 and D taps around b.
  function automatic longint chain_y(longint a, longint b, longint x_all[longint], longint ra,
                                     longint rb);
    longint xa = x_of(x_all, a);
    longint xb = x_of(x_all, b);
    longint s1a, s2b, s3a;
    longint at[$], value[$];

    neutral_input(x_all, 1, a, xa, at, value);
    s1a = next_sig(xa, ra * sparse_filter(FILTER_D1, 1, a, at, value));

    neutral_input(x_all, 0, a, s1a, at, value);
    s2b = next_sig(xb, rb * sparse_filter(FILTER_D2, 0, b, at, value));

    neutral_input(x_all, 0, b, s2b, at, value);
    s3a = next_sig(xa, ra * sparse_filter(FILTER_D3, 0, a, at, value));

    neutral_input(x_all, 0, a, s3a, at, value);
    return final_y(xb, rb * sparse_filter(FILTER_D, 0, b, at, value));
  endfunction

  task automatic test_diff_chain();
    longint height = 4000;
    longint r = 131071;
    longint pair = PROBE_AT + 1;
    longint active[$] = '{PROBE_AT, pair};
    bit passing = 1;
    for (int k = -D_HALF - 4; k <= D_HALF + 4; k++) begin
      longint x_all[longint];
      longint y_all[longint];
      x_all[PROBE_AT+k] = height;
      run_sparse(x_all, active, '{r, r}, '{0, 0}, '{0, 0}, y_all);
      check_eq(y_all[pair], chain_y(PROBE_AT, pair, x_all, r, r), $sformatf(
               "D1 to D chain at offset %0d, later sample", k));
      check_eq(y_all[PROBE_AT], chain_y(pair, PROBE_AT, x_all, r, r), $sformatf(
               "D1 to D chain at offset %0d, earlier sample", k));
      if (!others_pass(y_all, x_all, active)) passing = 0;
    end
    check(passing, "chain probe leaves the other samples alone");
  endtask

  // full-scale random samples and large r drive s1 to s3 and the filters into their limits
  task automatic test_chain_limits();
    tic_rng rng = new(41);
    int sig_seen = sig_sat_seen;
    int filter_seen = filter_sat_seen;
    int mismatches = 0;
    bit passing = 1;
    for (int trial = 0; trial < 40; trial++) begin
      longint a = PROBE_AT + trial % 16;
      longint b = a + 1;
      longint active[$] = '{a, b};
      longint ra = longint'(rng.below(262143)) - 131071;
      longint rb = longint'(rng.below(262143)) - 131071;
      longint x_all[longint];
      longint y_all[longint];
      for (longint n = a - 80; n <= a + 80; n++)
      x_all[n] = (trial % 2) ?
          longint'(rng.below(65535)) - 32767 : ((n % 2) ? 32767 : -32767) * ((n / 5 % 2) ? 1 : -1);
      run_sparse(x_all, active, '{ra, rb}, '{0, 0}, '{0, 0}, y_all);
      if (y_all[b] != chain_y(a, b, x_all, ra, rb)) mismatches++;
      if (y_all[a] != chain_y(b, a, x_all, rb, ra)) mismatches++;
      if (!others_pass(y_all, x_all, active)) passing = 0;
    end
    $display(
        "INFO chain probes at full scale: %0d s limits and %0d filter limits in the expected path",
        sig_sat_seen - sig_seen, filter_sat_seen - filter_seen);
    check_eq(mismatches, 0, "chain outputs at full scale");
    check(passing, "full-scale chain probe leaves the other samples alone");
    check(sig_sat_seen > sig_seen, "s1 to s3 reach their 19-bit limit");
    check(filter_sat_seen > filter_seen, "filters reach their 20-bit limit");
  endtask

  // A bubble's stale data must not reach its neighbours, so it gives the same outputs as zeros.
  task automatic test_bubble_stale();
    tic_ref_stream stale = new();
    tic_ref_stream clean = new();
    tic_rng rng = new(43);
    bank_t bank = ref_neutral_bank();
    bit same = 1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bank[lane].r = skew_t'(longint'(rng.below(131071)) - 65535);
      bank[lane].q = ref_q(bank[lane].r);
      bank[lane].c = ref_c(bank[lane].r, bank[lane].q);
    end
    for (int slot = 0; slot < 40; slot++) begin
      lanes_t g, junk;
      bit valid = slot != 20;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        g[lane] = sample_t'(longint'(rng.below(40001)) - 20000);
        junk[lane] = sample_t'(rng.next64());
      end
      stale.push_slot(valid, valid ? g : junk, bank);
      clean.push_slot(valid, valid ? g : '0, bank);
    end
    stale.flush();
    clean.flush();
    for (int slot = 0; slot < 40; slot++) begin
      lanes_t y_stale, y_clean;
      int sat_stale, sat_clean;
      void'(stale.get_slot(slot, y_stale, sat_stale));
      void'(clean.get_slot(slot, y_clean, sat_clean));
      if (slot != 20 && (y_stale != y_clean || sat_stale != sat_clean)) same = 0;
    end
    check(same, "bubble data does not reach valid samples");
  endtask

  // Cascade in double precision on the same taps, without any rounding.
  function automatic real float_filter(ref_filter_e filter, real u[], int n);
    real sum = tap(filter, 0) * u[n];
    for (int k = 1; k <= half_of(filter); k++) begin
      real ahead = (n + k < u.size()) ? u[n+k] : 0.0;
      real behind = (n - k >= 0) ? u[n-k] : 0.0;
      sum += tap(filter, k) * ((filter == FILTER_E2) ? ahead + behind : ahead - behind);
    end
    return sum / 65536.0;
  endfunction

  function automatic void float_cascade(input real x[], input bit valid[], input real r[],
                                        input real q[], input real c[], output real y[]);
    int count = x.size();
    real previous[] = x;
    ref_filter_e diff[4] = '{FILTER_D1, FILTER_D2, FILTER_D3, FILTER_D};
    for (int step = 1; step <= 4; step++) begin
      real next[] = new[count];
      for (int n = 0; n < count; n++) begin
        real value = x[n] - r[n] * float_filter(diff[step-1], previous, n);
        if (step >= 2) value -= q[n] * float_filter(FILTER_E2, previous, n);
        if (step == 4) value -= c[n] * float_filter(FILTER_E3, previous, n);
        next[n] = (valid[n] || step == 4) ? value : 0.0;
      end
      previous = next;
    end
    y = previous;
  endfunction

  // skews drawn within +-skew_span, in units of 2^-17 Ts
  task automatic test_float_agreement(longint skew_span, longint unsigned seed);
    localparam int SLOTS = 120;
    tic_ref_stream stream = new();
    tic_rng rng = new(seed);
    tic_src_sum source = new();
    store_t store = ref_neutral_store();
    bank_t bank;
    real x[], r[], q[], c[], y[];
    bit valid[];
    real worst = 0.0;
    for (int i = 0; i < 6; i++) begin
      tic_src_tone tone = new(0.14, rng.uniform_range(0.01, 0.45), rng.uniform_range(0.0, 6.28));
      source.add(tone);
    end
    for (int m = 0; m < NUM_CHANNELS; m++)
      store[m].skew = skew_t'(longint'(rng.below(2 * skew_span + 1)) - skew_span);
    bank = ref_build_bank(store, default_applied(MODE_16WAY));
    x = new[SLOTS * NUM_LANES];
    valid = new[SLOTS * NUM_LANES];
    r = new[SLOTS * NUM_LANES];
    q = new[SLOTS * NUM_LANES];
    c = new[SLOTS * NUM_LANES];
    // slots 50 to 52 are bubbles that carry stale data
    for (int slot = 0; slot < SLOTS; slot++) begin
      lanes_t g;
      bit slot_valid = slot < 50 || slot > 52;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int n = 16 * slot + lane;
        g[lane] = sample_t'($rtoi($floor(32767.0 * source.value(real'(n)) + 0.5)));
        x[n] = slot_valid ? real'(g[lane]) : 0.0;
        valid[n] = slot_valid;
        r[n] = real'(bank[lane].r) / 131072.0;
        q[n] = real'(bank[lane].q) / 131072.0;
        c[n] = real'(bank[lane].c) / 131072.0;
      end
      stream.push_slot(slot_valid, g, bank);
    end
    stream.flush();
    float_cascade(x, valid, r, q, c, y);
    for (int slot = 4; slot < SLOTS - 8; slot++) begin
      lanes_t out;
      int sat_count;
      void'(stream.get_slot(slot, out, sat_count));
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        real diff = (slot >= 50 && slot <= 52) ? 0.0 : magnitude(
            real'(out[lane]) - y[16*slot+lane]
        );
        if (diff > worst) worst = diff;
      end
    end
    $display(
        "INFO fixed-point cascade against double precision, skews within %0.3f Ts: worst %0.2f LSB",
        real'(skew_span) / 131072.0, worst);
    check(worst <= 1.0, $sformatf("fixed point within 1 LSB of double precision (%0.2f)", worst));
  endtask

  // run a converter through ingest and the path, and keep one record of y
  task automatic run_record(tic_conv_model conv, mode_e mode, bank_t bank, int skip, int record,
                            output real samples[]);
    tic_ref_path path = new();
    tic_ref_ingest ingest = new();
    phases_t phase;
    int beats = 0;
    samples = new[record];
    while (beats < skip + record / NUM_LANES + tic_ref_stream::lag_slots() + 1) begin
      ref_clock_t   clock_in;
      ref_beat_in_t beat;
      clock_in.adc_valid = 1'b1;
      clock_in.interf = 1'b0;
      conv.step(clock_in.code, clock_in.ovr, phase);
      if (ingest.push_clock(mode, clock_in, beat)) begin
        path.push_beat(1'b1, beat.x, bank);
        beats++;
      end
    end
    for (int slot = 0; slot < record / NUM_LANES; slot++) begin
      logic [TDATA_W-1:0] tdata;
      int sat_count;
      check(path.get_tdata(skip + slot, tdata, sat_count), "record slot ready");
      for (int lane = 0; lane < NUM_LANES; lane++)
      samples[16*slot+lane] = real'($signed(tdata[lane*SAMPLE_W+:SAMPLE_W]));
    end
  endtask

  // radix-2 FFT in place, record length a power of two
  function automatic void fft(ref real re[], ref real im[]);
    int count = re.size();
    for (int i = 1, j = 0; i < count; i++) begin
      int bit_mask = count >> 1;
      while (j & bit_mask) begin
        j ^= bit_mask;
        bit_mask >>= 1;
      end
      j |= bit_mask;
      if (i < j) begin
        real swap_re = re[i], swap_im = im[i];
        re[i] = re[j];
        im[i] = im[j];
        re[j] = swap_re;
        im[j] = swap_im;
      end
    end
    for (int span = 2; span <= count; span <<= 1) begin
      real angle = -2.0 * PI / span;
      for (int start = 0; start < count; start += span) begin
        for (int k = 0; k < span / 2; k++) begin
          real w_re = $cos(angle * k), w_im = $sin(angle * k);
          int lo = start + k, hi = start + k + span / 2;
          real t_re = re[hi] * w_re - im[hi] * w_im;
          real t_im = re[hi] * w_im + im[hi] * w_re;
          re[hi] = re[lo] - t_re;
          im[hi] = im[lo] - t_im;
          re[lo] += t_re;
          im[lo] += t_im;
        end
      end
    end
  endfunction

  // power of the tone and of the largest other bin, DC excluded
  function automatic void spectrum(input real samples[], input int tone_bin, output real tone_power,
                                   output real spur_power, output int spur_bin);
    int count = samples.size();
    real re[] = new[count];
    real im[] = new[count];
    foreach (samples[i]) begin
      re[i] = samples[i];
      im[i] = 0.0;
    end
    fft(re, im);
    spur_power = 0.0;
    spur_bin   = 0;
    tone_power = 0.0;
    for (int bin = 1; bin <= count / 2; bin++) begin
      real power = re[bin] * re[bin] + im[bin] * im[bin];
      if (bin == tone_bin) tone_power = power;
      else if (power > spur_power) begin
        spur_power = power;
        spur_bin   = bin;
      end
    end
  endfunction

  task automatic test_delay_tone();
    localparam int RECORD = 2048;
    tic_src_tone   tone = new(0.7, 0.2, 0.3);
    tic_conv_model conv;
    real corrected[], uncorrected[];
    real err_corr = 0.0, err_unc = 0.0;

    // no skew and r = 0: the path returns the converted samples
    conv = new(5, tone);
    run_record(conv, MODE_16WAY, ref_neutral_bank(), 8, RECORD, uncorrected);
    for (int n = 0; n < RECORD; n++) begin
      longint t = (8 * NUM_LANES + n) / NUM_LANES;
      real expected = real'((longint'($floor(
          conv.analog_code(t, n % NUM_LANES) + 0.5
      )) - 2048) * 16);
      err_unc += (uncorrected[n] - expected) ** 2;
    end
    check(err_unc == 0.0, "tone without skew passes a neutral bank exactly");

    // every channel late by 0.05 Ts, corrected back to the ideal instants
    conv = new(5, tone);
    for (int m = 0; m < NUM_CHANNELS; m++) conv.set_channel(m, 0.0, 0.0, 0.05);
    run_record(conv, MODE_16WAY, ref_neutral_bank(), 8, RECORD, uncorrected);
    conv = new(5, tone);
    for (int m = 0; m < NUM_CHANNELS; m++) conv.set_channel(m, 0.0, 0.0, 0.05);
    run_record(conv, MODE_16WAY, uniform_skew_bank(conv.ideal_skew(0), MODE_16WAY), 8, RECORD,
               corrected);
    err_corr = 0.0;
    err_unc  = 0.0;
    for (int n = 0; n < RECORD; n++) begin
      real ideal = 32768.0 * tone.value(real'(8 * NUM_LANES + n));
      err_corr += (corrected[n] - ideal) ** 2;
      err_unc += (uncorrected[n] - ideal) ** 2;
    end
    err_corr = $sqrt(err_corr / RECORD);
    err_unc  = $sqrt(err_unc / RECORD);
    $display("INFO uniform 0.05 Ts delay at 0.2 fs: rms error %0.2f LSB corrected, %0.1f LSB not",
             err_corr, err_unc);
    check(err_corr < 8.0, "delay corrected to within quantization");
    check(err_unc > 100.0 * err_corr, "correction removes the delay error");
  endtask

  task automatic test_skewed_tone(mode_e mode, int tone_bin);
    localparam int RECORD = 4096;
    tic_src_tone tone;
    tic_conv_model conv;
    store_t store;
    applied_t applied = default_applied(mode);
    real corrected[], uncorrected[];
    real tone_corr, spur_corr, tone_unc, spur_unc;
    int bin_corr, bin_unc;
    real rate = (mode == MODE_8WAY) ? 0.5 : 1.0;  // output samples per 16-way period
    real sfdr_corr, sfdr_unc;

    tone = new(0.8, real'(tone_bin) / RECORD * rate, 0.1);
    conv = new(31, tone);
    conv.randomize_errors(0.03, 0.01, 0.1);
    store = conv.ideal_store();

    applied.stages.skew = STAGE_BYPASS;
    run_record(conv, mode, ref_build_bank(store, applied), 16, RECORD, uncorrected);
    conv = new(31, tone);
    conv.randomize_errors(0.03, 0.01, 0.1);
    applied.stages.skew = STAGE_AUTO;
    run_record(conv, mode, ref_build_bank(store, applied), 16, RECORD, corrected);

    spectrum(uncorrected, tone_bin, tone_unc, spur_unc, bin_unc);
    spectrum(corrected, tone_bin, tone_corr, spur_corr, bin_corr);
    sfdr_unc  = db(tone_unc / spur_unc);
    sfdr_corr = db(tone_corr / spur_corr);
    $display(
        "INFO %s tone at bin %0d of %0d: SFDR %0.1f dB uncorrected (bin %0d), %0.1f dB corrected (bin %0d)",
        mode.name(), tone_bin, RECORD, sfdr_unc, bin_unc, sfdr_corr, bin_corr);
    check(sfdr_unc < 45.0, "skew mismatch shows as spurs without correction");
    check(sfdr_corr > 85.0, "corrected spurs below -85 dBc");
    check(sfdr_corr > sfdr_unc + 20.0, "correction gains at least 20 dB");
  endtask

  task automatic test_saturation();
    tic_ref_stream stream = new();
    tic_ref_stream zeros = new();
    tic_ref_stream bubbles = new();
    bank_t bank = uniform_skew_bank(-32768, MODE_16WAY);
    bank_t steep = ref_neutral_bank();
    int total = 0, total_zeros = 0, total_bubbles = 0;
    for (int slot = 0; slot < 30; slot++) begin
      lanes_t g;
      for (int lane = 0; lane < NUM_LANES; lane++) g[lane] = (slot < 15) ? -16'sd32768 : 16'sd32767;
      stream.push_slot(1'b1, g, bank);
    end

    // r of 0.9 Ts is beyond the bounds, so the bank is set by hand
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      steep[lane].r = skew_t'(118000);
      steep[lane].q = ref_q(steep[lane].r);
      steep[lane].c = ref_c(steep[lane].r, steep[lane].q);
    end
    // The last 30 valid samples are signed against the D taps seen from the first sample after
    // them. They pass a neutral bank, so s3 = 4x there and D(s3) reaches its limit.
    for (int slot = 0; slot < 30; slot++) begin
      lanes_t g = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int k = 16 * 12 - (16 * slot + lane);
        if (k >= 1 && k <= D_HALF) g[lane] = (D_COEF[k-1] < 0) ? 16'sd32767 : -16'sd32767;
      end
      zeros.push_slot(1'b1, g, (slot < 12) ? ref_neutral_bank() : steep);
      bubbles.push_slot(slot < 12, g, (slot < 12) ? ref_neutral_bank() : steep);
    end
    stream.flush();
    zeros.flush();
    bubbles.flush();
    for (int slot = 0; slot < 30; slot++) begin
      lanes_t y;
      int sat_count;
      void'(stream.get_slot(slot, y, sat_count));
      total += sat_count;
      void'(zeros.get_slot(slot, y, sat_count));
      if (slot >= 12) total_zeros += sat_count;
      void'(bubbles.get_slot(slot, y, sat_count));
      if (slot >= 12) total_bubbles += sat_count;
    end
    $display(
        "INFO saturated outputs: %0d on a full-scale step, %0d on zeros after a tap-matched edge",
        total, total_zeros);
    check(total > 0, "overshoot on a full-scale step saturates");
    check(total_zeros > 0, "steep skew saturates zero samples next to a tap-matched edge");
    check_eq(total_bubbles, 0, "bubbles count no saturation");
  endtask

  // INGEST
  task automatic test_ingest();
    tic_ref_ingest ingest = new();
    tic_ref_interf_sync sync = new();
    ref_clock_t first, second;
    ref_beat_in_t beat;
    bit [5:0] flags;
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      first.code[m]  = code_t'(m % 2 ? 4000 : 100 + m);
      second.code[m] = code_t'(m % 2 ? 4095 : 200 + m);
    end
    first.ovr = 16'h0002;
    second.ovr = 16'h0010;
    first.adc_valid = 1'b1;
    second.adc_valid = 1'b1;
    first.interf = 1'b0;
    second.interf = 1'b1;

    check(!ingest.push_clock(MODE_8WAY, first, beat), "first clock of a pair makes no beat");
    check(ingest.push_clock(MODE_8WAY, second, beat), "second clock completes the beat");
    for (int lane = 0; lane < 8; lane++) begin
      check_eq(beat.x[lane], (100 + 2 * lane - 2048) * 16, $sformatf("8-way lane %0d", lane));
      check_eq(beat.x[lane+8], (200 + 2 * lane - 2048) * 16, $sformatf("8-way lane %0d", lane + 8));
    end
    check_eq(beat.clip, 16'h0400, "odd channel flags ignored, channel 4 of the second clock clips");
    check_eq(beat.interf, 16'hFF00, "interference per clock half");

    ingest.restart();
    check(!ingest.push_clock(MODE_8WAY, second, beat), "pairing restarts");
    first.adc_valid = 1'b0;
    check(ingest.push_clock(MODE_8WAY, first, beat), "restarted pair completes");
    check_eq(beat.invalid, 16'hFF00, "invalid clock marks its half");
    check_eq(beat.x[8], 0, "invalid samples are zero");
    check_eq(beat.clip, 16'h0004, "overrange of channel 4 now in lane 2");

    check(ingest.push_clock(MODE_16WAY, second, beat), "16-way beat every clock");
    check_eq(beat.x[1], (4095 - 2048) * 16, "16-way lane 1 from channel 1");
    check_eq(beat.clip, 16'hAAAA | 16'h0010, "16-way clip flags");

    for (int t = 0; t < 6; t++) flags[t] = sync.step(t == 1);
    check_eq(flags, 6'b001000, "level at edge 1 marks the samples of edge 3");
  endtask

  // a clock with adc_valid_i low is still a valid beat, so its zeros pass gain and offset
  task automatic test_invalid_beat();
    tic_ref_path path = new();
    tic_ref_ingest ingest = new();
    ref_clock_t clock_in;
    ref_beat_in_t beat;
    bank_t bank = ref_neutral_bank();
    for (int m = 0; m < NUM_CHANNELS; m++) clock_in.code[m] = code_t'(1000 + 100 * m);
    clock_in.ovr = '1;
    clock_in.adc_valid = 1'b0;
    clock_in.interf = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) bank[lane].offset = offset_t'(16 * (lane + 1));
    void'(ingest.push_clock(MODE_16WAY, clock_in, beat));
    check(beat.x == '0 && beat.clip == '0 && beat.invalid == '1,
          "invalid clock gives flagged zeros");
    for (int slot = 0; slot < 4; slot++) path.push_beat(slot != 3, beat.x, bank);
    path.flush();
    for (int slot = 0; slot < 4; slot++) begin
      logic [TDATA_W-1:0] tdata;
      int sat_count;
      check(path.get_tdata(slot, tdata, sat_count), "invalid-clock slot ready");
      for (int lane = 0; lane < NUM_LANES; lane++)
      check_eq($signed(tdata[lane*SAMPLE_W+:SAMPLE_W]), (slot == 3) ? 0 : lane + 1, $sformatf(
               "slot %0d lane %0d of invalid clocks", slot, lane));
    end
  endtask

  // QUALIFICATION
  task automatic test_qual();
    tic_ref_qual qual = new();
    for (int slot = 0; slot < 60; slot++) begin
      lane_mask_t clip = (slot == 20) ? 16'h0100 : '0;
      qual.push_slot(slot != 50, clip, '0, '0, slot != 40);
    end
    qual.flush();
    for (int slot = 0; slot < 60; slot++) begin
      bit got, expected;
      expected = !(slot < 6 || (slot >= 14 && slot <= 26) || slot == 40 || slot >= 44);
      check(qual.get_qual(slot, got), $sformatf("qual slot %0d ready", slot));
      check_eq(got, expected, $sformatf("qual slot %0d", slot));
    end
    check(ref_tuser(1'b1, 8'h5A) == 24'h5AFFFF, "tuser packing");
    check(ref_tdata('{0: 16'h1234, 15: 16'hABCD, default: '0}) == {16'hABCD, 224'h0, 16'h1234},
          "tdata packing, lane 0 in bits 15:0");
  endtask

  // CONVERTER AND OSCILLATOR
  task automatic test_converter();
    tic_src_dc level = new(0.5);
    tic_conv_model conv = new(3, level);
    codes_t code;
    lane_mask_t ovr;
    phases_t phase, previous;
    real sum = 0.0, sum_sq = 0.0;
    int count = 0;
    real interval_sum[NUM_CHANNELS];
    bit on_time = 1;
    tic_src_tone tone;

    conv.step(code, ovr, phase);
    check(code == {16{12'd3072}} && ovr == '0, "half scale is code 3072");
    level.level = 1.2;
    conv.step(code, ovr, phase);
    check(code == {16{12'd4095}} && ovr == '1, "over range clamps to 4095 with the flag");
    level.level = -1.2;
    conv.step(code, ovr, phase);
    check(code == {16{12'd0}} && ovr == '1, "under range clamps to 0 with the flag");

    // errors chosen so that every code is exact
    level.level = 0.0;
    conv.set_channel(3, 0.015625, 0.0078125, 0.0);
    conv.step(code, ovr, phase);
    check_eq(code[3], 2064, "offset of 16 codes");
    check_eq(ref_gocorr(ref_convert(code[3], 1'b1), conv.ideal_gain(3), conv.ideal_offset(3)), 0,
             "ideal words cancel the offset");
    level.level = 0.5;
    conv.step(code, ovr, phase);
    check_eq(code[3], 3104, "gain and offset on half scale");
    check_eq(ref_gocorr(ref_convert(code[3], 1'b1), conv.ideal_gain(3), conv.ideal_offset(3)),
             16384, "ideal words cancel gain and offset");

    conv = new(4, level);
    level.level = 0.0;
    conv.noise_rms = 3.0;
    for (int t = 0; t < 4096; t++) begin
      conv.step(code, ovr, phase);
      foreach (code[m]) begin
        real v = real'(code[m]) - 2048.0;
        sum += v;
        sum_sq += v * v;
        count++;
      end
    end
    sum_sq = $sqrt(sum_sq / count - (sum / count) ** 2);
    $display("INFO noise of 3.0 LSB rms measured as %0.3f LSB", sum_sq);
    check(magnitude(sum_sq - $sqrt(9.0 + 1.0 / 12.0)) < 0.1, "thermal noise rms");

    // skewed instants
    tone = new(0.9, 0.31, 0.2);
    conv = new(8, tone);
    conv.randomize_errors(0.0, 0.0, 0.1);
    for (int t = 0; t < 64; t++) begin
      conv.step(code, ovr, phase);
      foreach (code[m]) begin
        real expected = 2048.0 + 2048.0 * tone.value(16.0 * t + m + conv.channel[m].skew);
        if (magnitude(real'(code[m]) - expected) > 0.5) on_time = 0;
      end
    end
    check(on_time, "channel m samples at (16 t + m + r) Ts");

    // oscillator intervals between channels follow the skews
    conv = new(9, tone, 3000.0);
    conv.randomize_errors(0.0, 0.0, 0.1);
    conv.osc.jitter_rms = 4.0;
    conv.osc.rate_step_rms = 0.01;
    foreach (interval_sum[m]) interval_sum[m] = 0.0;
    for (int t = 0; t < 4000; t++) begin
      conv.step(code, ovr, phase);
      for (int m = 1; m < NUM_CHANNELS; m++)
      interval_sum[m] += real'(phase_t'(phase[m] - phase[m-1]));
      if (t > 0) interval_sum[0] += real'(phase_t'(phase[0] - previous[15]));
      previous = phase;
    end
    count = 0;
    for (int m = 1; m < NUM_CHANNELS; m++) begin
      real expected = 3000.0 * (1.0 + conv.channel[m].skew - conv.channel[m-1].skew);
      if (magnitude(interval_sum[m] / 4000.0 - expected) > 3.0) count++;
    end
    check_eq(count, 0, "phase intervals follow the channel skews");
    check(magnitude(conv.osc.current_rate() - 3000.0) > 0.0, "oscillator rate walks");
  endtask

  initial begin
    test_conversion();
    test_gocorr();
    test_q_c();
    test_bank();
    test_store();
    test_neutral_identity();
    test_lag();
    test_d_impulse();
    test_e2_impulse();
    test_filter_limit();
    test_e3_impulse();
    test_diff_chain();
    test_chain_limits();
    test_bubble_stale();
    test_float_agreement(13107, 23);
    test_float_agreement(SKEW_MAX_DEFAULT, 29);
    test_delay_tone();
    test_skewed_tone(MODE_16WAY, 1503);
    test_skewed_tone(MODE_8WAY, 1401);
    test_skewed_tone(MODE_16WAY, 1841);
    test_saturation();
    test_ingest();
    test_invalid_beat();
    test_qual();
    test_converter();
    report("reference model");
    $finish;
  end

endmodule
