// Qualified bit per beat from the stretched sample flags, aligned with the skewcorr output.
`include "tic_assert.svh"

module tic_qual_flags
  import tic_pkg::*;
#(
    parameter int DELAY = 0  // clocks from the gocorr output to side_i
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // needs only the strobes, flags and mode
    input  beat_side_t side_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_mask_t impulse_i,  // with side_i
    output lane_mask_t qual_o
);

  localparam int REACH = QUAL_REACH_BEATS;
  localparam int WINDOW = 2 * REACH + 1;  // beat slots

  // The verdict on a beat is known when the slot REACH beats after it arrives, which is REACH
  // clocks later in 16-way mode and 2 * REACH in 8-way mode. It enters the delay line at a
  // mode-dependent depth so that it leaves exactly SKEWCORR_LATENCY clocks after the beat.
  localparam int DEPTH_16WAY = SKEWCORR_LATENCY - DELAY - REACH - 1;
  localparam int DEPTH_8WAY = SKEWCORR_LATENCY - DELAY - 2 * REACH - 1;
  localparam int LINE_LEN = DEPTH_16WAY + 1;

  logic [REACH:0] good_d;  // valid with coefficients fit, newest slot in bit 0
  logic [REACH-1:0] good_q;
  logic [WINDOW-1:0] bad_d;  // bubble or flagged
  logic [WINDOW-2:0] bad_q;
  logic [LINE_LEN-1:0] line_d;
  logic [LINE_LEN-1:0] line_q;
  logic slot_bad;
  logic verdict;

  // SLOT WINDOW
  assign slot_bad = ~side_i.valid | (|side_i.clip) | (|side_i.invalid) | (|side_i.interf) |
      (|impulse_i);

  assign good_d = {good_q, side_i.valid & side_i.coef_ok};
  assign bad_d = {bad_q, slot_bad};

  assign verdict = side_i.slot & good_d[REACH] & ~(|bad_d);

  // Reset fills the window with bubbles, so the first beats after a reset are not qualified.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      good_q <= '0;
      bad_q  <= '1;
    end else if (side_i.slot) begin
      good_q <= good_d[REACH-1:0];
      bad_q  <= bad_d[WINDOW-2:0];
    end
  end

  // DELAY LINE
  always_comb begin
    line_d = {1'b0, line_q[LINE_LEN-1:1]};
    if (side_i.mode == MODE_8WAY) begin
      line_d[DEPTH_8WAY] = verdict;
    end else begin
      line_d[DEPTH_16WAY] = verdict;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= line_d;
    end
  end

  assign qual_o = {NUM_LANES{line_q[0]}};

  // ASSERTIONS
  `TIC_ASSERT_INIT(latency_covers_reach, DEPTH_8WAY >= 1)
  `TIC_ASSERT(valid_has_slot, clk_i, rst_ni, side_i.valid |-> side_i.slot)
  `TIC_ASSERT(qual_all_lanes, clk_i, rst_ni, (qual_o == '0) || (qual_o == '1))
  `TIC_ASSERT(impulse_on_valid, clk_i, rst_ni, (impulse_i != '0) |-> side_i.valid)
  /* verilator lint_off TICKCOUNT */  // assertion only
  `TIC_ASSERT(qual_needs_valid, clk_i, rst_ni, qual_o[0] |-> $past(side_i.valid & side_i.coef_ok,
                                                                   SKEWCORR_LATENCY - DELAY))
  /* verilator lint_on TICKCOUNT */

  // a bubble or flag clears every verdict within reach
  for (genvar offset = -REACH; offset <= REACH; offset++) begin : g_reach
    `TIC_ASSERT(bad_clears_16way, clk_i, rst_ni,
                side_i.slot && slot_bad && side_i.mode == MODE_16WAY
                |-> ##(SKEWCORR_LATENCY - DELAY + offset) !qual_o[0])
    `TIC_ASSERT(bad_clears_8way, clk_i, rst_ni,
                side_i.slot && slot_bad && side_i.mode == MODE_8WAY
                |-> ##(SKEWCORR_LATENCY - DELAY + 2 * offset) !qual_o[0])
  end

endmodule
