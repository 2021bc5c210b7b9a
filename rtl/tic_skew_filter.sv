// One output sample of a symmetric skew filter, as shift-and-add over signed digits.
`include "tic_assert.svh"

module tic_skew_filter
  import tic_pkg::*;
  import tic_skew_pkg::*;
#(
    parameter filter_e KIND = FILTER_D1,
    parameter int IN_W = SAMPLE_W,
    parameter int IN_FRAC = 0,
    parameter int LEVELS = 1,  // adder tree levels, at least its natural depth
    parameter int HALF = filter_half(KIND)
) (
    input logic clk_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the center sample feeds only the even filter
    input logic [2*HALF:0][IN_W-1:0] taps_i,  // u[n - HALF] to u[n + HALF]
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [FILT_W-1:0] filt_o
);

  localparam int SHIFT = tic_filter_pkg::COEF_FRAC + IN_FRAC - FILT_FRAC;
  localparam int SUM_W = sum_width(KIND, IN_W);
  localparam int TERMS = term_count(KIND);
  localparam logic [TERMS-1:0] NEGATE = TERMS'(term_negate(KIND));
  localparam logic [SUM_W-1:0] ROUND = SUM_W'(1) << (SHIFT - 1);

  logic [SUM_W-1:0] terms[TERMS];
  logic signed [SUM_W-1:0] sum;
  logic signed [SUM_W-1:0] shifted;
  logic fits;
  logic signed [FILT_W-1:0] filt_d;
  logic signed [FILT_W-1:0] filt_q;

  // PAIRS AND DIGIT TERMS
  assign terms[0] = ROUND;

  for (genvar k = 0; k <= HALF; k++) begin : g_tap
    localparam int COEF = filter_coef(KIND, k);
    localparam csd_mask_t PLUS = csd_plus(COEF);
    localparam csd_mask_t MINUS = csd_minus(COEF);
    localparam int BASE = term_base(KIND, k);

    if (COEF != 0) begin : g_used
      logic signed [IN_W:0] pair_q;

      if (k == 0) begin : g_center
        always_ff @(posedge clk_i) begin
          pair_q <= (IN_W + 1)'($signed(taps_i[HALF]));
        end
      end else if (filter_even(KIND)) begin : g_sum
        always_ff @(posedge clk_i) begin
          pair_q <= (IN_W + 1)'($signed(taps_i[HALF+k])) + (IN_W + 1)'($signed(taps_i[HALF-k]));
        end
      end else begin : g_difference
        always_ff @(posedge clk_i) begin
          pair_q <= (IN_W + 1)'($signed(taps_i[HALF+k])) - (IN_W + 1)'($signed(taps_i[HALF-k]));
        end
      end

      for (genvar p = 0; p < CSD_W; p++) begin : g_digit
        localparam csd_mask_t BELOW = (csd_mask_t'(1) << p) - csd_mask_t'(1);
        localparam int INDEX = BASE + $countones((PLUS | MINUS) & BELOW);

        if (PLUS[p] || MINUS[p]) begin : g_term
          assign terms[INDEX] = SUM_W'(pair_q) <<< p;
        end
      end
    end
  end

  // ADDER TREE
  tic_skew_tree #(
      .WIDTH (SUM_W),
      .COUNT (TERMS),
      .LEVELS(LEVELS),
      .NEGATE(NEGATE)
  ) u_tree (
      .clk_i (clk_i),
      .term_i(terms),
      .sum_o (sum)
  );

  // ROUNDING AND SATURATION
  assign shifted = sum >>> SHIFT;

  assign fits = (&shifted[SUM_W-1:FILT_W-1]) | ~(|shifted[SUM_W-1:FILT_W-1]);

  assign filt_d = fits ? shifted[FILT_W-1:0] : {sum[SUM_W-1], {(FILT_W - 1) {~sum[SUM_W-1]}}};

  always_ff @(posedge clk_i) begin
    filt_q <= filt_d;
  end

  assign filt_o = filt_q;

  // ASSERTIONS
  `TIC_ASSERT_INIT(digits_exact, csd_exact(KIND))
  `TIC_ASSERT_INIT(terms_fit, TERMS <= TERM_MAX)
  `TIC_ASSERT_INIT(shift_positive, SHIFT >= 1 && SHIFT < IN_W)
  `TIC_ASSERT_INIT(sum_wider, SUM_W > FILT_W)

endmodule
