// Behavioral model of the ASAP7 fakeram7_256x256 macro for gate-level simulation.
module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem[0:255];

  // A write stores the whole word and the read port returns the old word, as tic_ram_sp does.
  // An unknown address or write enable spoils the array, and the output is unknown while
  // ce_in is low, so a reliance on either shows up as X.
  integer word;
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (^{we_in, addr_in} === 1'bx) begin
        for (word = 0; word < 256; word = word + 1) mem[word] <= {256{1'bx}};
        rd_out <= {256{1'bx}};
      end else begin
        if (we_in) mem[addr_in] <= wd_in;
        rd_out <= mem[addr_in];
      end
    end else if (ce_in === 1'b0) begin
      rd_out <= {256{1'bx}};
    end else begin
      rd_out <= {256{1'bx}};
      for (word = 0; word < 256; word = word + 1) mem[word] <= {256{1'bx}};
    end
  end

endmodule
