// Unit testbench of tic_gain_est against a model that walks each channel's own sample sequence.
module tb_gain_est;

  import tic_pkg::*;

  localparam int POWER_W = 49;
  localparam int SUMS_LATENCY = 6;
  localparam int IMPULSE_LATENCY = 3;
  localparam int HALF_LANES = NUM_LANES / 2;
  localparam sample_t FULL_LOW = sample_t'(-32768);
  localparam sample_t FULL_HIGH = sample_t'(32767);

  typedef logic [POWER_W-1:0] power_t;
  typedef power_t [NUM_CHANNELS-1:0] powers_t;

  typedef enum int {
    DATA_RANDOM,
    DATA_SMALL,
    DATA_EXTREME
  } data_kind_e;

  typedef struct {
    longint due;
    lane_mask_t mask;
  } impulse_event_t;

  typedef struct {
    longint due;
    powers_t highpass;
    powers_t broadband;
    int depth_log2;
    int stuck;  // -1 when no channel is held at full scale
    int toggle;
  } sums_event_t;

  logic clk;
  logic rst_n = 1'b0;
  beat_t beat_in = '0;
  logic [SAMPLE_W-1:0] thresh = '0;
  lane_mask_t impulse;
  logic sums_valid;
  powers_t highpass_sum;
  powers_t broadband_sum;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tic_gain_est dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .beat_i          (beat_in),
      .impulse_thresh_i(thresh),
      .impulse_o       (impulse),
      .sums_valid_o    (sums_valid),
      .highpass_sum_o  (highpass_sum),
      .broadband_sum_o (broadband_sum)
  );

  // MODEL
  // Sums of (x - x_prev)^2 are kept whole and quartered only when read.
  sample_t last_sample[NUM_CHANNELS];
  bit known[NUM_CHANNELS];
  longint diff_acc[NUM_CHANNELS];
  longint power_acc[NUM_CHANNELS];
  powers_t held_highpass = '0;
  powers_t held_broadband = '0;

  function automatic void model_forget();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) known[channel] = 1'b0;
  endfunction

  function automatic bit model_sample(int channel, sample_t x, bit accumulate,
                                      logic [SAMPLE_W-1:0] threshold);
    longint diff;
    bit flagged;
    diff = longint'(x) - longint'(last_sample[channel]);
    flagged = known[channel] && (diff > 2 * longint'(threshold) || -diff > 2 * longint'(threshold));
    if (accumulate) begin
      diff_acc[channel] += diff * diff;
      power_acc[channel] += longint'(x) * longint'(x);
    end
    last_sample[channel] = x;
    known[channel] = 1'b1;
    return flagged;
  endfunction

  // STIMULUS STATE
  mode_e mode = MODE_16WAY;
  data_kind_e data_kind = DATA_RANDOM;
  int batch_depth = 0;
  int stuck_channel = -1;
  int toggle_channel = -1;
  bit toggle_phase = 1'b0;
  longint cycle = 0;
  impulse_event_t impulse_events[$];
  sums_event_t sums_events[$];
  int errors = 0;
  int sums_checked = 0;
  int sums_expected = 0;
  int impulses_seen = 0;
  int beats_8way = 0;
  int beats_16way = 0;
  int full_scale_batches = 0;

  function automatic sample_t draw_sample();
    case (data_kind)
      DATA_SMALL: begin
        if ($urandom_range(200) == 0) return sample_t'($urandom);
        return sample_t'($signed($urandom_range(128)) - 64);
      end
      DATA_EXTREME: return $urandom_range(1) != 0 ? FULL_HIGH : FULL_LOW;
      default: return sample_t'($urandom);
    endcase
  endfunction

  function automatic lanes_t draw_lanes(bit adc_invalid);
    lanes_t lanes;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lanes[lane] = adc_invalid ? '0 : draw_sample();
      if (stuck_channel >= 0 && lane_channel(mode, lane) == LANE_IDX_W'(stuck_channel)) begin
        lanes[lane] = FULL_LOW;
      end
    end
    // the toggling channel alternates between the extremes along its own sequence
    if (toggle_channel >= 0) begin
      if (mode == MODE_8WAY) begin
        lanes[toggle_channel/2] = toggle_phase ? FULL_HIGH : FULL_LOW;
        lanes[toggle_channel/2+HALF_LANES] = toggle_phase ? FULL_LOW : FULL_HIGH;
      end else begin
        lanes[toggle_channel] = toggle_phase ? FULL_HIGH : FULL_LOW;
        toggle_phase = !toggle_phase;
      end
    end
    return lanes;
  endfunction

  // CHECKER
  task automatic check_outputs();
    lane_mask_t want_impulse;
    want_impulse = '0;
    if (impulse_events.size() > 0 && impulse_events[0].due == cycle) begin
      want_impulse = impulse_events.pop_front().mask;
    end
    if (impulse !== want_impulse) begin
      errors++;
      if (errors <= 10)
        $display("ERROR: cycle %0d impulse %h, want %h", cycle, impulse, want_impulse);
    end
    if (sums_events.size() > 0 && sums_events[0].due == cycle) begin
      sums_event_t want;
      want = sums_events.pop_front();
      held_highpass = want.highpass;
      held_broadband = want.broadband;
      sums_checked++;
      if (!sums_valid) begin
        errors++;
        $display("ERROR: cycle %0d sums_valid missing", cycle);
      end
      if (want.stuck >= 0) check_full_scale(want);
    end else if (sums_valid) begin
      errors++;
      $display("ERROR: cycle %0d unexpected sums_valid", cycle);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (highpass_sum[channel] !== held_highpass[channel] ||
          broadband_sum[channel] !== held_broadband[channel]) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: cycle %0d channel %0d highpass %0d broadband %0d", cycle, channel,
                   highpass_sum[channel], broadband_sum[channel]);
          $display("  want highpass %0d broadband %0d", held_highpass[channel],
                   held_broadband[channel]);
        end
      end
    end
  endtask

  // One clock with the given beat present, modelled and queued for checking.
  task automatic clock_beat(beat_t beat, bit accumulate);
    impulse_event_t impulse_event;
    sums_event_t sums_event;
    int channel;
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();

    beat_in = beat;
    if ($urandom_range(7) == 0) begin
      case ($urandom_range(
          5
      ))
        0: thresh = '0;
        1: thresh = '1;
        2: thresh = SAMPLE_W'($urandom);
        default: thresh = SAMPLE_W'($urandom_range(2000, 100));
      endcase
    end
    impulse_event.due  = cycle + longint'(IMPULSE_LATENCY);
    impulse_event.mask = '0;
    if (beat.side.valid) begin
      if (beat.side.batch_first) begin
        for (int index = 0; index < NUM_CHANNELS; index++) begin
          diff_acc[index]  = 0;
          power_acc[index] = 0;
        end
      end
      // stream order: lane j before lane j + 8 in 8-way mode
      for (int order = 0; order < NUM_LANES; order++) begin
        int lane;
        lane = (mode == MODE_8WAY) ? ((order % 2 == 0) ? order / 2 : order / 2 + HALF_LANES) :
            order;
        channel = int'(lane_channel(mode, lane));
        impulse_event.mask[lane] = model_sample(channel, beat.data[lane], accumulate, thresh);
      end
      if (mode == MODE_8WAY) beats_8way++;
      else beats_16way++;
    end else if (beat.side.slot) begin
      model_forget();
    end
    impulses_seen += $countones(impulse_event.mask);
    impulse_events.push_back(impulse_event);
    if (beat.side.batch_last) begin
      sums_event.due = cycle + longint'(SUMS_LATENCY);
      sums_event.depth_log2 = batch_depth;
      sums_event.stuck = stuck_channel;
      sums_event.toggle = toggle_channel;
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        sums_event.highpass[index]  = power_t'(diff_acc[index] >>> 2);
        sums_event.broadband[index] = power_t'(power_acc[index]);
      end
      sums_events.push_back(sums_event);
      sums_expected++;
    end
  endtask

  function automatic beat_t make_beat(bit valid, bit guard, bit first, bit last);
    beat_t beat;
    bit adc_invalid;
    beat.side = beat_side_t'({$urandom, $urandom, $urandom});
    adc_invalid = valid && $urandom_range(40) == 0;
    beat.side.valid = valid;
    beat.side.slot = 1'b1;
    beat.side.mode = mode;
    beat.side.guard = guard;
    beat.side.batch_first = first;
    beat.side.batch_last = last;
    beat.side.invalid = adc_invalid ? '1 : '0;
    beat.data = valid ? draw_lanes(adc_invalid) : '0;
    return beat;
  endfunction

  // PLAN
  // The scenario is a list of steps run by one loop, which keeps the timed code in one place.
  typedef enum int {
    STEP_BUBBLES,
    STEP_FREE,
    STEP_BATCH,
    STEP_MODE,
    STEP_DATA,
    STEP_FULL_SCALE,
    STEP_RESET
  } step_kind_e;

  typedef struct {
    step_kind_e kind;
    int count;
    int stop_after;
  } step_t;

  step_t plan[$];

  function automatic void add(step_kind_e kind, int count = 0, int stop_after = -1);
    step_t step;
    step.kind = kind;
    step.count = count;
    step.stop_after = stop_after;
    plan.push_back(step);
  endfunction

  function automatic void add_mode(mode_e next);
    add(STEP_BUBBLES, $urandom_range(20, 2));
    add(STEP_MODE, int'(next));
    add(STEP_BUBBLES, $urandom_range(6, 1));
  endfunction

  task automatic reset_core();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (sums_valid || impulse != '0 || highpass_sum != '0 || broadband_sum != '0) begin
      errors++;
      $display("ERROR: outputs not cleared by reset");
    end
    impulse_events.delete();
    sums_events.delete();
    held_highpass  = '0;
    held_broadband = '0;
    model_forget();
    beat_in = make_beat(1'b1, 1'b0, 1'b1, 1'b1);
    repeat (2) @(posedge clk);
    beat_in = '0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_step(step_t step);
    int slots;
    int guard_beats;
    int accum_beats;
    int clocks;
    bit valid;
    bit guard;
    bit first;
    bit last;
    bit accumulate;
    beat_t beat;

    guard_beats = (mode == MODE_8WAY) ? GUARD_CLOCKS / 2 : GUARD_CLOCKS;
    accum_beats = 0;
    case (step.kind)
      STEP_BUBBLES, STEP_FREE: slots = step.count;
      STEP_BATCH: begin
        accum_beats = (mode == MODE_8WAY) ? (1 << (step.count - 1)) : (1 << step.count);
        slots = guard_beats + accum_beats;
        if (step.stop_after >= 0) slots = guard_beats + step.stop_after;
        batch_depth = step.count;
      end
      STEP_MODE: begin
        mode  = mode_e'(step.count);
        slots = 0;
      end
      STEP_DATA: begin
        data_kind = data_kind_e'(step.count);
        slots = 0;
      end
      STEP_FULL_SCALE: begin
        stuck_channel = step.count;
        toggle_channel = (step.count < 0) ? -1 :
            (mode == MODE_8WAY) ? (step.count + 4) % NUM_CHANNELS : (step.count + 1) % NUM_CHANNELS;
        slots = 0;
      end
      default: begin
        reset_core();
        slots = 0;
      end
    endcase

    // In 8-way mode every beat slot follows a clock without a slot.
    clocks = (mode == MODE_8WAY) ? 2 : 1;
    for (int index = 0; index < slots * clocks; index++) begin
      int slot_index;
      slot_index = index / clocks;
      valid = step.kind != STEP_BUBBLES;
      guard = step.kind == STEP_BATCH && slot_index < guard_beats;
      first = step.kind == STEP_BATCH && slot_index == guard_beats;
      last = step.kind == STEP_BATCH && slot_index == guard_beats + accum_beats - 1;
      accumulate = step.kind == STEP_BATCH && slot_index >= guard_beats;
      if (index % clocks != clocks - 1) begin
        beat = '0;
        beat.side.mode = mode;
        beat.data = lanes_t'({$urandom, $urandom});
        clock_beat(beat, 1'b0);
      end else begin
        clock_beat(make_beat(valid, guard, first, last), accumulate);
      end
    end
  endtask

  // CHECKS ON FULL-SCALE CHANNELS
  // The stuck channel holds 2^30 per sample and the toggling one 65535^2 / 4.
  task automatic check_full_scale(sums_event_t event_sums);
    if (highpass_sum[event_sums.stuck] != '0 ||
        broadband_sum[event_sums.stuck] != power_t'(1) << (event_sums.depth_log2 + 30)) begin
      errors++;
      $display("ERROR: stuck channel %0d sums %0d %0d", event_sums.stuck,
               highpass_sum[event_sums.stuck], broadband_sum[event_sums.stuck]);
    end
    if (highpass_sum[event_sums.toggle] !=
        power_t'((longint'(65535) * 65535) << (event_sums.depth_log2 - 2))) begin
      errors++;
      $display("ERROR: toggling channel %0d highpass %0d", event_sums.toggle,
               highpass_sum[event_sums.toggle]);
    end
    full_scale_batches++;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      last_sample[channel] = '0;
      known[channel] = 1'b0;
      diff_acc[channel] = 0;
      power_acc[channel] = 0;
    end

    // 16-way batches with free beats, an abort and changing data
    add(STEP_RESET);
    add(STEP_BUBBLES, 3);
    add(STEP_FREE, 50);
    add(STEP_BATCH, 12);
    add(STEP_DATA, DATA_SMALL);
    add(STEP_BATCH, 12, 1000);
    add(STEP_FREE, 20);
    add(STEP_BATCH, 12);
    add(STEP_DATA, DATA_RANDOM);
    add(STEP_BATCH, 13);

    // 8-way batches
    add_mode(MODE_8WAY);
    add(STEP_BATCH, 12);
    add(STEP_DATA, DATA_SMALL);
    add(STEP_BATCH, 12);
    add(STEP_BATCH, 13, 700);
    add(STEP_DATA, DATA_EXTREME);
    add(STEP_BATCH, 12);
    add(STEP_DATA, DATA_RANDOM);

    // Largest depth with one channel stuck at full scale and one toggling between extremes
    add(STEP_FULL_SCALE, 2 * $urandom_range(HALF_LANES - 1));
    add(STEP_BATCH, DEPTH_LOG2_MAX);
    add_mode(MODE_16WAY);
    add(STEP_FULL_SCALE, $urandom_range(NUM_CHANNELS - 1));
    add(STEP_BATCH, DEPTH_LOG2_MAX);
    add(STEP_BATCH, 12);

    // An abandoned batch with twice the largest depth of full-scale beats after it
    add(STEP_DATA, DATA_EXTREME);
    add(STEP_BATCH, 12, 10);
    add(STEP_FREE, (2 << DEPTH_LOG2_MAX) + 100);
    add(STEP_FULL_SCALE, -1);
    add(STEP_DATA, DATA_RANDOM);
    add(STEP_BATCH, 12);

    // Reset in the middle of a batch
    add(STEP_BATCH, 12, 2000);
    add(STEP_RESET);
    add(STEP_BATCH, 12);
    add_mode(MODE_8WAY);
    add(STEP_BATCH, 12);
    add(STEP_BUBBLES, SUMS_LATENCY + 2);

    beat_in = make_beat(1'b1, 1'b0, 1'b1, 1'b1);
    foreach (plan[index]) run_step(plan[index]);

    $display("checked %0d sum sets, %0d impulses, %0d 16-way and %0d 8-way beats", sums_checked,
             impulses_seen, beats_16way, beats_8way);
    if (sums_checked != sums_expected || sums_checked < 12 || full_scale_batches != 3 ||
        impulses_seen == 0) begin
      errors++;
      $display("ERROR: stimulus did not reach every case");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
