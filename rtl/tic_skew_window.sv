// Beat window of a filter taken from a delay line, with the beat spacing of the mode.
`include "tic_assert.svh"

module tic_skew_window
  import tic_pkg::*;
#(
    parameter int WIDTH = SAMPLE_W,
    parameter int REACH = 1  // beats on each side of the center
) (
    input logic clk_i,
    input logic rst_ni,
    input mode_e mode_i,  // mode one clock before the center
    input logic [4*REACH:0][NUM_LANES-1:0][WIDTH-1:0] line_i,  // 2 * REACH clocks each side
    output logic [(2*REACH+1)*NUM_LANES-1:0][WIDTH-1:0] window_o  // sample stream, oldest first
);

  localparam int CENTER = 2 * REACH;

  // MODE SELECT
  // Every lane has its own copy of the center mode, loaded as the delay line loads its own, so
  // that no flop drives the select of the whole window. The copies are kept because synthesis
  // would merge flops that share their input.
  mode_e [NUM_LANES-1:0] select_q;

  for (genvar j = 0; j < NUM_LANES; j++) begin : g_select
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        select_q[j] <= MODE_16WAY;
      end else begin
        select_q[j] <= mode_i;
      end
    end
  end

  // WINDOW
  // In 16-way mode the window uses the inner entries, which delays it by REACH clocks and makes
  // the latency in clocks the same as in 8-way mode.
  for (genvar d = 0; d <= 2 * REACH; d++) begin : g_beat
    localparam int OFFSET = REACH - d;  // beats older than the center

    for (genvar j = 0; j < NUM_LANES; j++) begin : g_lane
      assign window_o[d*NUM_LANES+j] = (select_q[j] == MODE_8WAY) ?
          line_i[CENTER+2*OFFSET][j] : line_i[CENTER+OFFSET][j];
    end
  end

  // ASSERTIONS
  `TIC_ASSERT_INIT(reach_positive, REACH >= 1)
  `TIC_ASSERT(copies_agree, clk_i, rst_ni, select_q == {NUM_LANES{select_q[0]}})
  `TIC_ASSERT(copies_follow_mode, clk_i, rst_ni, 1'b1 |=> select_q[0] == $past(mode_i))

endmodule
