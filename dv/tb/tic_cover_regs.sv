// Test-plan cover points of the register file, bound into tic_reg_file.
module tic_cover_regs (
    input logic clk_i,
    input logic rst_ni,
    input logic core_iso_i,
    input logic setup_i,
    input logic core_resource_i,
    input logic counter_clear_i,  // a counter write in its access clock
    input logic counter_event_i,  // the written counter counts in the same clock
    input logic [9:0] irq_clear_i,
    input logic [9:0] irq_set_i,
    input logic cap_wait_i
);

  // WHERE REQUESTS MEET
  cover_counter_clear_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counter_clear_i && counter_event_i);

  cover_w1c_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(irq_clear_i & irq_set_i));

  // the first clock with the register file out of reset
  cover_setup_after_apb_reset :
  cover property (@(posedge clk_i) $rose(rst_ni) && setup_i);

  // the first clock in which STATUS.CORE_RESET reads 0
  cover_setup_after_core_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(core_iso_i) && setup_i);

  cover_core_access_in_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_iso_i && setup_i && core_resource_i);

  cover_core_reset_under_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(core_iso_i) && cap_wait_i);

endmodule

bind tic_reg_file tic_cover_regs u_cover_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .core_iso_i     (core_iso_i),
    .setup_i        (setup),
    .core_resource_i(core_resource),
    .counter_clear_i(write_q && page_q == PAGE_COUNT && |strb_q),
    .counter_event_i(count_inc[chan_q] != '0),
    .irq_clear_i    (irq_clear),
    .irq_set_i      (irq_set),
    .cap_wait_i     (cap_wait_q)
);
