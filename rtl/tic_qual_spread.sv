// Largest less smallest of one batch statistic over the active channels, one channel per clock.
`include "tic_assert.svh"

module tic_qual_spread
  import tic_pkg::*;
#(
    parameter  int VALUE_W = STAT_POWER_W,
    parameter  bit SIGNED  = 1'b0,
    localparam int SUM_W   = VALUE_W + LANE_IDX_W
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,   // values_i hold until done_o
    input  mode_e                                 mode_i,
    input  logic  [NUM_CHANNELS-1:0][VALUE_W-1:0] values_i,
    output logic                                  done_o,
    output logic  [     VALUE_W-1:0]              spread_o,  // unsigned
    output logic  [       SUM_W-1:0]              sum_o      // sign as the values
);

  localparam int SCAN_W = LANE_IDX_W + 1;
  localparam int CMP_W = VALUE_W + 1;

  typedef logic [SCAN_W-1:0] scan_t;
  typedef logic [VALUE_W-1:0] value_t;

  // SCAN
  logic busy_q;
  scan_t index_q;
  scan_t index_last;
  logic [LANE_IDX_W-1:0] channel;

  assign index_last = (mode_i == MODE_8WAY) ? scan_t'(NUM_CHANNELS / 2 - 1) :
      scan_t'(NUM_CHANNELS - 1);
  assign channel = (mode_i == MODE_8WAY) ? LANE_IDX_W'(index_q << 1) : LANE_IDX_W'(index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      index_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      index_q <= '0;
    end else if (busy_q) begin
      busy_q  <= index_q != index_last;
      index_q <= index_q + scan_t'(1);
    end
  end

  // SELECTED VALUE
  // The sign bit is inverted for signed values, so one unsigned compare orders both kinds.
  logic   pick_valid_q;
  logic   pick_first_q;
  logic   pick_last_q;
  value_t pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_first_q <= 1'b0;
      pick_last_q  <= 1'b0;
    end else begin
      pick_valid_q <= busy_q;
      pick_first_q <= busy_q && index_q == '0;
      pick_last_q  <= busy_q && index_q == index_last;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_q <= values_i[channel];
  end

  // EXTREMES AND SUM
  logic [CMP_W-1:0] pick_key;
  logic [CMP_W-1:0] high_key;
  logic [CMP_W-1:0] low_key;
  value_t high_q;
  value_t low_q;
  logic [SUM_W-1:0] sum_q;
  logic [SUM_W-1:0] pick_wide;
  logic extremes_valid_q;

  function automatic logic [CMP_W-1:0] order_key(value_t value);
    return SIGNED ? {1'b0, ~value[VALUE_W-1], value[VALUE_W-2:0]} : {1'b0, value};
  endfunction

  assign pick_key  = order_key(pick_q);
  assign high_key  = order_key(high_q);
  assign low_key   = order_key(low_q);
  assign pick_wide = SIGNED ? SUM_W'(signed'(pick_q)) : SUM_W'(pick_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extremes_valid_q <= 1'b0;
    end else begin
      extremes_valid_q <= pick_valid_q && pick_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid_q) begin
      if (pick_first_q) begin
        high_q <= pick_q;
        low_q  <= pick_q;
        sum_q  <= pick_wide;
      end else begin
        if (pick_key > high_key) begin
          high_q <= pick_q;
        end
        if (pick_key < low_key) begin
          low_q <= pick_q;
        end
        sum_q <= sum_q + pick_wide;
      end
    end
  end

  // SPREAD
  logic   done_q;
  value_t spread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= extremes_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (extremes_valid_q) begin
      spread_q <= high_q - low_q;
    end
  end

  assign done_o = done_q;
  assign spread_o = spread_q;
  assign sum_o = sum_q;

  // ASSERTIONS
  `TIC_ASSERT(start_when_idle, clk_i, rst_ni, start_i |-> !busy_q && !pick_valid_q)
  `TIC_ASSERT(high_not_below_low, clk_i, rst_ni, done_o |-> order_key(high_q) >= order_key(low_q))

endmodule
