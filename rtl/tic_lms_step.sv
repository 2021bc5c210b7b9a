// Rounded step, leakage and saturation of one calibration parameter, one channel per clock.
`include "tic_assert.svh"

module tic_lms_step
  import tic_pkg::*;
#(
    parameter int ERROR_W = 18,
    parameter int VALUE_W = 18,
    parameter logic NEGATE = 1'b1,  // step is -rnd(error) instead of rnd(error)
    parameter int NEUTRAL = 0,
    localparam int SHIFT_W = 6,
    localparam int LEAK_W = SHIFT_CODE_W,
    localparam int CONV_W = CONV_THRESH_W
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic signed [ERROR_W-1:0] error_i,
    input  logic signed [VALUE_W-1:0] value_i,
    input  logic        [SHIFT_W-1:0] shift_i,  // held for the whole stream
    input  logic        [ LEAK_W-1:0] leak_i,   // held for the whole stream
    input  logic        [ CONV_W-1:0] conv_i,   // held for the whole stream
    output logic signed [VALUE_W-1:0] cand_o,
    output logic                      small_o   // |step| <= conv_i
);

  localparam int BIASED_W = ERROR_W + 1;
  localparam int SUM_W = ((VALUE_W > BIASED_W) ? VALUE_W : BIASED_W) + 2;
  localparam int LEAK_SUM_W = SUM_W + 1;

  typedef logic signed [BIASED_W-1:0] biased_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LEAK_SUM_W-1:0] leak_sum_t;
  typedef logic signed [VALUE_W-1:0] value_t;

  localparam value_t VALUE_MAX = value_t'({1'b0, {(VALUE_W - 1) {1'b1}}});
  localparam value_t VALUE_MIN = value_t'({1'b1, {(VALUE_W - 1) {1'b0}}});

  // ROUNDING CONSTANTS
  // -rnd(v, s) equals (~v + h) >>> s with h = 2^(s-1), or 1 when s = 0, so the negation
  // costs no extra adder.
  biased_t   step_half;
  leak_sum_t leak_half;

  always_comb begin
    if (shift_i != '0) begin
      step_half = biased_t'(1) <<< (shift_i - SHIFT_W'(1));
    end else begin
      step_half = biased_t'(NEGATE);
    end
    if (leak_i != '0) begin
      leak_half = leak_sum_t'(1) <<< (leak_i - LEAK_W'(1));
    end else begin
      leak_half = '0;
    end
  end

  // ROUND
  biased_t biased_q;
  value_t  round_value_q;

  always_ff @(posedge clk_i) begin
    if (NEGATE) begin
      biased_q <= ~biased_t'(error_i) + step_half;
    end else begin
      biased_q <= biased_t'(error_i) + step_half;
    end
    round_value_q <= value_i;
  end

  // STEP
  biased_t step_q;
  value_t  step_value_q;

  always_ff @(posedge clk_i) begin
    step_q <= biased_q >>> shift_i;
    step_value_q <= round_value_q;
  end

  // APPLY
  sum_t apply_sum_q;
  logic apply_small_q;
  sum_t step_wide;
  sum_t conv_wide;

  assign step_wide = sum_t'(step_q);
  assign conv_wide = sum_t'(conv_i);

  always_ff @(posedge clk_i) begin
    apply_sum_q   <= sum_t'(step_value_q) + step_wide;
    apply_small_q <= step_wide <= conv_wide && step_wide >= -conv_wide;
  end

  // LEAK ROUND
  sum_t leak_sum_q;
  leak_sum_t leak_biased_q;
  logic leak_small_q;

  always_ff @(posedge clk_i) begin
    leak_sum_q <= apply_sum_q;
    leak_biased_q <= leak_sum_t'(apply_sum_q) - leak_sum_t'(NEUTRAL) + leak_half;
    leak_small_q <= apply_small_q;
  end

  // LEAK STEP
  sum_t pull_sum_q;
  leak_sum_t pull_q;
  logic pull_small_q;

  always_ff @(posedge clk_i) begin
    pull_sum_q <= leak_sum_q;
    pull_q <= (leak_i != '0) ? (leak_biased_q >>> leak_i) : leak_sum_t'(0);
    pull_small_q <= leak_small_q;
  end

  // LEAK APPLY
  leak_sum_t leaked_q;
  logic leaked_small_q;

  always_ff @(posedge clk_i) begin
    leaked_q <= leak_sum_t'(pull_sum_q) - pull_q;
    leaked_small_q <= pull_small_q;
  end

  // SATURATE
  value_t cand_q;
  logic   cand_small_q;

  always_ff @(posedge clk_i) begin
    if (leaked_q > leak_sum_t'(VALUE_MAX)) begin
      cand_q <= VALUE_MAX;
    end else if (leaked_q < leak_sum_t'(VALUE_MIN)) begin
      cand_q <= VALUE_MIN;
    end else begin
      cand_q <= value_t'(leaked_q);
    end
    cand_small_q <= leaked_small_q;
  end

  assign cand_o  = cand_q;
  assign small_o = cand_small_q;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  localparam int LEAK_STAGE = 4;  // clock edges from error_i to leak_biased_q
  localparam int PRIMED_W = $clog2(LEAK_STAGE + 1);

  // The stages have no reset and the clock may be gated from power-up, so the width check
  // waits until the first input has reached the stage it checks.
  logic [PRIMED_W-1:0] primed_q;
  logic primed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= '0;
    end else if (!primed) begin
      primed_q <= primed_q + PRIMED_W'(1);
    end
  end

  assign primed = primed_q == PRIMED_W'(LEAK_STAGE);

  `TIC_ASSERT_INIT(shift_covers_error, (1 << SHIFT_W) > BIASED_W)
  `TIC_ASSERT_INIT(sum_holds_neutral, $clog2(NEUTRAL + 1) < SUM_W - 1)
  `TIC_ASSERT(leak_sum_fits, clk_i, rst_ni,
              primed |-> leak_biased_q[LEAK_SUM_W-1] == leak_biased_q[LEAK_SUM_W-2])
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
