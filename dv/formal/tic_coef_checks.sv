// The proved invariants of tic_coef and its builder as concurrent assertions, bound into the unit.
`include "tic_assert.svh"

module tic_coef_checks
  import tic_pkg::*;
  import tic_formal_coef_pkg::*;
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

  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */

  // STAMPED BEATS
  logic [1:0] in_flight;

  tic_formal_flight u_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bank_sel_i (bank_sel_o),
      .in_flight_o(in_flight)
  );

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
  localparam logic [1:0] STATE_BUILDING = 2'd2;

  logic building_now;

  tic_formal_build_state u_build_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load_i),
      .rollback_i   (rollback_i),
      .build_i      (build_i),
      .swap_i       (swap_o),
      .building_o   (building_now),
      /* verilator lint_off PINCONNECTEMPTY */
      .build_start_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // BUILDER WRITES
  logic all_built;

  tic_formal_built_fields u_built_fields (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .build_start_i(build_start_i),
      .read_valid_i (read_valid_i),
      .read_lane_i  (read_lane_i),
      .r_valid_i    (r_valid_i),
      .r_lane_i     (r_lane_i),
      .q_valid_i    (q_valid_i),
      .q_lane_i     (q_lane_i),
      .cube_valid_i (cube_valid_i),
      .cube_lane_i  (cube_lane_i),
      .all_built_o  (all_built)
  );

  // SETTLED SETTINGS
  logic settled;

  tic_formal_settled u_settled (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (build_start_i),
      .mode_i   (applied_i.mode),
      .stages_i (applied_i.stages),
      .bounds_i (applied_i.bounds),
      .settled_o(settled)
  );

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
      lane_built[lane] =
          lane_matches(active[lane], expected_lane(prev_store_q, prev_applied_q, lane));
      lane_inside[lane] = lane_within(active[lane], prev_applied_q.bounds);
      built_inside[lane] = lane_within(built_bank_i[lane], applied_i.bounds);
    end

    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      store_inside[chan] = channel_within(store_o[chan], applied_i.bounds);
    end
  end

  // ONE COMPLETE BANK
  `TIC_ASSERT(bank_a_stable_in_flight, clk_i, rst_ni, in_flight[0] |-> $stable(bank_a_o))
  `TIC_ASSERT(bank_b_stable_in_flight, clk_i, rst_ni, in_flight[1] |-> $stable(bank_b_o))
  `TIC_ASSERT(bank_a_written_by_swap, clk_i, rst_ni, !$stable(bank_a_o) |-> (swap_o && !bank_sel_o))
  `TIC_ASSERT(bank_b_written_by_swap, clk_i, rst_ni, !$stable(bank_b_o) |-> (swap_o && bank_sel_o))
  `TIC_ASSERT(select_flips_on_swap, clk_i, rst_ni, prev_valid_q |-> swap_o == !$stable(bank_sel_o))
  `TIC_ASSERT(swap_bank_complete, clk_i, rst_ni, swap_o |-> lane_built == '1)
  `TIC_ASSERT(swap_bank_whole, clk_i, rst_ni, swap_go_i |-> all_built)
  `TIC_ASSERT(build_state_mirrored, clk_i, rst_ni, building_now == (state_i == STATE_BUILDING))

  // BOUNDS
  `TIC_ASSERT(store_within_bounds, clk_i, rst_ni, in_force |-> store_inside == '1)
  `TIC_ASSERT(swap_bank_within_bounds, clk_i, rst_ni, swap_o |-> lane_inside == '1)
  `TIC_ASSERT(built_bank_within_bounds, clk_i, rst_ni,
              (build_done_i && settled) |-> built_inside == '1)
  /* verilator lint_on SYNCASYNCNET */

endmodule
