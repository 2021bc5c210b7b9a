+incdir+rtl
rtl/tic_pkg.sv
rtl/tic_filter_pkg.sv
rtl/tic_reg_pkg.sv
rtl/tic_skew_pkg.sv
rtl/tic_qual_pkg.sv
rtl/tic_capture_pkg.sv
rtl/lib/tic_sync2.sv
rtl/lib/tic_rst_sync.sv
rtl/lib/tic_clock_gate.sv
rtl/lib/tic_ram_sp.sv
rtl/tic_framer.sv
rtl/tic_ingest.sv
rtl/tic_gocorr.sv
rtl/tic_skew_line.sv
rtl/tic_skew_window.sv
rtl/tic_skew_tree.sv
rtl/tic_skew_filter.sv
rtl/tic_skew_stage.sv
rtl/tic_skewcorr.sv
rtl/tic_coef_builder.sv
rtl/tic_coef.sv
rtl/tic_qual_flags.sv
rtl/tic_qual_power.sv
rtl/tic_qual_spread.sv
rtl/tic_qual_reject.sv
rtl/tic_qual.sv
rtl/tic_batch_window.sv
rtl/tic_lane_fold.sv
rtl/tic_gain_est.sv
rtl/tic_off_est.sv
rtl/tic_skew_est_seq.sv
rtl/tic_skew_est.sv
rtl/tic_div.sv
rtl/tic_lms_step.sv
rtl/tic_lms.sv
rtl/tic_capture.sv
rtl/tic_reg_file.sv
rtl/tic_core_ctrl.sv
rtl/tic_core_cfg.sv
rtl/tic_batch_align.sv
rtl/tic_top.sv
