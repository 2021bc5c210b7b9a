// The proved invariants of tic_coef and its builder as concurrent assertions, bound into the unit.
`include "tic_assert.svh"

module tic_coef_checks
  import tic_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input applied_t applied_i,
    input logic     load_i,
    input logic     rollback_i,
    input logic     build_i,
    input logic     swap_o,
    input logic     bank_sel_o,
    input bank_t    bank_a_o,
    input bank_t    bank_b_o,
    input store_t   store_o,

    // unit internals
    input logic  [1:0] state_i,
    input logic        build_start_i,
    input logic        swap_go_i,
    input logic        build_done_i,
    input bank_t       built_bank_i,

    // builder write strobes
    input logic                  read_valid_i,
    input logic [LANE_IDX_W-1:0] read_lane_i,
    input logic                  r_valid_i,
    input logic [LANE_IDX_W-1:0] r_lane_i,
    input logic                  q_valid_i,
    input logic [LANE_IDX_W-1:0] q_lane_i,
    input logic                  cube_valid_i,
    input logic [LANE_IDX_W-1:0] cube_lane_i
);

  // Clocks a beat spends in gocorr and skewcorr after its stamp
  localparam int FLIGHT_CLOCKS = GOCORR_LATENCY + SKEWCORR_LATENCY;
  localparam int AGE_W = $clog2(FLIGHT_CLOCKS + 1);

  typedef logic [AGE_W-1:0] age_t;

  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */

  // STAMPED BEATS
  // gocorr stamps a beat with bank_sel_o in every clock. A bank has a beat in flight across
  // the edge that starts the present clock when in_flight_q is set for it.
  age_t [1:0] stamp_age_q;
  logic [1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_age_q <= {age_t'(FLIGHT_CLOCKS), age_t'(0)};
      in_flight_q <= 2'b01;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        in_flight_q[bank] <= stamp_age_q[bank] <= age_t'(FLIGHT_CLOCKS - 2);
        if (bank_sel_o == 1'(bank)) begin
          stamp_age_q[bank] <= '0;
        end else if (stamp_age_q[bank] != age_t'(FLIGHT_CLOCKS)) begin
          stamp_age_q[bank] <= stamp_age_q[bank] + 1'b1;
        end
      end
    end
  end

  // BOUNDS IN FORCE
  // tic_coef re-clamps the store on every change of the bounds, so they hold from the next
  // clock. The store is neutral after a reset.
  logic prev_valid_q;
  logic in_force;
  store_t prev_store_q;
  applied_t prev_applied_q;

  assign in_force = !prev_valid_q || applied_i.bounds == prev_applied_q.bounds;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q   <= 1'b0;
      prev_store_q   <= '0;
      prev_applied_q <= '0;
    end else begin
      prev_valid_q   <= 1'b1;
      prev_store_q   <= store_o;
      prev_applied_q <= applied_i;
    end
  end

  // BUILD STATE FROM THE PORTS
  // The swap pulse follows the clock that ends a build, so the build is over in the clock of
  // swap_o.
  localparam logic [1:0] STATE_BUILDING = 2'd2;

  logic building_q;
  logic building_now;
  logic build_start_seen;

  assign building_now = building_q && !swap_o;
  assign build_start_seen = build_i || ((load_i || rollback_i) && building_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
    end else begin
      building_q <= build_start_seen || building_now;
    end
  end

  // BUILDER WRITES
  // A field counts as built once written after the last start of the build. A write in the
  // clock of a start carries the old store, so it does not count.
  localparam int NUM_FIELDS = 4;  // gain and offset, r, q, c

  typedef logic [NUM_FIELDS-1:0] field_mask_t;

  field_mask_t [NUM_LANES-1:0] field_write;
  field_mask_t [NUM_LANES-1:0] built_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      field_write[lane][0] = read_valid_i && read_lane_i == LANE_IDX_W'(lane);
      field_write[lane][1] = r_valid_i && r_lane_i == LANE_IDX_W'(lane);
      field_write[lane][2] = q_valid_i && q_lane_i == LANE_IDX_W'(lane);
      field_write[lane][3] = cube_valid_i && cube_lane_i == LANE_IDX_W'(lane);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q <= '0;
    end else if (build_start_i) begin
      built_q <= '0;
    end else begin
      built_q <= built_q | field_write;
    end
  end

  // SETTLED SETTINGS
  // Set while mode, stages and bounds have held since the clock of the last build start.
  typedef struct packed {
    mode_e        mode;
    stage_ctrls_t stages;
    bounds_t      bounds;
  } settings_t;

  settings_t settings;
  settings_t settings_q;
  logic settled_q;
  logic settled;

  assign settings = '{mode: applied_i.mode, stages: applied_i.stages, bounds: applied_i.bounds};
  assign settled  = settled_q && settings == settings_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q  <= 1'b0;
      settings_q <= '0;
    end else begin
      settled_q  <= build_start_i || settled;
      settings_q <= settings;
    end
  end

  // EXPECTED BANK
  // A swap shows the bank built from the store and settings of the clock before it.
  bank_t active;
  lane_mask_t lane_built;
  lane_mask_t lane_inside;
  lane_mask_t built_inside;
  logic [NUM_CHANNELS-1:0] store_inside;

  assign active = bank_sel_o ? bank_b_o : bank_a_o;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      chan_param_t source;
      gain_t gain;
      offset_t offset;
      skew_t skew;
      skew_t r;
      logic signed [SKEW_W:0] skew_plus_one;

      source = prev_store_q[lane_channel(prev_applied_q.mode, lane)];

      gain   = source.gain;
      if (gain < prev_applied_q.bounds.gain_min) gain = prev_applied_q.bounds.gain_min;
      if (gain > prev_applied_q.bounds.gain_max) gain = prev_applied_q.bounds.gain_max;
      if (prev_applied_q.stages.gain == STAGE_BYPASS) gain = GAIN_ONE;

      offset = source.offset;
      if (offset < prev_applied_q.bounds.offset_min) offset = prev_applied_q.bounds.offset_min;
      if (offset > prev_applied_q.bounds.offset_max) offset = prev_applied_q.bounds.offset_max;
      if (prev_applied_q.stages.offset == STAGE_BYPASS) offset = OFFSET_ZERO;

      skew = source.skew;
      if (skew < prev_applied_q.bounds.skew_min) skew = prev_applied_q.bounds.skew_min;
      if (skew > prev_applied_q.bounds.skew_max) skew = prev_applied_q.bounds.skew_max;
      if (prev_applied_q.stages.skew == STAGE_BYPASS) skew = SKEW_ZERO;

      skew_plus_one = (SKEW_W + 1)'(skew) + (SKEW_W + 1)'(1);
      r = (prev_applied_q.mode == MODE_8WAY) ? skew_t'(skew_plus_one >>> 1) : skew;

      lane_built[lane] = active[lane].gain == gain && active[lane].offset == offset &&
          active[lane].r == r;
      lane_inside[lane] = active[lane].gain >= prev_applied_q.bounds.gain_min &&
          active[lane].gain <= prev_applied_q.bounds.gain_max &&
          active[lane].offset >= prev_applied_q.bounds.offset_min &&
          active[lane].offset <= prev_applied_q.bounds.offset_max &&
          active[lane].r >= prev_applied_q.bounds.skew_min &&
          active[lane].r <= prev_applied_q.bounds.skew_max;
      built_inside[lane] = built_bank_i[lane].gain >= applied_i.bounds.gain_min &&
          built_bank_i[lane].gain <= applied_i.bounds.gain_max &&
          built_bank_i[lane].offset >= applied_i.bounds.offset_min &&
          built_bank_i[lane].offset <= applied_i.bounds.offset_max &&
          built_bank_i[lane].r >= applied_i.bounds.skew_min &&
          built_bank_i[lane].r <= applied_i.bounds.skew_max;
    end

    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      store_inside[chan] = store_o[chan].gain >= applied_i.bounds.gain_min &&
          store_o[chan].gain <= applied_i.bounds.gain_max &&
          store_o[chan].offset >= applied_i.bounds.offset_min &&
          store_o[chan].offset <= applied_i.bounds.offset_max &&
          store_o[chan].skew >= applied_i.bounds.skew_min &&
          store_o[chan].skew <= applied_i.bounds.skew_max;
    end
  end

  // ONE COMPLETE BANK
  `TIC_ASSERT(bank_a_stable_in_flight, clk_i, rst_ni, in_flight_q[0] |-> $stable(bank_a_o))
  `TIC_ASSERT(bank_b_stable_in_flight, clk_i, rst_ni, in_flight_q[1] |-> $stable(bank_b_o))
  `TIC_ASSERT(bank_a_written_by_swap, clk_i, rst_ni, !$stable(bank_a_o) |-> (swap_o && !bank_sel_o))
  `TIC_ASSERT(bank_b_written_by_swap, clk_i, rst_ni, !$stable(bank_b_o) |-> (swap_o && bank_sel_o))
  `TIC_ASSERT(select_flips_on_swap, clk_i, rst_ni, prev_valid_q |-> swap_o == !$stable(bank_sel_o))
  `TIC_ASSERT(swap_bank_complete, clk_i, rst_ni, swap_o |-> lane_built == '1)
  `TIC_ASSERT(swap_bank_whole, clk_i, rst_ni, swap_go_i |-> built_q == '1)
  `TIC_ASSERT(build_state_mirrored, clk_i, rst_ni, building_now == (state_i == STATE_BUILDING))

  // BOUNDS
  `TIC_ASSERT(store_within_bounds, clk_i, rst_ni, in_force |-> store_inside == '1)
  `TIC_ASSERT(swap_bank_within_bounds, clk_i, rst_ni, swap_o |-> lane_inside == '1)
  `TIC_ASSERT(built_bank_within_bounds, clk_i, rst_ni,
              (build_done_i && settled) |-> built_inside == '1)
  /* verilator lint_on SYNCASYNCNET */

endmodule
