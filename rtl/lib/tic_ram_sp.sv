// Single-port RAM with one clock of read latency, fakeram7_256x256 in synthesis.
`include "tic_assert.svh"

module tic_ram_sp #(
    parameter  int WORDS  = 256,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef SYNTHESIS

  // The macro has no write mask, so every write stores the whole word.
  if (WORDS == 256 && WIDTH == 256) begin : g_macro
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_no_macro
    $error("tic_ram_sp: no ASAP7 macro for this size");
  end

`else

  logic [WIDTH-1:0] mem_q[WORDS];

  // The read port returns the old word during a write, as the macro does. The macro does not
  // hold its output while ce_i is low, so the model drives X there to expose a reliance on it.
  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      rdata_o <= mem_q[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

  // ASSERTIONS
  `TIC_ASSERT_INIT(words_power_of_two, WORDS == (1 << ADDR_W))
  `TIC_ASSERT(write_needs_enable, clk_i, 1'b1, we_i |-> ce_i)
  `TIC_ASSERT(access_known, clk_i, 1'b1, ce_i |-> !$isunknown({we_i, addr_i}))

`endif

endmodule
