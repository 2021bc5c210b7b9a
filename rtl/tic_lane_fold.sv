// Registered fold of per-lane values into per-channel addends for the batch estimators.
`include "tic_assert.svh"

module tic_lane_fold
  import tic_pkg::*;
#(
    parameter int IN_W = SAMPLE_W,
    parameter int OUT_W = SAMPLE_W + 1,
    parameter bit SIGN_EXTEND = 1'b1
) (
    input  logic                                clk_i,
    input  mode_e                               mode_i,
    input  logic  [   NUM_LANES-1:0][ IN_W-1:0] lanes_i,
    output logic  [NUM_CHANNELS-1:0][OUT_W-1:0] channels_o
);

  localparam int HALF_LANES = NUM_LANES / 2;

  typedef logic [OUT_W-1:0] wide_t;

  // WIDENING
  wide_t [NUM_LANES-1:0] wide;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wide[lane] = {{(OUT_W - IN_W) {SIGN_EXTEND && lanes_i[lane][IN_W-1]}}, lanes_i[lane]};
    end
  end

  // FOLD
  // In 8-way mode lanes j and j + 8 both belong to channel 2 j, and the odd channels get zero.
  wide_t [NUM_CHANNELS-1:0] channels_q;

  always_ff @(posedge clk_i) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (mode_i == MODE_8WAY) begin
        if (channel % 2 == 0) begin
          channels_q[channel] <= wide[channel/2] + wide[channel/2+HALF_LANES];
        end else begin
          channels_q[channel] <= '0;
        end
      end else begin
        channels_q[channel] <= wide[channel];
      end
    end
  end

  assign channels_o = channels_q;

  // CHECKS
`ifndef SYNTHESIS
  `TIC_ASSERT_INIT(pair_sum_fits, OUT_W > IN_W)
  `TIC_ASSERT_INIT(one_lane_per_channel, NUM_CHANNELS == NUM_LANES)
`endif

endmodule
