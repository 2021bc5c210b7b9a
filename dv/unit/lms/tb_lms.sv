// Unit testbench of tic_lms on the real divider, against a model of the update arithmetic.
module tb_lms;

  import tic_pkg::*;

  localparam int NUM_UPDATES = 4000;
  localparam int POWER_W = 49;
  localparam int OFFSET_SUM_W = 34;
  localparam int DIV_W = 49;
  localparam int QUOT_W = 18;
  localparam int KIND_W = 2;
  localparam logic [KIND_W-1:0] KIND_SKEW = 2'd1;
  localparam logic [KIND_W-1:0] KIND_GAIN = 2'd2;
  localparam longint QUOT_MAX = (64'sd1 <<< (QUOT_W - 1)) - 1;
  localparam longint QUOT_MIN = -(64'sd1 <<< (QUOT_W - 1));
  localparam longint POWER_LIMIT = 64'sd1 <<< 48;  // a highpass sum stays below 2^48
  localparam int DONE_CLOCKS_16WAY = 28;  // worst case from the last input to update_done_o
  localparam int DONE_CLOCKS_8WAY = 20;
  localparam int TIMEOUT_CLOCKS = 600;
  localparam int DRAIN_CLOCKS = 32;

  typedef logic signed [127:0] wide_t;

  // DUT
  logic clk;
  logic rst_n = 1'b0;
  logic live = 1'b0;
  mode_e mode = MODE_16WAY;
  batch_cfg_t batch_cfg = '0;
  stage_ctrls_t stages = '0;
  logic [2:0] reject = '0;
  logic gain_valid = 1'b0;
  logic [NUM_CHANNELS-1:0][POWER_W-1:0] highpass_sum = '0;
  logic offset_valid = 1'b0;
  logic signed [NUM_CHANNELS-1:0][OFFSET_SUM_W-1:0] offset_sum = '0;
  logic skew_valid = 1'b0;
  logic skew_ok = 1'b0;
  logic skew_req_next = 1'b0;
  logic skew_req = 1'b0;
  logic signed [DIV_W-1:0] skew_num = '0;
  logic [DIV_W-1:0] skew_den = '0;
  logic [LANE_IDX_W-1:0] skew_chan = '0;
  store_t store = '0;

  logic lms_req_valid;
  logic signed [DIV_W-1:0] lms_num;
  logic [DIV_W-1:0] lms_den;
  logic [LANE_IDX_W-1:0] lms_chan;
  logic [KIND_W-1:0] lms_kind;
  logic res_valid;
  logic signed [QUOT_W-1:0] res_quot;
  logic res_ovf;
  logic [LANE_IDX_W-1:0] res_chan;
  logic [KIND_W-1:0] res_kind;
  logic cand_valid;
  logic [LANE_IDX_W-1:0] cand_chan;
  chan_param_t cand;
  logic [2:0] cand_en;
  logic update_done;
  logic converged;
  logic [2:0] rejected;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tic_lms dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .live_i         (live),
      .mode_i         (mode),
      .batch_cfg_i    (batch_cfg),
      .stages_i       (stages),
      .reject_i       (reject),
      .gain_valid_i   (gain_valid),
      .highpass_sum_i (highpass_sum),
      .offset_valid_i (offset_valid),
      .offset_sum_i   (offset_sum),
      .skew_valid_i   (skew_valid),
      .skew_ok_i      (skew_ok),
      .skew_req_next_i(skew_req_next),
      .div_req_valid_o(lms_req_valid),
      .div_num_o      (lms_num),
      .div_den_o      (lms_den),
      .div_chan_o     (lms_chan),
      .div_kind_o     (lms_kind),
      .div_valid_i    (res_valid),
      .div_quot_i     (res_quot),
      .div_ovf_i      (res_ovf),
      .div_chan_i     (res_chan),
      .div_kind_i     (res_kind),
      .store_i        (store),
      .cand_valid_o   (cand_valid),
      .cand_chan_o    (cand_chan),
      .cand_o         (cand),
      .cand_en_o      (cand_en),
      .update_done_o  (update_done),
      .converged_o    (converged),
      .rejected_o     (rejected)
  );

  // SHARED DIVIDER
  // Both requesters hold their outputs between requests, so each is gated by its own valid as
  // in tic_top.
  logic div_req_valid;
  logic signed [DIV_W-1:0] div_num;
  logic [DIV_W-1:0] div_den;
  logic [LANE_IDX_W-1:0] div_chan;
  logic [KIND_W-1:0] div_kind;

  assign div_req_valid = skew_req || lms_req_valid;
  assign div_num = (skew_req ? skew_num : '0) | (lms_req_valid ? lms_num : '0);
  assign div_den = (skew_req ? skew_den : '0) | (lms_req_valid ? lms_den : '0);
  assign div_chan = (skew_req ? skew_chan : '0) | (lms_req_valid ? lms_chan : '0);
  assign div_kind = (skew_req ? KIND_SKEW : '0) | (lms_req_valid ? lms_kind : '0);

  tic_div u_div (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(div_req_valid),
      .req_num_i  (div_num),
      .req_den_i  (div_den),
      .req_chan_i (div_chan),
      .req_kind_i (div_kind),
      .res_valid_o(res_valid),
      .res_quot_o (res_quot),
      .res_ovf_o  (res_ovf),
      .res_chan_o (res_chan),
      .res_kind_o (res_kind)
  );

  // MODEL
  // rnd, floor of the mean and the divider exactly as the calibration note gives them.
  function automatic longint rnd(longint value, int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint floor_div(longint value, longint count);
    longint quotient;
    quotient = value / count;
    if (value % count != 0 && value < 0) quotient -= 1;
    return quotient;
  endfunction

  function automatic longint saturate(longint value, int width);
    longint top;
    longint bottom;
    top = (64'sd1 <<< (width - 1)) - 1;
    bottom = -(64'sd1 <<< (width - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  function automatic void divide(input longint num, input longint den, output longint quot,
                                 output bit ovf);
    wide_t magnitude;
    wide_t quotient;
    wide_t remainder;
    if (den == 0) begin
      ovf  = 1'b1;
      quot = (num < 0) ? QUOT_MIN : QUOT_MAX;
      return;
    end
    magnitude = wide_t'((num < 0) ? -num : num) <<< 17;
    quotient  = magnitude / wide_t'(den);
    remainder = magnitude % wide_t'(den);
    if (2 * remainder >= wide_t'(den)) quotient += 1;
    if (num < 0) quotient = -quotient;
    if (quotient > wide_t'(QUOT_MAX) || quotient < wide_t'(QUOT_MIN)) begin
      ovf  = 1'b1;
      quot = (num < 0) ? QUOT_MIN : QUOT_MAX;
    end else begin
      ovf  = 1'b0;
      quot = longint'(quotient);
    end
  endfunction

  function automatic longint leak(longint value, int shift, longint neutral);
    if (shift == 0) return value;
    return value - rnd(value - neutral, shift);
  endfunction

  // SCENARIO
  int count;  // C
  int channels[$];
  longint power[NUM_CHANNELS];
  longint offset[NUM_CHANNELS];
  longint skew_numer[NUM_CHANNELS];
  longint skew_denom[NUM_CHANNELS];
  logic skew_ok_set;
  batch_cfg_t cfg;
  mode_e update_mode;

  // expected
  longint exp_num[$];
  longint exp_den[$];
  longint exp_gain[NUM_CHANNELS];
  longint exp_offset[NUM_CHANNELS];
  longint exp_skew[NUM_CHANNELS];
  logic [2:0] exp_en;
  logic exp_converged;
  logic [2:0] exp_rejected;
  bit exp_gain_ovf;

  // coverage
  int cover_mode[2];
  int cover_mu[3][16];
  int cover_leak[3][16];
  int cover_depth[DEPTH_LOG2_MAX+1];
  int cover_saturated[3];
  int cover_converged[2];
  int cover_gain_ovf = 0;
  int cover_skew_ovf = 0;
  int cover_skew_off = 0;
  int cover_rejects = 0;
  int cover_stalls = 0;
  int cover_drops = 0;
  int cover_late_drops = 0;
  int cover_late_cands = 0;  // late drops after some candidates
  int cover_drop_ovf = 0;
  int cover_stage[3][4];
  int worst_done[2];

  int errors = 0;
  longint cycle = 0;

  function automatic longint rand64(int bits);
    longint value;
    value = {$urandom, $urandom};
    if (bits >= 64) return value;
    return value & ((64'sd1 <<< bits) - 1);
  endfunction

  function automatic longint rand_range(longint low, longint high);
    longint span;
    span = high - low + 1;
    return low + (rand64(63) % span);
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors == 1) begin
      $display("first failing update: mode %0d depth %0d mu %0d %0d %0d leak %0d %0d %0d conv %0d",
               update_mode, cfg.depth_log2, cfg.mu_gain, cfg.mu_offset, cfg.mu_skew, cfg.leak_gain,
               cfg.leak_offset, cfg.leak_skew, cfg.conv_thresh);
      $display("stages %0d %0d %0d, reject %b", stages.gain, stages.offset, stages.skew, reject);
    end
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  function automatic batch_cfg_t random_cfg();
    batch_cfg_t value;
    value.depth_log2 = DEPTH_LOG2_W'(rand_range(DEPTH_LOG2_MIN, DEPTH_LOG2_MAX));
    value.duty = 4'($urandom);
    value.mu_gain = 4'($urandom);
    value.mu_offset = 4'($urandom);
    value.mu_skew = 4'($urandom);
    value.leak_gain = ($urandom_range(1, 0) == 1) ? 4'($urandom) : 4'd0;
    value.leak_offset = ($urandom_range(1, 0) == 1) ? 4'($urandom) : 4'd0;
    value.leak_skew = ($urandom_range(1, 0) == 1) ? 4'($urandom) : 4'd0;
    case ($urandom_range(
        3, 0
    ))
      0: value.conv_thresh = 16'hffff;
      1: value.conv_thresh = 16'($urandom_range(64, 0));
      2: value.conv_thresh = 16'($urandom_range(4096, 0));
      default: value.conv_thresh = 16'($urandom);
    endcase
    return value;
  endfunction

  function automatic stage_ctrl_e random_stage();
    if ($urandom_range(9, 0) < 6) return STAGE_AUTO;
    return stage_ctrl_e'($urandom_range(3, 0));
  endfunction

  // Store, statistics and skew divisions of one update. A near scenario keeps every
  // step small so that convergence is seen, a wide one reaches the saturation.
  task automatic make_scenario();
    int style;
    longint base;
    longint spread;
    longint skew_sum;
    longint skew_mean;
    longint limit;
    int spike;

    update_mode = ($urandom_range(1, 0) == 1) ? MODE_8WAY : MODE_16WAY;
    count = (update_mode == MODE_8WAY) ? NUM_CHANNELS / 2 : NUM_CHANNELS;
    channels.delete();
    for (int index = 0; index < count; index++) begin
      channels.push_back((update_mode == MODE_8WAY) ? 2 * index : index);
    end
    cfg = random_cfg();
    stages.gain = random_stage();
    stages.offset = random_stage();
    stages.skew = random_stage();
    reject = 3'b000;
    if ($urandom_range(4, 0) == 0) reject = 3'($urandom);
    style = $urandom_range(3, 0);

    // store
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (style == 3) begin
        store[chan].gain   = gain_t'($urandom);
        store[chan].offset = offset_t'($urandom);
        store[chan].skew   = skew_t'($urandom);
      end else begin
        store[chan].gain   = gain_t'(rand_range(57344, 73728));
        store[chan].offset = offset_t'(rand_range(-16384, 16384));
        store[chan].skew   = skew_t'(rand_range(-32768, 32768));
      end
    end

    // highpass sums, the odd channels in 8-way mode carry junk that must be ignored
    limit = 64'sd1 <<< (cfg.depth_log2 + 30);
    if (limit > POWER_LIMIT - 1) limit = POWER_LIMIT - 1;
    base   = rand_range(1, limit);
    spread = (style == 0) ? (base >>> $urandom_range(16, 6)) : (base >>> $urandom_range(2, 0));
    spike  = (style == 2 && $urandom_range(1, 0) == 1) ? $urandom_range(NUM_CHANNELS - 1, 0) : -1;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      power[chan] = base + rand_range(-spread, spread);
      if (power[chan] < 0) power[chan] = 0;
      if (power[chan] > limit) power[chan] = limit;
      if (style == 2 && spike < 0) power[chan] = $urandom_range(3, 0);
    end
    if (spike >= 0) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) power[chan] = $urandom_range(1000, 0);
      power[spike] = limit;
    end

    // offset sums within N full-scale samples
    limit = 64'sd1 <<< (cfg.depth_log2 + 15);
    base  = rand_range(-limit, limit);
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (style == 0) begin
        offset[chan] = base + rand_range(-(64'sd1 <<< cfg.depth_log2), 64'sd1 <<< cfg.depth_log2);
      end else begin
        offset[chan] = rand_range(-limit, limit) >>> $urandom_range(16, 0);
      end
      if (offset[chan] > limit - 1) offset[chan] = limit - 1;
      if (offset[chan] < -limit) offset[chan] = -limit;
    end

    // skew divisions, aimed near the stored values in a near scenario
    skew_ok_set = $urandom_range(9, 0) != 0;
    skew_sum = 0;
    for (int index = 0; index < count; index++) begin
      skew_sum += longint'(store[channels[index]].skew);
    end
    skew_mean = (update_mode == MODE_8WAY) ? floor_div(skew_sum, count) : 0;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      longint target;
      skew_denom[chan] = rand_range(1, 64'sd1 <<< $urandom_range(40, 1));
      if (style == 0) begin
        target = longint'(store[chan].skew) - skew_mean + rand_range(-300, 300);
      end else begin
        target = rand_range(QUOT_MIN, QUOT_MAX);
      end
      skew_numer[chan] = longint'(wide_t'(target) * wide_t'(skew_denom[chan]) >>> 17);
      if (style == 2 && $urandom_range(7, 0) == 0) skew_numer[chan] = 3 * skew_denom[chan];
      if (style == 2 && $urandom_range(15, 0) == 0) skew_denom[chan] = 0;
    end

    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      highpass_sum[chan] = POWER_W'(power[chan]);
      offset_sum[chan]   = OFFSET_SUM_W'(offset[chan]);
    end
  endtask

  // Expected requests, candidates, enables and convergence from the calibration note.
  task automatic predict();
    longint power_sum;
    longint offset_sum_all;
    longint skew_sum;
    longint power_ref;
    longint offset_ref;
    longint skew_mean;
    longint quot;
    bit ovf;
    bit gain_ovf;
    bit skew_ovf;
    bit [2:0] is_auto;
    bit [2:0] bounded;
    bit [2:0] saturated;
    int shift[3];
    int leak_shift[3];
    longint step[3];
    longint value;

    power_sum = 0;
    offset_sum_all = 0;
    skew_sum = 0;
    foreach (channels[index]) begin
      power_sum += power[channels[index]];
      offset_sum_all += offset[channels[index]];
      skew_sum += longint'(store[channels[index]].skew);
    end
    power_ref = floor_div(power_sum, count);
    offset_ref = floor_div(offset_sum_all, count);
    skew_mean = (update_mode == MODE_8WAY) ? floor_div(skew_sum, count) : 0;

    shift[0] = 2 + int'(cfg.mu_gain);
    shift[1] = int'(cfg.depth_log2) + int'(cfg.mu_offset) - 4;
    shift[2] = int'(cfg.mu_skew);
    leak_shift[0] = int'(cfg.leak_gain);
    leak_shift[1] = int'(cfg.leak_offset);
    leak_shift[2] = int'(cfg.leak_skew);

    exp_num.delete();
    exp_den.delete();
    gain_ovf  = 1'b0;
    skew_ovf  = 1'b0;
    bounded   = 3'b111;
    saturated = 3'b000;
    foreach (channels[index]) begin
      int chan;
      chan = channels[index];
      exp_num.push_back(power[chan] - power_ref);
      exp_den.push_back(power_ref);

      // gain
      divide(power[chan] - power_ref, power_ref, quot, ovf);
      gain_ovf |= ovf;
      step[0] = -rnd(quot, shift[0]);
      value = leak(longint'(store[chan].gain) + step[0], leak_shift[0], 65536);
      exp_gain[chan] = saturate(value, GAIN_W);
      if (value != exp_gain[chan]) saturated[0] = 1'b1;

      // offset
      step[1] = -rnd(offset[chan] - offset_ref, shift[1]);
      value = leak(longint'(store[chan].offset) + step[1], leak_shift[1], 0);
      exp_offset[chan] = saturate(value, OFFSET_W);
      if (value != exp_offset[chan]) saturated[1] = 1'b1;

      // skew
      divide(skew_numer[chan], skew_denom[chan], quot, ovf);
      if (skew_ok_set) skew_ovf |= ovf;
      step[2] = rnd(quot + skew_mean - longint'(store[chan].skew), shift[2]);
      value = leak(longint'(store[chan].skew) + step[2], leak_shift[2], 0);
      exp_skew[chan] = saturate(value, SKEW_W);
      if (value != exp_skew[chan]) saturated[2] = 1'b1;

      for (int param = 0; param < 3; param++) begin
        if (step[param] > longint'(cfg.conv_thresh) || step[param] < -longint'(cfg.conv_thresh))
          bounded[param] = 1'b0;
      end
    end

    is_auto[0] = stages.gain == STAGE_AUTO;
    is_auto[1] = stages.offset == STAGE_AUTO;
    is_auto[2] = stages.skew == STAGE_AUTO;
    exp_en[0] = is_auto[0] && !reject[0] && !gain_ovf;
    exp_en[1] = is_auto[1] && !reject[1];
    exp_en[2] = is_auto[2] && !reject[2] && skew_ok_set && !skew_ovf;
    // Only updated parameters count, so an update of none is converged. An automatic stage
    // that is not updated is rejected.
    exp_converged = 1'b1;
    for (int param = 0; param < 3; param++) begin
      if (exp_en[param] && !bounded[param]) exp_converged = 1'b0;
      exp_rejected[param] = is_auto[param] && !exp_en[param];
    end

    for (int param = 0; param < 3; param++) begin
      if (exp_en[param] && saturated[param]) cover_saturated[param]++;
    end
    exp_gain_ovf = gain_ovf;
    if (gain_ovf) cover_gain_ovf++;
    if (skew_ovf) cover_skew_ovf++;
    if (!skew_ok_set) cover_skew_off++;
    if (reject != '0) cover_rejects++;
    cover_converged[exp_converged]++;
    cover_mode[update_mode]++;
    cover_mu[0][cfg.mu_gain]++;
    cover_mu[1][cfg.mu_offset]++;
    cover_mu[2][cfg.mu_skew]++;
    cover_leak[0][cfg.leak_gain]++;
    cover_leak[1][cfg.leak_offset]++;
    cover_leak[2][cfg.leak_skew]++;
    cover_depth[cfg.depth_log2]++;
    cover_stage[0][stages.gain]++;
    cover_stage[1][stages.offset]++;
    cover_stage[2][stages.skew]++;
  endtask

  // ONE UPDATE
  // Everything is driven just after the falling edge and sampled one time unit later, so
  // the combinational request outputs already answer this clock's skew request.
  task automatic run_update();
    int offset_at;
    int gain_at;
    int skew_at;
    int skew_start;
    int skew_style;
    int skew_next;
    int drop_at;
    bit late;
    int late_at;
    bit late_dropped;
    bit quiet;
    int requests_seen;
    int gain_results;
    bit gain_result_ovf;
    int last_request;
    int cands_seen;
    longint first_cand;
    longint last_input;
    longint done_at;
    bit opened;
    bit dropped;
    bit finished;

    make_scenario();
    predict();

    offset_at = $urandom_range(8, 0);
    gain_at   = offset_at + $urandom_range(4, 0);
    if ($urandom_range(3, 0) == 0) gain_at = $urandom_range(8, 0);
    if ($urandom_range(1, 0) == 1) begin
      skew_at = $urandom_range(60, 0);
    end else begin
      skew_at = ((gain_at > offset_at) ? gain_at : offset_at) + count + $urandom_range(10, 0);
    end
    skew_style = $urandom_range(2, 0);
    skew_start = skew_at + ((skew_style == 0) ? 2 : 1);
    skew_next  = 0;
    // Core control drops an update at a commit point just after its batch ends, so the drop
    // comes here anywhere up to the first gain request, well before the division results.
    drop_at    = -1;
    if ($urandom_range(24, 0) == 0) begin
      drop_at = ((gain_at > offset_at) ? gain_at : offset_at);
      drop_at = $urandom_range(drop_at + count, 0);
    end
    // A drop at a later guard start can also find the candidate stream running. It is placed
    // from the first stream clock up to the clock before update_done_o.
    late = drop_at < 0 && $urandom_range(12, 0) == 0;
    late_at = -1;
    late_dropped = 1'b0;

    requests_seen = 0;
    gain_results = 0;
    gain_result_ovf = 1'b0;
    last_request = 0;
    cands_seen = 0;
    first_cand = -1;
    last_input = -1;
    done_at = -1;
    opened = 1'b0;
    dropped = 1'b0;
    finished = 1'b0;

    for (int step = 0; step < TIMEOUT_CLOCKS && !finished; step++) begin
      @(negedge clk);
      cycle++;

      // statistics and settings
      offset_valid = step == offset_at;
      gain_valid = step == gain_at;
      skew_valid = step == skew_at;
      skew_ok = (step == skew_at) ? skew_ok_set : 1'($urandom);
      if (offset_valid || gain_valid || skew_valid) last_input = cycle;
      if (!opened && (offset_valid || gain_valid || skew_valid)) begin
        mode = update_mode;
        batch_cfg = cfg;
        opened = 1'b1;
      end else begin
        mode = mode_e'($urandom_range(1, 0));
        batch_cfg = random_cfg();
      end
      // update_live of core control falls with a drop or in the clock after update_done_o
      if (step == drop_at) begin
        dropped = 1'b1;
        cover_drops++;
      end
      if (late && late_at < 0 && int'(dut.state_q) == 6) begin  // LMS_STREAM
        late_at = step + $urandom_range(count + 9, 0);
      end
      if (step == late_at) begin
        late_dropped = 1'b1;
        cover_late_drops++;
        if (cands_seen != 0) cover_late_cands++;
      end
      live = !dropped && !late_dropped && done_at < 0;
      // outputs registered before a late drop still show in its own clock
      quiet = dropped || (late_dropped && step != late_at);

      // skew requester, which announces each request one clock ahead
      skew_req = skew_req_next;
      if (skew_req) begin
        skew_num  = DIV_W'(skew_numer[channels[skew_next]]);
        skew_den  = DIV_W'(skew_denom[channels[skew_next]]);
        skew_chan = LANE_IDX_W'(channels[skew_next]);
        skew_next++;
      end else begin
        skew_num  = DIV_W'(rand64(49));
        skew_den  = DIV_W'(rand64(49));
        skew_chan = LANE_IDX_W'($urandom);
      end
      skew_req_next = 1'b0;
      if (skew_ok_set && step + 1 >= skew_start && skew_next < count) begin
        skew_req_next = skew_style == 0 || (skew_style == 1 && $urandom_range(1, 0) == 1) ||
            (skew_style == 2 && $urandom_range(4, 0) == 0);
      end

      #1;

      // requests
      if (lms_req_valid && skew_req) fail("gain request in a skew request clock");
      if (int'(dut.state_q) == 4 && dut.index_q != dut.active_count && skew_req_next)
        cover_stalls++;  // LMS_ISSUE with a channel left
      if (lms_req_valid || skew_req) last_request = step;
      if (lms_req_valid) begin
        if (requests_seen >= count) begin
          fail("extra gain request");
        end else begin
          if (lms_num != DIV_W'(exp_num[requests_seen]) ||
              lms_den != DIV_W'(exp_den[requests_seen]) ||
              lms_chan != LANE_IDX_W'(channels[requests_seen]) || lms_kind != KIND_GAIN)
            fail($sformatf(
                 "request %0d: num %0d den %0d chan %0d kind %0d, expected %0d %0d %0d",
                 requests_seen,
                 lms_num,
                 lms_den,
                 lms_chan,
                 lms_kind,
                 exp_num[requests_seen],
                 exp_den[requests_seen],
                 channels[requests_seen]
                 ));
        end
        requests_seen++;
      end
      if (res_valid && opened && !dropped) last_input = cycle;
      if (res_valid && res_kind == KIND_GAIN) begin
        gain_results++;
        gain_result_ovf |= res_ovf;
      end

      // candidates
      if (quiet) begin
        if (cand_valid || update_done) fail("output of a dropped update");
      end else if (cand_valid) begin
        int chan;
        if (cands_seen >= count) begin
          fail("extra candidate");
        end else begin
          chan = channels[cands_seen];
          if (first_cand < 0) first_cand = cycle;
          if (cycle != first_cand + cands_seen) fail("gap in the candidate stream");
          if (cand_chan != LANE_IDX_W'(chan)) begin
            fail($sformatf("candidate %0d on channel %0d, expected %0d", cands_seen, cand_chan, chan
                 ));
          end
          if (cand_en != exp_en) begin
            fail($sformatf("channel %0d enables %b, expected %b", chan, cand_en, exp_en));
          end
          if (exp_en[0] && longint'(cand.gain) != exp_gain[chan])
            fail($sformatf("channel %0d gain %0d, expected %0d", chan, cand.gain, exp_gain[chan]));
          if (exp_en[1] && longint'(cand.offset) != exp_offset[chan]) begin
            fail($sformatf(
                 "channel %0d offset %0d, expected %0d", chan, cand.offset, exp_offset[chan]));
          end
          if (exp_en[2] && longint'(cand.skew) != exp_skew[chan])
            fail($sformatf("channel %0d skew %0d, expected %0d", chan, cand.skew, exp_skew[chan]));
        end
        cands_seen++;
      end

      // done
      if (update_done && !quiet) begin
        done_at = cycle;
        if (cands_seen != count) fail($sformatf("done after %0d candidates", cands_seen));
        else if (cycle != first_cand + count - 1 + 2) fail("done not two clocks after the last");
        if (converged != exp_converged) begin
          fail($sformatf("converged %b, expected %b", converged, exp_converged));
        end
        if (rejected != exp_rejected) begin
          fail($sformatf("rejected %b, expected %b", rejected, exp_rejected));
        end
        if (cycle - last_input > worst_done[update_mode]) begin
          worst_done[update_mode] = int'(cycle - last_input);
        end
        if (cycle - last_input >
            ((update_mode == MODE_8WAY) ? DONE_CLOCKS_8WAY : DONE_CLOCKS_16WAY)) begin
          fail($sformatf("done %0d clocks after the last input", cycle - last_input));
        end
      end
      // a dropped update ends once the divider holds no more of its results
      if (dropped && requests_seen == count && step > skew_at + 2 &&
          (skew_next == count || !skew_ok_set) && step > last_request + DRAIN_CLOCKS)
        finished = 1'b1;
      if (late_dropped && step == late_at + 1 && int'(dut.state_q) != 0)
        fail("update dropped in its stream not idle");  // LMS_IDLE
      if (late_dropped && step == late_at + DRAIN_CLOCKS) finished = 1'b1;
      // the unit asserts that it is idle in this clock
      if (done_at >= 0 && cycle == done_at + 1) begin
        finished = 1'b1;
      end
    end

    if (!finished) fail("no update_done_o");
    if (requests_seen != count) fail("missing gain requests");

    // A dropped update returns every gain result with its overflow, for DIV_OVF, and is idle
    // after them.
    if (dropped) begin
      if (gain_results != count) fail($sformatf("dropped update: %0d gain results", gain_results));
      if (gain_result_ovf != exp_gain_ovf)
        fail($sformatf(
             "dropped update: gain overflow %b, expected %b", gain_result_ovf, exp_gain_ovf));
      if (int'(dut.state_q) != 0) fail("dropped update not idle after its results");  // LMS_IDLE
      if (exp_gain_ovf) cover_drop_ovf++;
    end
    if (late_dropped && (gain_results != count || done_at >= 0))
      fail("update dropped in its stream: division results or update_done_o wrong");

    // quiet gap with new settings
    @(negedge clk);
    cycle++;
    offset_valid = 1'b0;
    gain_valid = 1'b0;
    skew_valid = 1'b0;
    skew_req_next = 1'b0;
    skew_req = 1'b0;
    live = 1'b0;
    repeat ($urandom_range(
        12, 0
    )) begin
      @(negedge clk);
      cycle++;
      #1;
      if (cand_valid || update_done || lms_req_valid) fail("output while idle");
    end
  endtask

  // COVERAGE
  task automatic check_coverage();
    for (int param = 0; param < 3; param++) begin
      for (int value = 0; value < 16; value++) begin
        if (cover_mu[param][value] == 0)
          fail($sformatf("mu %0d of parameter %0d unseen", value, param));
        if (cover_leak[param][value] == 0) begin
          fail($sformatf("leak %0d of parameter %0d unseen", value, param));
        end
      end
      for (int stage = 0; stage < 4; stage++) begin
        if (cover_stage[param][stage] == 0) fail("stage control unseen");
      end
      if (cover_saturated[param] == 0) fail($sformatf("parameter %0d never saturated", param));
    end
    for (int depth = DEPTH_LOG2_MIN; depth <= DEPTH_LOG2_MAX; depth++) begin
      if (cover_depth[depth] == 0) fail("depth unseen");
    end
    if (cover_mode[0] == 0 || cover_mode[1] == 0) fail("a mode unseen");
    if (cover_converged[0] == 0 || cover_converged[1] == 0) fail("convergence outcome unseen");
    if (cover_gain_ovf == 0 || cover_skew_ovf == 0) fail("no divider overflow");
    if (cover_skew_off == 0 || cover_rejects == 0 || cover_drops == 0 || cover_drop_ovf == 0 ||
        cover_late_drops == 0 || cover_late_cands == 0 || cover_late_cands == cover_late_drops)
      fail("case unseen");
    if (cover_stalls == 0) fail("no gain request held by a skew request");
    if (worst_done[MODE_16WAY] != DONE_CLOCKS_16WAY || worst_done[MODE_8WAY] != DONE_CLOCKS_8WAY)
      fail("worst case not reached");
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    worst_done[0] = 0;
    worst_done[1] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (40) @(negedge clk);

    for (int update = 0; update < NUM_UPDATES; update++) begin
      run_update();
    end
    check_coverage();

    $display("updates %0d, 8-way %0d, converged %0d, gain overflow %0d, skew overflow %0d",
             NUM_UPDATES, cover_mode[1], cover_converged[1], cover_gain_ovf, cover_skew_ovf);
    $display("skew off %0d, rejects %0d, drops %0d (gain overflow %0d), held requests %0d",
             cover_skew_off, cover_rejects, cover_drops, cover_drop_ovf, cover_stalls);
    $display("drops in the stream %0d, after a candidate %0d", cover_late_drops, cover_late_cands);
    $display("saturated gain %0d offset %0d skew %0d", cover_saturated[0], cover_saturated[1],
             cover_saturated[2]);
    $display("worst clocks from the last input to done: 16-way %0d, 8-way %0d",
             worst_done[MODE_16WAY], worst_done[MODE_8WAY]);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
