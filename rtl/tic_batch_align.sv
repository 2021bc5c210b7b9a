// Framed batches to the skew estimator, with their settings and rejects for the update engine.
`include "tic_assert.svh"

module tic_batch_align
  import tic_pkg::*;
  import tic_qual_pkg::part_mask_t;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the slot, mode, guard and markers are read
    input  beat_side_t side_i,             // ingest output
    /* verilator lint_on UNUSEDSIGNAL */
    input  phase_vec_t phase_i,            // ingest phase vector
    input  batch_cfg_t batch_cfg_i,        // framed settings
    input  logic       cal_en_i,           // applied calibration enable
    input  logic       drain_i,
    input  logic       hold_i,             // qualification hold
    input  logic       reject_valid_i,
    input  part_mask_t reject_i,
    /* verilator lint_off UNUSEDSIGNAL */  // read by an assertion only
    input  logic       cand_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output phase_vec_t skew_phase_o,
    output logic       skew_accum_o,
    output logic       skew_batch_last_o,
    output logic       skew_abort_o,
    output batch_cfg_t update_cfg_o,
    output mode_e      update_mode_o,
    output part_mask_t update_reject_o
);

  // SKEW ESTIMATOR
  // The phase vector reaches skew_est one clock late, so that in 8-way mode the first clock of a
  // pair can be marked from the beat that the pair forms. A batch left open when the framer
  // stops is closed by an abort.
  phase_vec_t phase_q;
  logic       open_q;
  logic       open_d;
  logic       stop_q;
  logic       in_batch;
  logic       in_batch_q;
  logic       slot_q;
  logic       last_q;
  logic       abort;
  logic       abort_q;
  logic       accum;

  assign in_batch = side_i.batch_first || open_q;
  assign abort = open_q && (side_i.guard || stop_q);
  assign open_d = in_batch && !side_i.batch_last && !abort;
  assign accum = (phase_q.mode == MODE_8WAY && !slot_q) ? in_batch : in_batch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      open_q <= 1'b0;
      stop_q <= 1'b1;
      in_batch_q <= 1'b0;
      slot_q <= 1'b0;
      last_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      phase_q <= phase_i;
      open_q <= open_d;
      stop_q <= !cal_en_i || drain_i || hold_i;
      in_batch_q <= in_batch && !abort;
      slot_q <= side_i.slot;
      last_q <= side_i.batch_last;
      abort_q <= abort;
    end
  end

  assign skew_phase_o = phase_q;
  assign skew_accum_o = accum;
  assign skew_batch_last_o = last_q;
  assign skew_abort_o = abort_q;

  // UPDATE SETTINGS
  // The framer shows the next batch's settings from the clock after batch_last, so they are
  // taken with the last beat and travel with the statistics.
  batch_cfg_t cfg_q;
  mode_e      mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q  <= '0;
      mode_q <= MODE_16WAY;
    end else if (side_i.batch_last) begin
      cfg_q  <= batch_cfg_i;
      mode_q <= side_i.mode;
    end
  end

  assign update_cfg_o  = cfg_q;
  assign update_mode_o = mode_q;

  // BATCH REJECTS
  // tic_qual answers every batch that reaches its last beat well before tic_lms starts its
  // candidate stream, which takes the rejected parts. The assertion below holds it to that.
  part_mask_t reject_q;
  logic       reject_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_q <= '0;
      reject_ready_q <= 1'b0;
    end else if (side_i.batch_last) begin
      reject_q <= '0;
      reject_ready_q <= 1'b0;
    end else if (reject_valid_i) begin
      reject_q <= reject_i;
      reject_ready_q <= 1'b1;
    end
  end

  assign update_reject_o = reject_q;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  // tic_lms takes reject_i as its candidate stream starts, at most 11 clocks before the first
  // candidate, so the rejects must have been ready at least that long.
  localparam int REJECT_LEAD = 11;
  int reject_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_age_q <= 0;
    end else if (!reject_ready_q) begin
      reject_age_q <= 0;
    end else if (reject_age_q < REJECT_LEAD) begin
      reject_age_q <= reject_age_q + 1;
    end
  end

  `TIC_ASSERT(skew_window_closes, clk_i, rst_ni, last_q |-> accum)
  // A stop reaches the framer an odd number of clocks after its beat, never on a pair's first.
  `TIC_ASSERT(no_abort_on_pair_start, clk_i, rst_ni,
              phase_q.mode == MODE_8WAY && !slot_q |-> !abort)
  `TIC_ASSERT(reject_before_candidates, clk_i, rst_ni,
              cand_valid_i |-> reject_ready_q && reject_age_q >= REJECT_LEAD)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
