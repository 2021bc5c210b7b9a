// Two-flop synchronizer for a single asynchronous level.
`include "tic_assert.svh"

module tic_sync2 (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */  // the check reads the reset as data
  `TIC_ASSERT(two_clock_delay, clk_i, rst_ni, $past(rst_ni) && $past(rst_ni, 2) |-> q_o == $past
                                              (d_i, 2))
  /* verilator lint_on SYNCASYNCNET */

endmodule
