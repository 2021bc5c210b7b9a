// Proof harness of the store bounds of tic_coef under bound changes, loads and rollbacks.
module tic_formal_coef_store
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

  // BOUNDS IN FORCE
  // The store holds the bounds from the clock after they change, with or without a load,
  // because tic_coef re-clamps it on every change. After a reset the store is neutral, which
  // every allowed bound contains.
  logic prev_valid_q;
  bounds_t prev_bounds_q;
  logic in_force;

  assign in_force = !prev_valid_q || applied_i.bounds == prev_bounds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_bounds_q <= '0;
    end else begin
      prev_valid_q <= 1'b1;
      prev_bounds_q <= applied_i.bounds;
    end
  end

  // STORE RANGE
  logic [NUM_CHANNELS-1:0] store_inside;

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      store_inside[chan] = store[chan].gain >= applied_i.bounds.gain_min &&
          store[chan].gain <= applied_i.bounds.gain_max &&
          store[chan].offset >= applied_i.bounds.offset_min &&
          store[chan].offset <= applied_i.bounds.offset_max &&
          store[chan].skew >= applied_i.bounds.skew_min &&
          store[chan].skew <= applied_i.bounds.skew_max;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      if (in_force) store_within_bounds : assert (store_inside == '1);
    end
  end

endmodule
