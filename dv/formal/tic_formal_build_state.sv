// Build state of tic_coef as seen from its ports.
module tic_formal_build_state (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic load_i,
    input  logic rollback_i,
    input  logic build_i,
    input  logic swap_i,
    output logic building_o,
    output logic build_start_o
);

  // The swap pulse follows the clock that ends a build, so the build is over in the clock of
  // the swap. A load or rollback during a build restarts it.
  logic building_q;

  assign building_o = building_q && !swap_i;
  assign build_start_o = build_i || ((load_i || rollback_i) && building_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
    end else begin
      building_q <= build_start_o || building_o;
    end
  end

endmodule
