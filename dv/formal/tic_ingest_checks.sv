// The proved gearbox rule of tic_ingest as a concurrent assertion, bound into the unit.
`include "tic_assert.svh"

module tic_ingest_checks
  import tic_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   adc_valid_i,
    input codes_t adc_code_i,
    input mode_e  mode_i,
    input logic   drain_i,
    input beat_t  beat_o
);

  logic beat_matches;

  tic_gearbox_model u_model (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adc_valid_i(adc_valid_i),
      .adc_code_i (adc_code_i),
      .mode_i     (mode_i),
      .drain_i    (drain_i),
      .beat_i     (beat_o),
      .matches_o  (beat_matches)
  );

  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `TIC_ASSERT(gearbox_beat_expected, clk_i, rst_ni, beat_matches)
  /* verilator lint_on SYNCASYNCNET */

endmodule
