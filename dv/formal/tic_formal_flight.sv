// Beats in flight through gocorr and skewcorr, per bank of tic_coef.
module tic_formal_flight
  import tic_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       bank_sel_i,
    output logic [1:0] in_flight_o
);

  // Clocks a beat spends in gocorr and skewcorr after its stamp
  localparam int FLIGHT_CLOCKS = GOCORR_LATENCY + SKEWCORR_LATENCY;
  localparam int AGE_W = $clog2(FLIGHT_CLOCKS + 1);

  typedef logic [AGE_W-1:0] age_t;

  // STAMPED BEATS
  // gocorr stamps a beat with bank_sel_i in every clock. stamp_age_q counts the clocks since
  // the last beat stamped with each bank, and in_flight_q says that such a beat is still
  // inside gocorr or skewcorr across the edge that starts the present clock. After a reset
  // the pipeline holds bubbles stamped with bank A.
  age_t [1:0] stamp_age_q;
  logic [1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_age_q <= {age_t'(FLIGHT_CLOCKS), age_t'(0)};
      in_flight_q <= 2'b01;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        in_flight_q[bank] <= stamp_age_q[bank] <= age_t'(FLIGHT_CLOCKS - 2);
        if (bank_sel_i == 1'(bank)) begin
          stamp_age_q[bank] <= '0;
        end else if (stamp_age_q[bank] != age_t'(FLIGHT_CLOCKS)) begin
          stamp_age_q[bank] <= stamp_age_q[bank] + 1'b1;
        end
      end
    end
  end

  assign in_flight_o = in_flight_q;

endmodule
