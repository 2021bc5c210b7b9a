// Proof harness of the bank builder clamp, for any store content.
module tic_formal_builder
  import tic_pkg::*;
  import tic_formal_coef_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         start_i,
    input store_t       store_i,
    input mode_e        mode_i,
    input stage_ctrls_t stages_i,
    input bounds_t      bounds_i
);

  logic  done;
  bank_t bank;

  tic_coef_builder u_builder (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (start_i),
      .store_i (store_i),
      .mode_i  (mode_i),
      .stages_i(stages_i),
      .bounds_i(bounds_i),
      .done_o  (done),
      .bank_o  (bank)
  );

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // The register file rejects bounds that exclude the neutral values.
  logic bounds_neutral;

  assign bounds_neutral = bounds_i.gain_min <= GAIN_ONE && bounds_i.gain_max >= GAIN_ONE &&
      bounds_i.offset_min <= OFFSET_ZERO && bounds_i.offset_max >= OFFSET_ZERO &&
      bounds_i.skew_min <= SKEW_ZERO && bounds_i.skew_max >= SKEW_ZERO;

  always_comb begin
    if (rst_ni) assume (bounds_neutral);
  end

  // SETTLED SETTINGS
  // Only the settings must hold through a build. The store input is free in every clock.
  logic settled;

  tic_formal_settled u_settled (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .mode_i   (mode_i),
      .stages_i (stages_i),
      .bounds_i (bounds_i),
      .settled_o(settled)
  );

  // BANK RANGE
  lane_mask_t lane_inside;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_inside[lane] = lane_within(bank[lane], bounds_i);
    end
  end

  // PROPERTY
  always_comb begin
    if (rst_ni && done && settled) built_bank_within_bounds : assert (lane_inside == '1);
  end

endmodule
