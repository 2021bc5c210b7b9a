// Accumulation window of each batch on the corrected beat stream, shared by the estimators.
`include "tic_assert.svh"

module tic_batch_window
  import tic_pkg::*;
#(
    localparam int COUNT_W = DEPTH_LOG2_MAX + 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only validity, mode, markers and the stop are read
    input  beat_side_t               side_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     accum_o,  // this beat is accumulated
    output logic       [COUNT_W-1:0] count_o   // samples per channel before this beat
);

  typedef logic [COUNT_W-1:0] count_t;

  localparam count_t SAMPLES_MAX = count_t'(1) << DEPTH_LOG2_MAX;

  // WINDOW
  // The window closes on batch_last, on the stop marker of a batch the framer left, and on a
  // guard or a bubble. Accumulation also stops after the largest depth, so that no sum can
  // run over.
  logic   open_q;
  logic   open_d;
  count_t count_q;
  count_t count_d;
  count_t count_step;
  logic   accum;

  assign count_step = (side_i.mode == MODE_8WAY) ? count_t'(2) : count_t'(1);
  assign accum = side_i.valid && !side_i.batch_stop &&
      (side_i.batch_first || (open_q && !side_i.guard));

  always_comb begin
    count_d = count_q;
    if (accum) begin
      count_d = (side_i.batch_first ? '0 : count_q) + count_step;
    end

    open_d = open_q;
    if (side_i.batch_stop) begin
      open_d = 1'b0;
    end else if (side_i.valid) begin
      open_d = accum && !side_i.batch_last && count_d != SAMPLES_MAX;
    end else if (side_i.slot) begin
      open_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      count_q <= '0;
    end else begin
      open_q  <= open_d;
      count_q <= count_d;
    end
  end

  assign accum_o = accum;
  assign count_o = count_q;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  localparam count_t SAMPLES_MIN = count_t'(1) << DEPTH_LOG2_MIN;

  `TIC_ASSERT(batch_length_is_depth, clk_i, rst_ni,
              accum && side_i.batch_last |-> $onehot(count_d)
              && count_d >= SAMPLES_MIN && count_d <= SAMPLES_MAX)
  `TIC_ASSERT(count_within_depth, clk_i, rst_ni, count_q <= SAMPLES_MAX)
  `TIC_ASSERT(markers_on_valid_beats, clk_i, rst_ni,
              side_i.batch_first || side_i.batch_last |-> side_i.valid)
  `TIC_ASSERT(stop_apart_from_markers, clk_i, rst_ni,
              side_i.batch_stop |-> !(side_i.batch_first || side_i.batch_last))
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
