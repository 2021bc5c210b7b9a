// In Verilator the table of the platform model of this cell does not act as a flop, and a pulse
// sent through three of them is lost. This model gives the Liberty function, with SETN over
// RESETN when both are low, as the clear of IQN wins there.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
