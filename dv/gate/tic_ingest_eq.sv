// Sequential miter of tic_ingest against its netlist module, started in reset.
module tic_ingest_eq
  import tic_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          adc_valid_i,
    input codes_t                        adc_code_i,
    input logic       [NUM_CHANNELS-1:0] adc_ovr_i,
    input phases_t                       osc_phase_i,
    input logic                          ext_interf_i,
    input mode_e                         mode_i,
    input logic                          drain_i,
    input logic                          cal_en_i,
    input batch_cfg_t                    batch_cfg_i,
    input logic                          hold_i,
    input logic                          abort_i,
    input logic                          retry_i
);

  localparam int COUNT_W = $clog2(NUM_CHANNELS + 1);

  // OUTPUTS
  beat_t rtl_beat;
  beat_t gate_beat;
  phase_vec_t rtl_phase;
  phase_vec_t gate_phase;
  logic rtl_guard_start;
  logic gate_guard_start;
  batch_cfg_t rtl_batch_cfg;
  batch_cfg_t gate_batch_cfg;
  logic rtl_est_en;
  logic gate_est_en;
  logic [COUNT_W-1:0] rtl_clip_count;
  logic [COUNT_W-1:0] gate_clip_count;
  logic started_q;

  tic_ingest u_rtl (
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
      .beat_o       (rtl_beat),
      .phase_o      (rtl_phase),
      .guard_start_o(rtl_guard_start),
      .batch_cfg_o  (rtl_batch_cfg),
      .est_en_o     (rtl_est_en),
      .clip_count_o (rtl_clip_count)
  );

  tic_ingest_net u_gate (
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
      .beat_o       (gate_beat),
      .phase_o      (gate_phase),
      .guard_start_o(gate_guard_start),
      .batch_cfg_o  (gate_batch_cfg),
      .est_en_o     (gate_est_en),
      .clip_count_o (gate_clip_count)
  );

  // START IN RESET
  // Both sides start from unknown flop contents, and the first clock holds the reset.
  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // EQUAL OUTPUTS
  always_comb begin
    beat_equal : assert (rtl_beat == gate_beat);
    phase_equal : assert (rtl_phase == gate_phase);
    guard_start_equal : assert (rtl_guard_start == gate_guard_start);
    batch_cfg_equal : assert (rtl_batch_cfg == gate_batch_cfg);
    est_en_equal : assert (rtl_est_en == gate_est_en);
    clip_count_equal : assert (rtl_clip_count == gate_clip_count);
  end

endmodule
