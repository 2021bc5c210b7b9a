// Per-lane gain and offset correction with the coefficients of the bank stamped on each beat.
`include "tic_assert.svh"

module tic_gocorr
  import tic_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  beat_t               beat_i,
    input  logic                bank_sel_i,
    input  logic  [EPOCH_W-1:0] epoch_i,
    input  logic                coef_ok_i,
    input  bank_t               bank_a_i,
    input  bank_t               bank_b_i,
    output beat_t               beat_o
);

  localparam int PROD_W = SAMPLE_W + GAIN_W;
  localparam int OFFSET_SHIFT = GAIN_FRAC - OFFSET_FRAC;
  localparam int BIAS_W = OFFSET_W + 1;  // offset plus the rounding half
  localparam int SUM_W = PROD_W + 1;
  localparam int ROUNDED_W = SUM_W - GAIN_FRAC;
  localparam int NUM_STAGES = 5;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [BIAS_W-1:0] bias_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  localparam sample_t SAMPLE_MAX = sample_t'({1'b0, {(SAMPLE_W - 1) {1'b1}}});
  localparam sample_t SAMPLE_MIN = sample_t'({1'b1, {(SAMPLE_W - 1) {1'b0}}});
  localparam bias_t ROUND_HALF = bias_t'(1 << (OFFSET_FRAC - 1));  // 2^15 in offset units

  function automatic sample_t saturate(rounded_t value);
    if (value > rounded_t'(SAMPLE_MAX)) return SAMPLE_MAX;
    if (value < rounded_t'(SAMPLE_MIN)) return SAMPLE_MIN;
    return sample_t'(value);
  endfunction

  // SIDEBAND
  beat_side_t [NUM_STAGES-1:0] side_q;
  beat_side_t stamped;

  always_comb begin
    stamped = beat_i.side;
    stamped.bank_sel = bank_sel_i;
    stamped.epoch = epoch_i;
    stamped.coef_ok = coef_ok_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q <= {side_q[NUM_STAGES-2:0], stamped};
    end
  end

  // INPUT STAGE
  lanes_t sample_q;

  always_ff @(posedge clk_i) begin
    sample_q <= beat_i.data;
  end

  // MULTIPLIER INPUTS
  bank_t bank_sel_in;
  lanes_t mul_sample_q;
  gain_t [NUM_LANES-1:0] mul_gain_q;
  offset_t [NUM_LANES-1:0] mul_offset_q;

  assign bank_sel_in = side_q[0].bank_sel ? bank_b_i : bank_a_i;

  always_ff @(posedge clk_i) begin
    mul_sample_q <= sample_q;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      mul_gain_q[lane]   <= bank_sel_in[lane].gain;
      mul_offset_q[lane] <= bank_sel_in[lane].offset;
    end
  end

  // PRODUCTS
  // The rounding half is folded into the offset here, so the sum stage has two operands.
  prod_t [NUM_LANES-1:0] prod_q;
  bias_t [NUM_LANES-1:0] bias_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      prod_q[lane] <= PROD_W'(mul_sample_q[lane]) * PROD_W'(mul_gain_q[lane]);
      bias_q[lane] <= BIAS_W'(mul_offset_q[lane]) + ROUND_HALF;
    end
  end

  // SUM AND ROUNDING
  sum_t [NUM_LANES-1:0] sum;
  rounded_t [NUM_LANES-1:0] rounded_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      sum[lane] = SUM_W'(prod_q[lane]) + (SUM_W'(bias_q[lane]) <<< OFFSET_SHIFT);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      rounded_q[lane] <= sum[lane][SUM_W-1:GAIN_FRAC];
    end
  end

  // SATURATION AND OUTPUT
  lanes_t out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        out_data_q[lane] <= side_q[NUM_STAGES-2].valid ? saturate(rounded_q[lane]) : '0;
      end
    end
  end

  assign beat_o.side = side_q[NUM_STAGES-1];
  assign beat_o.data = out_data_q;

  // CHECKS
  `TIC_ASSERT_INIT(latency_matches_package, NUM_STAGES == GOCORR_LATENCY)
  `TIC_ASSERT(bubble_data_zero, clk_i, rst_ni, !beat_o.side.valid |-> beat_o.data == '0)
  `TIC_ASSERT(valid_has_slot, clk_i, rst_ni, beat_o.side.valid |-> beat_o.side.slot)

endmodule
