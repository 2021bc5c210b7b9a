// Top level of the Bracket-TIADC calibration and correction core.
`include "tic_assert.svh"

module tic_top
  import tic_pkg::*;
  import tic_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,
    input logic test_mode_i,

    // CONVERTER
    input logic                            adc_valid_i,
    input logic [ NUM_CHANNELS*CODE_W-1:0] adc_code_i,
    input logic [        NUM_CHANNELS-1:0] adc_ovr_i,
    input logic [NUM_CHANNELS*PHASE_W-1:0] osc_phase_i,
    input logic                            ext_interf_i,

    // STREAM
    output logic               m_axis_tvalid_o,
    output logic [TDATA_W-1:0] m_axis_tdata_o,
    output logic [TUSER_W-1:0] m_axis_tuser_o,

    // APB4
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [ADDR_W-1:0] paddr_i,
    input  logic [DATA_W-1:0] pwdata_i,
    input  logic [STRB_W-1:0] pstrb_i,
    input  logic [       2:0] pprot_i,
    output logic [DATA_W-1:0] prdata_o,
    output logic              pready_o,
    output logic              pslverr_o,
    output logic              irq_o
);

  // RESETS
  logic core_rst_n;
  logic core_iso;
  logic regs_rst_n;
  logic regs_iso;

  // CORRECTION PATH
  beat_t ingest_beat;
  beat_t gocorr_beat;
  beat_t skewcorr_beat;
  lane_mask_t qual;
  logic guard_start;
  logic [LANE_COUNT_W-1:0] clip_count;
  logic [LANE_COUNT_W-1:0] sat_count;

  // COEFFICIENTS
  logic build_busy;
  logic swap;
  logic bank_sel;
  logic [EPOCH_W-1:0] epoch;
  bank_t bank_a;
  bank_t bank_b;
  store_t store;
  logic [CLAMP_COUNT_W-1:0] clamp_count;

  // CONTROL
  applied_t requested;
  run_cfg_t run_cfg;
  applied_t coef_applied;  // without the pass-through after reset
  batch_cfg_t batch_cfg_req;  // as in the register file
  batch_cfg_t batch_cfg;
  nominal_t nominal;
  store_t overrides;
  host_cmd_t host_cmd;
  core_events_t events;
  core_status_t status;
  logic drain;
  logic load;
  logic rollback;
  logic snapshot;
  logic accept;
  logic build;
  logic coef_ok;
  logic commit_done;
  logic mode_done;
  logic enter_track;
  logic enter_hold;
  logic reject;
  logic rollback_done;
  cal_state_e cal_state;
  logic calibrating;

  // CALIBRATION LOOP
  localparam int POWER_W = STAT_POWER_W;
  localparam int OFFSET_SUM_W = STAT_OFFSET_W;
  localparam int DIV_W = DIV_OPERAND_W;
  localparam int QUOT_W = DIV_QUOT_W;
  localparam int DIV_TAG_W = LANE_IDX_W + DIV_KIND_W;
  localparam int SKEW_SUM_W = STAT_SKEW_W;

  phase_vec_t phase;
  batch_cfg_t batch_cfg_framed;
  batch_cfg_t update_cfg;  // settings of the batch whose update runs
  mode_e update_mode;
  tic_qual_pkg::part_mask_t update_reject;
  logic update_live;
  logic ref_clear;
  logic batch_retry;
  logic est_en;
  logic est_clk;

  beat_side_t square_side;
  logic [NUM_LANES-1:0][2*SAMPLE_W-1:0] diff_sq;
  logic gain_sums_valid;
  logic [NUM_CHANNELS-1:0][POWER_W-1:0] highpass_sum;
  logic offset_sums_valid;
  logic signed [NUM_CHANNELS-1:0][OFFSET_SUM_W-1:0] offset_sum;

  phase_vec_t skew_phase;
  logic skew_accum;
  logic skew_batch_last;
  logic skew_abort;
  nominal_t skew_nominal;
  logic skew_slip;
  logic skew_result_valid;
  logic skew_result_ok;
  logic [NUM_CHANNELS-1:0][SKEW_SUM_W-1:0] skew_result_sum;
  logic skew_req_next;
  logic skew_req_valid;
  logic signed [DIV_W-1:0] skew_req_num;
  logic [DIV_W-1:0] skew_req_den;
  logic [DIV_TAG_W-1:0] skew_req_tag;

  logic lms_req_valid;
  logic signed [DIV_W-1:0] lms_req_num;
  logic [DIV_W-1:0] lms_req_den;
  logic [LANE_IDX_W-1:0] lms_req_chan;
  logic [DIV_KIND_W-1:0] lms_req_kind;

  logic div_req_valid;
  logic signed [DIV_W-1:0] div_req_num;
  logic [DIV_W-1:0] div_req_den;
  logic [LANE_IDX_W-1:0] div_req_chan;
  logic [DIV_KIND_W-1:0] div_req_kind;
  logic div_res_valid;
  logic signed [QUOT_W-1:0] div_res_quot;
  logic div_res_ovf;
  logic [LANE_IDX_W-1:0] div_res_chan;
  logic [DIV_KIND_W-1:0] div_res_kind;

  logic cand_valid;
  logic [LANE_IDX_W-1:0] cand_chan;
  chan_param_t cand;
  logic [NUM_PARAMS-1:0] cand_en;
  logic update_done;
  logic update_converged;
  tic_qual_pkg::part_mask_t update_rejected;

  // QUALIFICATION
  tic_qual_pkg::qual_cfg_t qual_cfg_req;
  tic_qual_pkg::qual_cfg_t qual_cfg;
  logic qual_abort;
  logic qual_hold;
  tic_qual_pkg::cause_mask_t qual_cause;
  logic [LANE_COUNT_W-1:0] qual_impulse_count;
  logic qual_reject_valid;
  tic_qual_pkg::part_mask_t qual_reject;

  // RESET SYNCHRONIZERS
  tic_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n),
      .iso_o (core_iso)
  );

  tic_rst_sync u_regs_rst_sync (
      .clk_i (clk_i),
      .rst_ni(presetn_i),
      .rst_no(regs_rst_n),
      .iso_o (regs_iso)
  );

  // INGEST
  tic_ingest u_ingest (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .adc_valid_i  (adc_valid_i),
      .adc_code_i   (codes_t'(adc_code_i)),
      .adc_ovr_i    (adc_ovr_i),
      .osc_phase_i  (phases_t'(osc_phase_i)),
      .ext_interf_i (ext_interf_i),
      .mode_i       (run_cfg.mode),
      .drain_i      (drain),
      .cal_en_i     (run_cfg.cal_en),
      .batch_cfg_i  (batch_cfg),
      .hold_i       (qual_hold),
      .abort_i      (qual_abort),
      .retry_i      (batch_retry),
      .beat_o       (ingest_beat),
      .phase_o      (phase),
      .guard_start_o(guard_start),
      .batch_cfg_o  (batch_cfg_framed),
      .est_en_o     (est_en),
      .clip_count_o (clip_count)
  );

  // ESTIMATOR CLOCK
  // The gate also opens for the reference clear of core control, which can arrive between
  // active batches, and stays open while the core is isolated, so that every gated flop also
  // takes its reset on a clock edge when the reset pin has no edge of its own (power-up in
  // simulation). It reads the isolation flag, which covers the reset, because the reset flop
  // drives reset pins only.
  tic_clock_gate u_est_gate (
      .clk_i      (clk_i),
      .en_i       (est_en || ref_clear || core_iso),
      .test_mode_i(test_mode_i),
      .clk_o      (est_clk)
  );

  // A batch whose update has a rejected part is framed again in the next period.
  assign batch_retry = update_done && (update_rejected != '0);

  // GAIN AND OFFSET
  tic_gocorr u_gocorr (
      .clk_i     (clk_i),
      .rst_ni    (core_rst_n),
      .beat_i    (ingest_beat),
      .bank_sel_i(bank_sel),
      .epoch_i   (epoch),
      .coef_ok_i (coef_ok),
      .bank_a_i  (bank_a),
      .bank_b_i  (bank_b),
      .beat_o    (gocorr_beat)
  );

  // SKEW
  tic_skewcorr u_skewcorr (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .beat_i     (gocorr_beat),
      .bank_a_i   (bank_a),
      .bank_b_i   (bank_b),
      .beat_o     (skewcorr_beat),
      .sat_count_o(sat_count)
  );

  // SETTINGS OUTSIDE THE COMMIT PATH
  tic_core_cfg u_core_cfg (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .regs_iso_i   (regs_iso),
      .qual_cfg_i   (qual_cfg_req),
      .nominal_i    (nominal),
      .batch_cfg_i  (batch_cfg_req),
      .guard_start_i(guard_start),
      .cal_en_i     (run_cfg.cal_en),
      .drain_i      (drain),
      .hold_i       (qual_hold),
      .qual_cfg_o   (qual_cfg),
      .nominal_o    (skew_nominal),
      .batch_cfg_o  (batch_cfg)
  );

  // QUALIFICATION
  tic_qual u_qual (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .beat_i         (gocorr_beat),
      .cal_state_i    (cal_state),
      .calibrating_i  (calibrating),
      .batch_cfg_i    (batch_cfg_framed),
      .qual_cfg_i     (qual_cfg),
      .slip_i         (skew_slip),
      .gain_valid_i   (gain_sums_valid),
      .highpass_sum_i (highpass_sum),
      .offset_valid_i (offset_sums_valid),
      .offset_sum_i   (offset_sum),
      .skew_valid_i   (skew_result_valid),
      .skew_sum_i     (skew_result_sum),
      .qual_o         (qual),
      .abort_o        (qual_abort),
      .hold_o         (qual_hold),
      .cause_o        (qual_cause),
      .impulse_count_o(qual_impulse_count),
      .square_side_o  (square_side),
      .diff_sq_o      (diff_sq),
      .reject_valid_o (qual_reject_valid),
      .reject_o       (qual_reject)
  );

  // BATCH ALIGNMENT
  tic_batch_align u_batch_align (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .side_i           (ingest_beat.side),
      .phase_i          (phase),
      .batch_cfg_i      (batch_cfg_framed),
      .cal_en_i         (run_cfg.cal_en),
      .drain_i          (drain),
      .hold_i           (qual_hold),
      .reject_valid_i   (qual_reject_valid),
      .reject_i         (qual_reject),
      .cand_valid_i     (cand_valid),
      .skew_phase_o     (skew_phase),
      .skew_accum_o     (skew_accum),
      .skew_batch_last_o(skew_batch_last),
      .skew_abort_o     (skew_abort),
      .update_cfg_o     (update_cfg),
      .update_mode_o    (update_mode),
      .update_reject_o  (update_reject)
  );

  // ESTIMATORS
  tic_gain_est u_gain_est (
      .clk_i         (est_clk),
      .rst_ni        (core_rst_n),
      .side_i        (square_side),
      .diff_sq_i     (diff_sq),
      .sums_valid_o  (gain_sums_valid),
      .highpass_sum_o(highpass_sum)
  );

  tic_off_est u_off_est (
      .clk_i       (est_clk),
      .rst_ni      (core_rst_n),
      .beat_i      (gocorr_beat),
      .sums_valid_o(offset_sums_valid),
      .offset_sum_o(offset_sum)
  );

  tic_skew_est #(
      .DIV_KIND(DIV_KIND_SKEW)
  ) u_skew_est (
      .clk_i          (est_clk),
      .rst_ni         (core_rst_n),
      .phase_i        (skew_phase),
      .accum_i        (skew_accum),
      .batch_last_i   (skew_batch_last),
      .abort_i        (skew_abort),
      .nominal_min_i  (skew_nominal.min),
      .nominal_max_i  (skew_nominal.max),
      .ref_clear_i    (ref_clear),
      .slip_o         (skew_slip),
      .result_valid_o (skew_result_valid),
      .result_ok_o    (skew_result_ok),
      .result_sum_o   (skew_result_sum),
      .div_req_next_o (skew_req_next),
      .div_req_valid_o(skew_req_valid),
      .div_num_o      (skew_req_num),
      .div_den_o      (skew_req_den),
      .div_tag_o      (skew_req_tag)
  );

  // SHARED DIVIDER
  // Both requesters drive their requests from flops. tic_lms yields to the skew request that
  // tic_skew_est announces a clock ahead, and each requester is gated by its own valid before
  // the OR.
  always_comb begin
    div_req_valid = skew_req_valid || lms_req_valid;
    div_req_num = (skew_req_valid ? skew_req_num : '0) | (lms_req_valid ? lms_req_num : '0);
    div_req_den = (skew_req_valid ? skew_req_den : '0) | (lms_req_valid ? lms_req_den : '0);
    div_req_chan = (skew_req_valid ? skew_req_tag[LANE_IDX_W-1:0] : '0) |
        (lms_req_valid ? lms_req_chan : '0);
    div_req_kind = (skew_req_valid ? skew_req_tag[DIV_TAG_W-1:LANE_IDX_W] : '0) |
        (lms_req_valid ? lms_req_kind : '0);
  end

  tic_div u_div (
      .clk_i      (est_clk),
      .rst_ni     (core_rst_n),
      .req_valid_i(div_req_valid),
      .req_num_i  (div_req_num),
      .req_den_i  (div_req_den),
      .req_chan_i (div_req_chan),
      .req_kind_i (div_req_kind),
      .res_valid_o(div_res_valid),
      .res_quot_o (div_res_quot),
      .res_ovf_o  (div_res_ovf),
      .res_chan_o (div_res_chan),
      .res_kind_o (div_res_kind)
  );

  // UPDATE ENGINE
  // Every batch's statistics reach tic_lms. A dropped update still issues its divisions, so that
  // DIV_OVF sees their overflow, and ends without candidates because update_live is low by then.
  tic_lms #(
      .SKEW_KIND(DIV_KIND_SKEW),
      .GAIN_KIND(DIV_KIND_GAIN)
  ) u_lms (
      .clk_i          (est_clk),
      .rst_ni         (core_rst_n),
      .live_i         (update_live),
      .mode_i         (update_mode),
      .batch_cfg_i    (update_cfg),
      .stages_i       (run_cfg.stages),
      .reject_i       (update_reject),
      .gain_valid_i   (gain_sums_valid),
      .highpass_sum_i (highpass_sum),
      .offset_valid_i (offset_sums_valid),
      .offset_sum_i   (offset_sum),
      .skew_valid_i   (skew_result_valid),
      .skew_ok_i      (skew_result_ok),
      .skew_req_next_i(skew_req_next),
      .div_req_valid_o(lms_req_valid),
      .div_num_o      (lms_req_num),
      .div_den_o      (lms_req_den),
      .div_chan_o     (lms_req_chan),
      .div_kind_o     (lms_req_kind),
      .div_valid_i    (div_res_valid),
      .div_quot_i     (div_res_quot),
      .div_ovf_i      (div_res_ovf),
      .div_chan_i     (div_res_chan),
      .div_kind_i     (div_res_kind),
      .store_i        (store),
      .cand_valid_o   (cand_valid),
      .cand_chan_o    (cand_chan),
      .cand_o         (cand),
      .cand_en_o      (cand_en),
      .update_done_o  (update_done),
      .converged_o    (update_converged),
      .rejected_o     (update_rejected)
  );

  // COEFFICIENT STORE AND BANKS
  tic_coef u_coef (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .applied_i    (coef_applied),
      .ovr_i        (overrides),
      .regs_iso_i   (regs_iso),
      .load_i       (load),
      .rollback_i   (rollback),
      .snapshot_i   (snapshot),
      .accept_i     (accept),
      .cand_valid_i (cand_valid),
      .cand_chan_i  (cand_chan),
      .cand_i       (cand),
      .cand_en_i    (cand_en),
      .build_i      (build),
      .build_busy_o (build_busy),
      .swap_o       (swap),
      .bank_sel_o   (bank_sel),
      .epoch_o      (epoch),
      .bank_a_o     (bank_a),
      .bank_b_o     (bank_b),
      .store_o      (store),
      .clamp_count_o(clamp_count)
  );

  // CAPTURE
  // The raw tap is the ingest output, so the corrected tap trails it by the gocorr and skewcorr
  // latency. Triggers and history enables are dropped while the register file is isolated.
  localparam int CAPTURE_CORR_DELAY = GOCORR_LATENCY + SKEWCORR_LATENCY;

  tic_capture_pkg::cap_ctrl_t cap_ctrl;
  tic_capture_pkg::cap_trig_t cap_trig;
  tic_capture_pkg::cap_sel_t cap_sel;
  tic_capture_pkg::cap_status_t cap_status;
  logic cap_read;
  logic cap_valid;
  logic [DATA_W-1:0] cap_data;
  logic capture_done;

  assign cap_trig.host = host_cmd.capture && !regs_iso;
  assign cap_trig.batch_abort = events.batch_abort;
  assign cap_trig.slip = skew_slip;

  tic_capture #(
      .CORR_DELAY(CAPTURE_CORR_DELAY)
  ) u_capture (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .ctrl_i      (regs_iso ? '0 : cap_ctrl),
      .trig_i      (cap_trig),
      .raw_slot_i  (ingest_beat.side.slot),
      .raw_data_i  (ingest_beat.data),
      .corr_data_i (skewcorr_beat.data),
      .swap_i      (swap),
      .bank_sel_i  (bank_sel),
      .epoch_i     (epoch),
      .bank_a_i    (bank_a),
      .bank_b_i    (bank_b),
      .read_req_i  (cap_read),
      .read_sel_i  (cap_sel),
      .read_valid_o(cap_valid),
      .read_data_o (cap_data),
      .status_o    (cap_status),
      .done_o      (capture_done)
  );

`ifndef SYNTHESIS
  // Raw word a and corrected word a must hold one beat, in both modes and across a drain.
  typedef struct packed {
    logic  valid;
    logic  slot;
    mode_e mode;
  } capture_tap_t;

  capture_tap_t [CAPTURE_CORR_DELAY-1:0] capture_tap_q;
  logic [CAPTURE_CORR_DELAY-1:0] capture_tap_known_q;
  capture_tap_t raw_tap;
  capture_tap_t corr_tap;

  assign raw_tap = '{
          valid: ingest_beat.side.valid,
          slot: ingest_beat.side.slot,
          mode: ingest_beat.side.mode
      };
  assign corr_tap = '{
          valid: skewcorr_beat.side.valid,
          slot: skewcorr_beat.side.slot,
          mode: skewcorr_beat.side.mode
      };

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      capture_tap_q <= '0;
      capture_tap_known_q <= '0;
    end else begin
      capture_tap_q <= {capture_tap_q[CAPTURE_CORR_DELAY-2:0], raw_tap};
      capture_tap_known_q <= {capture_tap_known_q[CAPTURE_CORR_DELAY-2:0], 1'b1};
    end
  end

  `TIC_ASSERT(
      capture_taps_aligned, clk_i, core_rst_n,
      capture_tap_known_q[CAPTURE_CORR_DELAY-1] |-> capture_tap_q[CAPTURE_CORR_DELAY-1] == corr_tap)
`endif

  // REGISTERS
  tic_reg_file u_reg_file (
      .clk_i      (clk_i),
      .rst_ni     (regs_rst_n),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .irq_o      (irq_o),
      .core_iso_i (core_iso),
      .req_o      (requested),
      .batch_cfg_o(batch_cfg_req),
      .qual_cfg_o (qual_cfg_req),
      .nominal_o  (nominal),
      .ovr_o      (overrides),
      .cmd_o      (host_cmd),
      .events_i   (events),
      .status_i   (status),
      .store_i    (store),
      .cap_ctrl_o (cap_ctrl),
      .cap_read_o (cap_read),
      .cap_sel_o  (cap_sel),
      .cap_valid_i(cap_valid),
      .cap_data_i (cap_data),
      .cap_state_i(cap_status)
  );

  // CORE CONTROL
  tic_core_ctrl u_core_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .regs_iso_i        (regs_iso),
      .req_i             (requested),
      .cmd_i             (host_cmd),
      .guard_start_i     (guard_start),
      .batch_first_i     (ingest_beat.side.batch_first),
      .batch_last_i      (ingest_beat.side.batch_last),
      .build_busy_i      (build_busy),
      .swap_i            (swap),
      .bank_sel_i        (bank_sel),
      .epoch_i           (epoch),
      .run_cfg_o         (run_cfg),
      .coef_applied_o    (coef_applied),
      .drain_o           (drain),
      .load_o            (load),
      .rollback_o        (rollback),
      .snapshot_o        (snapshot),
      .accept_o          (accept),
      .build_o           (build),
      .cal_state_o       (cal_state),
      .calibrating_o     (calibrating),
      .coef_ok_o         (coef_ok),
      .hold_i            (qual_hold),
      .abort_i           (qual_abort),
      .update_done_i     (update_done),
      .update_converged_i(update_converged),
      .update_rejected_i (update_rejected != '0),
      .update_live_o     (update_live),
      .ref_clear_o       (ref_clear),
      .commit_done_o     (commit_done),
      .mode_done_o       (mode_done),
      .enter_track_o     (enter_track),
      .enter_hold_o      (enter_hold),
      .reject_o          (reject),
      .rollback_done_o   (rollback_done),
      .status_o          (status)
  );

  // EVENTS
  assign events.swap = swap;
  assign events.commit_done = commit_done;
  assign events.mode_done = mode_done;
  assign events.batch_done = ingest_beat.side.batch_last;
  assign events.enter_track = enter_track;
  assign events.enter_hold = enter_hold;
  assign events.reject = reject;
  assign events.rollback = rollback_done;
  assign events.slip = skew_slip;
  assign events.div_ovf = div_res_valid && div_res_ovf;
  assign events.batch_abort = qual_abort;
  assign events.abort_cause = qual_cause;
  assign events.impulse_count = qual_impulse_count;
  assign events.capture_done = capture_done;
  assign events.clamp_count = clamp_count;
  assign events.sat_count = sat_count;
  assign events.clip_count = clip_count;

  // STREAM
  assign m_axis_tvalid_o = skewcorr_beat.side.valid;
  assign m_axis_tdata_o = unsigned'(skewcorr_beat.data);
  assign m_axis_tuser_o = {skewcorr_beat.side.epoch, qual};

  // ASSERTIONS
  `TIC_ASSERT_INIT(latency_in_range, LATENCY <= LATENCY_MAX)
  `TIC_ASSERT(latency_after_core_reset, clk_i, core_rst_n, $rose(core_rst_n)
                                                           |-> !m_axis_tvalid_o [* LATENCY])
  `TIC_ASSERT(eight_way_every_other_clock, clk_i, core_rst_n,
              m_axis_tvalid_o && skewcorr_beat.side.mode == MODE_8WAY |=> !m_axis_tvalid_o)
  `TIC_ASSERT(qual_same_for_all_lanes, clk_i, core_rst_n, (qual == '0) || (qual == '1))
  `TIC_ASSERT(qual_only_on_valid, clk_i, core_rst_n, (qual != '0) |-> m_axis_tvalid_o)
  `TIC_ASSERT(stream_known, clk_i, core_rst_n, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o,
                                                                                m_axis_tuser_o}))
  `TIC_ASSERT(divider_requests_apart, clk_i, core_rst_n, !(skew_req_valid && lms_req_valid))
  `TIC_ASSERT(skew_tag_kind, clk_i, core_rst_n,
              skew_req_valid |-> skew_req_tag[DIV_TAG_W-1:LANE_IDX_W] == DIV_KIND_SKEW)

endmodule
