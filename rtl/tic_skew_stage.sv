// Multiply-and-sum of one cascade step for one lane, rounded and saturated once.
`include "tic_assert.svh"

module tic_skew_stage
  import tic_pkg::*;
#(
    parameter int PRODUCTS = 1,
    parameter int OUT_W = SIG_W,
    parameter int OUT_SHIFT = PROD_FRAC - SIG_FRAC
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PRODUCTS-1:0][FILT_W-1:0] filt_i,  // registered filter outputs
    input logic [PRODUCTS-1:0][SKEW_W-1:0] coef_i,  // bank values of the beat
    input sample_t sample_i,  // x of the beat, one clock before the sum
    input logic valid_i,  // beat in the sum register is valid
    output logic signed [OUT_W-1:0] out_o,
    output logic sat_o
);

  localparam int ACC_W = STAGE_ACC_W;
  localparam int PROD_W = SKEW_W + FILT_W;
  localparam logic [PROD_FRAC-1:0] ROUND = PROD_FRAC'(1) << (OUT_SHIFT - 1);

  logic [PRODUCTS-1:0][SKEW_W-1:0] coef_q;
  logic [PRODUCTS-1:0][PROD_W-1:0] prod_q;
  logic signed [ACC_W-1:0] sum_d;
  logic signed [ACC_W-1:0] sum_q;
  logic signed [ACC_W-1:0] shifted;
  logic fits;
  logic signed [OUT_W-1:0] out_d;
  logic signed [OUT_W-1:0] out_q;

  // PRODUCTS
  always_ff @(posedge clk_i) begin
    coef_q <= coef_i;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < PRODUCTS; i++) begin
      prod_q[i] <= PROD_W'($signed(coef_q[i]) * $signed(filt_i[i]));
    end
  end

  // STEP SUM
  // x and the rounding constant occupy disjoint bits, so they enter as one operand.
  always_comb begin
    sum_d = $signed({{(ACC_W - SAMPLE_W - PROD_FRAC) {sample_i[SAMPLE_W-1]}}, sample_i, ROUND});
    for (int i = 0; i < PRODUCTS; i++) begin
      sum_d = sum_d - ACC_W'($signed(prod_q[i]));
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
  end

  // ROUNDING AND SATURATION
  assign shifted = sum_q >>> OUT_SHIFT;
  assign fits = (&shifted[ACC_W-1:OUT_W-1]) | ~(|shifted[ACC_W-1:OUT_W-1]);
  assign out_d = fits ? shifted[OUT_W-1:0] : {sum_q[ACC_W-1], {(OUT_W - 1) {~sum_q[ACC_W-1]}}};

  // bubbles leave as zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= valid_i ? out_d : '0;
    end
  end

  assign out_o = out_q;
  assign sat_o = valid_i & ~fits;

  // ASSERTIONS
  `TIC_ASSERT_INIT(products_in_range, PRODUCTS >= 1 && PRODUCTS <= 3)
  `TIC_ASSERT_INIT(accumulator_wide, ACC_W >= PROD_W + 2 && ACC_W >= SAMPLE_W + PROD_FRAC + 1)
  `TIC_ASSERT_INIT(round_below_sample, OUT_SHIFT >= 1 && OUT_SHIFT <= PROD_FRAC)

endmodule
