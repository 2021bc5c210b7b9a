// Proof harness of the store bounds of tic_coef under bound changes, loads and rollbacks.
module tic_formal_coef_store
  import tic_pkg::*;
  import tic_formal_coef_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input coef_inputs_t inputs_i
);

  store_t store;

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
      .store_o      (store),
      .clamp_count_o()
  );

  // BOUNDS IN FORCE
  // The store holds the bounds from the clock after they change, with or without a load,
  // because tic_coef re-clamps it on every change. After a reset the store is neutral, which
  // every allowed bound contains.
  logic prev_valid_q;
  bounds_t prev_bounds_q;
  logic in_force;

  assign in_force = !prev_valid_q || inputs_i.applied.bounds == prev_bounds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q  <= 1'b0;
      prev_bounds_q <= '0;
    end else begin
      prev_valid_q  <= 1'b1;
      prev_bounds_q <= inputs_i.applied.bounds;
    end
  end

  // STORE RANGE
  logic [NUM_CHANNELS-1:0] store_inside;

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      store_inside[chan] = channel_within(store[chan], inputs_i.applied.bounds);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      if (in_force) store_within_bounds : assert (store_inside == '1);
    end
  end

endmodule
