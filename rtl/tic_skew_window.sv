// Beat window of a filter taken from a delay line, with the beat spacing of the mode.
`include "tic_assert.svh"

module tic_skew_window
  import tic_pkg::*;
#(
    parameter int WIDTH = SAMPLE_W,
    parameter int REACH = 1  // beats on each side of the center
) (
    input mode_e mode_i,
    input logic [4*REACH:0][NUM_LANES-1:0][WIDTH-1:0] line_i,  // 2 * REACH clocks each side
    output logic [(2*REACH+1)*NUM_LANES-1:0][WIDTH-1:0] window_o  // sample stream, oldest first
);

  localparam int CENTER = 2 * REACH;

  // In 16-way mode the window uses the inner entries, which delays it by REACH clocks and makes
  // the latency in clocks the same as in 8-way mode.
  for (genvar d = 0; d <= 2 * REACH; d++) begin : g_beat
    localparam int OFFSET = REACH - d;  // beats older than the center

    assign window_o[d*NUM_LANES+:NUM_LANES] =
        (mode_i == MODE_8WAY) ? line_i[CENTER+2*OFFSET] : line_i[CENTER+OFFSET];
  end

  // ASSERTIONS
  `TIC_ASSERT_INIT(reach_positive, REACH >= 1)

endmodule
