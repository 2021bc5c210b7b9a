// Four-step polyphase skew correction of the gain and offset corrected beats.
`include "tic_assert.svh"

module tic_skewcorr
  import tic_pkg::*;
  import tic_filter_pkg::*;
  import tic_skew_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  beat_t                    beat_i,
    /* verilator lint_off UNUSEDSIGNAL */  // gain and offset are applied in gocorr
    input  bank_t                    bank_a_i,
    input  bank_t                    bank_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output beat_t                    beat_o,
    output logic  [LANE_COUNT_W-1:0] sat_count_o
);

  // PIPELINE PLAN
  // Ages count clocks from beat_i, and the delay line tap of age a holds the beat from a clocks
  // ago. Every step takes its window around a center age, then spends two clocks on the pair
  // register and the filter output around its adder tree, and three on the product, the sum and
  // the saturated result. A step reaches as many beats ahead as its longest filter needs.
  localparam int REACH_1 = filter_reach(FILTER_D1);
  localparam int REACH_2 = larger(filter_reach(FILTER_D2), filter_reach(FILTER_E2));
  localparam int REACH_3 = larger(filter_reach(FILTER_D3), filter_reach(FILTER_E2));
  localparam int REACH_4 = larger(
      filter_reach(FILTER_D), larger(filter_reach(FILTER_E2), filter_reach(FILTER_E3))
  );
  localparam int STEP_CLOCKS = 5;

  localparam int LEVELS_1_MIN = filter_depth(FILTER_D1);
  localparam int LEVELS_2 = larger(filter_depth(FILTER_D2), filter_depth(FILTER_E2));
  localparam int LEVELS_3 = larger(filter_depth(FILTER_D3), filter_depth(FILTER_E2));
  localparam int LEVELS_4 = larger(
      filter_depth(FILTER_D), larger(filter_depth(FILTER_E2), filter_depth(FILTER_E3))
  );
  localparam int NATURAL_LATENCY = 1 + 2 * (REACH_1 + REACH_2 + REACH_3 + REACH_4) +
      4 * STEP_CLOCKS + LEVELS_1_MIN + LEVELS_2 + LEVELS_3 + LEVELS_4;

  // The first tree absorbs any slack, so the pipeline always matches SKEWCORR_LATENCY.
  localparam int LEVELS_1 = LEVELS_1_MIN + SKEWCORR_LATENCY - NATURAL_LATENCY;

  localparam int CENTER_1 = 1 + 2 * REACH_1;
  localparam int FILT_1 = CENTER_1 + LEVELS_1 + 2;
  localparam int OUT_1 = FILT_1 + 3;
  localparam int CENTER_2 = OUT_1 + 2 * REACH_2;
  localparam int FILT_2 = CENTER_2 + LEVELS_2 + 2;
  localparam int OUT_2 = FILT_2 + 3;
  localparam int CENTER_3 = OUT_2 + 2 * REACH_3;
  localparam int FILT_3 = CENTER_3 + LEVELS_3 + 2;
  localparam int OUT_3 = FILT_3 + 3;
  localparam int CENTER_4 = OUT_3 + 2 * REACH_4;
  localparam int FILT_4 = CENTER_4 + LEVELS_4 + 2;
  localparam int OUT_4 = FILT_4 + 3;
  localparam int PIPE_LATENCY = OUT_4;

  localparam int X_DEPTH = FILT_4 + 2;
  localparam int S1_DEPTH = 4 * REACH_2 + 1;
  localparam int S2_DEPTH = 4 * REACH_3 + 1;
  localparam int S3_DEPTH = 4 * REACH_4 + 1;
  localparam int SIDE_DEPTH = PIPE_LATENCY + 1;

  localparam int X_SAMPLES = (2 * REACH_1 + 1) * NUM_LANES;
  localparam int S1_SAMPLES = (2 * REACH_2 + 1) * NUM_LANES;
  localparam int S2_SAMPLES = (2 * REACH_3 + 1) * NUM_LANES;
  localparam int S3_SAMPLES = (2 * REACH_4 + 1) * NUM_LANES;

  typedef logic [NUM_LANES-1:0][SIG_W-1:0] sig_lanes_t;

  lanes_t x_in;
  sig_lanes_t s1;
  sig_lanes_t s2;
  sig_lanes_t s3;
  lanes_t y;
  lane_mask_t y_sat;
  logic [LANE_COUNT_W-1:0] sat_count_d;
  logic [LANE_COUNT_W-1:0] sat_count_q;

  /* verilator lint_off UNUSEDSIGNAL */  // only window, center and control taps are read
  beat_side_t [SIDE_DEPTH-1:0] side_taps;
  lanes_t [X_DEPTH-1:0] x_taps;
  /* verilator lint_on UNUSEDSIGNAL */
  sig_lanes_t [S1_DEPTH-1:0] s1_taps;
  sig_lanes_t [S2_DEPTH-1:0] s2_taps;
  sig_lanes_t [S3_DEPTH-1:0] s3_taps;

  /* verilator lint_off UNUSEDSIGNAL */  // the outer samples lie beyond the filter reach
  logic [X_SAMPLES-1:0][SAMPLE_W-1:0] window_x;
  logic [S1_SAMPLES-1:0][SIG_W-1:0] window_s1;
  logic [S2_SAMPLES-1:0][SIG_W-1:0] window_s2;
  logic [S3_SAMPLES-1:0][SIG_W-1:0] window_s3;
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

  tic_skew_line #(
      .T    (sig_lanes_t),
      .DEPTH(S3_DEPTH)
  ) u_s3_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(s3),
      .taps_o(s3_taps)
  );

  // WINDOWS
  tic_skew_window #(
      .WIDTH(SAMPLE_W),
      .REACH(REACH_1)
  ) u_window_x (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .mode_i  (side_taps[CENTER_1-1].mode),
      .line_i  (x_taps[CENTER_1-2*REACH_1+:4*REACH_1+1]),
      .window_o(window_x)
  );

  tic_skew_window #(
      .WIDTH(SIG_W),
      .REACH(REACH_2)
  ) u_window_s1 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .mode_i  (side_taps[CENTER_2-1].mode),
      .line_i  (s1_taps),
      .window_o(window_s1)
  );

  tic_skew_window #(
      .WIDTH(SIG_W),
      .REACH(REACH_3)
  ) u_window_s2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .mode_i  (side_taps[CENTER_3-1].mode),
      .line_i  (s2_taps),
      .window_o(window_s2)
  );

  tic_skew_window #(
      .WIDTH(SIG_W),
      .REACH(REACH_4)
  ) u_window_s3 (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .mode_i  (side_taps[CENTER_4-1].mode),
      .line_i  (s3_taps),
      .window_o(window_s3)
  );

  // LANES
  for (genvar j = 0; j < NUM_LANES; j++) begin : g_lane
    localparam int BASE_1 = REACH_1 * NUM_LANES + j;  // window index of sample n
    localparam int BASE_2 = REACH_2 * NUM_LANES + j;
    localparam int BASE_3 = REACH_3 * NUM_LANES + j;
    localparam int BASE_4 = REACH_4 * NUM_LANES + j;

    /* verilator lint_off UNUSEDSIGNAL */  // each step reads only its own skew terms
    lane_coef_t coef_1;
    lane_coef_t coef_2;
    lane_coef_t coef_3;
    lane_coef_t coef_4;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [FILT_W-1:0] d1_x;
    logic [FILT_W-1:0] d2_s1;
    logic [FILT_W-1:0] e2_s1;
    logic [FILT_W-1:0] d3_s2;
    logic [FILT_W-1:0] e2_s2;
    logic [FILT_W-1:0] d_s3;
    logic [FILT_W-1:0] e2_s3;
    logic [FILT_W-1:0] e3_s3;
    /* verilator lint_off UNUSEDSIGNAL */  // only saturation of y is counted
    logic s1_sat;
    logic s2_sat;
    logic s3_sat;
    /* verilator lint_on UNUSEDSIGNAL */

    // coefficients of the beat at each multiplier input register
    assign coef_1 = side_taps[FILT_1-1].bank_sel ? bank_b_i[j] : bank_a_i[j];
    assign coef_2 = side_taps[FILT_2-1].bank_sel ? bank_b_i[j] : bank_a_i[j];
    assign coef_3 = side_taps[FILT_3-1].bank_sel ? bank_b_i[j] : bank_a_i[j];
    assign coef_4 = side_taps[FILT_4-1].bank_sel ? bank_b_i[j] : bank_a_i[j];

    // STEP 1
    tic_skew_filter #(
        .KIND   (FILTER_D1),
        .IN_W   (SAMPLE_W),
        .IN_FRAC(0),
        .LEVELS (LEVELS_1)
    ) u_d1_x (
        .clk_i (clk_i),
        .taps_i(window_x[BASE_1-D1_HALF+:2*D1_HALF+1]),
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
        .KIND   (FILTER_D2),
        .IN_W   (SIG_W),
        .IN_FRAC(SIG_FRAC),
        .LEVELS (LEVELS_2)
    ) u_d2_s1 (
        .clk_i (clk_i),
        .taps_i(window_s1[BASE_2-D2_HALF+:2*D2_HALF+1]),
        .filt_o(d2_s1)
    );

    tic_skew_filter #(
        .KIND   (FILTER_E2),
        .IN_W   (SIG_W),
        .IN_FRAC(SIG_FRAC),
        .LEVELS (LEVELS_2)
    ) u_e2_s1 (
        .clk_i (clk_i),
        .taps_i(window_s1[BASE_2-E2_HALF+:2*E2_HALF+1]),
        .filt_o(e2_s1)
    );

    tic_skew_stage #(
        .PRODUCTS (2),
        .OUT_W    (SIG_W),
        .OUT_SHIFT(PROD_FRAC - SIG_FRAC)
    ) u_step_2 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .filt_i  ({e2_s1, d2_s1}),
        .coef_i  ({coef_2.q, coef_2.r}),
        .sample_i(x_taps[FILT_2+1][j]),
        .valid_i (side_taps[FILT_2+2].valid),
        .out_o   (s2[j]),
        .sat_o   (s2_sat)
    );

    // STEP 3
    tic_skew_filter #(
        .KIND   (FILTER_D3),
        .IN_W   (SIG_W),
        .IN_FRAC(SIG_FRAC),
        .LEVELS (LEVELS_3)
    ) u_d3_s2 (
        .clk_i (clk_i),
        .taps_i(window_s2[BASE_3-D3_HALF+:2*D3_HALF+1]),
        .filt_o(d3_s2)
    );

    tic_skew_filter #(
        .KIND   (FILTER_E2),
        .IN_W   (SIG_W),
        .IN_FRAC(SIG_FRAC),
        .LEVELS (LEVELS_3)
    ) u_e2_s2 (
        .clk_i (clk_i),
        .taps_i(window_s2[BASE_3-E2_HALF+:2*E2_HALF+1]),
        .filt_o(e2_s2)
    );

    tic_skew_stage #(
        .PRODUCTS (2),
        .OUT_W    (SIG_W),
        .OUT_SHIFT(PROD_FRAC - SIG_FRAC)
    ) u_step_3 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .filt_i  ({e2_s2, d3_s2}),
        .coef_i  ({coef_3.q, coef_3.r}),
        .sample_i(x_taps[FILT_3+1][j]),
        .valid_i (side_taps[FILT_3+2].valid),
        .out_o   (s3[j]),
        .sat_o   (s3_sat)
    );

    // STEP 4
    tic_skew_filter #(
        .KIND   (FILTER_D),
        .IN_W   (SIG_W),
        .IN_FRAC(SIG_FRAC),
        .LEVELS (LEVELS_4)
    ) u_d_s3 (
        .clk_i (clk_i),
        .taps_i(window_s3[BASE_4-D_HALF+:2*D_HALF+1]),
        .filt_o(d_s3)
    );

    tic_skew_filter #(
        .KIND   (FILTER_E2),
        .IN_W   (SIG_W),
        .IN_FRAC(SIG_FRAC),
        .LEVELS (LEVELS_4)
    ) u_e2_s3 (
        .clk_i (clk_i),
        .taps_i(window_s3[BASE_4-E2_HALF+:2*E2_HALF+1]),
        .filt_o(e2_s3)
    );

    tic_skew_filter #(
        .KIND   (FILTER_E3),
        .IN_W   (SIG_W),
        .IN_FRAC(SIG_FRAC),
        .LEVELS (LEVELS_4)
    ) u_e3_s3 (
        .clk_i (clk_i),
        .taps_i(window_s3[BASE_4-E3_HALF+:2*E3_HALF+1]),
        .filt_o(e3_s3)
    );

    tic_skew_stage #(
        .PRODUCTS (3),
        .OUT_W    (SAMPLE_W),
        .OUT_SHIFT(PROD_FRAC)
    ) u_step_4 (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .filt_i  ({e3_s3, e2_s3, d_s3}),
        .coef_i  ({coef_4.c, coef_4.q, coef_4.r}),
        .sample_i(x_taps[FILT_4+1][j]),
        .valid_i (side_taps[FILT_4+2].valid),
        .out_o   (y[j]),
        .sat_o   (y_sat[j])
    );
  end

  // OUTPUT
  always_comb begin
    sat_count_d = '0;
    for (int j = 0; j < NUM_LANES; j++) begin
      sat_count_d = sat_count_d + LANE_COUNT_W'(y_sat[j]);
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

`ifndef SYNTHESIS
  logic slot_8way;
  logic slots_started_q;
  logic in_flight;

  assign slot_8way = beat_i.side.slot && beat_i.side.mode == MODE_8WAY;

  // Ingest holds slot low for a few clocks after a core reset, so the 16-way rule starts with
  // the first slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_started_q <= 1'b0;
    end else if (beat_i.side.slot) begin
      slots_started_q <= 1'b1;
    end
  end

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
              slots_started_q && beat_i.side.mode == MODE_16WAY |-> beat_i.side.slot)
  `TIC_ASSERT(slot_every_other_clock_8way, clk_i, rst_ni, slot_8way |=> !slot_8way)
  `TIC_ASSERT(mode_changes_drained, clk_i, rst_ni, beat_i.side.mode != $past(beat_i.side.mode)
                                                   |-> !in_flight)
  `TIC_ASSERT(bubble_data_zero, clk_i, rst_ni, !beat_o.side.valid |-> beat_o.data == '0)
  `TIC_ASSERT(sat_count_valid, clk_i, rst_ni, !beat_o.side.valid |-> sat_count_o == '0)
  `TIC_ASSERT(window_x_select, clk_i, rst_ni, u_window_x.select_q[0] == side_taps[CENTER_1].mode)
  `TIC_ASSERT(window_s1_select, clk_i, rst_ni, u_window_s1.select_q[0] == side_taps[CENTER_2].mode)
  `TIC_ASSERT(window_s2_select, clk_i, rst_ni, u_window_s2.select_q[0] == side_taps[CENTER_3].mode)
  `TIC_ASSERT(window_s3_select, clk_i, rst_ni, u_window_s3.select_q[0] == side_taps[CENTER_4].mode)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
