// Integrated clock gate, the ASAP7 ICG cell in synthesis.
`include "tic_assert.svh"

module tic_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_mode_i,
    output logic clk_o
);

`ifdef SYNTHESIS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_mode_i),
      .GCLK(clk_o)
  );

`else

  logic enable_q;

  // LATCH, TRANSPARENT WHILE THE CLOCK IS LOW
  always_latch begin
    if (!clk_i) begin
      enable_q = en_i | test_mode_i;
    end
  end

  assign clk_o = clk_i & enable_q;

  // ASSERTIONS
  `TIC_ASSERT(latch_follows_enable, clk_i, 1'b1, enable_q == (en_i | test_mode_i))
  `TIC_ASSERT(enable_known, clk_i, 1'b1, !$isunknown(en_i | test_mode_i))

`endif

endmodule
