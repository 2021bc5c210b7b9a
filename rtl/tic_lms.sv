// Update engine of the calibration loop, from batch statistics to the candidate stream.
`include "tic_assert.svh"

module tic_lms
  import tic_pkg::*;
#(
    localparam int                KIND_W       = DIV_KIND_W,
    parameter  logic [KIND_W-1:0] SKEW_KIND    = DIV_KIND_SKEW,  // tag of a skew_est request
    parameter  logic [KIND_W-1:0] GAIN_KIND    = DIV_KIND_GAIN,  // tag of a gain request
    localparam int                POWER_W      = STAT_POWER_W,
    localparam int                OFFSET_SUM_W = STAT_OFFSET_W,
    localparam int                DIV_W        = DIV_OPERAND_W,
    localparam int                QUOT_W       = DIV_QUOT_W
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              live_i,
    // batch settings and controls, parameter masks in gain, offset, skew order
    input  mode_e                                             mode_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  batch_cfg_t                                        batch_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stage_ctrls_t                                      stages_i,
    input  logic         [  NUM_PARAMS-1:0]                   reject_i,
    // statistics
    input  logic                                              gain_valid_i,
    input  logic         [NUM_CHANNELS-1:0][     POWER_W-1:0] highpass_sum_i,
    input  logic                                              offset_valid_i,
    input  logic signed  [NUM_CHANNELS-1:0][OFFSET_SUM_W-1:0] offset_sum_i,
    input  logic                                              skew_valid_i,
    input  logic                                              skew_ok_i,
    input  logic                                              skew_req_next_i,
    // shared divider
    output logic                                              div_req_valid_o,
    output logic signed  [       DIV_W-1:0]                   div_num_o,
    output logic         [       DIV_W-1:0]                   div_den_o,
    output logic         [  LANE_IDX_W-1:0]                   div_chan_o,
    output logic         [      KIND_W-1:0]                   div_kind_o,
    input  logic                                              div_valid_i,
    input  logic signed  [      QUOT_W-1:0]                   div_quot_i,
    input  logic                                              div_ovf_i,
    input  logic         [  LANE_IDX_W-1:0]                   div_chan_i,
    input  logic         [      KIND_W-1:0]                   div_kind_i,
    // store and candidates
    input  store_t                                            store_i,
    output logic                                              cand_valid_o,
    output logic         [  LANE_IDX_W-1:0]                   cand_chan_o,
    output chan_param_t                                       cand_o,
    output logic         [  NUM_PARAMS-1:0]                   cand_en_o,
    output logic                                              update_done_o,
    output logic                                              converged_o,
    output logic         [  NUM_PARAMS-1:0]                   rejected_o
);

  localparam int PARAM_GAIN = 0;
  localparam int PARAM_OFFSET = 1;
  localparam int PARAM_SKEW = 2;
  localparam int COUNT_W = LANE_IDX_W + 1;
  localparam int POWER_ACC_W = POWER_W + LANE_IDX_W;
  localparam int OFFSET_ACC_W = OFFSET_SUM_W + LANE_IDX_W;
  localparam int SKEW_ACC_W = SKEW_W + LANE_IDX_W;
  localparam int OFFSET_ERROR_W = OFFSET_SUM_W + 1;
  localparam int SKEW_ERROR_W = SKEW_W + 2;  // T + mean - r
  localparam int SHIFT_W = 6;
  localparam int LEAK_W = SHIFT_CODE_W;
  localparam int CONV_W = CONV_THRESH_W;
  localparam int GAIN_SHIFT_BASE = 2;  // E is twice the relative gain error
  localparam int READ_STAGES = 2;
  localparam int STEP_LATENCY = 7;  // stages of tic_lms_step
  localparam int DONE_DELAY = 2;  // a candidate is in the store two clocks after cand_valid_o
  // clocks from the last statistic or division result to update_done_o
  localparam int DONE_CLOCKS_MAX = 2 + READ_STAGES + STEP_LATENCY + NUM_CHANNELS - 1 + DONE_DELAY;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LANE_IDX_W-1:0] chan_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [OFFSET_SUM_W-1:0] offset_sum_t;
  typedef logic signed [QUOT_W-1:0] quot_t;
  typedef logic signed [DIV_W-1:0] num_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [NUM_PARAMS-1:0] param_mask_t;

  typedef enum logic [2:0] {
    LMS_IDLE      = 3'd0,
    LMS_STATS     = 3'd1,  // waiting for both sums
    LMS_REFERENCE = 3'd2,
    LMS_MEANS     = 3'd3,
    LMS_ISSUE     = 3'd4,
    LMS_RESULTS   = 3'd5,  // waiting for the divisions
    LMS_STREAM    = 3'd6,
    LMS_FINISH    = 3'd7
  } lms_state_e;

  // UPDATE STATE
  lms_state_e state_q;
  lms_state_e state_d;
  logic open_pulse;
  logic eight_way;
  count_t active_count;
  count_t index_q;
  count_t index_d;
  chan_t index_chan;
  logic last_index;
  logic means_ready;
  logic issue_load;
  logic results_done;
  logic stream_start;
  logic drop_end;  // a dropped update has its division results
  logic stream_drop;  // live_i fell during the candidate stream
  logic gain_result;
  logic skew_result;
  logic last_out;
  logic [DONE_DELAY-1:0] done_q;
  mode_e mode_q;

  assign open_pulse = gain_valid_i || offset_valid_i || skew_valid_i;
  assign eight_way = mode_q == MODE_8WAY;
  assign active_count = eight_way ? count_t'(NUM_CHANNELS / 2) : count_t'(NUM_CHANNELS);
  assign index_chan = chan_t'(index_q << eight_way);
  assign last_index = index_q == active_count - count_t'(1);

  // SETTINGS OF THE BATCH
  // Latched when the update opens, so the top may move on to the next batch's settings.
  shift_t [NUM_PARAMS-1:0] shift_q;
  logic [NUM_PARAMS-1:0][LEAK_W-1:0] leak_q;
  logic [CONV_W-1:0] conv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q  <= MODE_16WAY;
      shift_q <= '0;
      leak_q  <= '0;
      conv_q  <= '0;
    end else if (state_q == LMS_IDLE && open_pulse) begin
      mode_q <= mode_i;
      shift_q[PARAM_GAIN] <= shift_t'(GAIN_SHIFT_BASE) + shift_t'(batch_cfg_i.mu_gain);
      shift_q[PARAM_OFFSET] <= shift_t'(batch_cfg_i.depth_log2) +
          shift_t'(batch_cfg_i.mu_offset) - shift_t'(OFFSET_FRAC);
      shift_q[PARAM_SKEW] <= shift_t'(batch_cfg_i.mu_skew);
      leak_q[PARAM_GAIN] <= batch_cfg_i.leak_gain;
      leak_q[PARAM_OFFSET] <= batch_cfg_i.leak_offset;
      leak_q[PARAM_SKEW] <= batch_cfg_i.leak_skew;
      conv_q <= batch_cfg_i.conv_thresh;
    end
  end

  // ARRIVALS
  typedef struct packed {
    logic gain_seen;
    logic offset_seen;
    logic skew_seen;
    logic skew_ok;  // skew divisions follow
    count_t gain_count;
    count_t skew_count;
    logic gain_ovf;
    logic skew_ovf;
  } arrivals_t;

  arrivals_t arrived_q;
  arrivals_t arrived_d;

  assign gain_result = div_valid_i && state_q != LMS_IDLE && div_kind_i == GAIN_KIND;
  assign skew_result = div_valid_i && state_q != LMS_IDLE && div_kind_i == SKEW_KIND;
  assign results_done = arrived_q.gain_count == active_count && arrived_q.skew_seen &&
      (!arrived_q.skew_ok || arrived_q.skew_count == active_count);

  // A dropped update still issues its gain divisions, so that their overflow is reported, and
  // then ends without candidates. A drop that finds the candidate stream running stops it at
  // once.
  assign stream_start = state_q == LMS_RESULTS && results_done && live_i;
  assign drop_end = state_q == LMS_RESULTS && results_done && !live_i;
  assign stream_drop = (state_q == LMS_STREAM || state_q == LMS_FINISH) && !live_i;

  always_comb begin
    arrived_d = arrived_q;
    if (gain_valid_i) arrived_d.gain_seen = 1'b1;
    if (offset_valid_i) arrived_d.offset_seen = 1'b1;
    if (skew_valid_i) begin
      arrived_d.skew_seen = 1'b1;
      arrived_d.skew_ok   = skew_ok_i;
    end
    if (gain_result) begin
      arrived_d.gain_count = arrived_q.gain_count + count_t'(1);
      arrived_d.gain_ovf   = arrived_q.gain_ovf || div_ovf_i;
    end
    if (skew_result) begin
      arrived_d.skew_count = arrived_q.skew_count + count_t'(1);
      arrived_d.skew_ovf   = arrived_q.skew_ovf || div_ovf_i;
    end
    if (drop_end || stream_drop || done_q[DONE_DELAY-1]) arrived_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= arrived_d;
    end
  end

  // CONTROL
  always_comb begin
    state_d = state_q;
    index_d = index_q;
    case (state_q)
      LMS_IDLE: begin
        if (open_pulse) state_d = LMS_STATS;
      end
      LMS_STATS: begin
        if (arrived_q.gain_seen && arrived_q.offset_seen) begin
          state_d = LMS_REFERENCE;
          index_d = '0;
        end
      end
      LMS_REFERENCE: begin
        index_d = index_q + count_t'(1);
        if (last_index) state_d = LMS_MEANS;
      end
      LMS_MEANS: begin
        if (means_ready) begin
          state_d = LMS_ISSUE;
          index_d = '0;
        end
      end
      LMS_ISSUE: begin
        if (issue_load) index_d = index_q + count_t'(1);
        if (index_q == active_count) state_d = LMS_RESULTS;
      end
      LMS_RESULTS: begin
        if (stream_start) begin
          state_d = LMS_STREAM;
          index_d = '0;
        end else if (drop_end) begin
          state_d = LMS_IDLE;
        end
      end
      LMS_STREAM: begin
        index_d = index_q + count_t'(1);
        if (last_index) state_d = LMS_FINISH;
      end
      LMS_FINISH: begin
        if (done_q[DONE_DELAY-1]) state_d = LMS_IDLE;
      end
      default: state_d = LMS_IDLE;
    endcase
    if (stream_drop) state_d = LMS_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LMS_IDLE;
      index_q <= '0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
    end
  end

  // REFERENCE PASS
  // One channel per clock is read and summed. The skew sum covers the even channels in
  // 8-way mode and is read from the store before any candidate of this update lands.
  logic ref_read_q;
  power_t ref_power_q;
  offset_sum_t ref_offset_q;
  skew_t ref_skew_q;
  logic [POWER_ACC_W-1:0] power_acc_q;
  logic signed [OFFSET_ACC_W-1:0] offset_acc_q;
  logic signed [SKEW_ACC_W-1:0] skew_acc_q;

  assign means_ready = state_q == LMS_MEANS && !ref_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_read_q <= 1'b0;
    end else begin
      ref_read_q <= state_q == LMS_REFERENCE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == LMS_REFERENCE) begin
      ref_power_q  <= highpass_sum_i[index_chan];
      ref_offset_q <= offset_sum_t'(offset_sum_i[index_chan]);
      ref_skew_q   <= store_i[index_chan].skew;
    end
    if (state_q == LMS_STATS) begin
      power_acc_q  <= '0;
      offset_acc_q <= '0;
      skew_acc_q   <= '0;
    end else if (ref_read_q) begin
      power_acc_q  <= power_acc_q + POWER_ACC_W'(ref_power_q);
      offset_acc_q <= offset_acc_q + OFFSET_ACC_W'(ref_offset_q);
      skew_acc_q   <= skew_acc_q + SKEW_ACC_W'(ref_skew_q);
    end
  end

  // MEANS
  power_t power_ref_q;
  offset_sum_t offset_ref_q;
  skew_t skew_mean_q;

  always_ff @(posedge clk_i) begin
    if (means_ready) begin
      if (eight_way) begin
        power_ref_q  <= power_t'(power_acc_q >> (LANE_IDX_W - 1));
        offset_ref_q <= offset_sum_t'(offset_acc_q >>> (LANE_IDX_W - 1));
        skew_mean_q  <= skew_t'(skew_acc_q >>> (LANE_IDX_W - 1));
      end else begin
        power_ref_q  <= power_t'(power_acc_q >> LANE_IDX_W);
        offset_ref_q <= offset_sum_t'(offset_acc_q >>> LANE_IDX_W);
        skew_mean_q  <= SKEW_ZERO;
      end
    end
  end

  // GAIN DIVISIONS
  // A channel is not loaded into the request registers while skew_est announces a request
  // for the next clock, so skew requests keep the divider and every request output leaves a
  // flop. The outputs hold between requests and are valid only with div_req_valid_o.
  logic [DIV_W:0] gain_num;
  logic req_valid_q;
  num_t req_num_q;
  chan_t req_chan_q;

  assign issue_load = state_q == LMS_ISSUE && index_q != active_count && !skew_req_next_i;
  assign gain_num   = (DIV_W + 1)'(highpass_sum_i[index_chan]) - (DIV_W + 1)'(power_ref_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= issue_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_load) begin
      req_num_q  <= num_t'(gain_num);
      req_chan_q <= index_chan;
    end
  end

  assign div_req_valid_o = req_valid_q;
  assign div_num_o = req_num_q;
  assign div_den_o = DIV_W'(power_ref_q);
  assign div_chan_o = req_chan_q;
  assign div_kind_o = GAIN_KIND;

  // DIVISION RESULTS
  quot_t [NUM_CHANNELS-1:0] gain_error_q;  // E
  quot_t [NUM_CHANNELS-1:0] skew_target_q;  // T

  always_ff @(posedge clk_i) begin
    if (gain_result) gain_error_q[div_chan_i] <= div_quot_i;
    if (skew_result) skew_target_q[div_chan_i] <= div_quot_i;
  end

  // STREAM ENABLES
  // Stage controls and rejects are taken once as the stream starts, so every channel of
  // one parameter is treated alike.
  param_mask_t auto_q;
  param_mask_t send_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      auto_q <= '0;
      send_q <= '0;
    end else if (stream_start) begin
      auto_q[PARAM_GAIN] <= stages_i.gain == STAGE_AUTO;
      auto_q[PARAM_OFFSET] <= stages_i.offset == STAGE_AUTO;
      auto_q[PARAM_SKEW] <= stages_i.skew == STAGE_AUTO;
      send_q[PARAM_GAIN] <= stages_i.gain == STAGE_AUTO && !reject_i[PARAM_GAIN] &&
          !arrived_q.gain_ovf;
      send_q[PARAM_OFFSET] <= stages_i.offset == STAGE_AUTO && !reject_i[PARAM_OFFSET];
      send_q[PARAM_SKEW] <= stages_i.skew == STAGE_AUTO && !reject_i[PARAM_SKEW] &&
          arrived_q.skew_ok && !arrived_q.skew_ovf;
    end
  end

  // READ
  logic read_valid_q;
  chan_t read_chan_q;
  quot_t read_gain_error_q;
  quot_t read_skew_target_q;
  offset_sum_t read_offset_sum_q;
  chan_param_t read_store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= state_q == LMS_STREAM && !stream_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == LMS_STREAM) begin
      read_chan_q <= index_chan;
      read_gain_error_q <= gain_error_q[index_chan];
      read_skew_target_q <= skew_target_q[index_chan];
      read_offset_sum_q <= offset_sum_t'(offset_sum_i[index_chan]);
      read_store_q <= store_i[index_chan];
    end
  end

  // ERRORS
  logic error_valid_q;
  chan_t error_chan_q;
  quot_t gain_error_in_q;
  logic signed [OFFSET_ERROR_W-1:0] offset_error_q;
  logic signed [SKEW_ERROR_W-1:0] skew_error_q;
  chan_param_t error_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= read_valid_q && !stream_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    error_chan_q <= read_chan_q;
    gain_error_in_q <= read_gain_error_q;
    offset_error_q <= OFFSET_ERROR_W'(read_offset_sum_q) - OFFSET_ERROR_W'(offset_ref_q);
    skew_error_q <= SKEW_ERROR_W'(read_skew_target_q) + SKEW_ERROR_W'(skew_mean_q) -
        SKEW_ERROR_W'(read_store_q.skew);
    error_value_q <= read_store_q;
  end

  // STEPS
  param_mask_t step_small;
  chan_param_t step_cand;

  tic_lms_step #(
      .ERROR_W(QUOT_W),
      .VALUE_W(GAIN_W),
      .NEGATE (1'b1),
      .NEUTRAL(1 << GAIN_FRAC)
  ) u_gain_step (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .error_i(gain_error_in_q),
      .value_i(error_value_q.gain),
      .shift_i(shift_q[PARAM_GAIN]),
      .leak_i (leak_q[PARAM_GAIN]),
      .conv_i (conv_q),
      .cand_o (step_cand.gain),
      .small_o(step_small[PARAM_GAIN])
  );

  tic_lms_step #(
      .ERROR_W(OFFSET_ERROR_W),
      .VALUE_W(OFFSET_W),
      .NEGATE (1'b1),
      .NEUTRAL(0)
  ) u_offset_step (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .error_i(offset_error_q),
      .value_i(error_value_q.offset),
      .shift_i(shift_q[PARAM_OFFSET]),
      .leak_i (leak_q[PARAM_OFFSET]),
      .conv_i (conv_q),
      .cand_o (step_cand.offset),
      .small_o(step_small[PARAM_OFFSET])
  );

  tic_lms_step #(
      .ERROR_W(SKEW_ERROR_W),
      .VALUE_W(SKEW_W),
      .NEGATE (1'b0),
      .NEUTRAL(0)
  ) u_skew_step (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .error_i(skew_error_q),
      .value_i(error_value_q.skew),
      .shift_i(shift_q[PARAM_SKEW]),
      .leak_i (leak_q[PARAM_SKEW]),
      .conv_i (conv_q),
      .cand_o (step_cand.skew),
      .small_o(step_small[PARAM_SKEW])
  );

  // SIDEBAND
  logic  [STEP_LATENCY-1:0] side_valid_q;
  chan_t [STEP_LATENCY-1:0] side_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else if (stream_drop) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[STEP_LATENCY-2:0], error_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    side_chan_q <= {side_chan_q[STEP_LATENCY-2:0], error_chan_q};
  end

  assign cand_valid_o = side_valid_q[STEP_LATENCY-1];
  assign cand_chan_o = side_chan_q[STEP_LATENCY-1];
  assign cand_o = step_cand;
  assign cand_en_o = send_q;

  // DONE AND CONVERGENCE
  // Only parameters that are sent count, so an update that sends none is converged. A
  // rejected or overflowed parameter in automatic mode is reported as rejected instead.
  count_t out_count_q;
  logic   conv_run_q;
  logic   converged_q;
  logic   item_conv;

  assign item_conv = (send_q & ~step_small) == '0;
  assign last_out  = cand_valid_o && out_count_q == active_count - count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
      conv_run_q <= 1'b1;
      converged_q <= 1'b0;
      done_q <= '0;
    end else begin
      if (stream_start) begin
        out_count_q <= '0;
        conv_run_q  <= 1'b1;
      end else if (cand_valid_o) begin
        out_count_q <= out_count_q + count_t'(1);
        conv_run_q  <= conv_run_q && item_conv;
      end
      if (stream_drop) begin
        done_q <= '0;
      end else begin
        done_q <= {done_q[DONE_DELAY-2:0], last_out};
      end
      if (done_q[DONE_DELAY-2]) begin
        converged_q <= conv_run_q;
      end
    end
  end

  assign update_done_o = done_q[DONE_DELAY-1];
  assign converged_o   = converged_q;
  assign rejected_o    = auto_q & ~send_q;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  localparam int SINCE_W = $clog2(DONE_CLOCKS_MAX + 2);
  localparam int MU_MAX = (1 << SHIFT_CODE_W) - 1;

  logic [SINCE_W-1:0] since_input_q;
  logic input_event;
  logic depth_ok;
  logic issue_waits;

  assign input_event = open_pulse || gain_result || skew_result;
  assign depth_ok = batch_cfg_i.depth_log2 >= DEPTH_LOG2_W'(DEPTH_LOG2_MIN) &&
      batch_cfg_i.depth_log2 <= DEPTH_LOG2_W'(DEPTH_LOG2_MAX);
  assign issue_waits = state_q == LMS_ISSUE && index_q != active_count && skew_req_next_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_input_q <= '0;
    end else if (input_event) begin
      since_input_q <= SINCE_W'(1);
    end else if (state_q != LMS_IDLE && since_input_q != '1) begin
      since_input_q <= since_input_q + SINCE_W'(1);
    end
  end

  `TIC_ASSERT_INIT(done_delay_holds_convergence, DONE_DELAY >= 2)
  `TIC_ASSERT_INIT(depth_fits_shift, DEPTH_LOG2_MAX + MU_MAX - OFFSET_FRAC < (1 << SHIFT_W))
  `TIC_ASSERT(done_within_bound, clk_i, rst_ni,
              update_done_o |-> since_input_q <= SINCE_W'(DONE_CLOCKS_MAX))
  `TIC_ASSERT(channel_held_while_waiting, clk_i, rst_ni,
              issue_waits |=> state_q == LMS_ISSUE && $stable(index_q) && $stable(power_ref_q))
  `TIC_ASSERT(depth_in_range, clk_i, rst_ni, state_q == LMS_IDLE && open_pulse |-> depth_ok)
  `TIC_ASSERT(one_gain_sum_per_update, clk_i, rst_ni, gain_valid_i |-> !arrived_q.gain_seen)
  `TIC_ASSERT(one_offset_sum_per_update, clk_i, rst_ni, offset_valid_i |-> !arrived_q.offset_seen)
  `TIC_ASSERT(one_skew_result_per_update, clk_i, rst_ni, skew_valid_i |-> !arrived_q.skew_seen)
  `TIC_ASSERT(no_statistics_at_done, clk_i, rst_ni, update_done_o |-> !open_pulse)
  `TIC_ASSERT(gain_numerator_fits, clk_i, rst_ni,
              issue_load |-> gain_num[DIV_W] == gain_num[DIV_W-1])
  `TIC_ASSERT(results_on_active_channels, clk_i, rst_ni,
              (gain_result || skew_result) && eight_way |-> !div_chan_i[0])
  `TIC_ASSERT(gain_results_counted, clk_i, rst_ni,
              gain_result |-> arrived_q.gain_count < active_count)
  `TIC_ASSERT(skew_results_counted, clk_i, rst_ni,
              skew_result |-> arrived_q.skew_count < active_count)
  `TIC_ASSERT(skew_results_expected, clk_i, rst_ni,
              arrived_q.skew_seen && !arrived_q.skew_ok |-> arrived_q.skew_count == '0)
  `TIC_ASSERT(candidates_in_stream, clk_i, rst_ni,
              cand_valid_o |-> state_q == LMS_STREAM || state_q == LMS_FINISH)
  `TIC_ASSERT(done_after_every_channel, clk_i, rst_ni,
              update_done_o |-> state_q == LMS_FINISH && out_count_q == active_count)
  `TIC_ASSERT(idle_after_done, clk_i, rst_ni, update_done_o |=> state_q == LMS_IDLE)
  `TIC_ASSERT(stream_stops_on_drop, clk_i, rst_ni,
              stream_drop |=> state_q == LMS_IDLE && !cand_valid_o && !update_done_o)
  `TIC_ASSERT(live_opens_idle, clk_i, rst_ni, $rose(live_i) |-> state_q == LMS_IDLE)
  `TIC_ASSERT(done_pulse, clk_i, rst_ni, update_done_o |=> !update_done_o)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
