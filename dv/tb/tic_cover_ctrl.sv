// Test-plan cover points of the commit path, bound into tic_core_ctrl.
module tic_cover_ctrl (
    input logic clk_i,
    input logic rst_ni,
    input logic host_apply_i,
    input logic host_rollback_i,
    input logic host_capture_i,
    input logic request_i,  // apply pending
    input logic rollback_request_i,  // host rollback pending
    input logic abort_request_i,  // abort rollback pending
    input logic commit_point_i,
    input logic rollback_point_i,
    input logic apply_point_i,
    input logic mode_change_i,
    input logic disable_i,  // the commit at this point turns calibration off
    input logic update_live_i,
    input logic auto_rollback_i,
    input logic abort_hit_i,
    input logic rollback_auto_i,
    input logic outcome_i,
    input tic_pkg::applied_t req_i
);

  // WHERE REQUESTS MEET
  cover_apply_merges :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host_apply_i && request_i && !commit_point_i);

  cover_apply_at_commit_point :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host_apply_i && request_i && commit_point_i);

  cover_settings_while_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      request_i && $past(request_i) && $changed(req_i));

  cover_rollback_merges :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host_rollback_i && rollback_request_i && !commit_point_i);

  cover_rollback_at_commit_point :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host_rollback_i && rollback_request_i && commit_point_i);

  cover_apply_with_rollback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) host_apply_i && host_rollback_i);

  cover_capture_with_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host_capture_i && (host_apply_i || host_rollback_i));

  cover_rollback_drops_update :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rollback_point_i && rollback_request_i && update_live_i);

  cover_abort_rollback_merges_host :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      abort_hit_i && rollback_auto_i && rollback_request_i);

  cover_abort_rollback_merges_reject :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_request_i && auto_rollback_i);

  cover_abort_at_disable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_hit_i && apply_point_i && disable_i);

  cover_abort_at_mode_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_hit_i && mode_change_i);

  cover_abort_at_outcome :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_hit_i && outcome_i);

endmodule

bind tic_core_ctrl tic_cover_ctrl u_cover_ctrl (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .host_apply_i      (host_apply),
    .host_rollback_i   (host_rollback),
    .host_capture_i    (cmd_i.capture && !regs_iso_i),
    .request_i         (request_q),
    .rollback_request_i(rollback_request_q),
    .abort_request_i   (abort_request_q),
    .commit_point_i    (commit_point),
    .rollback_point_i  (rollback_point),
    .apply_point_i     (apply_point),
    .mode_change_i     (mode_change),
    .disable_i         (!req_i.cal_en),
    .update_live_i     (update_live_q),
    .auto_rollback_i   (auto_rollback),
    .abort_hit_i       (abort_hit),
    .rollback_auto_i   (applied.rollback_auto),
    .outcome_i         (outcome),
    .req_i             (req_i)
);
