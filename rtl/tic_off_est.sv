// Per-channel sample sums over each batch for the offset estimate.
`include "tic_assert.svh"

module tic_off_est
  import tic_pkg::*;
#(
    localparam int OFFSET_SUM_W = STAT_OFFSET_W
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  beat_t                                            beat_i,
    output logic                                             sums_valid_o,
    output logic signed [NUM_CHANNELS-1:0][OFFSET_SUM_W-1:0] offset_sum_o
);

  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int COUNT_W = DEPTH_LOG2_MAX + 1;

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [OFFSET_SUM_W-1:0] sum_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic  valid;
    mode_e mode;
    logic  accum;
    logic  first;
    logic  last;
  } ctrl_t;

  // BATCH CONTROL
  logic   accum;
  count_t count;
  ctrl_t  in_ctrl;

  tic_batch_window u_window (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .side_i (beat_i.side),
      .accum_o(accum),
      .count_o(count)
  );

  always_comb begin
    in_ctrl.valid = beat_i.side.valid;
    in_ctrl.mode  = beat_i.side.mode;
    in_ctrl.accum = accum;
    in_ctrl.first = beat_i.side.batch_first;
    in_ctrl.last  = beat_i.side.batch_last;
  end

  // INPUT STAGE
  ctrl_t  in_ctrl_q;
  lanes_t in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ctrl_q <= '0;
    end else begin
      in_ctrl_q <= in_ctrl;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= beat_i.data;
  end

  // CHANNEL ADDENDS
  ctrl_t add_ctrl_q;
  pair_t [NUM_CHANNELS-1:0] add_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_ctrl_q <= '0;
    end else begin
      add_ctrl_q <= in_ctrl_q;
    end
  end

  tic_lane_fold #(
      .IN_W       (SAMPLE_W),
      .OUT_W      (PAIR_W),
      .SIGN_EXTEND(1'b1)
  ) u_fold (
      .clk_i     (clk_i),
      .mode_i    (in_ctrl_q.mode),
      .lanes_i   (in_data_q),
      .channels_o(add_q)
  );

  // ACCUMULATORS
  sum_t [NUM_CHANNELS-1:0] acc_q;
  logic acc_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_last_q <= 1'b0;
    end else begin
      acc_last_q <= add_ctrl_q.accum && add_ctrl_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (add_ctrl_q.accum) begin
        acc_q[channel] <= (add_ctrl_q.first ? '0 : acc_q[channel]) + OFFSET_SUM_W'(add_q[channel]);
      end
    end
  end

  // RESULTS
  logic sums_valid_q;
  sum_t [NUM_CHANNELS-1:0] offset_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q <= 1'b0;
      offset_sum_q <= '0;
    end else begin
      sums_valid_q <= acc_last_q;
      if (acc_last_q) begin
        offset_sum_q <= acc_q;
      end
    end
  end

  assign sums_valid_o = sums_valid_q;
  assign offset_sum_o = offset_sum_q;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  localparam int WIDE_W = OFFSET_SUM_W + 1;

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic [NUM_CHANNELS-1:0] acc_overflow;
  logic [NUM_CHANNELS-1:0] over_bound;
  logic [NUM_CHANNELS-1:0] odd_busy;
  wide_t wide_sum;
  wide_t bound;

  assign bound = wide_t'(count) <<< (SAMPLE_W - 1);

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      wide_sum = (add_ctrl_q.first ? '0 : wide_t'(acc_q[channel])) + wide_t'(add_q[channel]);
      acc_overflow[channel] = add_ctrl_q.accum && (wide_sum[WIDE_W-1] != wide_sum[OFFSET_SUM_W-1]);
      over_bound[channel] = wide_t'(acc_q[channel]) > bound || wide_t'(acc_q[channel]) < -bound;
      odd_busy[channel] = (channel % 2 == 1) && add_q[channel] != '0;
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

  `TIC_ASSERT_INIT(sums_hold_largest_batch, DEPTH_LOG2_MAX + SAMPLE_W <= OFFSET_SUM_W)
  `TIC_ASSERT(no_accumulator_overflow, clk_i, rst_ni, acc_overflow == '0)
  `TIC_ASSERT(sums_within_bound, clk_i, rst_ni, acc_last_q |-> over_bound == '0)
  `TIC_ASSERT(sums_pulse, clk_i, rst_ni, sums_valid_o |=> !sums_valid_o)
  `TIC_ASSERT(sums_hold_between_pulses, clk_i, rst_ni, live_q && !sums_valid_o |-> $stable
                                                       (offset_sum_o))
  `TIC_ASSERT(odd_channels_idle_in_8way, clk_i, rst_ni,
              add_ctrl_q.valid && add_ctrl_q.mode == MODE_8WAY |-> odd_busy == '0)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
