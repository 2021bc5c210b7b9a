// Binds the gearbox check into every tic_ingest instance.
bind tic_ingest tic_ingest_checks u_checks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .adc_valid_i(adc_valid_i),
    .adc_code_i (adc_code_i),
    .mode_i     (mode_i),
    .drain_i    (drain_i),
    .beat_o     (beat_o)
);
