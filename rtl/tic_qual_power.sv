// Tone and power tests on the per-lane sums of one sub-block.
`include "tic_assert.svh"

module tic_qual_power
  import tic_pkg::*;
  import tic_qual_pkg::*;
#(
    localparam int HP_W  = 2 * SAMPLE_W + SUBBLOCK_LOG2 + 1,  // sum of (x - x_prev)^2
    localparam int BB_W  = 2 * SAMPLE_W - 1 + SUBBLOCK_LOG2,  // sum of x^2
    localparam int TAG_W = 3
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,          // sub-block complete
    input  mode_e                                 mode_i,
    input  logic  [          TAG_W-1:0]           tag_i,            // passed to tag_o
    input  logic  [      NUM_LANES-1:0][HP_W-1:0] highpass_i,
    input  logic  [      NUM_LANES-1:0][BB_W-1:0] broadband_i,
    input  logic  [TONE_FRACTION_W-1:0]           tone_fraction_i,
    input  logic  [   TONE_SHIFT_W-1:0]           tone_shift_i,
    input  logic  [  POWER_FLOOR_W-1:0]           power_floor_i,
    output logic                                  valid_o,
    output logic  [          TAG_W-1:0]           tag_o,
    output logic                                  tone_o,
    output logic                                  power_o
);

  localparam int CH_HP_W = HP_W + 1;  // two lanes in 8-way mode
  localparam int CH_BB_W = BB_W + 1;
  localparam int SHIFTED_W = CH_HP_W + (1 << TONE_SHIFT_W) - 1;
  localparam int PRODUCT_W = CH_BB_W + TONE_FRACTION_W;
  localparam int TOTAL_W = CH_BB_W + LANE_IDX_W;
  localparam int FLOOR_SHIFT_MAX = SUBBLOCK_LOG2 + LANE_IDX_W;
  localparam int FLOOR_W = POWER_FLOOR_W + FLOOR_SHIFT_MAX;
  localparam int STAGES = 6;

  typedef logic [CH_HP_W-1:0] ch_hp_t;
  typedef logic [CH_BB_W-1:0] ch_bb_t;

  typedef struct packed {
    logic valid;
    mode_e mode;
    logic [TAG_W-1:0] tag;
  } ctrl_t;

  ctrl_t [STAGES-1:0] ctrl_q;
  ctrl_t ctrl_in;

  assign ctrl_in.valid = valid_i;
  assign ctrl_in.mode  = mode_i;
  assign ctrl_in.tag   = tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= {ctrl_q[STAGES-2:0], ctrl_in};
    end
  end

  // CHANNEL SUMS
  ch_hp_t [NUM_CHANNELS-1:0] chan_hp_q;
  ch_bb_t [NUM_CHANNELS-1:0] chan_bb_q;
  logic   [NUM_CHANNELS-1:0] active_q;

  tic_lane_fold #(
      .IN_W       (HP_W),
      .OUT_W      (CH_HP_W),
      .SIGN_EXTEND(1'b0)
  ) u_hp_fold (
      .clk_i     (clk_i),
      .mode_i    (mode_i),
      .lanes_i   (highpass_i),
      .channels_o(chan_hp_q)
  );

  tic_lane_fold #(
      .IN_W       (BB_W),
      .OUT_W      (CH_BB_W),
      .SIGN_EXTEND(1'b0)
  ) u_bb_fold (
      .clk_i     (clk_i),
      .mode_i    (mode_i),
      .lanes_i   (broadband_i),
      .channels_o(chan_bb_q)
  );

  always_ff @(posedge clk_i) begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      active_q[chan] <= (mode_i != MODE_8WAY) || (chan % 2 == 0);
    end
  end

  // SCALING AND FIRST TREE LEVEL
  logic [NUM_CHANNELS-1:0][SHIFTED_W-1:0] shifted_q;
  logic [NUM_CHANNELS-1:0][PRODUCT_W-1:0] product_q;
  logic [NUM_CHANNELS-1:0] active_2_q;
  logic [NUM_CHANNELS/2-1:0][CH_BB_W:0] level1_q;

  always_ff @(posedge clk_i) begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      shifted_q[chan] <= SHIFTED_W'(chan_hp_q[chan]) << tone_shift_i;
      product_q[chan] <= PRODUCT_W'(chan_bb_q[chan]) * PRODUCT_W'(tone_fraction_i);
    end
    for (int pair = 0; pair < NUM_CHANNELS / 2; pair++) begin
      level1_q[pair] <= (CH_BB_W + 1)'(chan_bb_q[2*pair]) + (CH_BB_W + 1)'(chan_bb_q[2*pair+1]);
    end
    active_2_q <= active_q;
  end

  // TONE COMPARE AND SECOND LEVEL
  // P_hp < F 2^-S P_bb is compared as sum (x - x_prev)^2 2^S < 4 F sum x^2, with no rounding.
  logic [NUM_CHANNELS-1:0] tone_chan_q;
  logic [NUM_CHANNELS/4-1:0][CH_BB_W+1:0] level2_q;

  always_ff @(posedge clk_i) begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      tone_chan_q[chan] <= active_2_q[chan] && (tone_fraction_i != '0) &&
          (SHIFTED_W'(shifted_q[chan]) < SHIFTED_W'({product_q[chan], 2'b00}));
    end
    for (int quad = 0; quad < NUM_CHANNELS / 4; quad++) begin
      level2_q[quad] <= (CH_BB_W + 2)'(level1_q[2*quad]) + (CH_BB_W + 2)'(level1_q[2*quad+1]);
    end
  end

  // THIRD LEVEL
  logic tone_3_q;
  logic [1:0][CH_BB_W+2:0] level3_q;

  always_ff @(posedge clk_i) begin
    tone_3_q <= |tone_chan_q;
    for (int half = 0; half < 2; half++) begin
      level3_q[half] <= (CH_BB_W + 3)'(level2_q[2*half]) + (CH_BB_W + 3)'(level2_q[2*half+1]);
    end
  end

  // TOTAL
  logic tone_4_q;
  logic [TOTAL_W-1:0] total_q;

  always_ff @(posedge clk_i) begin
    tone_4_q <= tone_3_q;
    total_q  <= TOTAL_W'(level3_q[0]) + TOTAL_W'(level3_q[1]);
  end

  // FLOOR COMPARE
  // The mean over 256 C samples is below the floor when the total is below floor * 256 C.
  logic [FLOOR_W-1:0] floor_scaled;
  logic tone_q;
  logic power_q;

  assign floor_scaled = (ctrl_q[4].mode == MODE_8WAY) ?
      FLOOR_W'(power_floor_i) << (FLOOR_SHIFT_MAX - 1) : FLOOR_W'(power_floor_i) << FLOOR_SHIFT_MAX;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tone_q  <= 1'b0;
      power_q <= 1'b0;
    end else begin
      tone_q <= ctrl_q[4].valid && tone_4_q;
      power_q <= ctrl_q[4].valid && (power_floor_i != '0) &&
          (TOTAL_W'(total_q) < TOTAL_W'(floor_scaled));
    end
  end

  assign valid_o = ctrl_q[STAGES-1].valid;
  assign tag_o   = ctrl_q[STAGES-1].tag;
  assign tone_o  = tone_q;
  assign power_o = power_q;

  // ASSERTIONS
  `TIC_ASSERT_INIT(floor_fits_total, FLOOR_W <= TOTAL_W)
  `TIC_ASSERT(verdict_only_when_valid, clk_i, rst_ni, (tone_o || power_o) |-> valid_o)
  `TIC_ASSERT(sub_blocks_apart, clk_i, rst_ni, valid_i |=> !valid_i [* STAGES])

endmodule
