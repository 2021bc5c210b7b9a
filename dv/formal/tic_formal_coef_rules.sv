// Input rules of tic_coef for its proof harnesses, stated as assumptions.
module tic_formal_coef_rules
  import tic_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input applied_t applied_i,
    input logic     load_i,
    input logic     rollback_i,
    input logic     cand_valid_i,
    input logic     build_i,
    input logic     swap_o
);

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // BUILD TRACKING
  logic building_now;
  logic build_start;

  tic_formal_build_state u_build_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load_i),
      .rollback_i   (rollback_i),
      .build_i      (build_i),
      .swap_i       (swap_o),
      .building_o   (building_now),
      .build_start_o(build_start)
  );

  // REGISTERED INPUTS
  logic cand_valid_q;
  applied_t applied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      applied_q <= '0;
    end else begin
      cand_valid_q <= cand_valid_i;
      applied_q <= applied_i;
    end
  end

  // ASSUMPTIONS
  // The register file rejects bounds that exclude the neutral values and negative slew
  // limits. The core holds the applied settings through a build and sends no candidate
  // into a build or a rollback.
  logic bounds_neutral;
  logic slew_positive;

  assign bounds_neutral = applied_i.bounds.gain_min <= GAIN_ONE &&
      applied_i.bounds.gain_max >= GAIN_ONE && applied_i.bounds.offset_min <= OFFSET_ZERO &&
      applied_i.bounds.offset_max >= OFFSET_ZERO && applied_i.bounds.skew_min <= SKEW_ZERO &&
      applied_i.bounds.skew_max >= SKEW_ZERO;
  assign slew_positive = applied_i.slew.gain >= 0 && applied_i.slew.offset >= 0 &&
      applied_i.slew.skew >= 0;

  always_comb begin
    if (rst_ni) begin
      assume (bounds_neutral);
      assume (slew_positive);
      if (building_now && !build_start) assume (applied_i == applied_q);
      if (cand_valid_q) assume (!building_now);
      if (rollback_i) assume (!cand_valid_q);
    end
  end

endmodule
