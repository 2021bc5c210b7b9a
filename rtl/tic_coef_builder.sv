// Lane bank builder with one shared multiplier for the skew powers q and c.
`include "tic_assert.svh"

module tic_coef_builder
  import tic_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         start_i,   // pulse, start or restart a build
    input  store_t       store_i,
    input  mode_e        mode_i,
    input  stage_ctrls_t stages_i,
    input  bounds_t      bounds_i,
    output logic         done_o,    // bank_o holds a complete build
    output bank_t        bank_o
);

  localparam int PROD_W = 2 * SKEW_W;
  localparam int CUBE_W = PROD_W + 18;  // r * q * 87381 plus the rounding half
  localparam int STEP_W = $clog2(2 * NUM_LANES + 1);
  localparam int LAST_STEP = 2 * NUM_LANES - 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [CUBE_W-1:0] cube_t;
  typedef logic [LANE_IDX_W-1:0] lane_idx_t;

  localparam skew_t SKEW_MAX = skew_t'({1'b0, {(SKEW_W - 1) {1'b1}}});
  localparam skew_t SKEW_MIN = skew_t'({1'b1, {(SKEW_W - 1) {1'b0}}});
  localparam prod_t Q_HALF = prod_t'(1) <<< (Q_SHIFT - 1);
  localparam int CUBE_TOP_SHIFT = 16;  // 2^16 term of 87381
  localparam prod_t C_HALF_PRE = prod_t'(1) <<< (C_SHIFT - 1 - CUBE_TOP_SHIFT);

  function automatic skew_t saturate_skew(cube_t value);
    if (value > CUBE_W'(SKEW_MAX)) return SKEW_MAX;
    if (value < CUBE_W'(SKEW_MIN)) return SKEW_MIN;
    return skew_t'(value);
  endfunction

  // SEQUENCER
  // Lanes enter every second clock, so the r * r issues land on odd steps and the
  // r * q issues on even steps and the multiplier takes one of them every clock.
  logic running_q;
  logic [STEP_W-1:0] step_q;
  logic read_fire;

  assign read_fire = running_q && !step_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      step_q <= '0;
    end else if (running_q) begin
      running_q <= step_q != STEP_W'(LAST_STEP);
      step_q <= step_q + 1'b1;
    end
  end

  // STORE READ
  logic read_valid_q;
  lane_idx_t read_lane_q;
  chan_param_t read_param_q;
  lane_idx_t read_lane;
  lane_idx_t read_channel;

  assign read_lane = lane_idx_t'(step_q[STEP_W-1:1]);
  assign read_channel = (mode_i == MODE_8WAY) ? {read_lane[LANE_IDX_W-2:0], 1'b0} : read_lane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_lane_q  <= '0;
    end else begin
      read_valid_q <= read_fire && !start_i;
      read_lane_q  <= read_lane;
    end
  end

  always_ff @(posedge clk_i) begin
    read_param_q <= store_i[read_channel];
  end

  // CLAMP AND BYPASS
  logic clamp_valid_q;
  lane_idx_t clamp_lane_q;
  skew_t clamp_skew_q;
  gain_t lane_gain;
  offset_t lane_offset;
  skew_t lane_skew;

  always_comb begin
    lane_gain = read_param_q.gain;
    if (lane_gain < bounds_i.gain_min) lane_gain = bounds_i.gain_min;
    if (lane_gain > bounds_i.gain_max) lane_gain = bounds_i.gain_max;
    if (stages_i.gain == STAGE_BYPASS) lane_gain = GAIN_ONE;

    lane_offset = read_param_q.offset;
    if (lane_offset < bounds_i.offset_min) lane_offset = bounds_i.offset_min;
    if (lane_offset > bounds_i.offset_max) lane_offset = bounds_i.offset_max;
    if (stages_i.offset == STAGE_BYPASS) lane_offset = OFFSET_ZERO;

    lane_skew = read_param_q.skew;
    if (lane_skew < bounds_i.skew_min) lane_skew = bounds_i.skew_min;
    if (lane_skew > bounds_i.skew_max) lane_skew = bounds_i.skew_max;
    if (stages_i.skew == STAGE_BYPASS) lane_skew = SKEW_ZERO;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_valid_q <= 1'b0;
      clamp_lane_q  <= '0;
    end else begin
      clamp_valid_q <= read_valid_q && !start_i;
      clamp_lane_q  <= read_lane_q;
    end
  end

  always_ff @(posedge clk_i) begin
    clamp_skew_q <= lane_skew;
  end

  // SKEW SCALING
  // 8-way lanes are two 16-way sample periods apart, so r is half the stored skew.
  logic r_valid_q;
  lane_idx_t r_lane_q;
  skew_t r_q;
  logic signed [SKEW_W:0] skew_plus_one;

  assign skew_plus_one = (SKEW_W + 1)'(clamp_skew_q) + (SKEW_W + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_lane_q  <= '0;
    end else begin
      r_valid_q <= clamp_valid_q && !start_i;
      r_lane_q  <= clamp_lane_q;
    end
  end

  always_ff @(posedge clk_i) begin
    r_q <= (mode_i == MODE_8WAY) ? skew_t'(skew_plus_one >>> 1) : clamp_skew_q;
  end

  // SHARED MULTIPLIER
  // Operand and product registers on both sides, r * r when a lane leaves the
  // scaling stage and r * q when its q leaves the square stage.
  logic q_valid_q;
  lane_idx_t q_lane_q;
  skew_t q_r_q;  // r of the lane whose q is in q_q
  skew_t q_q;

  logic mul_valid_q;
  logic mul_cube_q;  // operands are r and q
  lane_idx_t mul_lane_q;
  skew_t mul_a_q;
  skew_t mul_b_q;

  logic prod_valid_q;
  logic prod_cube_q;
  lane_idx_t prod_lane_q;
  skew_t prod_r_q;
  prod_t prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q  <= 1'b0;
      mul_cube_q   <= 1'b0;
      mul_lane_q   <= '0;
      prod_valid_q <= 1'b0;
      prod_cube_q  <= 1'b0;
      prod_lane_q  <= '0;
    end else begin
      mul_valid_q  <= (r_valid_q || q_valid_q) && !start_i;
      mul_cube_q   <= q_valid_q;
      mul_lane_q   <= q_valid_q ? q_lane_q : r_lane_q;
      prod_valid_q <= mul_valid_q && !start_i;
      prod_cube_q  <= mul_cube_q;
      prod_lane_q  <= mul_lane_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_a_q  <= q_valid_q ? q_r_q : r_q;
    mul_b_q  <= q_valid_q ? q_q : r_q;
    prod_r_q <= mul_a_q;
    prod_q   <= PROD_W'(mul_a_q) * PROD_W'(mul_b_q);
  end

  // SQUARE
  prod_t square_rounded;

  assign square_rounded = (prod_q + Q_HALF) >>> Q_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= 1'b0;
      q_lane_q  <= '0;
    end else begin
      q_valid_q <= prod_valid_q && !prod_cube_q && !start_i;
      q_lane_q  <= prod_lane_q;
    end
  end

  always_ff @(posedge clk_i) begin
    q_r_q <= prod_r_q;
    q_q   <= saturate_skew(CUBE_W'(square_rounded));
  end

  // CUBE
  // 87381 = 0x15555 = 5 * 17 * 257 + 2^16, formed by three shift-add steps and a
  // final add of (p + 2^15) << 16, which also carries the 2^31 rounding half.
  localparam int CUBE_STAGES = 4;

  logic [CUBE_STAGES-1:0] cube_valid_q;
  lane_idx_t [CUBE_STAGES-1:0] cube_lane_q;
  cube_t [CUBE_STAGES-2:0] cube_part_q;  // 5p, 85p, 21845p
  prod_t [CUBE_STAGES-2:0] cube_high_q;  // p + 2^15
  cube_t cube_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cube_valid_q <= '0;
      cube_lane_q  <= '0;
    end else begin
      cube_valid_q <= start_i ? '0 : {cube_valid_q[CUBE_STAGES-2:0], prod_valid_q && prod_cube_q};
      cube_lane_q  <= {cube_lane_q[CUBE_STAGES-2:0], prod_lane_q};
    end
  end

  always_ff @(posedge clk_i) begin
    cube_part_q[0] <= CUBE_W'(prod_q) + (CUBE_W'(prod_q) <<< 2);
    cube_high_q[0] <= prod_q + C_HALF_PRE;
    cube_part_q[1] <= cube_part_q[0] + (cube_part_q[0] <<< 4);
    cube_high_q[1] <= cube_high_q[0];
    cube_part_q[2] <= cube_part_q[1] + (cube_part_q[1] <<< 8);
    cube_high_q[2] <= cube_high_q[1];
    cube_sum_q <= cube_part_q[2] + (CUBE_W'(cube_high_q[2]) <<< CUBE_TOP_SHIFT);
  end

  // RESULT BANK
  // Fields are written as each lane reaches them. Nothing here is reset because
  // done_o stays low until a full build has rewritten every field.
  logic  done_q;
  logic  last_lane;
  bank_t bank_q;

  assign last_lane = cube_valid_q[CUBE_STAGES-1] &&
      cube_lane_q[CUBE_STAGES-1] == lane_idx_t'(NUM_LANES - 1);

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (read_valid_q && read_lane_q == lane_idx_t'(lane)) begin
        bank_q[lane].gain   <= lane_gain;
        bank_q[lane].offset <= lane_offset;
      end
      if (r_valid_q && r_lane_q == lane_idx_t'(lane)) begin
        bank_q[lane].r <= r_q;
      end
      if (q_valid_q && q_lane_q == lane_idx_t'(lane)) begin
        bank_q[lane].q <= q_q;
      end
      if (cube_valid_q[CUBE_STAGES-1] && cube_lane_q[CUBE_STAGES-1] == lane_idx_t'(lane)) begin
        bank_q[lane].c <= saturate_skew(cube_sum_q >>> C_SHIFT);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (start_i) begin
      done_q <= 1'b0;
    end else if (last_lane) begin
      done_q <= 1'b1;
    end
  end

  assign done_o = done_q;
  assign bank_o = bank_q;

  // CHECKS
  `TIC_ASSERT_INIT(cube_constant, THIRD_MUL == 5 * 17 * 257 + (1 << CUBE_TOP_SHIFT))
  `TIC_ASSERT(one_issue_per_clock, clk_i, rst_ni, !(r_valid_q && q_valid_q))
  `TIC_ASSERT(square_before_cube, clk_i, rst_ni, mul_valid_q && mul_cube_q |-> mul_b_q >= 0)
  `TIC_ASSERT(done_holds_until_start, clk_i, rst_ni, done_q && !start_i |=> done_q)

endmodule
