// Proof harness of the swap of tic_coef: every field of the new bank comes from the last build.
module tic_formal_coef_whole
  import tic_pkg::*;
  import tic_formal_coef_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input coef_inputs_t inputs_i
);

  tic_formal_coef_unit u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inputs_i     (inputs_i),
      .build_busy_o (),
      .swap_o       (),
      .bank_sel_o   (),
      .epoch_o      (),
      .bank_a_o     (),
      .bank_b_o     (),
      .store_o      (),
      .clamp_count_o()
  );

  // BUILDER WRITES
  logic all_built;

  tic_formal_built_fields u_built_fields (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .build_start_i(u_unit.u_coef.build_start),
      .read_valid_i (u_unit.u_coef.u_builder.read_valid_q),
      .read_lane_i  (u_unit.u_coef.u_builder.read_lane_q),
      .r_valid_i    (u_unit.u_coef.u_builder.r_valid_q),
      .r_lane_i     (u_unit.u_coef.u_builder.r_lane_q),
      .q_valid_i    (u_unit.u_coef.u_builder.q_valid_q),
      .q_lane_i     (u_unit.u_coef.u_builder.q_lane_q),
      .cube_valid_i (u_unit.u_coef.u_builder.cube_valid_q[3]),
      .cube_lane_i  (u_unit.u_coef.u_builder.cube_lane_q[3]),
      .all_built_o  (all_built)
  );

  // PROPERTIES
  always_comb begin
    if (rst_ni && u_unit.u_coef.swap_go) swap_bank_whole : assert (all_built);
  end

endmodule
