// Unit test of tic_skewcorr against a sample-stream model of the skew correction cascade.
module tb_skewcorr;

  import tic_pkg::*;
  import tic_filter_pkg::*;

  localparam int LATENCY_CLOCKS = SKEWCORR_LATENCY;
  localparam int CLOCKS = 48000;
  localparam int SLOTS = CLOCKS + 256;  // slot beats, with the padding added at resets
  localparam int SAMPLES = SLOTS * NUM_LANES;
  localparam int DRAIN_CLOCKS = LATENCY_CLOCKS + 12;
  localparam int RESET_PAD_SLOTS = 8;  // bubbles that separate the stream across a reset
  localparam int RESET_CLOCKS = 6;
  localparam int RESET_IDLE_CLOCKS = 3;  // slotless clocks after a reset, as ingest sends
  localparam int RESET_AT = 17001;
  localparam int MODE_PERIOD = 9000;  // clocks between forced mode changes

  function automatic int max_of(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int beats_for(int half);
    return (half + NUM_LANES - 1) / NUM_LANES;
  endfunction

  // odd filters of the model
  localparam int KIND_D1 = 0;
  localparam int KIND_D2 = 1;
  localparam int KIND_D3 = 2;
  localparam int KIND_D = 3;
  localparam int KIND_E3 = 4;

  // signals of the model, s_k is signal k
  localparam int SIGNAL_X = 0;
  localparam int SIGNAL_S1 = 1;
  localparam int SIGNAL_S2 = 2;
  localparam int SIGNAL_S3 = 3;

  // beats a step output lags the newest input, from the half lengths of its filters
  localparam int LAG_1 = beats_for(D1_HALF);
  localparam int LAG_2 = LAG_1 + beats_for(max_of(D2_HALF, E2_HALF));
  localparam int LAG_3 = LAG_2 + beats_for(max_of(D3_HALF, E2_HALF));
  localparam int LAG_4 = LAG_3 + beats_for(max_of(D_HALF, max_of(E2_HALF, E3_HALF)));

  typedef enum int {
    DATA_RANDOM,
    DATA_SMALL,
    DATA_NYQUIST,
    DATA_EXTREME
  } data_profile_e;

  typedef enum int {
    BANK_NEUTRAL,
    BANK_REAL,
    BANK_LARGE,
    BANK_WIDE
  } bank_profile_e;

  logic clk;
  logic rst_n = 1'b0;
  beat_t beat_in = '0;
  bank_t bank_a;
  bank_t bank_b;
  beat_t beat_out;
  logic [4:0] sat_count;

  tic_skewcorr dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .beat_i     (beat_in),
    .bank_a_i   (bank_a),
    .bank_b_i   (bank_b),
    .beat_o     (beat_out),
    .sat_count_o(sat_count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // CLOCK LOG
  beat_side_t side_log[CLOCKS];
  int slot_log[CLOCKS];  // slot stream index of the clock, or -1
  logic lost_log[CLOCKS];  // dropped by a reset, expected as an all-zero output

  // SLOT STREAM MODEL
  logic slot_valid[SLOTS];
  int x_s[SAMPLES];
  int s_s[SIGNAL_S1:SIGNAL_S3][SAMPLES];
  int y_s[SAMPLES];
  logic y_sat_s[SAMPLES];
  int r_s[SAMPLES];
  int q_s[SAMPLES];
  int c_s[SAMPLES];
  int slots = 0;
  int s_done[SIGNAL_S1:SIGNAL_S3] = '{0, 0, 0};  // samples with s_k known
  int y_done = 0;

  // COVERAGE AND ERRORS
  int errors = 0;
  longint checked_beats = 0;
  longint checked_samples = 0;
  longint checked_8way = 0;
  longint checked_bank_b = 0;
  longint identity_samples = 0;
  longint saturated_y = 0;
  longint saturated_s = 0;
  longint saturated_f = 0;
  int swaps = 0;
  int mode_changes = 0;
  int resets = 0;

  // MODEL ARITHMETIC
  function automatic longint saturate(longint value, int width);
    longint top;
    top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic longint filter_round(longint sum, int shift);
    longint shifted;
    longint result;
    shifted = (sum + (longint'(1) <<< (shift - 1))) >>> shift;
    result  = saturate(shifted, FILT_W);
    if (result != shifted) saturated_f++;
    return result;
  endfunction

  function automatic longint signal_at(int which, int n);
    if (n < 0) return 0;
    if (which == SIGNAL_X) begin
      if (n >= slots * NUM_LANES) $fatal(1, "model reads x[%0d] ahead of the stream", n);
      return longint'(x_s[n]);
    end
    if (n >= s_done[which]) $fatal(1, "model reads s%0d[%0d] ahead of its step", which, n);
    return longint'(s_s[which][n]);
  endfunction

  function automatic int input_shift(int which);
    return (which == SIGNAL_X) ? 14 : 16;
  endfunction

  function automatic int odd_half(int kind);
    case (kind)
      KIND_D1: return D1_HALF;
      KIND_D2: return D2_HALF;
      KIND_D3: return D3_HALF;
      KIND_D:  return D_HALF;
      default: return E3_HALF;
    endcase
  endfunction

  function automatic int odd_coef(int kind, int k);
    case (kind)
      KIND_D1: return D1_COEF[k-1];
      KIND_D2: return D2_COEF[k-1];
      KIND_D3: return D3_COEF[k-1];
      KIND_D:  return D_COEF[k-1];
      default: return E3_COEF[k-1];
    endcase
  endfunction

  // D1, D2, D3, D and E3: sum of d[k] (u[n+k] - u[n-k])
  function automatic longint odd_filter(int kind, int which, int n);
    longint sum;
    sum = 0;
    for (int k = 1; k <= odd_half(kind); k++) begin
      sum += longint'(odd_coef(kind, k)) * (signal_at(which, n + k) - signal_at(which, n - k));
    end
    return filter_round(sum, input_shift(which));
  endfunction

  function automatic longint even_filter(int which, int n);
    longint sum;
    sum = longint'(E2_CENTER) * signal_at(which, n);
    for (int k = 1; k <= E2_HALF; k++) begin
      sum += longint'(E2_COEF[k-1]) * (signal_at(which, n + k) + signal_at(which, n - k));
    end
    return filter_round(sum, input_shift(which));
  endfunction

  function automatic longint step_round(longint sum, int shift, int width, output logic sat);
    longint shifted;
    longint result;
    shifted = (sum + (longint'(1) <<< (shift - 1))) >>> shift;
    result = saturate(shifted, width);
    sat = (result != shifted);
    return result;
  endfunction

  // STEPS, each for one whole slot beat
  // Step k of 1 to 3 filters the signal before it, so x 2^19 - r D_k s_(k-1) - q E2 s_(k-1)
  // gives s_k, where s_0 is x and step 1 has no E2 term.
  function automatic void step_s(int k, int b);
    int kind;
    int source;
    longint x;
    longint a;
    logic sat;
    kind = (k == 1) ? KIND_D1 : (k == 2) ? KIND_D2 : KIND_D3;
    source = k - 1;
    for (int n = b * NUM_LANES; n < (b + 1) * NUM_LANES; n++) begin
      x = signal_at(SIGNAL_X, n);
      a = (x <<< 19) - longint'(r_s[n]) * odd_filter(kind, source, n);
      if (k > 1) a -= longint'(q_s[n]) * even_filter(source, n);
      s_s[k][n] = slot_valid[b] ? int'(step_round(a, 17, SIG_W, sat)) : 0;
      if (slot_valid[b] && sat) saturated_s++;
    end
    s_done[k] = (b + 1) * NUM_LANES;
  endfunction

  function automatic void step_4(int b);
    longint x;
    longint a4;
    logic   sat;
    for (int n = b * NUM_LANES; n < (b + 1) * NUM_LANES; n++) begin
      x = signal_at(SIGNAL_X, n);
      a4 = (x <<< 19) - longint'(r_s[n]) * odd_filter(KIND_D, SIGNAL_S3, n) - longint'(q_s[n]) *
          even_filter(SIGNAL_S3, n) - longint'(c_s[n]) * odd_filter(KIND_E3, SIGNAL_S3, n);
      y_s[n] = slot_valid[b] ? int'(step_round(a4, 19, SAMPLE_W, sat)) : 0;
      y_sat_s[n] = slot_valid[b] && sat;
    end
    y_done = (b + 1) * NUM_LANES;
  endfunction

  // A new slot beat lets each step finish the beat that lies its lag behind.
  function automatic int append_slot(logic valid, lanes_t data, bank_t bank);
    int b;
    b = slots;
    if (b >= SLOTS) $fatal(1, "slot stream overflow");
    slot_valid[b] = valid;
    for (int j = 0; j < NUM_LANES; j++) begin
      x_s[b*NUM_LANES+j] = valid ? int'(data[j]) : 0;
      r_s[b*NUM_LANES+j] = int'(bank[j].r);
      q_s[b*NUM_LANES+j] = int'(bank[j].q);
      c_s[b*NUM_LANES+j] = int'(bank[j].c);
    end
    slots = b + 1;
    if (b >= LAG_1) step_s(1, b - LAG_1);
    if (b >= LAG_2) step_s(2, b - LAG_2);
    if (b >= LAG_3) step_s(3, b - LAG_3);
    if (b >= LAG_4) step_4(b - LAG_4);
    return b;
  endfunction

  function automatic void pad_stream();
    for (int i = 0; i < RESET_PAD_SLOTS; i++) void'(append_slot(1'b0, '0, '0));
  endfunction

  // BANKS
  function automatic skew_t skew_sat(longint value);
    return skew_t'(saturate(value, SKEW_W));
  endfunction

  function automatic lane_coef_t random_lane(bank_profile_e profile, mode_e mode);
    lane_coef_t lane;
    longint rs;
    longint r;
    longint q;
    lane.gain   = gain_t'($urandom);
    lane.offset = offset_t'($urandom);
    case (profile)
      BANK_NEUTRAL: rs = 0;
      BANK_REAL: rs = longint'($urandom_range(65536)) - 32768;
      default: rs = longint'($urandom_range(262142)) - 131071;
    endcase
    r = (mode == MODE_8WAY) ? ((rs + 1) >>> 1) : rs;
    q = saturate((r * r + (longint'(1) <<< 15)) >>> 16, SKEW_W);
    lane.r = skew_t'(r);
    lane.q = skew_t'(q);
    lane.c = skew_sat((r * q * THIRD_MUL + (longint'(1) <<< 31)) >>> 32);
    if (profile == BANK_WIDE) begin
      lane.r = skew_t'($urandom);
      lane.q = skew_t'($urandom);
      lane.c = skew_t'($urandom);
    end
    return lane;
  endfunction

  function automatic bank_t random_bank(bank_profile_e profile, mode_e mode);
    bank_t bank;
    for (int j = 0; j < NUM_LANES; j++) begin
      bank[j] = random_lane(profile, mode);
      // sprinkle neutral lanes so the identity check runs in every profile
      if (($urandom % 8) == 0) begin
        bank[j].r = '0;
        bank[j].q = '0;
        bank[j].c = '0;
      end
    end
    return bank;
  endfunction

  // DATA
  function automatic sample_t next_sample(data_profile_e profile, int n, real freq, real phase);
    real value;
    case (profile)
      DATA_SMALL: return sample_t'(int'($urandom_range(1024)) - 512);
      DATA_NYQUIST: begin
        value = 32767.0 * $cos(3.14159265358979 * freq * real'(n) + phase);
        return sample_t'($rtoi(value));
      end
      DATA_EXTREME: begin
        if (($urandom % 4) == 0) return ($urandom_range(1) == 1) ? 16'sh7fff : 16'sh8000;
        return (n % 2 == 0) ? 16'sh7fff : 16'sh8000;
      end
      default: return sample_t'($urandom);
    endcase
  endfunction

  function automatic lane_mask_t random_mask();
    return (($urandom % 4) == 0) ? lane_mask_t'($urandom) : '0;
  endfunction

  // CHECKER
  function automatic void fail(int t, string what);
    errors++;
    if (errors <= 20) $display("ERROR clock %0d: %s", t, what);
  endfunction

  task automatic check_output(int t);
    int c;
    beat_side_t side_exp;
    logic [4:0] sat_exp;
    int y_exp;
    sample_t y_got;
    int b;
    c = t - LATENCY_CLOCKS;
    if (c < 0 || lost_log[c]) begin
      if (beat_out != '0 || sat_count != '0) fail(t, "output not idle after reset");
      return;
    end
    side_exp = side_log[c];
    if (beat_out.side != side_exp) begin
      fail(t, $sformatf("sideband %h, expected %h from clock %0d", beat_out.side, side_exp, c));
    end
    if (!side_exp.valid) begin
      if (beat_out.data != '0 || sat_count != '0) fail(t, "bubble carries data or a count");
      return;
    end
    b = slot_log[c];
    if (b < 0 || (b + 1) * NUM_LANES > y_done) $fatal(1, "model has no y for clock %0d", c);
    sat_exp = '0;
    for (int j = 0; j < NUM_LANES; j++) begin
      y_exp = y_s[b*NUM_LANES+j];
      y_got = beat_out.data[j];
      if (y_sat_s[b*NUM_LANES+j]) sat_exp++;
      if (int'(y_got) != y_exp) begin
        fail(t, $sformatf("lane %0d y %0d, expected %0d (x %0d r %0d q %0d c %0d)", j, y_got,
                          y_exp, x_s[b*NUM_LANES+j], r_s[b*NUM_LANES+j], q_s[b*NUM_LANES+j],
                          c_s[b*NUM_LANES+j]));
      end
      // with r = q = c = 0 the output is x whatever the neighbours are
      if (r_s[b*NUM_LANES+j] == 0 && q_s[b*NUM_LANES+j] == 0 && c_s[b*NUM_LANES+j] == 0) begin
        identity_samples++;
        if (int'(y_got) != x_s[b*NUM_LANES+j]) fail(t, $sformatf("neutral lane %0d changed x", j));
      end
    end
    if (sat_count != sat_exp) fail(t, $sformatf("sat_count %0d, expected %0d", sat_count, sat_exp));
    checked_beats++;
    checked_samples += longint'(NUM_LANES);
    saturated_y += longint'(sat_exp);
    if (side_exp.mode == MODE_8WAY) checked_8way++;
    if (side_exp.bank_sel) checked_bank_b++;
  endtask

  // STIMULUS
  // a clock without a beat, lost when a reset drops its output
  function automatic void log_idle(int t, logic lost);
    side_log[t] = '0;
    lost_log[t] = lost;
    slot_log[t] = -1;
  endfunction

  mode_e mode = MODE_16WAY;
  logic pair_second = 1'b0;
  int drain_left = 0;
  logic forced_change = 1'b0;
  logic ending = 1'b0;  // final drain
  int reset_left = 0;
  int idle_left = RESET_IDLE_CLOCKS;
  int valid_per_mille = 1000;
  logic garbage_bubbles = 1'b0;
  data_profile_e data_profile = DATA_RANDOM;
  bank_profile_e bank_profile = BANK_REAL;
  logic mixed_stamps = 1'b0;  // bank_sel drawn per beat, banks frozen
  logic active_bank = 1'b0;
  int last_use[2] = '{-1000, -1000};
  int swap_at = 200;
  real freq = 0.95;
  real phase = 0.0;
  int sample_index = 0;

  function automatic void new_segment(int t);
    data_profile = data_profile_e'($urandom_range(3));
    bank_profile = bank_profile_e'($urandom_range(3));
    case ($urandom_range(
        3
    ))
      0: valid_per_mille = 500;
      1: valid_per_mille = 900;
      default: valid_per_mille = 1000;
    endcase
    garbage_bubbles = 1'($urandom_range(1));
    mixed_stamps = ($urandom % 5) == 0;
    freq = 0.85 + 0.149 * real'($urandom_range(1000)) / 1000.0;
    phase = 6.283 * real'($urandom_range(1000)) / 1000.0;
    if (t > 0)
      $display(
          "clock %0d: data %s, banks %s, valid %0d/1000%s",
          t,
          data_profile.name(),
          bank_profile.name(),
          valid_per_mille,
          mixed_stamps ? ", mixed stamps" : ""
      );
  endfunction

  // A bank is rewritten only when no beat stamped with it can still be in flight.
  function automatic void refresh_bank(logic which, int t);
    if (t - last_use[which] <= LATENCY_CLOCKS + 1) return;
    if (which) bank_b = random_bank(bank_profile, mode);
    else bank_a = random_bank(bank_profile, mode);
  endfunction

  task automatic drive(int t);
    beat_t beat;
    logic  slot;
    logic  valid;

    // RESETS
    if (reset_left == 0 && (t == RESET_AT || (t > 2000 && ($urandom % 12000) == 0))) begin
      reset_left = RESET_CLOCKS;
      resets++;
      $display("clock %0d: reset", t);
      for (int c = t - LATENCY_CLOCKS + 1; c < t; c++) if (c >= 0) lost_log[c] = 1'b1;
    end
    if (reset_left > 0) begin
      rst_n = 1'b0;
      reset_left--;
      log_idle(t, 1'b1);
      beat_in = '0;
      if (reset_left == 0) begin
        pad_stream();
        pair_second = 1'b0;
        idle_left   = RESET_IDLE_CLOCKS;
      end
      return;
    end
    rst_n = 1'b1;

    // SLOTLESS CLOCKS AFTER A RESET
    if (idle_left > 0) begin
      idle_left--;
      beat_in = '0;
      log_idle(t, 1'b0);
      return;
    end

    // DRAINS AND MODE CHANGES
    if (drain_left == 0 && (t % MODE_PERIOD == 0 || ($urandom % 5000) == 0)) begin
      drain_left = DRAIN_CLOCKS;
      forced_change = t % MODE_PERIOD == 0;
    end
    if (drain_left > 0) begin
      drain_left--;
      if (drain_left == 0 && !ending && (forced_change || $urandom_range(3) != 0)) begin
        mode = (mode == MODE_16WAY) ? MODE_8WAY : MODE_16WAY;
        pair_second = 1'b0;
        mode_changes++;
        $display("clock %0d: mode %s", t, mode.name());
        // banks follow the mode, as a build for the new mode would
        bank_a = random_bank(bank_profile, mode);
        bank_b = random_bank(bank_profile, mode);
      end
    end

    // SEGMENTS AND SWAPS
    if (($urandom % 700) == 0) new_segment(t);
    if (t >= swap_at) begin
      active_bank = ~active_bank;
      refresh_bank(active_bank, t);
      swaps++;
      swap_at = t + LATENCY_CLOCKS + 2 + int'($urandom_range(300));
    end

    // BEAT
    slot = (mode == MODE_16WAY) ? 1'b1 : pair_second;
    pair_second = (mode == MODE_8WAY) ? ~pair_second : 1'b0;
    valid = slot && drain_left == 0 && !ending && (int'($urandom % 1000) < valid_per_mille);

    beat.side.valid = valid;
    beat.side.slot = slot;
    beat.side.mode = mode;
    beat.side.bank_sel = mixed_stamps ? 1'($urandom_range(1)) : active_bank;
    beat.side.epoch = 8'($urandom);
    beat.side.coef_ok = 1'($urandom_range(1));
    beat.side.guard = 1'($urandom_range(1));
    beat.side.batch_first = 1'($urandom_range(1));
    beat.side.batch_last = 1'($urandom_range(1));
    beat.side.clip = random_mask();
    beat.side.invalid = random_mask();
    beat.side.interf = random_mask();
    for (int j = 0; j < NUM_LANES; j++) begin
      if (valid) begin
        beat.data[j] = next_sample(data_profile, sample_index + j, freq, phase);
      end else begin
        beat.data[j] = garbage_bubbles ? sample_t'($urandom) : '0;
      end
    end
    if (slot) sample_index += NUM_LANES;

    last_use[beat.side.bank_sel] = t;
    beat_in = beat;
    side_log[t] = beat.side;
    lost_log[t] = 1'b0;
    slot_log[t] = slot ? append_slot(valid, beat.data, beat.side.bank_sel ? bank_b : bank_a) : -1;
  endtask

  // MAIN
  initial begin
    int seed;
    int count_16way;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_skewcorr: seed %0d, latency %0d clocks", seed, LATENCY_CLOCKS);
    if (RESET_PAD_SLOTS < LAG_4) $fatal(1, "reset padding shorter than the cascade look-back");

    new_segment(0);
    bank_a = random_bank(BANK_NEUTRAL, mode);
    bank_b = random_bank(BANK_NEUTRAL, mode);
    data_profile = DATA_RANDOM;
    valid_per_mille = 1000;

    for (int t = 0; t < CLOCKS; t++) begin
      @(negedge clk);
      check_output(t);
      if (t < 4) begin
        rst_n = 1'b0;
        log_idle(t, 1'b1);
      end else if (t >= CLOCKS - DRAIN_CLOCKS) begin
        ending = 1'b1;
        drive(t);
      end else begin
        if (t == 4) rst_n = 1'b1;
        drive(t);
      end
    end

    count_16way = int'(checked_beats - checked_8way);
    $display("checked %0d beats (%0d 16-way, %0d 8-way, %0d on bank B), %0d samples",
             checked_beats, count_16way, checked_8way, checked_bank_b, checked_samples);
    $display("saturated y %0d, s1 to s3 %0d, filter outputs %0d, neutral samples %0d", saturated_y,
             saturated_s, saturated_f, identity_samples);
    $display("swaps %0d, mode changes %0d, resets %0d", swaps, mode_changes, resets);

    if (checked_8way < 1000 || count_16way < 1000) begin
      errors++;
      $display("ERROR: too few beats in one mode");
    end
    if (checked_bank_b < 1000 || checked_beats - checked_bank_b < 1000) begin
      errors++;
      $display("ERROR: too few beats on one bank");
    end
    if (saturated_y == 0 || saturated_s == 0 || saturated_f == 0 || identity_samples == 0) begin
      errors++;
      $display("ERROR: a saturation or the identity case was never reached");
    end
    if (swaps < 10 || mode_changes < 2 || resets < 1) begin
      errors++;
      $display("ERROR: too few swaps, mode changes or resets");
    end

    if (errors == 0) $display("PASS tb_skewcorr");
    else $display("FAIL tb_skewcorr: %0d errors", errors);
    $finish;
  end

endmodule
