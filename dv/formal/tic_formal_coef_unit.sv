// tic_coef under the input rules of its proof harnesses.
module tic_formal_coef_unit
  import tic_pkg::*;
  import tic_formal_coef_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  coef_inputs_t               inputs_i,
    output logic                       build_busy_o,
    output logic                       swap_o,
    output logic                       bank_sel_o,
    output logic         [EPOCH_W-1:0] epoch_o,
    output bank_t                      bank_a_o,
    output bank_t                      bank_b_o,
    output store_t                     store_o,
    output logic         [        5:0] clamp_count_o
);

  tic_coef u_coef (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .applied_i    (inputs_i.applied),
      .ovr_i        (inputs_i.ovr),
      .regs_iso_i   (inputs_i.regs_iso),
      .load_i       (inputs_i.load),
      .rollback_i   (inputs_i.rollback),
      .snapshot_i   (inputs_i.snapshot),
      .accept_i     (inputs_i.accept),
      .cand_valid_i (inputs_i.cand_valid),
      .cand_chan_i  (inputs_i.cand_chan),
      .cand_i       (inputs_i.cand),
      .cand_en_i    (inputs_i.cand_en),
      .build_i      (inputs_i.build),
      .build_busy_o (build_busy_o),
      .swap_o       (swap_o),
      .bank_sel_o   (bank_sel_o),
      .epoch_o      (epoch_o),
      .bank_a_o     (bank_a_o),
      .bank_b_o     (bank_b_o),
      .store_o      (store_o),
      .clamp_count_o(clamp_count_o)
  );

  tic_formal_coef_rules u_rules (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .applied_i   (inputs_i.applied),
      .load_i      (inputs_i.load),
      .rollback_i  (inputs_i.rollback),
      .cand_valid_i(inputs_i.cand_valid),
      .build_i     (inputs_i.build),
      .swap_o      (swap_o)
  );

endmodule
