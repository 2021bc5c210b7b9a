// Proof harness of the bank builder clamp, for any store content.
module tic_formal_builder
  import tic_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         start_i,
    input store_t       store_i,
    input mode_e        mode_i,
    input stage_ctrls_t stages_i,
    input bounds_t      bounds_i
);

  typedef struct packed {
    mode_e        mode;
    stage_ctrls_t stages;
    bounds_t      bounds;
  } settings_t;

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
  // Set while mode, stages and bounds have held since the clock of the last start. The store
  // is left free in every clock.
  settings_t settings;
  settings_t settings_q;
  logic settled_q;
  logic settled;

  assign settings = '{mode: mode_i, stages: stages_i, bounds: bounds_i};
  assign settled  = settled_q && settings == settings_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q  <= 1'b0;
      settings_q <= '0;
    end else begin
      settled_q  <= start_i || settled;
      settings_q <= settings;
    end
  end

  // BANK RANGE
  lane_mask_t lane_inside;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_inside[lane] = bank[lane].gain >= bounds_i.gain_min &&
          bank[lane].gain <= bounds_i.gain_max && bank[lane].offset >= bounds_i.offset_min &&
          bank[lane].offset <= bounds_i.offset_max && bank[lane].r >= bounds_i.skew_min &&
          bank[lane].r <= bounds_i.skew_max;
    end
  end

  // PROPERTY
  always_comb begin
    if (rst_ni && done && settled) built_bank_within_bounds : assert (lane_inside == '1);
  end

endmodule
