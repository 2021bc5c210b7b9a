// Test-plan cover points of the capture unit, bound into tic_capture.
module tic_cover_capture
  import tic_capture_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cap_trig_t fired_i,
    input logic start_i,
    input logic busy_i,
    input logic history_i,
    input logic swap_i,
    input logic raw_active_i,
    input logic [CAP_ADDR_W-1:0] corr_count_i,
    input logic read_req_i,
    input logic read_pend_i,
    input logic read_blocked_i,
    input logic read_go_i,
    input cap_ram_e read_ram_i,
    input logic hist_write_i
);

  logic waiting;
  logic raw_or_corr;

  assign waiting = read_pend_i && read_blocked_i;
  assign raw_or_corr = read_ram_i == CAP_RAM_RAW || read_ram_i == CAP_RAM_CORR;

  // TRIGGERS
  cover_trigger_while_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy_i && |fired_i);

  cover_sources_in_one_clock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && $countones(fired_i) > 1);

  // READING THE BUFFERS
  cover_read_at_once :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_go_i && $past(read_req_i) && read_ram_i != CAP_RAM_NONE);

  // a raw or corrected read that waits for more than one clock waits for a 16-way fill
  cover_read_waits_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) raw_or_corr && waiting && $past(waiting));

  cover_read_corrected_before_first_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_go_i && read_ram_i == CAP_RAM_CORR && busy_i && corr_count_i == '0);

  // served one clock late while the fill goes on, which only the 8-way slot pattern allows
  cover_read_between_8way_words :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_go_i && $past(waiting) && busy_i &&
      ((read_ram_i == CAP_RAM_RAW && raw_active_i) ||
       (read_ram_i == CAP_RAM_CORR && corr_count_i != '0)));

  cover_read_waits_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_pend_i && read_ram_i == CAP_RAM_HISTORY && hist_write_i);

  cover_trigger_while_read_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) waiting && start_i);

  cover_swap_while_read_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_pend_i && swap_i && history_i);

  cover_read_no_buffer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_go_i && read_ram_i == CAP_RAM_NONE);

endmodule

bind tic_capture tic_cover_capture u_cover_capture (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fired_i       (fired),
    .start_i       (start),
    .busy_i        (busy_q),
    .history_i     (ctrl_i.history),
    .swap_i        (swap_i),
    .raw_active_i  (raw_active_q),
    .corr_count_i  (corr_count_q),
    .read_req_i    (read_req_i),
    .read_pend_i   (read_pend_q),
    .read_blocked_i(read_blocked),
    .read_go_i     (read_go),
    .read_ram_i    (read_sel_q.ram),
    .hist_write_i  (hist_write)
);
