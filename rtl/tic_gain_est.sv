// Per-channel highpass and broadband power sums over each batch, and the impulse mask.
`include "tic_assert.svh"

module tic_gain_est
  import tic_pkg::*;
#(
    localparam int POWER_W = 49
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  beat_t                                      beat_i,
    input  logic       [    SAMPLE_W-1:0]              impulse_thresh_i,  // on |h|, in sample LSBs
    output lane_mask_t                                 impulse_o,
    output logic                                       sums_valid_o,
    output logic       [NUM_CHANNELS-1:0][POWER_W-1:0] highpass_sum_o,
    output logic       [NUM_CHANNELS-1:0][POWER_W-1:0] broadband_sum_o
);

  localparam int HALF_LANES = NUM_LANES / 2;
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int DIFF_SQ_W = 2 * SAMPLE_W;  // (x - x_prev)^2 < 2^32
  localparam int SAMPLE_SQ_W = 2 * SAMPLE_W - 1;  // x^2 <= 2^30
  localparam int LOW_W = DIFF_SQ_W + 2;  // split point of the accumulators
  localparam int DIFF_ACC_W = POWER_W + 2;  // sums of 4 h^2
  localparam int DIFF_TOP_W = DIFF_ACC_W - LOW_W;
  localparam int POWER_TOP_W = POWER_W - LOW_W;
  localparam int COUNT_W = DEPTH_LOG2_MAX + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [DIFF_TOP_W-1:0] diff_top_t;
  typedef logic [POWER_TOP_W-1:0] power_top_t;
  typedef logic [DIFF_ACC_W-1:0] diff_acc_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SAMPLE_W-1:0] thresh_t;

  typedef struct packed {
    logic  valid;
    mode_e mode;
    logic  accum;
    logic  first;
    logic  last;
    logic  prev_ok;  // the previous slot held a valid beat of the same mode
  } ctrl_t;

  // BATCH CONTROL
  logic   accum;
  count_t count;
  logic   history_q;
  mode_e  history_mode_q;
  logic   bubble;
  ctrl_t  in_ctrl;

  tic_batch_window u_window (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .side_i (beat_i.side),
      .accum_o(accum),
      .count_o(count)
  );

  assign bubble = beat_i.side.slot && !beat_i.side.valid;

  always_comb begin
    in_ctrl.valid = beat_i.side.valid;
    in_ctrl.mode = beat_i.side.mode;
    in_ctrl.accum = accum;
    in_ctrl.first = beat_i.side.batch_first;
    in_ctrl.last = beat_i.side.batch_last;
    in_ctrl.prev_ok = history_q && history_mode_q == beat_i.side.mode;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= 1'b0;
      history_mode_q <= MODE_16WAY;
    end else begin
      if (beat_i.side.valid) begin
        history_q <= 1'b1;
        history_mode_q <= beat_i.side.mode;
      end else if (bubble) begin
        history_q <= 1'b0;
      end
    end
  end

  // INPUT STAGE
  ctrl_t   in_ctrl_q;
  lanes_t  in_data_q;
  lanes_t  prev_data_q;  // lanes of the previous valid beat
  thresh_t in_thresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ctrl_q <= '0;
    end else begin
      in_ctrl_q <= in_ctrl;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q   <= beat_i.data;
    in_thresh_q <= impulse_thresh_i;
    if (in_ctrl_q.valid) begin
      prev_data_q <= in_data_q;
    end
  end

  // DIFFERENCES
  // In 8-way mode lane j + 8 follows lane j of its own beat, and lane j follows lane j + 8
  // of the previous beat.
  ctrl_t diff_ctrl_q;
  diff_t [NUM_LANES-1:0] diff_q;
  lanes_t diff_data_q;
  lane_mask_t diff_known_q;
  thresh_t diff_thresh_q;
  lanes_t earlier;
  lane_mask_t known;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      earlier[lane] = prev_data_q[lane];
      known[lane]   = in_ctrl_q.prev_ok;
      if (in_ctrl_q.mode == MODE_8WAY) begin
        if (lane < HALF_LANES) begin
          earlier[lane] = prev_data_q[lane+HALF_LANES];
        end else begin
          earlier[lane] = in_data_q[lane-HALF_LANES];
          known[lane]   = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_ctrl_q <= '0;
    end else begin
      diff_ctrl_q <= in_ctrl_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      diff_q[lane] <= DIFF_W'(in_data_q[lane]) - DIFF_W'(earlier[lane]);
    end
    diff_data_q   <= in_data_q;
    diff_known_q  <= known;
    diff_thresh_q <= in_thresh_q;
  end

  // SQUARES AND IMPULSES
  ctrl_t square_ctrl_q;
  logic [NUM_LANES-1:0][DIFF_SQ_W-1:0] diff_sq_q;
  logic [NUM_LANES-1:0][SAMPLE_SQ_W-1:0] sample_sq_q;
  lane_mask_t impulse_q;
  logic [NUM_LANES-1:0][DIFF_W-1:0] diff_mag;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      diff_mag[lane] = diff_q[lane][DIFF_W-1] ? DIFF_W'(-diff_q[lane]) : DIFF_W'(diff_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_ctrl_q <= '0;
      impulse_q <= '0;
    end else begin
      square_ctrl_q <= diff_ctrl_q;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        impulse_q[lane] <= diff_ctrl_q.valid && diff_known_q[lane] &&
            (diff_mag[lane] > {diff_thresh_q, 1'b0});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      diff_sq_q[lane] <= DIFF_SQ_W'((2 * DIFF_W)'(diff_q[lane]) * (2 * DIFF_W)'(diff_q[lane]));
      sample_sq_q[lane] <= SAMPLE_SQ_W'(
          (2 * SAMPLE_W)'(diff_data_q[lane]) * (2 * SAMPLE_W)'(diff_data_q[lane]));
    end
  end

  // CHANNEL ADDENDS
  ctrl_t add_ctrl_q;
  low_t [NUM_CHANNELS-1:0] diff_add_q;
  low_t [NUM_CHANNELS-1:0] power_add_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_ctrl_q <= '0;
    end else begin
      add_ctrl_q <= square_ctrl_q;
    end
  end

  tic_lane_fold #(
      .IN_W       (DIFF_SQ_W),
      .OUT_W      (LOW_W),
      .SIGN_EXTEND(1'b0)
  ) u_diff_fold (
      .clk_i     (clk_i),
      .mode_i    (square_ctrl_q.mode),
      .lanes_i   (diff_sq_q),
      .channels_o(diff_add_q)
  );

  tic_lane_fold #(
      .IN_W       (SAMPLE_SQ_W),
      .OUT_W      (LOW_W),
      .SIGN_EXTEND(1'b0)
  ) u_power_fold (
      .clk_i     (clk_i),
      .mode_i    (square_ctrl_q.mode),
      .lanes_i   (sample_sq_q),
      .channels_o(power_add_q)
  );

  // ACCUMULATORS
  // The carry out of the low part enters the top part one clock later, and the sum is read
  // only after that clock.
  low_t [NUM_CHANNELS-1:0] diff_low_q;
  diff_top_t [NUM_CHANNELS-1:0] diff_top_q;
  logic [NUM_CHANNELS-1:0] diff_carry_q;
  low_t [NUM_CHANNELS-1:0] power_low_q;
  power_top_t [NUM_CHANNELS-1:0] power_top_q;
  logic [NUM_CHANNELS-1:0] power_carry_q;
  logic [NUM_CHANNELS-1:0][LOW_W:0] diff_low_sum;
  logic [NUM_CHANNELS-1:0][LOW_W:0] power_low_sum;
  logic [NUM_CHANNELS-1:0][DIFF_TOP_W:0] diff_top_sum;
  logic [NUM_CHANNELS-1:0][POWER_TOP_W:0] power_top_sum;
  logic acc_last_q;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      diff_low_sum[channel] = (LOW_W + 1)'(diff_low_q[channel]) + (LOW_W + 1)'(diff_add_q[channel]);
      power_low_sum[channel] =
          (LOW_W + 1)'(power_low_q[channel]) + (LOW_W + 1)'(power_add_q[channel]);
      diff_top_sum[channel] =
          (DIFF_TOP_W + 1)'(diff_top_q[channel]) + (DIFF_TOP_W + 1)'(diff_carry_q[channel]);
      power_top_sum[channel] =
          (POWER_TOP_W + 1)'(power_top_q[channel]) + (POWER_TOP_W + 1)'(power_carry_q[channel]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_last_q <= 1'b0;
    end else begin
      acc_last_q <= add_ctrl_q.accum && add_ctrl_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (add_ctrl_q.accum && add_ctrl_q.first) begin
        diff_low_q[channel] <= diff_add_q[channel];
        diff_top_q[channel] <= '0;
        diff_carry_q[channel] <= 1'b0;
        power_low_q[channel] <= power_add_q[channel];
        power_top_q[channel] <= '0;
        power_carry_q[channel] <= 1'b0;
      end else begin
        diff_top_q[channel]  <= diff_top_sum[channel][DIFF_TOP_W-1:0];
        power_top_q[channel] <= power_top_sum[channel][POWER_TOP_W-1:0];
        if (add_ctrl_q.accum) begin
          {diff_carry_q[channel], diff_low_q[channel]}   <= diff_low_sum[channel];
          {power_carry_q[channel], power_low_q[channel]} <= power_low_sum[channel];
        end else begin
          diff_carry_q[channel]  <= 1'b0;
          power_carry_q[channel] <= 1'b0;
        end
      end
    end
  end

  // RESULTS
  // The difference sums hold 4 h^2, so dropping two bits gives floor(sum of h^2).
  logic sums_valid_q;
  power_t [NUM_CHANNELS-1:0] highpass_sum_q;
  power_t [NUM_CHANNELS-1:0] broadband_sum_q;
  diff_acc_t [NUM_CHANNELS-1:0] diff_total;
  power_t [NUM_CHANNELS-1:0] power_total;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      diff_total[channel]  = {diff_top_sum[channel][DIFF_TOP_W-1:0], diff_low_q[channel]};
      power_total[channel] = {power_top_sum[channel][POWER_TOP_W-1:0], power_low_q[channel]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q <= 1'b0;
      highpass_sum_q <= '0;
      broadband_sum_q <= '0;
    end else begin
      sums_valid_q <= acc_last_q;
      if (acc_last_q) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          highpass_sum_q[channel]  <= diff_total[channel][DIFF_ACC_W-1:2];
          broadband_sum_q[channel] <= power_total[channel];
        end
      end
    end
  end

  assign impulse_o = impulse_q;
  assign sums_valid_o = sums_valid_q;
  assign highpass_sum_o = highpass_sum_q;
  assign broadband_sum_o = broadband_sum_q;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  localparam int DIFF_SQ_LOG2 = 2 * SAMPLE_W;  // bound of one (x - x_prev)^2
  localparam int SAMPLE_SQ_LOG2 = 2 * SAMPLE_W - 2;  // bound of one x^2

  logic [NUM_CHANNELS-1:0] top_overflow;
  logic [NUM_CHANNELS-1:0] odd_busy;
  logic [NUM_CHANNELS-1:0] over_bound;
  logic [  DIFF_ACC_W-1:0] diff_bound;
  logic [  DIFF_ACC_W-1:0] power_bound;

  assign diff_bound  = DIFF_ACC_W'(count) << DIFF_SQ_LOG2;
  assign power_bound = DIFF_ACC_W'(count) << SAMPLE_SQ_LOG2;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      top_overflow[channel] = diff_top_sum[channel][DIFF_TOP_W] ||
          power_top_sum[channel][POWER_TOP_W];
      over_bound[channel] = diff_total[channel] > diff_bound ||
          DIFF_ACC_W'(power_total[channel]) > power_bound;
      odd_busy[channel] = (channel % 2 == 1) && (diff_add_q[channel] != '0 ||
          power_add_q[channel] != '0);
    end
  end

  // The clock may be gated through a reset, so a sample before the reset must not serve as the
  // previous value of the first edge after it.
  logic live_q;  // a clock edge has passed since reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  `TIC_ASSERT_INIT(addends_fit_low_part, LOW_W > DIFF_SQ_W && LOW_W > SAMPLE_SQ_W + 1)
  `TIC_ASSERT_INIT(sums_hold_largest_batch, DEPTH_LOG2_MAX + SAMPLE_SQ_LOG2 < POWER_W)
  `TIC_ASSERT(no_accumulator_overflow, clk_i, rst_ni, top_overflow == '0)
  `TIC_ASSERT(sums_within_bound, clk_i, rst_ni, acc_last_q |-> over_bound == '0)
  `TIC_ASSERT(batch_has_predecessor, clk_i, rst_ni, add_ctrl_q.accum |-> add_ctrl_q.prev_ok)
  `TIC_ASSERT(no_impulse_in_bubble, clk_i, rst_ni, !square_ctrl_q.valid |-> impulse_o == '0)
  `TIC_ASSERT(sums_pulse, clk_i, rst_ni, sums_valid_o |=> !sums_valid_o)
  `TIC_ASSERT(sums_hold_between_pulses, clk_i, rst_ni,
              live_q && !sums_valid_o |-> $stable(highpass_sum_o) && $stable(broadband_sum_o))
  `TIC_ASSERT(odd_channels_idle_in_8way, clk_i, rst_ni,
              add_ctrl_q.valid && add_ctrl_q.mode == MODE_8WAY |-> odd_busy == '0)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
