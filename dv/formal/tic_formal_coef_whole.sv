// Proof harness of the swap of tic_coef: every field of the new bank comes from the last build.
module tic_formal_coef_whole
  import tic_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input applied_t                     applied_i,
    input store_t                       ovr_i,
    input logic                         load_i,
    input logic                         rollback_i,
    input logic                         snapshot_i,
    input logic                         accept_i,
    input logic                         cand_valid_i,
    input logic        [LANE_IDX_W-1:0] cand_chan_i,
    input chan_param_t                  cand_i,
    input logic        [           2:0] cand_en_i,
    input logic                         build_i
);

  logic build_busy;
  logic swap;
  logic bank_sel;
  logic [EPOCH_W-1:0] epoch;
  bank_t bank_a;
  bank_t bank_b;
  store_t store;
  logic [5:0] clamp_count;

  tic_coef u_coef (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .applied_i    (applied_i),
      .ovr_i        (ovr_i),
      .load_i       (load_i),
      .rollback_i   (rollback_i),
      .snapshot_i   (snapshot_i),
      .accept_i     (accept_i),
      .cand_valid_i (cand_valid_i),
      .cand_chan_i  (cand_chan_i),
      .cand_i       (cand_i),
      .cand_en_i    (cand_en_i),
      .build_i      (build_i),
      .build_busy_o (build_busy),
      .swap_o       (swap),
      .bank_sel_o   (bank_sel),
      .epoch_o      (epoch),
      .bank_a_o     (bank_a),
      .bank_b_o     (bank_b),
      .store_o      (store),
      .clamp_count_o(clamp_count)
  );

  tic_formal_coef_rules u_rules (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .applied_i   (applied_i),
      .load_i      (load_i),
      .rollback_i  (rollback_i),
      .cand_valid_i(cand_valid_i),
      .build_i     (build_i),
      .swap_o      (swap)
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

  assign build_start = u_coef.build_start;
  assign swap_go = u_coef.swap_go;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      field_write[lane][0] = u_coef.u_builder.read_valid_q &&
          u_coef.u_builder.read_lane_q == LANE_IDX_W'(lane);
      field_write[lane][1] = u_coef.u_builder.r_valid_q &&
          u_coef.u_builder.r_lane_q == LANE_IDX_W'(lane);
      field_write[lane][2] = u_coef.u_builder.q_valid_q &&
          u_coef.u_builder.q_lane_q == LANE_IDX_W'(lane);
      field_write[lane][3] = u_coef.u_builder.cube_valid_q[3] &&
          u_coef.u_builder.cube_lane_q[3] == LANE_IDX_W'(lane);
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
