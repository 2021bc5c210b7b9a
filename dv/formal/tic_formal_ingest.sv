// Proof harness of the ingest gearbox against a model of the pairing rule.
module tic_formal_ingest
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
  beat_t beat;
  phase_vec_t phase_vec;
  logic guard_start;
  batch_cfg_t batch_cfg;
  logic [COUNT_W-1:0] clip_count;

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
      .phase_o      (phase_vec),
      .guard_start_o(guard_start),
      .batch_cfg_o  (batch_cfg),
      /* verilator lint_off PINCONNECTEMPTY */
      .est_en_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .clip_count_o (clip_count)
  );

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // INPUT RULES
  // The mode may change only in the second or a later clock of a drain.
  logic  live_q;
  logic  drain_q;
  mode_e mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      drain_q <= 1'b0;
      mode_q  <= MODE_16WAY;
    end else begin
      live_q  <= 1'b1;
      drain_q <= drain_i;
      mode_q  <= mode_i;
    end
  end

  always_comb begin
    if (rst_ni && live_q && mode_i != mode_q) assume (drain_i && drain_q);
  end

  // PROPERTY
  // Every beat on the output is the expected one, so each sample of a kept clock appears
  // once, in its lane and in order, and a bubble carries nothing.
  logic beat_matches;

  tic_gearbox_model u_model (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adc_valid_i(adc_valid_i),
      .adc_code_i (adc_code_i),
      .mode_i     (mode_i),
      .drain_i    (drain_i),
      .beat_i     (beat),
      .matches_o  (beat_matches)
  );

  always_comb begin
    if (rst_ni && started_q) gearbox_beat_expected : assert (beat_matches);
  end

endmodule
