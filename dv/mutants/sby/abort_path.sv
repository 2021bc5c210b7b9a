// Batch markers and aborts from tic_ingest through tic_batch_align to tic_skew_est after a reset.
module abort_path
  import tic_pkg::*;
  import tic_qual_pkg::part_mask_t;
#(
    localparam int SUM_W     = 48,
    localparam int DIV_W     = 49,
    localparam int DIV_TAG_W = LANE_IDX_W + 2,
    localparam int CLOCK_W   = 3,
    localparam int SETTLE    = 5                // clocks after reset to equal registers
) (
    input logic clk_i,
    input logic rst_ni,
    // ingest
    input logic adc_valid_i,
    input codes_t adc_code_i,
    input logic [NUM_CHANNELS-1:0] adc_ovr_i,
    input phases_t osc_phase_i,
    input logic ext_interf_i,
    input mode_e mode_i,
    input logic drain_i,
    input logic cal_en_i,
    input batch_cfg_t batch_cfg_i,
    input logic hold_i,
    input logic abort_i,
    input logic retry_i,
    // batch alignment
    input logic reject_valid_i,
    input part_mask_t reject_i,
    input logic cand_valid_i,
    // skew estimator
    input logic late_i,  // gated clock without the first edge
    input phase_vec_t est_phase_i,  // inputs of the later edges
    input logic est_accum_i,
    input logic est_batch_last_i,
    input logic est_abort_i,
    input phase_t nominal_min_i,
    input phase_t nominal_max_i,
    input logic ref_clear_i,
    // batch alignment
    output phase_vec_t skew_phase_o,
    output logic skew_accum_o,
    output logic skew_batch_last_o,
    output logic skew_abort_o,
    output batch_cfg_t update_cfg_o,
    output mode_e update_mode_o,
    output part_mask_t update_reject_o,
    // skew estimator
    output logic slip_o,
    output logic result_valid_o,
    output logic result_ok_o,
    output logic [NUM_CHANNELS-1:0][SUM_W-1:0] result_sum_o,
    output logic div_req_valid_o,
    output logic signed [DIV_W-1:0] div_num_o,
    output logic [DIV_W-1:0] div_den_o,
    output logic [DIV_TAG_W-1:0] div_tag_o,
    output logic settled_o
);

  // CLOCKS SINCE RESET
  logic [CLOCK_W-1:0] clock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q <= '0;
    end else if (clock_q != '1) begin
      clock_q <= clock_q + 1'b1;
    end
  end

  assign settled_o = clock_q >= CLOCK_W'(SETTLE);

  // INGEST
  beat_t      beat;
  phase_vec_t phase;
  batch_cfg_t batch_cfg_framed;

  /* verilator lint_off PINCONNECTEMPTY */
  tic_ingest u_ingest (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .adc_valid_i  (adc_valid_i),
      .adc_code_i   (adc_code_i),
      .adc_ovr_i    (adc_ovr_i),
      .osc_phase_i  (osc_phase_i),
      .ext_interf_i (ext_interf_i),
      .mode_i       (mode_i),
      .drain_i      (drain_i),
      .cal_en_i     (cal_en_i),
      .batch_cfg_i  (batch_cfg_i),
      .hold_i       (hold_i),
      .abort_i      (abort_i),
      .retry_i      (retry_i),
      .beat_o       (beat),
      .phase_o      (phase),
      .guard_start_o(),
      .batch_cfg_o  (batch_cfg_framed),
      .est_en_o     (),
      .clip_count_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // BATCH ALIGNMENT
  phase_vec_t skew_phase;
  logic       skew_accum;
  logic       skew_batch_last;
  logic       skew_abort;

  tic_batch_align u_batch_align (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .side_i           (beat.side),
      .phase_i          (phase),
      .batch_cfg_i      (batch_cfg_framed),
      .cal_en_i         (cal_en_i),
      .drain_i          (drain_i),
      .hold_i           (hold_i),
      .reject_valid_i   (reject_valid_i),
      .reject_i         (reject_i),
      .cand_valid_i     (cand_valid_i),
      .skew_phase_o     (skew_phase),
      .skew_accum_o     (skew_accum),
      .skew_batch_last_o(skew_batch_last),
      .skew_abort_o     (skew_abort),
      .update_cfg_o     (update_cfg_o),
      .update_mode_o    (update_mode_o),
      .update_reject_o  (update_reject_o)
  );

  // The abort of clock 1 is compared through tic_skew_est only.
  assign skew_phase_o = skew_phase;
  assign skew_accum_o = skew_accum;
  assign skew_batch_last_o = skew_batch_last;
  assign skew_abort_o = skew_abort && (clock_q != CLOCK_W'(1));

  // SKEW ESTIMATOR
  // tic_skew_est runs on the gated estimator clock, which can drop any edge. Only its edges at
  // the ends of clocks 0 and 1 take the first outputs of tic_batch_align, so those come from the
  // copy here, and every later edge takes free inputs. A reset held through clock 0 stands for
  // a dropped first edge, because the estimator still holds its reset state then.
  logic       est_rst_n;
  logic       first_clocks;
  phase_vec_t est_phase;
  logic       est_accum;
  logic       est_batch_last;
  logic       est_abort;

  assign est_rst_n = rst_ni && !(late_i && clock_q == '0);
  assign first_clocks = clock_q < CLOCK_W'(2);
  assign est_phase = first_clocks ? skew_phase : est_phase_i;
  assign est_accum = first_clocks ? skew_accum : est_accum_i;
  assign est_batch_last = first_clocks ? skew_batch_last : est_batch_last_i;
  assign est_abort = first_clocks ? skew_abort : est_abort_i;

  tic_skew_est u_skew_est (
      .clk_i          (clk_i),
      .rst_ni         (est_rst_n),
      .phase_i        (est_phase),
      .accum_i        (est_accum),
      .batch_last_i   (est_batch_last),
      .abort_i        (est_abort),
      .nominal_min_i  (nominal_min_i),
      .nominal_max_i  (nominal_max_i),
      .ref_clear_i    (ref_clear_i),
      .slip_o         (slip_o),
      .result_valid_o (result_valid_o),
      .result_ok_o    (result_ok_o),
      .result_sum_o   (result_sum_o),
      .div_req_valid_o(div_req_valid_o),
      .div_num_o      (div_num_o),
      .div_den_o      (div_den_o),
      .div_tag_o      (div_tag_o)
  );

endmodule
