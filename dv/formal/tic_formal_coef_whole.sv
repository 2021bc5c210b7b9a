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
  // The builder writes gain and offset, r, q and c of a lane in four different clocks. A
  // field counts as built once written after the last start of the build, and a write in
  // the clock of a start carries the old store, so it does not count.
  localparam int NUM_FIELDS = 4;  // gain and offset, r, q, c

  typedef logic [NUM_FIELDS-1:0] field_mask_t;

  logic build_start;
  logic swap_go;
  field_mask_t [NUM_LANES-1:0] field_write;
  field_mask_t [NUM_LANES-1:0] built_q;

  assign build_start = u_unit.u_coef.build_start;
  assign swap_go = u_unit.u_coef.swap_go;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      field_write[lane][0] = u_unit.u_coef.u_builder.read_valid_q &&
          u_unit.u_coef.u_builder.read_lane_q == LANE_IDX_W'(lane);
      field_write[lane][1] = u_unit.u_coef.u_builder.r_valid_q &&
          u_unit.u_coef.u_builder.r_lane_q == LANE_IDX_W'(lane);
      field_write[lane][2] = u_unit.u_coef.u_builder.q_valid_q &&
          u_unit.u_coef.u_builder.q_lane_q == LANE_IDX_W'(lane);
      field_write[lane][3] = u_unit.u_coef.u_builder.cube_valid_q[3] &&
          u_unit.u_coef.u_builder.cube_lane_q[3] == LANE_IDX_W'(lane);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      built_q <= '0;
    end else if (build_start) begin
      built_q <= '0;
    end else begin
      built_q <= built_q | field_write;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && swap_go) swap_bank_whole : assert (built_q == '1);
  end

endmodule
