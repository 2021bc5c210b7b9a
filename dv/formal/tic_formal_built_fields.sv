// Fields of every lane written by the builder of tic_coef since the last start of a build.
module tic_formal_built_fields
  import tic_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  build_start_i,
    input  logic                  read_valid_i,
    input  logic [LANE_IDX_W-1:0] read_lane_i,
    input  logic                  r_valid_i,
    input  logic [LANE_IDX_W-1:0] r_lane_i,
    input  logic                  q_valid_i,
    input  logic [LANE_IDX_W-1:0] q_lane_i,
    input  logic                  cube_valid_i,
    input  logic [LANE_IDX_W-1:0] cube_lane_i,
    output logic                  all_built_o
);

  // BUILDER WRITES
  // The builder writes gain and offset, r, q and c of a lane in four different clocks. A
  // field counts as built once written after the last start of the build, and a write in
  // the clock of a start carries the old store, so it does not count.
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

  assign all_built_o = built_q == '1;

endmodule
