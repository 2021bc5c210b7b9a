// Top level of the Bracket-TIADC calibration and correction core.
`include "tic_assert.svh"

module tic_top
  import tic_pkg::*;
  import tic_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic presetn_i,
    /* verilator lint_off UNUSEDSIGNAL */  // no clock gate in the design yet
    input logic test_mode_i,
    /* verilator lint_on UNUSEDSIGNAL */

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
  logic [4:0] clip_count;
  logic [4:0] sat_count;

  // COEFFICIENTS
  logic build_busy;
  logic swap;
  logic bank_sel;
  logic [EPOCH_W-1:0] epoch;
  bank_t bank_a;
  bank_t bank_b;
  store_t store;
  logic [5:0] clamp_count;

  // CONTROL
  applied_t requested;
  applied_t applied;
  batch_cfg_t batch_cfg;
  store_t overrides;
  host_cmd_t host_cmd;
  core_events_t events;
  core_status_t status;
  logic drain;
  logic load;
  logic build;
  logic coef_ok;
  logic commit_done;
  logic mode_done;

  // outputs that only the calibration loop will use
  /* verilator lint_off UNUSEDSIGNAL */
  phase_vec_t phase;
  batch_cfg_t batch_cfg_framed;
  cal_state_e cal_state;
  /* verilator lint_on UNUSEDSIGNAL */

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
  // Qualification does not yet hold or abort batches, so both inputs are tied low.
  tic_ingest u_ingest (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .adc_valid_i  (adc_valid_i),
      .adc_code_i   (codes_t'(adc_code_i)),
      .adc_ovr_i    (adc_ovr_i),
      .osc_phase_i  (phases_t'(osc_phase_i)),
      .ext_interf_i (ext_interf_i),
      .mode_i       (applied.mode),
      .drain_i      (drain),
      .cal_en_i     (applied.cal_en),
      .batch_cfg_i  (batch_cfg),
      .hold_i       (1'b0),
      .abort_i      (1'b0),
      .beat_o       (ingest_beat),
      .phase_o      (phase),
      .guard_start_o(guard_start),
      .batch_cfg_o  (batch_cfg_framed),
      .clip_count_o (clip_count)
  );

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

  // QUALIFICATION
  tic_qual u_qual (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .side_i(gocorr_beat.side),
      .qual_o(qual)
  );

  // COEFFICIENT STORE AND BANKS
  // The calibration loop is not in yet, so no automatic candidate is offered.
  tic_coef u_coef (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .applied_i    (applied),
      .ovr_i        (overrides),
      .load_i       (load),
      .cand_valid_i (1'b0),
      .cand_chan_i  ('0),
      .cand_i       ('0),
      .cand_en_i    ('0),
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
      .batch_cfg_o(batch_cfg),
      .ovr_o      (overrides),
      .cmd_o      (host_cmd),
      .events_i   (events),
      .status_i   (status),
      .store_i    (store)
  );

  // CORE CONTROL
  tic_core_ctrl u_core_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .regs_iso_i   (regs_iso),
      .req_i        (requested),
      .cmd_i        (host_cmd),
      .guard_start_i(guard_start),
      .build_busy_i (build_busy),
      .swap_i       (swap),
      .bank_sel_i   (bank_sel),
      .epoch_i      (epoch),
      .applied_o    (applied),
      .drain_o      (drain),
      .load_o       (load),
      .build_o      (build),
      .cal_state_o  (cal_state),
      .coef_ok_o    (coef_ok),
      .commit_done_o(commit_done),
      .mode_done_o  (mode_done),
      .status_o     (status)
  );

  // EVENTS
  assign events.swap = swap;
  assign events.commit_done = commit_done;
  assign events.mode_done = mode_done;
  assign events.batch_done = ingest_beat.side.batch_last;
  assign events.clamp_count = clamp_count;
  assign events.sat_count = sat_count;
  assign events.clip_count = clip_count;

  // STREAM
  assign m_axis_tvalid_o = skewcorr_beat.side.valid;
  assign m_axis_tdata_o = unsigned'(skewcorr_beat.data);
  assign m_axis_tuser_o = {skewcorr_beat.side.epoch, qual};

  // ASSERTIONS
  `TIC_ASSERT_INIT(latency_in_range, LATENCY <= LATENCY_MAX)
  `TIC_ASSERT(no_beats_in_core_reset, clk_i, rst_ni, !core_rst_n |-> !m_axis_tvalid_o)
  `TIC_ASSERT(latency_after_core_reset, clk_i, core_rst_n, $rose(core_rst_n)
                                                           |-> !m_axis_tvalid_o [* LATENCY])
  `TIC_ASSERT(eight_way_every_other_clock, clk_i, core_rst_n,
              m_axis_tvalid_o && skewcorr_beat.side.mode == MODE_8WAY |=> !m_axis_tvalid_o)
  `TIC_ASSERT(qual_same_for_all_lanes, clk_i, core_rst_n, (qual == '0) || (qual == '1))
  `TIC_ASSERT(qual_only_on_valid, clk_i, core_rst_n, (qual != '0) |-> m_axis_tvalid_o)
  `TIC_ASSERT(stream_known, clk_i, core_rst_n, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o,
                                                                                m_axis_tuser_o}))

endmodule
