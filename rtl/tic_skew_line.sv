// Per-clock delay line with every stage visible, entry 0 being the input itself.
`include "tic_assert.svh"

module tic_skew_line #(
    parameter type T = logic,
    parameter int DEPTH = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  T                 data_i,
    output T     [DEPTH-1:0] taps_o
);

  T [DEPTH-1:1] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 1; i < DEPTH; i++) begin
        line_q[i] <= '0;
      end
    end else begin
      line_q[1] <= data_i;
      for (int i = 2; i < DEPTH; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end
  end

  assign taps_o = {line_q, data_i};

  // ASSERTIONS
  `TIC_ASSERT_INIT(depth_min, DEPTH >= 2)

endmodule
