// Unit testbench of tic_skew_est against a clock-by-clock model of the estimator rules.
module tb_skew_est;

  import tic_pkg::*;

  localparam int SUM_W = 48;
  localparam int COUNT_W = DEPTH_LOG2_MAX + LANE_IDX_W + 1;
  localparam int SLIP_COUNT_W = DEPTH_LOG2_MAX + 1;
  localparam int DIV_W = 49;
  localparam int DIV_TAG_W = LANE_IDX_W + 2;
  localparam int WINDOW_SHIFT = 1;
  localparam int SLIP_RUN_LIMIT = 2;
  localparam logic [1:0] DIV_KIND = 2'd1;
  localparam real PHASE_SPAN = 65536.0;
  localparam int MAX_ERRORS = 20;

  // clocks from the input clock of batch_last to the outputs
  localparam int SLIP_LATENCY = 3;
  localparam int RESULT_LATENCY_BASE = 7;  // plus C
  localparam int REQUEST_LATENCY_BASE = 9;  // plus C for the first, plus one per request
  localparam int REF_LATENCY_BASE = 6;  // plus C, first vector that sees the new reference
  localparam int WORST_CASE_CLOCKS = 2 * NUM_CHANNELS + REQUEST_LATENCY_BASE - 1;

  typedef longint sums_t[NUM_CHANNELS];
  typedef real skews_t[NUM_CHANNELS];

  typedef struct {
    int     cycle;
    sums_t  sums;
    longint total;
    longint accepted;
    longint skipped;
    longint slips;
    bit     ok;
  } result_exp_t;

  typedef struct {
    int     cycle;
    longint num;
    longint den;
    int     chan;
    bit     clean;      // batch free of injected disturbances
    real    skew;       // injected skew, mean over the active channels removed
    real    tolerance;
  } request_exp_t;

  typedef struct {
    int     eff;    // first vector index that sees the event
    bit     clear;
    phase_t value;
  } ref_event_t;

  // DUT
  logic clk;
  logic rst_n;
  phase_vec_t phase_vec;
  logic accum;
  logic batch_last;
  logic abort;
  phase_t nominal_min;
  phase_t nominal_max;
  logic ref_clear;
  logic slip;
  logic result_valid;
  logic result_ok;
  logic [NUM_CHANNELS-1:0][SUM_W-1:0] result_sum;
  logic [SUM_W-1:0] result_total;
  logic [COUNT_W-1:0] result_accepted;
  logic [COUNT_W-1:0] result_skipped;
  logic [SLIP_COUNT_W-1:0] result_slips;
  phase_t ref_interval;
  logic div_req_next;
  logic div_req_valid;
  logic signed [DIV_W-1:0] div_num;
  logic [DIV_W-1:0] div_den;
  logic [DIV_TAG_W-1:0] div_tag;

  tic_skew_est #(
      .WINDOW_SHIFT  (WINDOW_SHIFT),
      .SLIP_RUN_LIMIT(SLIP_RUN_LIMIT),
      .DIV_KIND      (DIV_KIND)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phase_i          (phase_vec),
      .accum_i          (accum),
      .batch_last_i     (batch_last),
      .abort_i          (abort),
      .nominal_min_i    (nominal_min),
      .nominal_max_i    (nominal_max),
      .ref_clear_i      (ref_clear),
      .slip_o           (slip),
      .result_valid_o   (result_valid),
      .result_ok_o      (result_ok),
      .result_sum_o     (result_sum),
      .div_req_next_o   (div_req_next),
      .div_req_valid_o  (div_req_valid),
      .div_num_o        (div_num),
      .div_den_o        (div_den),
      .div_tag_o        (div_tag)
  );

  // The total, the counts and the reference have no port, so they are read inside the unit.
  assign result_total = SUM_W'(dut.u_seq.total_q);
  assign result_accepted = dut.bank_accepted_q;
  assign result_skipped = dut.bank_skipped_q;
  assign result_slips = dut.bank_slips_q;
  assign ref_interval = dut.ref_q;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // OSCILLATOR
  real interval;  // phase LSB per 16-way sample
  real base_phase;  // phase at channel 0 time of the present clock
  real jitter;  // half width of the triangular jitter, LSB
  real jump;  // accumulated oscillator slips
  skews_t skew;  // 16-way sample periods, positive is late
  mode_e mode;
  bit first_pending;

  function automatic real wrap_phase(real value);
    return value - PHASE_SPAN * $floor(value / PHASE_SPAN);
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic phase_t sample_phase(int chan);
    real value;
    value = base_phase + interval * (real'(chan) + skew[chan]) + jump +
        jitter * (uniform() + uniform() - 1.0);
    return phase_t'(longint'($floor(wrap_phase(value))));
  endfunction

  // MODEL STATE
  sums_t m_sum;
  longint m_accepted;
  longint m_skipped;
  longint m_slips;
  bit m_disturbed;
  bit m_prev_valid;
  phase_t m_prev_last;
  mode_e m_prev_mode;
  int m_run;
  phase_t m_ref;
  ref_event_t ref_events[$];
  bit exp_slip[int];
  phase_t exp_ref[int];
  result_exp_t results[$];
  request_exp_t requests[$];

  // COVERAGE
  int cov_wrap_inside;  // wrap between two active channels of one clock
  int cov_wrap_across;  // wrap between a clock's last and the next clock's first
  int cov_skipped;
  int cov_slips;
  int cov_aborts;
  int cov_drops;
  int cov_updates;
  int cov_incomplete;  // batches with skipped clocks, which keep the reference
  int cov_batches_8way;
  int cov_not_ok;
  int cov_unchecked;
  int cov_accuracy;
  int cov_announce;
  int cov_edges;  // differences exactly on a window edge
  real worst_error;

  function automatic void model_reset();
    foreach (m_sum[chan]) m_sum[chan] = 0;
    m_accepted = 0;
    m_skipped = 0;
    m_slips = 0;
    m_disturbed = 0;
    m_prev_valid = 0;
    m_prev_last = '0;
    m_prev_mode = MODE_16WAY;
    m_run = 0;
    m_ref = '0;
    ref_events.delete();
    exp_slip.delete();
    exp_ref.delete();
    results.delete();
    requests.delete();
  endfunction

  function automatic int active_count(mode_e batch_mode);
    return (batch_mode == MODE_8WAY) ? NUM_CHANNELS / 2 : NUM_CHANNELS;
  endfunction

  function automatic int active_chan(mode_e batch_mode, int index);
    return (batch_mode == MODE_8WAY) ? 2 * index : index;
  endfunction

  function automatic void clear_batch();
    foreach (m_sum[chan]) m_sum[chan] = 0;
    m_accepted = 0;
    m_skipped = 0;
    m_slips = 0;
    m_disturbed = 0;
  endfunction

  // Position errors follow the rules directly: P_k C - k S per active
  // channel, mean removed, doubled, over 2S (16-way) or S (8-way).
  function automatic void model_result(int t, mode_e batch_mode);
    result_exp_t result;
    int count;
    longint total;
    longint position;
    longint error[NUM_CHANNELS];
    longint error_sum;
    real skew_mean;
    real noise;

    count = active_count(batch_mode);
    total = 0;
    foreach (m_sum[chan]) total += m_sum[chan];
    result.cycle = t + RESULT_LATENCY_BASE + count;
    result.sums = m_sum;
    result.total = total;
    result.accepted = m_accepted;
    result.skipped = m_skipped;
    result.slips = m_slips;
    result.ok = (m_slips == 0) && (m_accepted != 0);
    results.push_back(result);
    if (!result.ok) cov_not_ok++;
    if (batch_mode == MODE_8WAY) cov_batches_8way++;
    if (!result.ok) return;

    position  = 0;
    error_sum = 0;
    skew_mean = 0.0;
    for (int index = 0; index < count; index++) begin
      position += m_sum[active_chan(batch_mode, index)];
      error[index] = position * count - longint'(index) * total;
      error_sum += error[index];
      skew_mean += skew[active_chan(batch_mode, index)] / real'(count);
    end
    if ((2 * error_sum) % longint'(count) != 0) fail("model: mean not exact");
    noise = 2.0 * (jitter * jitter / 6.0 + 1.0 / 12.0) / (real'(m_accepted) / real'(count));
    for (int index = 0; index < count; index++) begin
      request_exp_t request;
      request.cycle = t + REQUEST_LATENCY_BASE + count + index;
      request.num = 2 * error[index] - (2 * error_sum) / longint'(count);
      request.den = (batch_mode == MODE_8WAY) ? total : 2 * total;
      request.chan = active_chan(batch_mode, index);
      request.clean = !m_disturbed;
      request.skew = skew[request.chan] - skew_mean;
      request.tolerance = 6.0 * $sqrt(noise) / interval + 1.0e-6;
      requests.push_back(request);
    end

    // mean interval in 16-way units, kept only from a batch with nothing skipped, whose count
    // is a power of two
    if (m_skipped == 0 && (m_accepted & (m_accepted - 1)) == 0) begin
      longint mean;
      mean = total / (m_accepted * ((batch_mode == MODE_8WAY) ? 2 : 1));
      if (mean >= 65536) fail("model: mean interval out of range");
      if (mean != 0) begin
        ref_events.push_back('{t + REF_LATENCY_BASE + count, 1'b0, phase_t'(mean)});
        cov_updates++;
      end
    end else begin
      cov_incomplete++;
    end
  endfunction

  function automatic void model_clock(int t, phase_vec_t vec, bit accum_now, bit last_now,
                                      bit abort_now, bit clear_now, phase_t nom_min,
                                      phase_t nom_max);
    bit clear_seen;
    bit update_seen;
    phase_t update_value;
    int count;
    int scale;
    bit skip;
    bit check;
    longint lo;
    longint hi;
    bit out_of_window;
    phase_t pred;
    phase_t diff[NUM_CHANNELS];
    bit slip_now;

    // reference seen by this vector
    clear_seen   = clear_now;
    update_seen  = 0;
    update_value = '0;
    for (int index = ref_events.size() - 1; index >= 0; index--) begin
      if (ref_events[index].eff == t) begin
        if (ref_events[index].clear) clear_seen = 1;
        else begin
          update_seen  = 1;
          update_value = ref_events[index].value;
        end
        ref_events.delete(index);
      end else if (ref_events[index].eff < t) begin
        fail("model: stale reference event");
      end
    end
    if (clear_seen) m_ref = '0;
    else if (update_seen) m_ref = update_value;
    exp_ref[t+1] = m_ref;
    if (vec.mode != m_prev_mode) begin
      ref_events.push_back('{t + 1, 1'b1, '0});
      m_run = 0;
    end

    // differences
    count = active_count(vec.mode);
    scale = (vec.mode == MODE_8WAY) ? 2 : 1;
    skip  = !vec.valid || !m_prev_valid || vec.first || vec.mode != m_prev_mode;
    if (m_ref != 0) begin
      longint reference;
      reference = longint'(m_ref) * scale;
      lo = reference - (reference >> WINDOW_SHIFT);
      hi = reference + (reference >> WINDOW_SHIFT);
      check = 1;
    end else begin
      lo = longint'(nom_min) * scale;
      hi = longint'(nom_max) * scale;
      check = nom_max != 0;
    end
    out_of_window = 0;
    pred = m_prev_last;
    for (int index = 0; index < count; index++) begin
      int chan;
      chan = active_chan(vec.mode, index);
      diff[chan] = vec.phase[chan] - pred;
      if (longint'(diff[chan]) < lo || longint'(diff[chan]) > hi) out_of_window = 1;
      if (check && !skip && accum_now && (longint'(diff[chan]) == lo || longint'(diff[chan]) == hi)) begin
        cov_edges++;
      end
      if (vec.valid && !skip && accum_now) begin
        if (index > 0 && vec.phase[chan] < pred) cov_wrap_inside++;
        if (index == 0 && vec.phase[chan] < pred) cov_wrap_across++;
      end
      pred = vec.phase[chan];
    end
    m_prev_valid = vec.valid;
    m_prev_last = pred;
    m_prev_mode = vec.mode;

    // outcome of the clock
    slip_now = accum_now && !skip && check && out_of_window;
    if (slip_now) exp_slip[t+SLIP_LATENCY] = 1;
    if (accum_now && skip) begin
      m_skipped += longint'(count);
      cov_skipped++;
    end
    if (slip_now) begin
      m_slips++;
      cov_slips++;
    end
    if (accum_now && !skip && !slip_now) begin
      for (int index = 0; index < count; index++) begin
        int chan;
        chan = active_chan(vec.mode, index);
        m_sum[chan] += longint'(diff[chan]);
      end
      m_accepted += longint'(count);
    end

    // batch close and slip run
    if (abort_now || last_now) begin
      if (m_slips != 0) begin
        if (m_run == SLIP_RUN_LIMIT - 1) begin
          ref_events.push_back('{t + 3, 1'b1, '0});
          m_run = 0;
          cov_drops++;
        end else begin
          m_run++;
        end
      end else begin
        m_run = 0;
      end
      if (abort_now) cov_aborts++;
      else model_result(t, vec.mode);
      clear_batch();
    end
  endfunction

  // LAST OUTPUTS, read by the directed cases
  longint seen_sum[NUM_CHANNELS];
  longint seen_accepted;
  longint seen_skipped;
  longint seen_slips;
  bit seen_ok;
  int seen_results;
  longint seen_num[NUM_CHANNELS];
  longint seen_den[NUM_CHANNELS];
  int seen_requests;
  int seen_slip_clocks;

  // CHECKER
  always @(negedge clk) begin
    if (rst_n) begin
      bit want_slip;
      want_slip = exp_slip.exists(cycle);
      if (slip !== want_slip) fail($sformatf("slip_o %0b, expected %0b", slip, want_slip));
      if (slip === 1'b1) seen_slip_clocks++;
      if (exp_ref.exists(cycle) && ref_interval !== exp_ref[cycle]) begin
        fail($sformatf("reference %0d, expected %0d", ref_interval, exp_ref[cycle]));
      end
      exp_slip.delete(cycle);
      exp_ref.delete(cycle);

      if (results.size() != 0 && results[0].cycle < cycle) begin
        fail("result_valid_o missing");
        void'(results.pop_front());
      end
      if (result_valid) begin
        if (results.size() == 0 || results[0].cycle != cycle) begin
          fail("result_valid_o unexpected");
        end else begin
          result_exp_t result;
          result = results.pop_front();
          foreach (seen_sum[chan]) seen_sum[chan] = longint'(result_sum[chan]);
          seen_accepted = longint'(result_accepted);
          seen_skipped = longint'(result_skipped);
          seen_slips = longint'(result_slips);
          seen_ok = result_ok;
          seen_results++;
          for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
            if (result_sum[chan] !== SUM_W'(result.sums[chan])) begin
              fail($sformatf(
                   "sum %0d is %0d, expected %0d", chan, result_sum[chan], result.sums[chan]));
            end
          end
          if (result_total !== SUM_W'(result.total)) fail("result total");
          if (result_accepted !== COUNT_W'(result.accepted)) fail("result accepted count");
          if (result_skipped !== COUNT_W'(result.skipped)) fail("result skipped count");
          if (result_slips !== SLIP_COUNT_W'(result.slips)) fail("result slip count");
          if (result_ok !== result.ok) fail("result_ok_o");
        end
      end

      if (requests.size() != 0 && requests[0].cycle < cycle) begin
        fail("division request missing");
        void'(requests.pop_front());
      end
      if (div_req_valid) begin
        if (requests.size() == 0 || requests[0].cycle != cycle) begin
          fail("division request unexpected");
        end else begin
          request_exp_t request;
          real estimate;
          real error;
          request = requests.pop_front();
          seen_num[div_tag[LANE_IDX_W-1:0]] = longint'(div_num);
          seen_den[div_tag[LANE_IDX_W-1:0]] = longint'(div_den);
          seen_requests++;
          if (div_num !== DIV_W'(request.num)) begin
            fail($sformatf("div_num_o %0d, expected %0d", div_num, request.num));
          end
          if (div_den !== DIV_W'(request.den)) begin
            fail($sformatf("div_den_o %0d, expected %0d", div_den, request.den));
          end
          if (div_tag !== {DIV_KIND, LANE_IDX_W'(request.chan)}) fail("div_tag_o");
          if (request.clean && request.den != 0) begin
            estimate = real'(div_num) / real'(div_den);
            error = (estimate > request.skew) ? estimate - request.skew : request.skew - estimate;
            if (error > request.tolerance) begin
              fail($sformatf(
                   "channel %0d skew %f, injected %f, tolerance %f",
                   request.chan,
                   estimate,
                   request.skew,
                   request.tolerance
                   ));
            end
            if (error > worst_error) worst_error = error;
            cov_accuracy++;
          end else begin
            cov_unchecked++;
          end
        end
      end

      // the announce comes exactly one clock ahead of each request
      if (div_req_next !== (requests.size() != 0 && requests[0].cycle == cycle + 1)) begin
        fail($sformatf("div_req_next_o %0b before the next request", div_req_next));
      end
      if (div_req_next === 1'b1) cov_announce++;
    end
  end

  // STIMULUS
  real drop_rate;
  real glitch_rate;
  real clear_rate;
  bit force_drop;  // adc_valid low in the next clock
  bit force_glitch;  // channel 5 displaced in the next clock
  bit reset_active;
  phase_t nominal_low;  // NOMINAL fields, driven with the next vector
  phase_t nominal_high;

  // CLOCK PROCESS
  // drive_clock() hands its clock to this one process and waits for it, because Verilator
  // inlines a task at every call, and the model inlined at all 9 calls made 14 MB of C++.
  bit clock_wanted = 0;
  bit wanted_accum;
  bit wanted_last;
  bit wanted_abort;

  task automatic drive_clock(bit accum_now, bit last_now, bit abort_now);
    wanted_accum = accum_now;
    wanted_last = last_now;
    wanted_abort = abort_now;
    clock_wanted = 1;
    wait (!clock_wanted);
  endtask

  initial forever begin
    phase_vec_t vec;
    bit accum_now;
    bit last_now;
    bit abort_now;
    bit clear_now;
    bit glitch;

    wait (clock_wanted);
    accum_now = wanted_accum;
    last_now = wanted_last;
    abort_now = wanted_abort;
    @(posedge clk);
    #1;
    vec.mode  = mode;
    vec.first = first_pending;
    vec.valid = !force_drop && (uniform() >= drop_rate);
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (vec.valid && (mode == MODE_16WAY || chan % 2 == 0)) begin
        vec.phase[chan] = sample_phase(chan);
      end else begin
        vec.phase[chan] = phase_t'($urandom);
      end
    end
    if (force_glitch) vec.phase[5] = vec.phase[5] + phase_t'(interval * 1.5);

    // glitch on one channel or a lasting oscillator slip
    glitch = uniform() < glitch_rate;
    if (glitch) begin
      int chan;
      chan = 2 * $urandom_range(NUM_CHANNELS / 2 - 1) +
          ((mode == MODE_16WAY) ? $urandom_range(1) : 0);
      if ($urandom_range(1) == 0) begin
        vec.phase[chan] = vec.phase[chan] + phase_t'(interval * (0.6 + uniform()));
      end else begin
        jump = jump + interval * (0.6 + uniform());
      end
      if (accum_now) m_disturbed = 1;
    end
    clear_now = uniform() < clear_rate;

    // The reset is driven with the vector, so the vector counts exactly when
    // the reset is high at its capture edge.
    phase_vec = vec;
    accum = accum_now;
    batch_last = last_now;
    abort = abort_now;
    ref_clear = clear_now;
    nominal_min = nominal_low;
    nominal_max = nominal_high;
    rst_n = !reset_active;
    if (reset_active) begin
      model_reset();
      first_pending = 1;
    end else begin
      model_clock(cycle, vec, accum_now, last_now, abort_now, clear_now, nominal_min, nominal_max);
      first_pending = 0;
    end
    base_phase = wrap_phase(base_phase + real'(NUM_CHANNELS) * interval);
    clock_wanted = 0;
  end

  task automatic idle_clocks(int clocks);
    repeat (clocks) drive_clock(0, 0, 0);
  endtask

  task automatic apply_reset();
    reset_active = 1;
    idle_clocks(4);
    reset_active = 0;
  endtask

  // One batch: guard, then accumulation, cut short by an abort or a reset.
  task automatic run_batch(int depth_log2, int guard, bit with_abort, bit with_reset = 0);
    int length;
    int stop_at;
    length  = 1 << depth_log2;
    stop_at = (with_abort || with_reset) ? $urandom_range(length - 1) : -1;
    idle_clocks(guard);
    for (int index = 0; index < length; index++) begin
      if (index == stop_at && with_reset) begin
        apply_reset();
        return;
      end
      if (index == stop_at) begin
        drive_clock(1, 0, 1);
        return;
      end
      drive_clock(1, index == length - 1, 0);
    end
  endtask

  // Mode change as the core makes it: bubbles while the mode flips, then a first clock.
  task automatic change_mode(mode_e next_mode);
    idle_clocks($urandom_range(3, 12));
    mode = next_mode;
    idle_clocks($urandom_range(1, 12));
    first_pending = 1;
  endtask

  function automatic void new_skews(real spread);
    foreach (skew[chan]) skew[chan] = spread * (2.0 * uniform() - 1.0);
  endfunction

  function automatic void set_nominal(real low, real high);
    nominal_low  = phase_t'(longint'(interval * low));
    nominal_high = phase_t'(longint'(interval * high));
  endfunction

  task automatic scenario(int batches, int depth_min, int depth_max, bit disturb);
    for (int index = 0; index < batches; index++) begin
      bit with_abort;
      drop_rate   = (disturb && $urandom_range(2) == 0) ? 0.003 : 0.0;
      glitch_rate = (disturb && $urandom_range(3) == 0) ? 0.002 : 0.0;
      clear_rate  = (disturb && $urandom_range(5) == 0) ? 0.002 : 0.0;
      with_abort  = disturb && ($urandom_range(7) == 0);
      run_batch($urandom_range(depth_min, depth_max), $urandom_range(48, 300), with_abort);
    end
    drop_rate   = 0.0;
    glitch_rate = 0.0;
    clear_rate  = 0.0;
  endtask

  // DIRECTED CASES
  // A locked oscillator with an integer interval I, integer channel offsets K in phase LSBs and
  // no jitter. Every accepted difference is then exactly I + K_m - K_pred in 16-way mode and
  // 2 I + K_m - K_pred in 8-way mode, wherever the phase wraps, and with n accepted clocks the
  // requests are num = 2 n (C K_m - sum K) over 32 n I (16-way) or 16 n I (8-way).
  int offset_lsb[NUM_CHANNELS];

  task automatic lock_oscillator(real new_interval, real start, int spread);
    interval = new_interval;
    jitter = 0.0;
    jump = 0.0;
    base_phase = start + 0.5;  // keeps the floor away from rounding
    foreach (offset_lsb[chan]) begin
      offset_lsb[chan] = int'($urandom_range(2 * spread)) - spread;
      skew[chan] = (interval > 0.0) ? real'(offset_lsb[chan]) / interval : 0.0;
    end
  endtask

  task automatic clear_reference();
    clear_rate = 1.0;
    drive_clock(0, 0, 0);
    clear_rate = 0.0;
  endtask

  // Clocks drop_first to drop_last are invalid, -1 is the last guard clock.
  task automatic directed_batch(int depth_log2, int drop_first, int drop_last = drop_first);
    int length;
    length = 1 << depth_log2;
    idle_clocks(60);
    force_drop = drop_first == -1;
    drive_clock(0, 0, 0);
    for (int index = 0; index < length; index++) begin
      force_drop = index >= drop_first && index <= drop_last;
      drive_clock(1, index == length - 1, 0);
    end
    force_drop = 0;
    idle_clocks(WORST_CASE_CLOCKS + 8);
  endtask

  // Aborted batch of `clocks` accumulation clocks, with a glitch on clock `glitch_at` (-1 for
  // none).
  task automatic aborted_batch(int clocks, int glitch_at);
    idle_clocks(60);
    for (int index = 0; index < clocks; index++) begin
      force_glitch = index == glitch_at;
      drive_clock(1, 0, index == clocks - 1);
    end
    force_glitch = 0;
    idle_clocks(8);
  endtask

  typedef struct {
    int results;
    int requests;
    int slip_clocks;
    int wraps_inside;
    int wraps_across;
  } marks_t;

  function automatic marks_t take_marks();
    return '{seen_results, seen_requests, seen_slip_clocks, cov_wrap_inside, cov_wrap_across};
  endfunction

  // Checks the batch run since `mark` against the closed form: `clocks` accepted clocks,
  // `skipped` skipped and `slipped` slipped clocks, and the reference held afterwards.
  task automatic expect_exact(string name, marks_t mark, mode_e batch_mode, int clock_count,
                              int skipped, int slipped, int reference);
    int count;
    int scale;
    bit ok;
    longint clocks;
    longint offset_sum;
    clocks = longint'(clock_count);
    count = active_count(batch_mode);
    scale = (batch_mode == MODE_8WAY) ? 2 : 1;
    ok = slipped == 0 && clocks != 0;
    offset_sum = 0;
    for (int index = 0; index < count; index++) begin
      offset_sum += longint'(offset_lsb[active_chan(batch_mode, index)]);
    end
    if (seen_results != mark.results + 1) begin
      fail($sformatf("%s: %0d results", name, seen_results - mark.results));
      return;
    end
    if (seen_accepted != clocks * count || seen_skipped != longint'(skipped * count) ||
        seen_slips != longint'(slipped) || seen_ok != ok) begin
      fail($sformatf("%s: accepted %0d skipped %0d slips %0d ok %0b", name, seen_accepted,
                     seen_skipped, seen_slips, seen_ok));
    end
    if (seen_slip_clocks - mark.slip_clocks != slipped) begin
      fail($sformatf("%s: slip_o high %0d clocks", name, seen_slip_clocks - mark.slip_clocks));
    end
    if (seen_requests - mark.requests != (ok ? count : 0)) begin
      fail($sformatf("%s: %0d requests", name, seen_requests - mark.requests));
    end
    for (int index = 0; index < count; index++) begin
      int chan;
      int pred;
      longint want_sum;
      longint want_num;
      longint want_den;
      chan = active_chan(batch_mode, index);
      pred = active_chan(batch_mode, (index + count - 1) % count);
      want_sum = (slipped == 0) ? clocks * (longint'(scale) * longint'(interval) +
          longint'(offset_lsb[chan]) - longint'(offset_lsb[pred])) : 0;
      if (seen_sum[chan] != want_sum) begin
        fail($sformatf("%s: sum %0d is %0d, closed form %0d", name, chan, seen_sum[chan],
                       want_sum));
      end
      if (!ok) continue;
      want_num = 2 * clocks * (longint'(count) * longint'(offset_lsb[chan]) - offset_sum);
      want_den = clocks * longint'(interval) * ((batch_mode == MODE_8WAY) ? 16 : 32);
      if (seen_num[chan] != want_num || seen_den[chan] != want_den) begin
        fail($sformatf("%s: request %0d is %0d / %0d, closed form %0d / %0d", name, chan,
                       seen_num[chan], seen_den[chan], want_num, want_den));
      end
    end
    if (int'(ref_interval) != reference) begin
      fail($sformatf("%s: reference %0d, expected %0d", name, ref_interval, reference));
    end
  endtask

  task automatic directed_cases();
    marks_t mark;
    int n_clocks;
    int deep;
    n_clocks = 256;
    deep = 1 << DEPTH_LOG2_MAX;
    idle_clocks(WORST_CASE_CLOCKS + 8);

    // wrap between channels 7 and 8 of every clock
    lock_oscillator(4096.0, 32868.0, 150);
    nominal_low  = 16'd3072;
    nominal_high = 16'd5120;
    clear_reference();
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("wrap inside, nominal", mark, MODE_16WAY, n_clocks, 0, 0, 4096);
    if (cov_wrap_inside - mark.wraps_inside != n_clocks || cov_wrap_across != mark.wraps_across) begin
      fail("wrap inside: the phase did not wrap once inside each clock");
    end
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("wrap inside, reference", mark, MODE_16WAY, n_clocks, 0, 0, 4096);

    // wrap between channel 15 of one clock and channel 0 of the next
    base_phase = 2000.5;
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("wrap across", mark, MODE_16WAY, n_clocks, 0, 0, 4096);
    if (cov_wrap_across - mark.wraps_across != n_clocks || cov_wrap_inside != mark.wraps_inside) begin
      fail("wrap across: the phase did not wrap once between clocks");
    end

    // one invalid clock skips the two differences that touch it, never a slip, and the
    // batch keeps the old reference
    lock_oscillator(4100.0, 1234.0, 150);
    mark = take_marks();
    directed_batch(8, 100);
    expect_exact("drop in the batch", mark, MODE_16WAY, n_clocks - 2, 2, 0, 4096);
    mark = take_marks();
    directed_batch(8, n_clocks - 1);
    expect_exact("drop on the last clock", mark, MODE_16WAY, n_clocks - 1, 1, 0, 4096);
    mark = take_marks();
    directed_batch(8, -1);
    expect_exact("drop on the last guard clock", mark, MODE_16WAY, n_clocks - 1, 1, 0, 4096);
    mark = take_marks();
    directed_batch(8, 0, n_clocks / 2 - 2);
    expect_exact("first half invalid", mark, MODE_16WAY, n_clocks / 2, n_clocks / 2, 0, 4096);
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("clean after drops", mark, MODE_16WAY, n_clocks, 0, 0, 4100);

    // an aborted batch without a slip breaks a run of slipped batches, aborted ones included
    mark = take_marks();
    aborted_batch(40, 10);
    aborted_batch(40, -1);
    aborted_batch(40, 20);
    if (seen_results != mark.results || seen_slip_clocks - mark.slip_clocks != 2) begin
      fail("aborts in a run: results or slips");
    end
    if (int'(ref_interval) != 4100) begin
      fail($sformatf("aborts in a run: reference %0d, expected 4100", ref_interval));
    end
    mark = take_marks();
    aborted_batch(40, 10);
    if (int'(ref_interval) != 0) begin
      fail($sformatf("aborts in a run: reference %0d after two slips, expected 0", ref_interval));
    end
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("clean after aborts", mark, MODE_16WAY, n_clocks, 0, 0, 4100);

    // the reference window rules while a reference is held, NOMINAL only without one
    nominal_low  = 16'd100;
    nominal_high = 16'd200;
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("reference over nominal", mark, MODE_16WAY, n_clocks, 0, 0, 4100);
    clear_reference();
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("nominal without reference", mark, MODE_16WAY, 0, 0, n_clocks, 0);

    // a stopped oscillator with no check gives S = 0, and the divisions still follow
    lock_oscillator(0.0, 777.0, 0);
    nominal_low  = '0;
    nominal_high = '0;
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("stopped oscillator", mark, MODE_16WAY, n_clocks, 0, 0, 0);

    // largest depth with differences near 2^16, then every clock a slip
    lock_oscillator(65000.0, 300.0, 150);
    nominal_low  = 16'd60000;
    nominal_high = 16'hffff;
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("large interval", mark, MODE_16WAY, n_clocks, 0, 0, 65000);
    mark = take_marks();
    directed_batch(DEPTH_LOG2_MAX, deep);
    expect_exact("largest depth", mark, MODE_16WAY, deep, 0, 0, 65000);
    nominal_low  = 16'd100;
    nominal_high = 16'd200;
    clear_reference();
    mark = take_marks();
    directed_batch(DEPTH_LOG2_MAX, deep);
    expect_exact("largest depth, every clock slips", mark, MODE_16WAY, 0, 0, deep, 0);

    // 8-way mode, drop on the first accumulation clock, then the largest depth
    change_mode(MODE_8WAY);
    lock_oscillator(4100.0, 555.0, 150);
    nominal_low  = 16'd3072;
    nominal_high = 16'd5120;
    mark = take_marks();
    directed_batch(8, 0);
    expect_exact("8-way drop on the first clock", mark, MODE_8WAY, n_clocks - 2, 2, 0, 0);
    mark = take_marks();
    directed_batch(8, n_clocks);
    expect_exact("8-way clean", mark, MODE_8WAY, n_clocks, 0, 0, 4100);
    lock_oscillator(32500.0, 4321.0, 150);
    nominal_low  = 16'd30000;
    nominal_high = 16'd32767;
    clear_reference();
    mark = take_marks();
    directed_batch(DEPTH_LOG2_MAX, deep);
    expect_exact("8-way largest depth", mark, MODE_8WAY, deep, 0, 0, 32500);
    change_mode(MODE_16WAY);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    reset_active = 0;
    phase_vec = '0;
    accum = 1'b0;
    batch_last = 1'b0;
    abort = 1'b0;
    ref_clear = 1'b0;
    nominal_min = '0;
    nominal_max = '0;
    nominal_low = '0;
    nominal_high = '0;
    mode = MODE_16WAY;
    interval = 300.37;
    base_phase = PHASE_SPAN * uniform();
    jitter = 2.0;
    jump = 0.0;
    drop_rate = 0.0;
    glitch_rate = 0.0;
    clear_rate = 0.0;
    force_drop = 0;
    force_glitch = 0;
    worst_error = 0.0;
    new_skews(0.08);
    model_reset();
    repeat (3) @(posedge clk);
    apply_reset();

    // unprogrammed NOMINAL, first reference from a clean batch
    scenario(3, 10, 12, 0);

    // disturbances in 16-way mode
    set_nominal(0.8, 1.2);
    scenario(30, 5, 10, 1);

    // a wrong nominal range with no reference gives a run of slipped batches
    set_nominal(2.0, 3.0);
    clear_rate = 1.0;
    drive_clock(0, 0, 0);
    scenario(4, 6, 8, 0);
    set_nominal(0.9, 1.1);
    scenario(3, 8, 12, 0);

    // 8-way mode, odd channels carry noise
    change_mode(MODE_8WAY);
    new_skews(0.1);
    scenario(20, 5, 12, 1);

    // a long interval, so every clock wraps and channels wrap inside a clock
    change_mode(MODE_16WAY);
    interval = 4100.3;
    jitter   = 6.0;
    set_nominal(0.75, 1.25);
    scenario(12, 5, 10, 1);
    interval = 19000.7;
    set_nominal(0.75, 1.25);
    scenario(8, 6, 10, 1);
    change_mode(MODE_8WAY);
    interval = 9000.2;
    set_nominal(0.75, 1.25);
    scenario(8, 6, 10, 1);

    // core reset in the middle of a batch
    interval = 300.37;
    jitter   = 1.0;
    set_nominal(0.8, 1.2);
    run_batch(9, 60, 0, 1);
    change_mode(MODE_16WAY);
    scenario(10, 8, 12, 1);

    // differences exactly on the window edges, from the nominal range and then the reference
    interval = 300.0;
    jitter   = 0.0;
    foreach (skew[chan]) skew[chan] = 0.0;
    skew[4] = 0.5;
    skew[5] = 0.25;
    nominal_low = 16'd225;
    nominal_high = 16'd375;
    clear_rate = 1.0;
    drive_clock(0, 0, 0);
    clear_rate = 0.0;
    scenario(3, 6, 8, 0);
    change_mode(MODE_8WAY);
    nominal_low  = 16'd225;
    nominal_high = 16'd375;
    scenario(3, 6, 8, 0);
    change_mode(MODE_16WAY);
    interval = 300.37;
    jitter   = 1.0;
    new_skews(0.05);

    directed_cases();
    interval = 300.37;
    jitter   = 1.0;
    new_skews(0.05);
    set_nominal(0.8, 1.2);

    // the full depth range of the framer
    scenario(2, DEPTH_LOG2_MIN, DEPTH_LOG2_MIN + 1, 0);
    idle_clocks(WORST_CASE_CLOCKS + 8);

    $display("coverage: wraps inside %0d across %0d, skipped clocks %0d, slips %0d",
             cov_wrap_inside, cov_wrap_across, cov_skipped, cov_slips);
    $display("coverage: aborts %0d, reference drops %0d, updates %0d, batches with skips %0d",
             cov_aborts, cov_drops, cov_updates, cov_incomplete);
    $display("coverage: 8-way batches %0d, batches without divisions %0d", cov_batches_8way,
             cov_not_ok);
    $display("accuracy: %0d requests checked, %0d disturbed, worst error %e periods", cov_accuracy,
             cov_unchecked, worst_error);
    $display("coverage: %0d differences on a window edge, %0d requests announced", cov_edges,
             cov_announce);
    $display("worst case from batch_last to the last request: %0d clocks", WORST_CASE_CLOCKS);
    if (results.size() != 0 || requests.size() != 0) fail("outputs still expected at the end");
    if (cov_wrap_inside == 0 || cov_wrap_across == 0 || cov_skipped == 0 || cov_slips == 0 ||
        cov_aborts == 0 || cov_drops == 0 || cov_updates == 0 || cov_incomplete == 0 ||
        cov_batches_8way == 0 || cov_not_ok == 0 || cov_accuracy == 0 || cov_edges == 0 ||
        cov_announce == 0) begin
      fail("coverage hole");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
