// Proof harness of the bank that a swap of tic_coef makes active, against the store and bounds.
module tic_formal_coef_build
  import tic_pkg::*;
  import tic_formal_coef_pkg::*;
#(
    parameter int FIRST_LANE = 0,  // lanes compared at a swap
    parameter int LAST_LANE  = 15
) (
    input logic         clk_i,
    input logic         rst_ni,
    input coef_inputs_t inputs_i
);

  logic   swap;
  logic   bank_sel;
  bank_t  bank_a;
  bank_t  bank_b;
  store_t store;

  tic_formal_coef_unit u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inputs_i     (inputs_i),
      .build_busy_o (),
      .swap_o       (swap),
      .bank_sel_o   (bank_sel),
      .epoch_o      (),
      .bank_a_o     (bank_a),
      .bank_b_o     (bank_b),
      .store_o      (store),
      .clamp_count_o()
  );

  // PREVIOUS CLOCK
  logic prev_valid_q;
  store_t prev_store_q;
  applied_t prev_applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_store_q   <= store;
    prev_applied_q <= inputs_i.applied;
  end

  // EXPECTED LANES
  // A swap shows the bank built from the store and settings of the clock before it. Two lanes
  // are compared, and q and c are left out. Both lanes are checked in one model, so that the
  // solver unrolls the unit once for the two.
  for (genvar index = 0; index < 2; index++) begin : g_lane
    localparam int LANE = (index == 0) ? FIRST_LANE : LAST_LANE;

    lane_coef_t active;
    logic lane_built;
    logic lane_inside;

    assign active = bank_sel ? bank_b[LANE] : bank_a[LANE];
    assign lane_built = lane_matches(active, expected_lane(prev_store_q, prev_applied_q, LANE));
    assign lane_inside = lane_within(active, prev_applied_q.bounds);

    always_comb begin
      if (rst_ni && prev_valid_q && swap) begin
        swap_lane_built : assert (lane_built);
        swap_lane_within_bounds : assert (lane_inside);
      end
    end
  end

  // BUILD STATE
  // The input rules hold the settings through the rules' copy of the build state, so that
  // copy must follow the unit's own.
  logic unit_building;

  assign unit_building = u_unit.u_coef.state_q == 2'd2;

  always_comb begin
    if (rst_ni) build_state_mirrored : assert (u_unit.u_rules.building_now == unit_building);
  end

endmodule
