// Three-step polyphase skew correction of the gain and offset corrected beats.
`include "tic_assert.svh"

module tic_skewcorr
  import tic_pkg::*;
  import tic_filter_pkg::*;
  import tic_skew_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  beat_t       beat_i,
  /* verilator lint_off UNUSEDSIGNAL */  // gain and offset are applied in gocorr
  input  bank_t       bank_a_i,
  input  bank_t       bank_b_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output beat_t       beat_o,
  output logic  [4:0] sat_count_o
);

  // PIPELINE PLAN
  // Ages count clocks from beat_i, and the delay line tap of age a holds the beat from a clocks
  // ago. Every step takes its window around a center age, then spends two clocks on the pair
  // register and the filter output around its adder tree, and three on the product, the sum and
  // the saturated result.
  localparam int REACH_SHORT = 1;  // beats, half lengths up to 16
  localparam int REACH_LONG = 2;  // beats, D with 30 taps
  localparam int WINDOW_SHORT = 4 * REACH_SHORT + 1;  // delay line entries
  localparam int WINDOW_LONG = 4 * REACH_LONG + 1;
  localparam int STEP_CLOCKS = 5;

  localparam int LEVELS_1_MIN = filter_depth(FILTER_D1);
  localparam int LEVELS_2 = larger(filter_depth(FILTER_D), filter_depth(FILTER_E2));
  localparam int LEVELS_3 = larger(LEVELS_2, filter_depth(FILTER_E3));
  localparam int NATURAL_LATENCY = 1 + 2 * REACH_SHORT + 4 * REACH_LONG + 3 * STEP_CLOCKS +
      LEVELS_1_MIN + LEVELS_2 + LEVELS_3;

  // The first tree absorbs any slack, so the pipeline always matches SKEWCORR_LATENCY.
  localparam int LEVELS_1 = LEVELS_1_MIN + SKEWCORR_LATENCY - NATURAL_LATENCY;

  localparam int CENTER_1 = 1 + 2 * REACH_SHORT;
  localparam int FILT_1 = CENTER_1 + LEVELS_1 + 2;
  localparam int OUT_1 = FILT_1 + 3;
  localparam int CENTER_2 = OUT_1 + 2 * REACH_LONG;
  localparam int FILT_2 = CENTER_2 + LEVELS_2 + 2;
  localparam int OUT_2 = FILT_2 + 3;
  localparam int CENTER_3 = OUT_2 + 2 * REACH_LONG;
  localparam int FILT_3 = CENTER_3 + LEVELS_3 + 2;
  localparam int OUT_3 = FILT_3 + 3;
  localparam int PIPE_LATENCY = OUT_3;

  localparam int X_DEPTH = FILT_3 + 2;
  localparam int S1_DEPTH = CENTER_3 - OUT_1 + 2 * REACH_SHORT + 1;
  localparam int S2_DEPTH = WINDOW_LONG;
  localparam int SIDE_DEPTH = PIPE_LATENCY + 1;

  localparam int SHORT_SAMPLES = (2 * REACH_SHORT + 1) * NUM_LANES;
  localparam int LONG_SAMPLES = (2 * REACH_LONG + 1) * NUM_LANES;

  typedef logic [NUM_LANES-1:0][SIG_W-1:0] sig_lanes_t;

  lanes_t x_in;
  sig_lanes_t s1;
  sig_lanes_t s2;
  lanes_t y;
  lane_mask_t y_sat;
  logic [4:0] sat_count_d;
  logic [4:0] sat_count_q;

  /* verilator lint_off UNUSEDSIGNAL */  // only window, center and control taps are read
  beat_side_t [SIDE_DEPTH-1:0] side_taps;
  lanes_t [X_DEPTH-1:0] x_taps;
  sig_lanes_t [S1_DEPTH-1:0] s1_taps;
  /* verilator lint_on UNUSEDSIGNAL */
  sig_lanes_t [S2_DEPTH-1:0] s2_taps;

  /* verilator lint_off UNUSEDSIGNAL */  // the outer samples lie beyond the filter reach
  logic [SHORT_SAMPLES-1:0][SAMPLE_W-1:0] window_d1_x;
  logic [LONG_SAMPLES-1:0][SIG_W-1:0] window_d_s1;
  logic [SHORT_SAMPLES-1:0][SAMPLE_W-1:0] window_e2_x;
  logic [LONG_SAMPLES-1:0][SIG_W-1:0] window_d_s2;
  logic [SHORT_SAMPLES-1:0][SIG_W-1:0] window_e2_s1;
  logic [SHORT_SAMPLES-1:0][SAMPLE_W-1:0] window_e3_x;
  /* verilator lint_on UNUSEDSIGNAL */

  // DELAY LINES
  // The data lines are reset as well, because the first beats after a reset take their
  // neighbours from them and must see bubbles there.
  tic_skew_line #(
    .T    (beat_side_t),
    .DEPTH(SIDE_DEPTH)
  ) u_side_line (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .data_i(beat_i.side),
    .taps_o(side_taps)
  );

  // bubbles enter as zero whatever their data
  assign x_in = beat_i.side.valid ? beat_i.data : '0;

  tic_skew_line #(
    .T    (lanes_t),
    .DEPTH(X_DEPTH)
  ) u_x_line (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .data_i(x_in),
    .taps_o(x_taps)
  );

  tic_skew_line #(
    .T    (sig_lanes_t),
    .DEPTH(S1_DEPTH)
  ) u_s1_line (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .data_i(s1),
    .taps_o(s1_taps)
  );

  tic_skew_line #(
    .T    (sig_lanes_t),
    .DEPTH(S2_DEPTH)
  ) u_s2_line (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .data_i(s2),
    .taps_o(s2_taps)
  );

  // WINDOWS
  tic_skew_window #(
    .WIDTH(SAMPLE_W),
    .REACH(REACH_SHORT)
  ) u_window_d1_x (
    .mode_i  (side_taps[CENTER_1].mode),
    .line_i  (x_taps[CENTER_1-2*REACH_SHORT+:WINDOW_SHORT]),
    .window_o(window_d1_x)
  );

  tic_skew_window #(
    .WIDTH(SIG_W),
    .REACH(REACH_LONG)
  ) u_window_d_s1 (
    .mode_i  (side_taps[CENTER_2].mode),
    .line_i  (s1_taps[CENTER_2-OUT_1-2*REACH_LONG+:WINDOW_LONG]),
    .window_o(window_d_s1)
  );

  tic_skew_window #(
    .WIDTH(SAMPLE_W),
    .REACH(REACH_SHORT)
  ) u_window_e2_x (
    .mode_i  (side_taps[CENTER_2].mode),
    .line_i  (x_taps[CENTER_2-2*REACH_SHORT+:WINDOW_SHORT]),
    .window_o(window_e2_x)
  );

  tic_skew_window #(
    .WIDTH(SIG_W),
    .REACH(REACH_LONG)
  ) u_window_d_s2 (
    .mode_i  (side_taps[CENTER_3].mode),
    .line_i  (s2_taps[CENTER_3-OUT_2-2*REACH_LONG+:WINDOW_LONG]),
    .window_o(window_d_s2)
  );

  tic_skew_window #(
    .WIDTH(SIG_W),
    .REACH(REACH_SHORT)
  ) u_window_e2_s1 (
    .mode_i  (side_taps[CENTER_3].mode),
    .line_i  (s1_taps[CENTER_3-OUT_1-2*REACH_SHORT+:WINDOW_SHORT]),
    .window_o(window_e2_s1)
  );

  tic_skew_window #(
    .WIDTH(SAMPLE_W),
    .REACH(REACH_SHORT)
  ) u_window_e3_x (
    .mode_i  (side_taps[CENTER_3].mode),
    .line_i  (x_taps[CENTER_3-2*REACH_SHORT+:WINDOW_SHORT]),
    .window_o(window_e3_x)
  );

  // LANES
  for (genvar j = 0; j < NUM_LANES; j++) begin : g_lane
    localparam int SHORT_BASE = REACH_SHORT * NUM_LANES + j;  // window index of sample n
    localparam int LONG_BASE = REACH_LONG * NUM_LANES + j;

    /* verilator lint_off UNUSEDSIGNAL */  // each step reads only its own skew terms
    lane_coef_t coef_1;
    lane_coef_t coef_2;
    lane_coef_t coef_3;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [FILT_W-1:0] d1_x;
    logic [FILT_W-1:0] d_s1;
    logic [FILT_W-1:0] e2_x;
    logic [FILT_W-1:0] d_s2;
    logic [FILT_W-1:0] e2_s1;
    logic [FILT_W-1:0] e3_x;
    /* verilator lint_off UNUSEDSIGNAL */  // only saturation of y is counted
    logic s1_sat;
    logic s2_sat;
    /* verilator lint_on UNUSEDSIGNAL */

    // coefficients of the beat at each multiplier input register
    assign coef_1 = side_taps[FILT_1-1].bank_sel ? bank_b_i[j] : bank_a_i[j];
    assign coef_2 = side_taps[FILT_2-1].bank_sel ? bank_b_i[j] : bank_a_i[j];
    assign coef_3 = side_taps[FILT_3-1].bank_sel ? bank_b_i[j] : bank_a_i[j];

    // STEP 1
    tic_skew_filter #(
      .KIND   (FILTER_D1),
      .IN_W   (SAMPLE_W),
      .IN_FRAC(0),
      .LEVELS (LEVELS_1)
    ) u_d1_x (
      .clk_i (clk_i),
      .taps_i(window_d1_x[SHORT_BASE-D1_HALF+:2*D1_HALF+1]),
      .filt_o(d1_x)
    );

    tic_skew_stage #(
      .PRODUCTS (1),
      .OUT_W    (SIG_W),
      .OUT_SHIFT(PROD_FRAC - SIG_FRAC)
    ) u_step_1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .filt_i  (d1_x),
      .coef_i  (coef_1.r),
      .sample_i(x_taps[FILT_1+1][j]),
      .valid_i (side_taps[FILT_1+2].valid),
      .out_o   (s1[j]),
      .sat_o   (s1_sat)
    );

    // STEP 2
    tic_skew_filter #(
      .KIND   (FILTER_D),
      .IN_W   (SIG_W),
      .IN_FRAC(SIG_FRAC),
      .LEVELS (LEVELS_2)
    ) u_d_s1 (
      .clk_i (clk_i),
      .taps_i(window_d_s1[LONG_BASE-D_HALF+:2*D_HALF+1]),
      .filt_o(d_s1)
    );

    tic_skew_filter #(
      .KIND   (FILTER_E2),
      .IN_W   (SAMPLE_W),
      .IN_FRAC(0),
      .LEVELS (LEVELS_2)
    ) u_e2_x (
      .clk_i (clk_i),
      .taps_i(window_e2_x[SHORT_BASE-E2_HALF+:2*E2_HALF+1]),
      .filt_o(e2_x)
    );

    tic_skew_stage #(
      .PRODUCTS (2),
      .OUT_W    (SIG_W),
      .OUT_SHIFT(PROD_FRAC - SIG_FRAC)
    ) u_step_2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .filt_i  ({e2_x, d_s1}),
      .coef_i  ({coef_2.q, coef_2.r}),
      .sample_i(x_taps[FILT_2+1][j]),
      .valid_i (side_taps[FILT_2+2].valid),
      .out_o   (s2[j]),
      .sat_o   (s2_sat)
    );

    // STEP 3
    tic_skew_filter #(
      .KIND   (FILTER_D),
      .IN_W   (SIG_W),
      .IN_FRAC(SIG_FRAC),
      .LEVELS (LEVELS_3)
    ) u_d_s2 (
      .clk_i (clk_i),
      .taps_i(window_d_s2[LONG_BASE-D_HALF+:2*D_HALF+1]),
      .filt_o(d_s2)
    );

    tic_skew_filter #(
      .KIND   (FILTER_E2),
      .IN_W   (SIG_W),
      .IN_FRAC(SIG_FRAC),
      .LEVELS (LEVELS_3)
    ) u_e2_s1 (
      .clk_i (clk_i),
      .taps_i(window_e2_s1[SHORT_BASE-E2_HALF+:2*E2_HALF+1]),
      .filt_o(e2_s1)
    );

    tic_skew_filter #(
      .KIND   (FILTER_E3),
      .IN_W   (SAMPLE_W),
      .IN_FRAC(0),
      .LEVELS (LEVELS_3)
    ) u_e3_x (
      .clk_i (clk_i),
      .taps_i(window_e3_x[SHORT_BASE-E3_HALF+:2*E3_HALF+1]),
      .filt_o(e3_x)
    );

    tic_skew_stage #(
      .PRODUCTS (3),
      .OUT_W    (SAMPLE_W),
      .OUT_SHIFT(PROD_FRAC)
    ) u_step_3 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .filt_i  ({e3_x, e2_s1, d_s2}),
      .coef_i  ({coef_3.c, coef_3.q, coef_3.r}),
      .sample_i(x_taps[FILT_3+1][j]),
      .valid_i (side_taps[FILT_3+2].valid),
      .out_o   (y[j]),
      .sat_o   (y_sat[j])
    );
  end

  // OUTPUT
  always_comb begin
    sat_count_d = '0;
    for (int j = 0; j < NUM_LANES; j++) begin
      sat_count_d = sat_count_d + 5'(y_sat[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_count_q <= '0;
    end else begin
      sat_count_q <= sat_count_d;
    end
  end

  assign beat_o.side = side_taps[PIPE_LATENCY];
  assign beat_o.data = y;
  assign sat_count_o = sat_count_q;

  // ASSERTIONS
  // Synthesis drops the assertions below, so a latency the filters cannot meet stops elaboration.
  if (LEVELS_1 < LEVELS_1_MIN) begin : g_latency_too_low
    $error(
        "SKEWCORR_LATENCY %0d is below the cascade depth %0d", SKEWCORR_LATENCY, NATURAL_LATENCY
    );
  end

  `TIC_ASSERT_INIT(latency_matches, PIPE_LATENCY == SKEWCORR_LATENCY)
  `TIC_ASSERT_INIT(latency_reachable, LEVELS_1 >= LEVELS_1_MIN)
  `TIC_ASSERT_INIT(d1_within_reach, D1_HALF <= REACH_SHORT * NUM_LANES)
  `TIC_ASSERT_INIT(e2_within_reach, E2_HALF <= REACH_SHORT * NUM_LANES)
  `TIC_ASSERT_INIT(e3_within_reach, E3_HALF <= REACH_SHORT * NUM_LANES)
  `TIC_ASSERT_INIT(d_within_reach, D_HALF <= REACH_LONG * NUM_LANES)
  `TIC_ASSERT_INIT(s1_line_covers, S1_DEPTH >= WINDOW_LONG)

`ifndef SYNTHESIS
  logic slot_8way;
  logic in_flight;

  assign slot_8way = beat_i.side.slot && beat_i.side.mode == MODE_8WAY;

  always_comb begin
    in_flight = 1'b0;
    for (int a = 1; a < SIDE_DEPTH; a++) begin
      in_flight = in_flight | side_taps[a].valid;
    end
  end

  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `TIC_ASSERT(valid_has_slot, clk_i, rst_ni, beat_i.side.valid |-> beat_i.side.slot)
  `TIC_ASSERT(slot_every_clock_16way, clk_i, rst_ni,
              beat_i.side.mode == MODE_16WAY |-> beat_i.side.slot)
  `TIC_ASSERT(slot_every_other_clock_8way, clk_i, rst_ni, slot_8way |=> !slot_8way)
  `TIC_ASSERT(mode_changes_drained, clk_i, rst_ni, beat_i.side.mode != $past(beat_i.side.mode)
                                                   |-> !in_flight)
  `TIC_ASSERT(bubble_data_zero, clk_i, rst_ni, !beat_o.side.valid |-> beat_o.data == '0)
  `TIC_ASSERT(sat_count_valid, clk_i, rst_ni, !beat_o.side.valid |-> sat_count_o == '0)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
