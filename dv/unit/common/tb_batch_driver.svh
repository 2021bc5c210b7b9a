// Batch stimulus of the estimator testbenches, included inside the testbench module. The module
// declares beat_in, SUMS_LATENCY, window_accum (the accum_o of its tic_batch_window) and
// WINDOW_DELAY (clocks from beat_in to that window), and provides clock_beat(beat, accumulate)
// and reset_core(), which model and check one clock and one reset of its own unit.

  localparam int HALF_LANES = NUM_LANES / 2;
  localparam sample_t FULL_LOW = sample_t'(-32768);
  localparam sample_t FULL_HIGH = sample_t'(32767);

  typedef enum int {
    DATA_RANDOM,
    DATA_SMALL,
    DATA_EXTREME
  } data_kind_e;

  // STIMULUS STATE
  mode_e mode = MODE_16WAY;
  data_kind_e data_kind = DATA_RANDOM;
  int batch_depth = 0;
  int stuck_channel = -1;
  int toggle_channel = -1;
  bit toggle_phase = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int sums_checked = 0;
  int sums_expected = 0;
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
    beat.side.batch_stop = 1'b0;
    beat.side.invalid = adc_invalid ? '1 : '0;
    beat.data = valid ? draw_lanes(adc_invalid) : '0;
    return beat;
  endfunction

  // Every sum set that falls due is counted, and sums_valid must pulse exactly then.
  function automatic void check_sums_pulse(bit due, bit sums_valid_now);
    if (due) begin
      sums_checked++;
      if (!sums_valid_now) begin
        errors++;
        $display("ERROR: cycle %0d sums_valid missing", cycle);
      end
    end else if (sums_valid_now) begin
      errors++;
      $display("ERROR: cycle %0d unexpected sums_valid", cycle);
    end
  endfunction

  // WINDOW CHECK
  // Every beat's window is compared with the plan, except from a batch left without its stop
  // marker to the next guard or bubble, where the window may still be open. The plan of a beat
  // waits WINDOW_DELAY clocks for the window to see it, and a reset drops the plans in flight.
  typedef struct {
    bit checked;
    bit stop;
    bit accumulate;
  } window_plan_t;

  bit window_known = 1'b1;
  int stops_checked = 0;
  window_plan_t window_plans[$];

  task automatic check_window(beat_t beat, bit accumulate);
    window_plan_t plan;
    #1;
    if (beat.side.guard || beat.side.batch_stop || (beat.side.slot && !beat.side.valid)) begin
      window_known = 1'b1;
    end
    plan.checked = window_known;
    plan.stop = beat.side.batch_stop;
    plan.accumulate = accumulate;
    window_plans.push_back(plan);
    if (window_plans.size() <= WINDOW_DELAY) return;
    plan = window_plans.pop_front();
    if (!plan.checked) return;
    if (plan.stop) stops_checked++;
    if (window_accum !== plan.accumulate) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR: cycle %0d window accum %b, want %b", cycle, window_accum,
                 plan.accumulate);
      end
    end
  endtask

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
    bit marked;  // the framer marks the stop on the next clock
  } step_t;

  step_t plan[$];
  bit stop_due = 1'b0;  // the next clock carries the stop of an abandoned batch

  function automatic void add(step_kind_e kind, int count = 0, int stop_after = -1,
                              bit marked = 1'b1);
    step_t step;
    step.kind = kind;
    step.count = count;
    step.stop_after = stop_after;
    step.marked = marked;
    plan.push_back(step);
  endfunction

  function automatic void add_mode(mode_e next);
    add(STEP_BUBBLES, $urandom_range(20, 2));
    add(STEP_MODE, int'(next));
    add(STEP_BUBBLES, $urandom_range(6, 1));
  endfunction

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
        window_known = 1'b1;
        window_plans.delete();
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
        beat.side.batch_stop = stop_due;
        beat.data = lanes_t'({$urandom, $urandom});
        stop_due = 1'b0;
        clock_beat(beat, 1'b0);
        check_window(beat, 1'b0);
      end else begin
        beat = make_beat(valid, guard, first, last);
        beat.side.batch_stop = stop_due;
        if (stop_due) accumulate = 1'b0;
        stop_due = 1'b0;
        clock_beat(beat, accumulate);
        check_window(beat, accumulate);
      end
    end
    if (step.kind == STEP_BATCH && step.stop_after >= 0) begin
      stop_due = step.marked;
      window_known = step.marked;
    end
  endtask

  // SCENARIO
  task automatic run_plan();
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

    // An abandoned batch without its stop marker, and twice the largest depth of full-scale
    // beats after it
    add(STEP_DATA, DATA_EXTREME);
    add(STEP_BATCH, 12, 10, 1'b0);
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
  endtask

  // Closes the run. The unit adds its own coverage condition in missed.
  function automatic void finish_run(bit missed);
    if (sums_checked != sums_expected || sums_checked < 12 || full_scale_batches != 3 ||
        stops_checked < 3 || missed) begin
      errors++;
      $display("ERROR: stimulus did not reach every case");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
  endfunction
