// Batch rejects from tic_batch_align to tic_lms, whose updates tic_core_ctrl opens and drops.
module reject_path
  import tic_pkg::*;
  import tic_qual_pkg::part_mask_t;
#(
    localparam int POWER_W      = 49,
    localparam int OFFSET_SUM_W = 34,
    localparam int QUOT_W       = 18,
    localparam int KIND_W       = 2
) (
    input logic clk_i,
    input logic rst_ni,
    // batch alignment
    input beat_side_t side_i,
    input phase_vec_t phase_i,
    input batch_cfg_t batch_cfg_i,
    input logic cal_en_i,
    input logic drain_i,
    input logic hold_i,
    input logic reject_valid_i,
    input part_mask_t reject_i,
    // core control
    input logic regs_iso_i,
    input applied_t req_i,
    input host_cmd_t cmd_i,
    input logic guard_start_i,
    input logic build_busy_i,
    input logic swap_i,
    input logic bank_sel_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic abort_i,
    input logic update_done_i,  // tic_lms results
    input logic update_converged_i,
    input logic update_rejected_i,
    // update engine
    input stage_ctrls_t stages_i,
    input logic gain_valid_i,
    input logic [NUM_CHANNELS-1:0][POWER_W-1:0] highpass_sum_i,
    input logic offset_valid_i,
    input logic signed [NUM_CHANNELS-1:0][OFFSET_SUM_W-1:0] offset_sum_i,
    input logic skew_valid_i,
    input logic skew_ok_i,
    input logic skew_req_next_i,
    input logic div_valid_i,
    input logic signed [QUOT_W-1:0] div_quot_i,
    input logic div_ovf_i,
    input logic [LANE_IDX_W-1:0] div_chan_i,
    input logic [KIND_W-1:0] div_kind_i,
    input store_t store_i,
    output phase_vec_t skew_phase_o,
    output logic skew_accum_o,
    output logic skew_batch_last_o,
    output logic skew_abort_o,
    output logic cand_en_o
);

  batch_cfg_t update_cfg;
  mode_e      update_mode;
  part_mask_t update_reject;
  logic       cand_valid;

  tic_batch_align u_batch_align (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .side_i           (side_i),
      .phase_i          (phase_i),
      .batch_cfg_i      (batch_cfg_i),
      .cal_en_i         (cal_en_i),
      .drain_i          (drain_i),
      .hold_i           (hold_i),
      .reject_valid_i   (reject_valid_i),
      .reject_i         (reject_i),
      .cand_valid_i     (cand_valid),
      .skew_phase_o     (skew_phase_o),
      .skew_accum_o     (skew_accum_o),
      .skew_batch_last_o(skew_batch_last_o),
      .skew_abort_o     (skew_abort_o),
      .update_cfg_o     (update_cfg),
      .update_mode_o    (update_mode),
      .update_reject_o  (update_reject)
  );

  logic update_live;

  /* verilator lint_off PINCONNECTEMPTY */
  tic_core_ctrl u_core_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_iso_i        (regs_iso_i),
      .req_i             (req_i),
      .cmd_i             (cmd_i),
      .guard_start_i     (guard_start_i),
      .batch_first_i     (side_i.batch_first),
      .batch_last_i      (side_i.batch_last),
      .build_busy_i      (build_busy_i),
      .swap_i            (swap_i),
      .bank_sel_i        (bank_sel_i),
      .epoch_i           (epoch_i),
      .run_cfg_o         (),
      .coef_applied_o    (),
      .drain_o           (),
      .load_o            (),
      .rollback_o        (),
      .snapshot_o        (),
      .accept_o          (),
      .build_o           (),
      .cal_state_o       (),
      .calibrating_o     (),
      .coef_ok_o         (),
      .hold_i            (hold_i),
      .abort_i           (abort_i),
      .update_done_i     (update_done_i),
      .update_converged_i(update_converged_i),
      .update_rejected_i (update_rejected_i),
      .update_live_o     (update_live),
      .ref_clear_o       (),
      .commit_done_o     (),
      .mode_done_o       (),
      .enter_track_o     (),
      .enter_hold_o      (),
      .reject_o          (),
      .rollback_done_o   (),
      .status_o          ()
  );

  tic_lms u_lms (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (update_live),
      .mode_i         (update_mode),
      .batch_cfg_i    (update_cfg),
      .stages_i       (stages_i),
      .reject_i       (update_reject),
      .gain_valid_i   (gain_valid_i),
      .highpass_sum_i (highpass_sum_i),
      .offset_valid_i (offset_valid_i),
      .offset_sum_i   (offset_sum_i),
      .skew_valid_i   (skew_valid_i),
      .skew_ok_i      (skew_ok_i),
      .skew_req_next_i(skew_req_next_i),
      .div_req_valid_o(),
      .div_num_o      (),
      .div_den_o      (),
      .div_chan_o     (),
      .div_kind_o     (),
      .div_valid_i    (div_valid_i),
      .div_quot_i     (div_quot_i),
      .div_ovf_i      (div_ovf_i),
      .div_chan_i     (div_chan_i),
      .div_kind_i     (div_kind_i),
      .store_i        (store_i),
      .cand_valid_o   (cand_valid),
      .cand_chan_o    (),
      .cand_o         (),
      .cand_en_o      (cand_en_o),
      .update_done_o  (),
      .converged_o    (),
      .rejected_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
