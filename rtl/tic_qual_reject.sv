// Batch-end rejects from the spread of each statistic over the active channels.
`include "tic_assert.svh"

module tic_qual_reject
  import tic_pkg::*;
  import tic_qual_pkg::*;
#(
    parameter int POWER_W      = STAT_POWER_W,
    parameter int OFFSET_SUM_W = STAT_OFFSET_W,
    parameter int SKEW_SUM_W   = STAT_SKEW_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic collect_i,  // last beat of a batch
    input logic sub_end_i,  // it ends a sub-block
    input logic verdict_i,  // that sub-block's test
    input logic bad_i,  // abort cause in batch
    input mode_e mode_i,
    input logic [DEPTH_LOG2_W-1:0] depth_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the spread limits are read
    input qual_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic track_i,  // offset track limit in force in this clock
    input logic gain_valid_i,
    input logic [NUM_CHANNELS-1:0][POWER_W-1:0] highpass_sum_i,
    input logic offset_valid_i,
    input logic [NUM_CHANNELS-1:0][OFFSET_SUM_W-1:0] offset_sum_i,
    input logic skew_valid_i,
    input logic [NUM_CHANNELS-1:0][SKEW_SUM_W-1:0] skew_sum_i,
    output logic reject_valid_o,
    output part_mask_t reject_o
);

  localparam int SPREAD_SHIFT = 8;  // limits in 1/256 of the mean
  localparam int OFFSET_LOOSE_SHIFT = 4;  // QUAL_SPREAD.OFFSET in 16 LSBs
  localparam int OFFSET_TIGHT_SHIFT = 4;  // QUAL_SPREAD.OFFSET_TRACK in 1/16 LSB
  localparam int COLLECT_MAX = 96;  // clocks from the last beat to the reject, asserted
  localparam int AGE_W = $clog2(COLLECT_MAX + 1);

  // SPREADS
  localparam int GAIN_SUM_W = POWER_W + LANE_IDX_W;
  localparam int SKEW_TOTAL_W = SKEW_SUM_W + LANE_IDX_W;
  localparam int OFFSET_TOTAL_W = OFFSET_SUM_W + LANE_IDX_W;
  localparam int GAIN_CMP_W = GAIN_SUM_W + SPREAD_W;
  localparam int SKEW_CMP_W = SKEW_TOTAL_W + SPREAD_W;
  localparam int OFFSET_CMP_W = OFFSET_SUM_W + OFFSET_TIGHT_SHIFT + 1;

  logic gain_done;
  logic [POWER_W-1:0] gain_spread;
  logic [GAIN_SUM_W-1:0] gain_sum;
  logic skew_done;
  logic [SKEW_SUM_W-1:0] skew_spread;
  logic [SKEW_TOTAL_W-1:0] skew_sum;
  logic offset_done;
  logic [OFFSET_SUM_W-1:0] offset_spread;
  /* verilator lint_off UNUSEDSIGNAL */  // the offset limits need no mean
  logic [OFFSET_TOTAL_W-1:0] offset_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  tic_qual_spread #(
      .VALUE_W(POWER_W),
      .SIGNED (1'b0)
  ) u_gain_spread (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (gain_valid_i),
      .mode_i  (mode_i),
      .values_i(highpass_sum_i),
      .done_o  (gain_done),
      .spread_o(gain_spread),
      .sum_o   (gain_sum)
  );

  tic_qual_spread #(
      .VALUE_W(OFFSET_SUM_W),
      .SIGNED (1'b1)
  ) u_offset_spread (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (offset_valid_i),
      .mode_i  (mode_i),
      .values_i(offset_sum_i),
      .done_o  (offset_done),
      .spread_o(offset_spread),
      .sum_o   (offset_sum)
  );

  tic_qual_spread #(
      .VALUE_W(SKEW_SUM_W),
      .SIGNED (1'b0)
  ) u_skew_spread (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (skew_valid_i),
      .mode_i  (mode_i),
      .values_i(skew_sum_i),
      .done_o  (skew_done),
      .spread_o(skew_spread),
      .sum_o   (skew_sum)
  );

  // LIMITS
  // Relative limits compare (max - min) 256 C against limit * sum, so no mean is formed. The
  // product is registered on both sides.
  /* verilator lint_off UNUSEDSIGNAL */  // only the spread limits are read
  qual_cfg_t limits_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic track_q;
  logic track;
  logic collect_1_q;  // first clock after the last beat
  logic [LANE_IDX_W-1:0] mean_shift;
  logic [GAIN_CMP_W-1:0] gain_lhs_q;
  logic [GAIN_CMP_W-1:0] gain_rhs_q;
  logic [SKEW_CMP_W-1:0] skew_lhs_q;
  logic [SKEW_CMP_W-1:0] skew_rhs_q;
  logic gain_step_q;
  logic skew_step_q;
  logic gain_reject_q;
  logic skew_reject_q;
  logic offset_reject_q;
  logic gain_ready_q;
  logic skew_ready_q;
  logic offset_ready_q;
  logic [OFFSET_CMP_W-1:0] offset_loose;
  logic [OFFSET_CMP_W-1:0] offset_tight;
  logic [OFFSET_CMP_W-1:0] offset_scaled;

  assign mean_shift = (mode_i == MODE_8WAY) ? LANE_IDX_W'(SPREAD_SHIFT + LANE_IDX_W - 1) :
      LANE_IDX_W'(SPREAD_SHIFT + LANE_IDX_W);
  // The state of the last beat's clock arrives from core control's flop one clock later.
  assign track = collect_1_q ? track_i : track_q;

  assign offset_loose = OFFSET_CMP_W'(limits_q.spread_offset) <<
      (depth_i + DEPTH_LOG2_W'(OFFSET_LOOSE_SHIFT));
  assign offset_tight = OFFSET_CMP_W'(limits_q.spread_offset_track) << depth_i;
  assign offset_scaled = OFFSET_CMP_W'(offset_spread) << OFFSET_TIGHT_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limits_q <= '0;
      track_q <= 1'b0;
      collect_1_q <= 1'b0;
      gain_step_q <= 1'b0;
      skew_step_q <= 1'b0;
      gain_ready_q <= 1'b0;
      skew_ready_q <= 1'b0;
      offset_ready_q <= 1'b0;
      gain_reject_q <= 1'b0;
      skew_reject_q <= 1'b0;
      offset_reject_q <= 1'b0;
    end else begin
      if (collect_i) begin
        limits_q <= cfg_i;
      end
      collect_1_q <= collect_i;
      track_q <= track;
      gain_step_q <= gain_done;
      skew_step_q <= skew_done;
      gain_ready_q <= gain_step_q;
      skew_ready_q <= skew_step_q;
      offset_ready_q <= offset_done;
      if (gain_step_q) begin
        gain_reject_q <= (limits_q.spread_gain != '0) && (gain_lhs_q > gain_rhs_q);
      end
      if (skew_step_q) begin
        skew_reject_q <= (limits_q.spread_skew != '0) && (skew_lhs_q > skew_rhs_q);
      end
      if (offset_done) begin
        offset_reject_q <= ((limits_q.spread_offset != '0) &&
                            (OFFSET_CMP_W'(offset_spread) > offset_loose)) ||
            (track && (limits_q.spread_offset_track != '0) && (offset_scaled > offset_tight));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gain_done) begin
      gain_lhs_q <= GAIN_CMP_W'(gain_spread) << mean_shift;
      gain_rhs_q <= GAIN_CMP_W'(gain_sum) * GAIN_CMP_W'(limits_q.spread_gain);
    end
    if (skew_done) begin
      skew_lhs_q <= SKEW_CMP_W'(skew_spread) << mean_shift;
      skew_rhs_q <= SKEW_CMP_W'(skew_sum) * SKEW_CMP_W'(limits_q.spread_skew);
    end
  end

  // COLLECTION
  // The reject waits for the three spreads and for the test of the batch's last sub-block.
  typedef struct packed {
    logic verdict;
    logic skew;
    logic offset;
    logic gain;
  } pending_t;

  logic collect_q;
  pending_t pending_q;
  pending_t pending_d;
  logic reject_valid_q;
  part_mask_t reject_q;
  logic [AGE_W-1:0] collect_age_q;

  always_comb begin
    pending_d = pending_q;
    if (gain_ready_q) pending_d.gain = 1'b0;
    if (offset_ready_q) pending_d.offset = 1'b0;
    if (skew_ready_q) pending_d.skew = 1'b0;
    if (verdict_i) pending_d.verdict = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_q <= 1'b0;
      pending_q <= '0;
      reject_valid_q <= 1'b0;
      reject_q <= '0;
      collect_age_q <= '0;
    end else begin
      reject_valid_q <= 1'b0;
      if (collect_i) begin
        collect_q <= 1'b1;
        pending_q <= '{verdict: sub_end_i, skew: 1'b1, offset: 1'b1, gain: 1'b1};
        collect_age_q <= '0;
      end else if (collect_q) begin
        pending_q <= pending_d;
        collect_age_q <= collect_age_q + AGE_W'(1);
        if (pending_q == '0) begin
          collect_q <= 1'b0;
          reject_valid_q <= 1'b1;
          reject_q[PART_GAIN] <= gain_reject_q || bad_i;
          reject_q[PART_OFFSET] <= offset_reject_q || bad_i;
          reject_q[PART_SKEW] <= skew_reject_q || bad_i;
        end
      end
    end
  end

  assign reject_valid_o = reject_valid_q;
  assign reject_o = reject_q;

  // ASSERTIONS
  `TIC_ASSERT(reject_pulse, clk_i, rst_ni, reject_valid_o |=> !reject_valid_o)
  `TIC_ASSERT(collect_in_time, clk_i, rst_ni, collect_q |-> collect_age_q < AGE_W'(COLLECT_MAX))
  `TIC_ASSERT(collect_apart, clk_i, rst_ni, collect_i |-> !collect_q)

endmodule
