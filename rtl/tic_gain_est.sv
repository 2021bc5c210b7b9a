// Per-channel highpass power sums over each batch, from the lane squares of tic_qual.
`include "tic_assert.svh"

module tic_gain_est
  import tic_pkg::*;
#(
    localparam int POWER_W   = STAT_POWER_W,
    localparam int DIFF_SQ_W = 2 * SAMPLE_W   // (x - x_prev)^2 < 2^32
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only validity, slot, mode and batch markers are read
    input  beat_side_t                                   side_i,         // beat of the squares
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [   NUM_LANES-1:0][DIFF_SQ_W-1:0] diff_sq_i,
    output logic                                         sums_valid_o,
    output logic       [NUM_CHANNELS-1:0][  POWER_W-1:0] highpass_sum_o
);

  localparam int LOW_W = DIFF_SQ_W + 2;  // split point of the accumulators
  localparam int DIFF_ACC_W = POWER_W + 2;  // sums of 4 h^2
  localparam int DIFF_TOP_W = DIFF_ACC_W - LOW_W;
  localparam int COUNT_W = DEPTH_LOG2_MAX + 1;

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [DIFF_TOP_W-1:0] diff_top_t;
  typedef logic [DIFF_ACC_W-1:0] diff_acc_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic  valid;
    mode_e mode;
    logic  accum;
    logic  first;
    logic  last;
  } ctrl_t;

  // BATCH CONTROL
  // The squares and their beat come from flops of the ungated clock, and every stage below
  // takes them on this unit's own clock, so a gated clock only ever drops whole beats.
  logic   accum;
  count_t count;
  ctrl_t  in_ctrl;

  tic_batch_window u_window (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .side_i (side_i),
      .accum_o(accum),
      .count_o(count)
  );

  always_comb begin
    in_ctrl.valid = side_i.valid;
    in_ctrl.mode  = side_i.mode;
    in_ctrl.accum = accum;
    in_ctrl.first = side_i.batch_first;
    in_ctrl.last  = side_i.batch_last;
  end

  // CHANNEL ADDENDS
  ctrl_t add_ctrl_q;
  low_t [NUM_CHANNELS-1:0] diff_add_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_ctrl_q <= '0;
    end else begin
      add_ctrl_q <= in_ctrl;
    end
  end

  tic_lane_fold #(
      .IN_W       (DIFF_SQ_W),
      .OUT_W      (LOW_W),
      .SIGN_EXTEND(1'b0)
  ) u_diff_fold (
      .clk_i     (clk_i),
      .mode_i    (side_i.mode),
      .lanes_i   (diff_sq_i),
      .channels_o(diff_add_q)
  );

  // ACCUMULATORS
  // The carry out of the low part enters the top part one clock later, and the sum is read
  // only after that clock.
  low_t [NUM_CHANNELS-1:0] diff_low_q;
  diff_top_t [NUM_CHANNELS-1:0] diff_top_q;
  logic [NUM_CHANNELS-1:0] diff_carry_q;
  logic [NUM_CHANNELS-1:0][LOW_W:0] diff_low_sum;
  logic [NUM_CHANNELS-1:0][DIFF_TOP_W:0] diff_top_sum;
  logic acc_last_q;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      diff_low_sum[channel] = (LOW_W + 1)'(diff_low_q[channel]) + (LOW_W + 1)'(diff_add_q[channel]);
      diff_top_sum[channel] =
          (DIFF_TOP_W + 1)'(diff_top_q[channel]) + (DIFF_TOP_W + 1)'(diff_carry_q[channel]);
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
        diff_low_q[channel]   <= diff_add_q[channel];
        diff_top_q[channel]   <= '0;
        diff_carry_q[channel] <= 1'b0;
      end else begin
        diff_top_q[channel] <= diff_top_sum[channel][DIFF_TOP_W-1:0];
        if (add_ctrl_q.accum) begin
          {diff_carry_q[channel], diff_low_q[channel]} <= diff_low_sum[channel];
        end else begin
          diff_carry_q[channel] <= 1'b0;
        end
      end
    end
  end

  // RESULTS
  // The difference sums hold 4 h^2, so dropping two bits gives floor(sum of h^2).
  logic sums_valid_q;
  power_t [NUM_CHANNELS-1:0] highpass_sum_q;
  diff_acc_t [NUM_CHANNELS-1:0] diff_total;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      diff_total[channel] = {diff_top_sum[channel][DIFF_TOP_W-1:0], diff_low_q[channel]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q   <= 1'b0;
      highpass_sum_q <= '0;
    end else begin
      sums_valid_q <= acc_last_q;
      if (acc_last_q) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          highpass_sum_q[channel] <= diff_total[channel][DIFF_ACC_W-1:2];
        end
      end
    end
  end

  assign sums_valid_o   = sums_valid_q;
  assign highpass_sum_o = highpass_sum_q;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  localparam int DIFF_SQ_LOG2 = 2 * SAMPLE_W;  // bound of one (x - x_prev)^2

  logic [NUM_CHANNELS-1:0] top_overflow;
  logic [NUM_CHANNELS-1:0] odd_busy;
  logic [NUM_CHANNELS-1:0] over_bound;
  logic [  DIFF_ACC_W-1:0] diff_bound;

  assign diff_bound = DIFF_ACC_W'(count) << DIFF_SQ_LOG2;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      top_overflow[channel] = diff_top_sum[channel][DIFF_TOP_W];
      over_bound[channel] = diff_total[channel] > diff_bound;
      odd_busy[channel] = (channel % 2 == 1) && (diff_add_q[channel] != '0);
    end
  end

  // A square without a known predecessor is zero, so a batch must never start on one. The
  // history runs on this unit's clock, like the window, so a clock gated across a mode change
  // leaves it with the old mode.
  logic  history_q;
  mode_e history_mode_q;
  logic  add_prev_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= 1'b0;
      history_mode_q <= MODE_16WAY;
      add_prev_ok_q <= 1'b0;
    end else begin
      add_prev_ok_q <= history_q && history_mode_q == side_i.mode;
      if (side_i.valid) begin
        history_q <= 1'b1;
        history_mode_q <= side_i.mode;
      end else if (side_i.slot) begin
        history_q <= 1'b0;
      end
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

  `TIC_ASSERT_INIT(addends_fit_low_part, LOW_W > DIFF_SQ_W)
  `TIC_ASSERT_INIT(sums_hold_largest_batch, DEPTH_LOG2_MAX + DIFF_SQ_LOG2 < DIFF_ACC_W)
  `TIC_ASSERT(no_accumulator_overflow, clk_i, rst_ni, top_overflow == '0)
  `TIC_ASSERT(sums_within_bound, clk_i, rst_ni, acc_last_q |-> over_bound == '0)
  `TIC_ASSERT(batch_has_predecessor, clk_i, rst_ni, add_ctrl_q.accum |-> add_prev_ok_q)
  `TIC_ASSERT(sums_pulse, clk_i, rst_ni, sums_valid_o |=> !sums_valid_o)
  `TIC_ASSERT(sums_hold_between_pulses, clk_i, rst_ni, live_q && !sums_valid_o |-> $stable
                                                       (highpass_sum_o))
  `TIC_ASSERT(odd_channels_idle_in_8way, clk_i, rst_ni,
              add_ctrl_q.valid && add_ctrl_q.mode == MODE_8WAY |-> odd_busy == '0)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
