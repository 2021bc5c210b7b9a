// Reset synchronizer with synchronous assertion and release, and an isolation flag.
`include "tic_assert.svh"

module tic_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,  // reset pin, asynchronous
    output logic rst_no,  // reset pins of the domain only
    output logic iso_o    // isolation, one clock ahead of the reset and over it
);

  localparam int STAGES = 3;

  logic [STAGES-2:0] stage_q;
  logic rst_q;
  logic iso_q;

  // The flops have no reset of their own, so the pin only takes effect on a clock edge. An
  // asynchronous assertion would reset this domain while the other domain still samples its
  // signals. The pin must stay low for at least four clocks with the clock running, which also
  // flushes whatever the flops held at power-up.
  always_ff @(posedge clk_i) begin
    stage_q <= {stage_q[STAGES-3:0], rst_ni};
  end

  // LAST STAGE
  // rst_q drives the unbuffered reset tree and nothing else. Logic that needs the reset as data
  // reads the isolation flag instead, which holds over the whole reset.
  always_ff @(posedge clk_i) begin
    rst_q <= stage_q[STAGES-2];
  end

  // isolation leads the reset by one clock and ends with it
  always_ff @(posedge clk_i) begin
    iso_q <= ~(stage_q[STAGES-2] & stage_q[STAGES-3]);
  end

  assign rst_no = rst_q;
  assign iso_o  = iso_q;

  // ASSERTIONS
  // The two last flops start apart at power-up, so the checks begin once the pin has been
  // low for STAGES clocks.
`ifndef SYNTHESIS
  /* verilator lint_off PROCASSINIT */  // start values of the checks, not a reset
  int   low_run_q = 0;
  logic flushed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    low_run_q <= rst_ni ? 0 : low_run_q + 1;
    if (low_run_q >= STAGES) begin
      flushed_q <= 1'b1;
    end
  end
`endif

  `TIC_ASSERT(enter_after_three, clk_i, 1'b1,
              (!rst_ni) [* STAGES] |=> (stage_q == '0 && !rst_q && iso_q))
  `TIC_ASSERT(leave_after_three, clk_i, 1'b1, rst_ni [* STAGES] |=> (rst_no && !iso_o))
  `TIC_ASSERT(iso_covers_reset, clk_i, flushed_q, !rst_no |-> iso_o)
  `TIC_ASSERT(iso_leads_reset, clk_i, flushed_q, $fell(rst_no) |-> $past(iso_o))
  `TIC_ASSERT(iso_only_ahead_of_reset, clk_i, flushed_q, iso_o && rst_no |=> !rst_no)

endmodule
