// Pipelined normalizing divider for the calibration loop, one request per clock.
`include "tic_assert.svh"

module tic_div
  import tic_pkg::*;
#(
    localparam int OPERAND_W = DIV_OPERAND_W,
    localparam int KIND_W = DIV_KIND_W,
    localparam int QUOT_W = DIV_QUOT_W,
    localparam int QUOT_FRAC = DIV_QUOT_FRAC
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         req_valid_i,
    input  logic signed [ OPERAND_W-1:0] req_num_i,
    input  logic        [ OPERAND_W-1:0] req_den_i,    // zero gives an overflow
    input  logic        [LANE_IDX_W-1:0] req_chan_i,
    input  logic        [    KIND_W-1:0] req_kind_i,
    output logic                         res_valid_o,
    output logic signed [    QUOT_W-1:0] res_quot_o,
    output logic                         res_ovf_o,
    output logic        [LANE_IDX_W-1:0] res_chan_o,
    output logic        [    KIND_W-1:0] res_kind_o
);

  // The quotient is first formed as T = floor(2^19 a_n / b_n) on the normalized magnitudes,
  // which holds every bit that a result inside the 18-bit range can need.
  localparam int NUM_STEPS = QUOT_FRAC + 3;  // quotient bits of T
  localparam int STEP_W = NUM_STEPS;
  localparam int TRIAL_W = OPERAND_W + 1;
  localparam int GROUP_W = 7;
  localparam int NUM_GROUPS = OPERAND_W / GROUP_W;
  localparam int LZ_W = $clog2(OPERAND_W + 1);
  localparam int GROUP_IDX_W = $clog2(NUM_GROUPS);
  localparam int FINE_W = $clog2(GROUP_W);
  localparam int EXP_W = LZ_W + 1;
  localparam int SHIFT_MAX = NUM_STEPS;  // any larger shift leaves zero
  localparam int ROUND_W = STEP_W;
  localparam int DIV_LATENCY = NUM_STEPS + 8;

  typedef logic [OPERAND_W-1:0] operand_t;
  typedef logic [TRIAL_W-1:0] trial_t;
  typedef logic [STEP_W-1:0] steps_t;
  typedef logic [LZ_W-1:0] lz_t;
  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic signed [QUOT_W-1:0] quot_t;
  typedef logic [GROUP_IDX_W-1:0] group_idx_t;
  typedef logic [FINE_W-1:0] fine_t;
  typedef logic [NUM_GROUPS-1:0] group_mask_t;
  typedef fine_t [NUM_GROUPS-1:0] group_lz_t;
  typedef logic [ROUND_W:0] rounded_t;

  typedef struct packed {
    logic neg;
    logic num_zero;
    logic den_zero;
    logic [LANE_IDX_W-1:0] chan;
    logic [KIND_W-1:0] kind;
  } info_t;

  // leading-zero state of one operand while it is normalized
  typedef struct packed {
    operand_t value;
    group_mask_t nonzero;
    group_lz_t group_lz;
  } group_t;

  typedef struct packed {
    operand_t value;
    lz_t coarse;
    fine_t fine;
  } coarse_t;

  localparam quot_t QUOT_MAX = quot_t'({1'b0, {(QUOT_W - 1) {1'b1}}});
  localparam quot_t QUOT_MIN = quot_t'({1'b1, {(QUOT_W - 1) {1'b0}}});
  localparam rounded_t MAG_POS_MAX = rounded_t'(QUOT_MAX);
  localparam rounded_t MAG_NEG_MAX = rounded_t'(1) << (QUOT_W - 1);

  function automatic fine_t group_leading_zeros(logic [GROUP_W-1:0] bits);
    for (int index = GROUP_W - 1; index >= 0; index--) begin
      if (bits[index]) return fine_t'(GROUP_W - 1 - index);
    end
    return '0;
  endfunction

  function automatic group_t count_groups(operand_t value);
    group_t result;
    logic [GROUP_W-1:0] bits;
    result = '0;
    result.value = value;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      bits = value[OPERAND_W-1-GROUP_W*group-:GROUP_W];
      result.nonzero[group] = |bits;
      result.group_lz[group] = group_leading_zeros(bits);
    end
    return result;
  endfunction

  function automatic coarse_t shift_coarse(group_t state);
    coarse_t result;
    result = '0;
    result.value = state.value;
    for (int group = NUM_GROUPS - 1; group >= 0; group--) begin
      if (state.nonzero[group]) begin
        result.value  = state.value << (GROUP_W * group);
        result.coarse = lz_t'(GROUP_W * group);
        result.fine   = state.group_lz[group];
      end
    end
    return result;
  endfunction

  // VALID CHAIN
  logic [DIV_LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DIV_LATENCY-2:0], req_valid_i};
    end
  end

  // REQUEST
  // Every request input ends at a flop, so the requester merge of tic_top and the 49-bit
  // negation fall in different clocks.
  logic signed [OPERAND_W-1:0] req_num_q;
  operand_t req_den_q;
  logic [LANE_IDX_W-1:0] req_chan_q;
  logic [KIND_W-1:0] req_kind_q;

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      req_num_q  <= req_num_i;
      req_den_q  <= req_den_i;
      req_chan_q <= req_chan_i;
      req_kind_q <= req_kind_i;
    end
  end

  // MAGNITUDE
  info_t sign_info_q;
  operand_t num_mag_q;
  operand_t den_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      num_mag_q <= req_num_q[OPERAND_W-1] ? operand_t'(-req_num_q) : operand_t'(req_num_q);
      den_q <= req_den_q;
      sign_info_q.neg <= req_num_q[OPERAND_W-1];
      sign_info_q.num_zero <= req_num_q == '0;
      sign_info_q.den_zero <= req_den_q == '0;
      sign_info_q.chan <= req_chan_q;
      sign_info_q.kind <= req_kind_q;
    end
  end

  // GROUP COUNTS
  info_t  group_info_q;
  group_t num_group_q;
  group_t den_group_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      group_info_q <= sign_info_q;
      num_group_q  <= count_groups(num_mag_q);
      den_group_q  <= count_groups(den_q);
    end
  end

  // COARSE SHIFT
  info_t   coarse_info_q;
  coarse_t num_coarse_q;
  coarse_t den_coarse_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      coarse_info_q <= group_info_q;
      num_coarse_q  <= shift_coarse(num_group_q);
      den_coarse_q  <= shift_coarse(den_group_q);
    end
  end

  // FINE SHIFT
  info_t norm_info_q;
  operand_t num_norm_q;
  operand_t den_norm_q;
  lz_t num_lz_q;
  lz_t den_lz_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      norm_info_q <= coarse_info_q;
      num_norm_q <= num_coarse_q.value << num_coarse_q.fine;
      den_norm_q <= den_coarse_q.value << den_coarse_q.fine;
      num_lz_q <= num_coarse_q.coarse + lz_t'(num_coarse_q.fine);
      den_lz_q <= den_coarse_q.coarse + lz_t'(den_coarse_q.fine);
    end
  end

  // QUOTIENT STEPS
  // The quotient of the normalized magnitudes is scaled by 2^exp, exp = den_lz - num_lz.
  info_t [NUM_STEPS-1:0] step_info_q;
  operand_t [NUM_STEPS-1:0] rem_q;
  operand_t [NUM_STEPS-1:0] div_q;
  steps_t [NUM_STEPS-1:0] quot_q;
  exp_t [NUM_STEPS-1:0] exp_q;
  trial_t [NUM_STEPS-1:0] trial;
  logic [NUM_STEPS-1:0][TRIAL_W:0] diff;  // borrow in the top bit
  logic [NUM_STEPS-1:0] fits;

  always_comb begin
    for (int step = 0; step < NUM_STEPS; step++) begin
      if (step == 0) begin
        trial[step] = {1'b0, num_norm_q};
      end else begin
        trial[step] = {rem_q[step-1], 1'b0};
      end
      diff[step] = {1'b0, trial[step]} - {2'b0, (step == 0) ? den_norm_q : div_q[step-1]};
      fits[step] = !diff[step][TRIAL_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      step_info_q[0] <= norm_info_q;
      rem_q[0] <= fits[0] ? diff[0][OPERAND_W-1:0] : trial[0][OPERAND_W-1:0];
      div_q[0] <= den_norm_q;
      quot_q[0] <= steps_t'(fits[0]);
      exp_q[0] <= exp_t'(den_lz_q) - exp_t'(num_lz_q);
    end
    for (int step = 1; step < NUM_STEPS; step++) begin
      if (valid_q[4+step]) begin
        step_info_q[step] <= step_info_q[step-1];
        rem_q[step] <= fits[step] ? diff[step][OPERAND_W-1:0] : trial[step][OPERAND_W-1:0];
        div_q[step] <= div_q[step-1];
        quot_q[step] <= {quot_q[step-1][STEP_W-2:0], fits[step]};
        exp_q[step] <= exp_q[step-1];
      end
    end
  end

  // ALIGNMENT
  // Twice the scaled quotient is T >> (1 - exp). exp of 2 or more is always out of range.
  localparam int LAST = NUM_STEPS - 1;

  info_t  align_info_q;
  steps_t twice_q;
  logic   big_q;
  exp_t   shift;

  assign shift = exp_t'(1) - exp_q[LAST];

  always_ff @(posedge clk_i) begin
    if (valid_q[4+NUM_STEPS]) begin
      align_info_q <= step_info_q[LAST];
      big_q <= shift < 0;
      if (shift < 0 || shift >= exp_t'(SHIFT_MAX)) begin
        twice_q <= '0;
      end else begin
        twice_q <= quot_q[LAST] >> shift;
      end
    end
  end

  // ROUNDING
  // Adding one before the halving rounds ties away from zero on the magnitude.
  info_t round_info_q;
  rounded_t mag_q;
  logic big_round_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[5+NUM_STEPS]) begin
      round_info_q <= align_info_q;
      mag_q <= rounded_t'(({1'b0, twice_q} + (ROUND_W + 1)'(1)) >> 1);
      big_round_q <= big_q;
    end
  end

  // SIGN AND SATURATION
  logic [LANE_IDX_W-1:0] out_chan_q;
  logic [KIND_W-1:0] out_kind_q;
  quot_t out_quot_q;
  logic out_ovf_q;
  logic too_big;

  assign too_big = big_round_q ||
      (round_info_q.neg ? (mag_q > MAG_NEG_MAX) : (mag_q > MAG_POS_MAX));

  always_ff @(posedge clk_i) begin
    if (valid_q[6+NUM_STEPS]) begin
      out_chan_q <= round_info_q.chan;
      out_kind_q <= round_info_q.kind;
      if (round_info_q.den_zero || (too_big && !round_info_q.num_zero)) begin
        out_ovf_q  <= 1'b1;
        out_quot_q <= round_info_q.neg ? QUOT_MIN : QUOT_MAX;
      end else begin
        out_ovf_q  <= 1'b0;
        out_quot_q <= round_info_q.neg ? quot_t'(-mag_q) : quot_t'(mag_q);
      end
    end
  end

  assign res_valid_o = valid_q[DIV_LATENCY-1];
  assign res_quot_o  = out_quot_q;
  assign res_ovf_o   = out_ovf_q;
  assign res_chan_o  = out_chan_q;
  assign res_kind_o  = out_kind_q;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  localparam int SETTLE_W = $clog2(DIV_LATENCY + 1);
  localparam int OUT_STAGE = 6 + NUM_STEPS;  // valid_q index of the rounding stage

  logic [SETTLE_W-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = settle_q == SETTLE_W'(DIV_LATENCY);

  `TIC_ASSERT_INIT(groups_cover_operand, NUM_GROUPS * GROUP_W == OPERAND_W)
  `TIC_ASSERT_INIT(steps_cover_format, NUM_STEPS == QUOT_W + 2)
  `TIC_ASSERT(idle_out_of_reset, clk_i, rst_ni, !settled |-> (valid_q >> settle_q) == '0)
  `TIC_ASSERT(divisor_normalized, clk_i, rst_ni,
              valid_q[4] && !norm_info_q.den_zero |-> den_norm_q[OPERAND_W-1])
  `TIC_ASSERT(dividend_normalized, clk_i, rst_ni,
              valid_q[4] && !norm_info_q.num_zero |-> num_norm_q[OPERAND_W-1])
  `TIC_ASSERT(overflow_saturates, clk_i, rst_ni,
              res_valid_o && res_ovf_o |-> res_quot_o == QUOT_MAX || res_quot_o == QUOT_MIN)
  `TIC_ASSERT(zero_divisor_overflows, clk_i, rst_ni,
              valid_q[OUT_STAGE] && round_info_q.den_zero |=> res_ovf_o)
  // verilog_format: off
  `TIC_ASSERT(zero_numerator_exact, clk_i, rst_ni,
              valid_q[OUT_STAGE] && round_info_q.num_zero && !round_info_q.den_zero
              |=> res_quot_o == '0 && !res_ovf_o)
  // verilog_format: on
  `TIC_ASSERT(sign_kept, clk_i, rst_ni,
              valid_q[OUT_STAGE] && !round_info_q.num_zero |=> res_quot_o[QUOT_W-1] == $past
              (round_info_q.neg) || res_quot_o == '0)

  for (genvar step = 0; step < NUM_STEPS; step++) begin : gen_step_checks
    `TIC_ASSERT(remainder_below_divisor, clk_i, rst_ni,
                valid_q[5+step] && !step_info_q[step].den_zero |-> rem_q[step] < div_q[step])
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
