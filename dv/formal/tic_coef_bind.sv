// Binds the invariant checks into every tic_coef instance.
bind tic_coef tic_coef_checks u_checks (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .applied_i (applied_i),
    .load_i    (load_i),
    .rollback_i(rollback_i),
    .swap_o    (swap_o),
    .bank_sel_o(bank_sel_o),
    .bank_a_o  (bank_a_o),
    .bank_b_o  (bank_b_o),
    .store_o   (store_o)
);
