// Reset synchronizer with synchronous assertion and release, and an isolation flag.
`include "tic_assert.svh"

module tic_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,  // reset pin, asynchronous
    output logic rst_no,
    output logic iso_o
);

  localparam int STAGES = 3;

  logic [STAGES-1:0] stage_q;

  // The flops have no reset of their own, so the pin only takes effect on a clock edge. An
  // asynchronous assertion would reset this domain while the other domain still samples its
  // signals. The pin must stay low for at least four clocks with the clock running, which also
  // flushes whatever the flops held at power-up.
  always_ff @(posedge clk_i) begin
    stage_q <= {stage_q[STAGES-2:0], rst_ni};
  end

  assign rst_no = stage_q[STAGES-1];

  // isolation leads the reset by one clock and ends with it
  assign iso_o  = ~(stage_q[STAGES-1] & stage_q[STAGES-2]);

  // ASSERTIONS
  `TIC_ASSERT(enter_after_three, clk_i, 1'b1, (!rst_ni) [* STAGES] |=> (stage_q == '0))
  `TIC_ASSERT(leave_after_three, clk_i, 1'b1, rst_ni [* STAGES] |=> (rst_no && !iso_o))
  `TIC_ASSERT(iso_covers_reset, clk_i, 1'b1, !rst_no |-> iso_o)
  `TIC_ASSERT(iso_leads_reset, clk_i, 1'b1, $fell(rst_no) |-> $past(iso_o))

endmodule
