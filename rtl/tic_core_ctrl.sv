// Commit sequencing, mode drain and calibration state of the Bracket-TIADC core.
`include "tic_assert.svh"

module tic_core_ctrl
  import tic_pkg::*;
  import tic_reg_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       regs_iso_i,
    // register file
    input  applied_t                   req_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_cmd_t                  cmd_i,               // capture goes to tic_capture
    /* verilator lint_on UNUSEDSIGNAL */
    // framer and coefficients
    input  logic                       guard_start_i,
    input  logic                       batch_first_i,
    input  logic                       batch_last_i,
    input  logic                       build_busy_i,
    input  logic                       swap_i,
    input  logic                       bank_sel_i,
    input  logic         [EPOCH_W-1:0] epoch_i,
    output run_cfg_t                   run_cfg_o,
    output applied_t                   coef_applied_o,      // applied flop alone
    output logic                       drain_o,
    output logic                       load_o,
    output logic                       rollback_o,
    output logic                       snapshot_o,
    output logic                       accept_o,
    output logic                       build_o,
    output cal_state_e                 cal_state_o,
    output logic                       calibrating_o,       // state not off, own flop
    output logic                       coef_ok_o,
    // qualification
    input  logic                       hold_i,
    input  logic                       abort_i,
    // update engine
    input  logic                       update_done_i,
    input  logic                       update_converged_i,
    input  logic                       update_rejected_i,
    output logic                       update_live_o,
    output logic                       ref_clear_o,
    // events and status
    output logic                       commit_done_o,
    output logic                       mode_done_o,
    output logic                       enter_track_o,
    output logic                       enter_hold_o,
    output logic                       reject_o,
    output logic                       rollback_done_o,
    output core_status_t               status_o
);

  localparam int DRAIN_COUNT_W = $clog2(MODE_DRAIN_CLOCKS + 1);
  localparam int BUILD_CLOCKS_MAX = 64;
  localparam int TRACK_RUN = 2;  // converged updates in a row that reach track
  localparam int RUN_W = $clog2(TRACK_RUN + 1);

  // Worst case of one update, in clocks after the batch's last beat leaves the framer.
  localparam int SKEW_REQUEST_CLOCKS = 41;  // phase alignment and the skew sequencer
  localparam int GAIN_REQUEST_CLOCKS = NUM_CHANNELS;
  localparam int DIV_CLOCKS = 28;
  localparam int LMS_DONE_CLOCKS = 28;
  localparam int UPDATE_CLOCKS_MAX = SKEW_REQUEST_CLOCKS + GAIN_REQUEST_CLOCKS + DIV_CLOCKS +
      LMS_DONE_CLOCKS + 1 + BUILD_CLOCKS_MAX;
  localparam int FIRST_ACCUM_CLOCKS = GUARD_CLOCKS + 1;  // last beat to the next first beat
  // Longest wait of a guard's commit for an earlier commit's swap, which is one build and the
  // build and swap registers.
  localparam int GUARD_WAIT_CLOCKS_MAX = BUILD_CLOCKS_MAX + 3;

  typedef logic [RUN_W-1:0] run_t;
  typedef logic [DRAIN_COUNT_W-1:0] drain_count_t;

  // STATE
  logic         boot_q;  // first clock after reset
  logic         regs_seen_q;  // register file out of reset since the core's reset
  applied_t     applied_q;
  applied_t     applied_d;
  applied_t     applied;  // applied_q, or the request in the first clock after reset
  logic         request_q;  // apply waiting for its commit point
  logic         request_d;
  logic         rollback_request_q;  // host rollback waiting for its commit point
  logic         rollback_request_d;
  logic         abort_request_q;  // automatic rollback of an abort waiting for its commit point
  logic         abort_request_d;
  logic         active_q;  // past its commit point, waiting for the swap
  logic         active_d;
  logic         guard_wait_q;  // guard started while an earlier commit was still swapping
  logic         guard_wait_d;
  logic         apply_active_q;  // the same, for a commit that applies settings
  logic         apply_active_d;
  logic         drain_q;
  logic         drain_d;
  drain_count_t drain_count_q;
  drain_count_t drain_count_d;
  logic         switch_wait_q;  // mode change, build deferred to the switch
  logic         switch_wait_d;
  logic         switch_rollback_q;  // rollback deferred to the switch
  mode_e        mode_next_q;
  logic         load_q;
  logic         rollback_q;
  logic         rollback_open_q;  // rollback issued, swap not yet seen
  logic         rollback_done_q;
  logic         snapshot_q;
  logic         accept_q;
  logic         build_q;
  logic         build_open_q;  // build issued, swap not yet seen
  logic         commit_done_q;
  logic         mode_done_q;
  cal_state_e   state_q;
  cal_state_e   state_d;
  logic         calibrating_q;  // state_q is not off
  cal_state_e   hold_from_q;  // state that hold returns to
  cal_state_e   hold_from_d;
  logic         hold_batch_q;  // a batch has ended since hold was entered
  logic         hold_batch_d;
  run_t         run_q;  // converged updates in a row
  run_t         run_d;
  logic         update_live_q;  // batch ended, update not done
  logic         update_live_d;
  logic         update_swap_q;  // update done, its swap not yet seen
  logic         update_swap_d;
  logic         outcome_converged_q;
  logic         outcome_rejected_q;
  logic         ref_clear_q;
  logic         enter_track_q;
  logic         enter_hold_q;
  logic         reject_q;

  // APPLIED SETTINGS
  // In the first clock after reset the requested settings pass straight through, so the first
  // beats already run in the requested mode. tic_coef takes the flop alone, which keeps the
  // register file out of its clamp paths. Its store is neutral and no build runs in that clock.
  assign applied = (boot_q && !regs_iso_i) ? req_i : applied_q;
  assign coef_applied_o = applied_q;

  always_comb begin
    run_cfg_o.cal_en = applied.cal_en;
    run_cfg_o.mode   = applied.mode;
    run_cfg_o.stages = applied.stages;
  end

  // REQUESTED SETTINGS
  // A core that leaves its reset inside a register-file reset takes its pending commit at the
  // usual commit point, with the register file's reset values. A commit requested before the
  // register file entered its reset waits for that reset to end.
  applied_t req;
  logic     regs_ready;

  assign req        = regs_iso_i ? APPLIED_RESET : req_i;
  assign regs_ready = !regs_iso_i || !regs_seen_q;

  // COMMIT POINT
  // A host rollback waits for the same commit point as an apply and shares its build. It
  // drops the update in flight, whose statistics were measured against the store it replaces.
  // While qualification holds the framer off and no update runs, no batch can start before
  // the swap, so the commit point is taken at once as with calibration off.
  // A guard can start while a commit taken with the framer held or calibration off is still
  // building. The commit pending then keeps that guard and takes its commit point in the clock
  // after the earlier swap, which leaves a build's time before the first accumulated beat.
  logic host_apply;
  logic host_rollback;
  logic host_pending;
  logic commit_busy;
  logic commit_ready;
  logic guard_open;
  logic commit_point;
  logic apply_point;
  logic rollback_point;
  logic mode_change;
  logic mode_switch;
  logic drain_last;
  logic update_drop;
  logic update_merge;
  logic update_end;
  logic auto_rollback;
  logic abort_hit;
  logic held;

  assign host_apply     = cmd_i.apply && !regs_iso_i;
  assign host_rollback  = cmd_i.rollback && !regs_iso_i;
  assign abort_hit      = abort_i && state_q != CAL_OFF;
  // An update starts in the clock of its batch's last beat, so a held commit waits in that
  // clock too.
  assign held           = hold_i && !batch_last_i && !update_live_q && !update_swap_q;
  assign host_pending   = request_q || rollback_request_q || abort_request_q;
  assign commit_busy    = active_q || build_busy_i;
  assign commit_ready   = host_pending && !commit_busy && !drain_q && regs_ready;
  assign guard_open     = guard_start_i || guard_wait_q;
  assign commit_point   = commit_ready && (!applied.cal_en || guard_open || held);
  assign apply_point    = commit_point && request_q;
  assign rollback_point = commit_point && (rollback_request_q || abort_request_q);
  assign mode_change    = apply_point && (req.mode != applied.mode);
  assign update_drop    = rollback_point || mode_change || (apply_point && !req.cal_en);
  assign update_merge   = apply_point && update_live_q && !update_drop;
  assign update_end     = update_done_i && update_live_q;
  assign auto_rollback  = update_end && update_rejected_i && applied.rollback_auto;

  // The last valid beat entered in the clock of the commit point, so it has left the output
  // LATENCY clocks after the first drain clock.
  assign mode_switch    = drain_q && switch_wait_q && drain_count_q == drain_count_t'(LATENCY - 1);
  assign drain_last     = drain_q && drain_count_q == drain_count_t'(MODE_DRAIN_CLOCKS - 1);

  // STORE REQUESTS
  // Every rollback goes out with a build, so it swaps on its own or with the update it replaces.
  logic load_issue;
  logic rollback_issue;
  logic build_issue;

  assign load_issue = (apply_point && !mode_change) || mode_switch;
  assign rollback_issue = (rollback_point && !mode_change) || (mode_switch && switch_rollback_q) ||
      auto_rollback;
  assign build_issue = (commit_point && !mode_change && !update_merge) || mode_switch || update_end;

  always_comb begin
    applied_d = applied;
    if (apply_point) begin
      applied_d = req;
      applied_d.mode = applied.mode;
    end
    if (mode_switch) begin
      applied_d.mode = mode_next_q;
    end
  end

  // A register-file reset or a drain sends the commit to the next guard, as at a guard start.
  assign guard_wait_d = guard_open && host_pending && !commit_point && !drain_q && regs_ready &&
      !batch_first_i;

  assign request_d = (request_q && !commit_point) || host_apply;
  assign rollback_request_d = (rollback_request_q && !commit_point) || host_rollback;

  // An abort under ROLLBACK_AUTO rolls back like a host rollback. A rollback that replaces a
  // rejected update meanwhile, or in the abort's own clock, serves it as well, and so does a
  // host rollback taken at a commit point in the abort's clock.
  assign abort_request_d = (abort_request_q && !commit_point && !auto_rollback) ||
      (abort_hit && applied.rollback_auto && !auto_rollback &&
       !(commit_point && rollback_request_q));

  always_comb begin
    active_d = active_q;
    apply_active_d = apply_active_q;
    if (commit_point) begin
      active_d = 1'b1;
      apply_active_d = request_q;
    end else if (swap_i && !switch_wait_q) begin
      active_d = 1'b0;
      apply_active_d = 1'b0;
    end
  end

  // MODE DRAIN
  always_comb begin
    drain_d = drain_q;
    drain_count_d = drain_count_q;
    switch_wait_d = switch_wait_q;
    if (mode_change) begin
      drain_d = 1'b1;
      drain_count_d = '0;
      switch_wait_d = 1'b1;
    end else if (drain_q) begin
      drain_count_d = drain_count_q + 1'b1;
      if (drain_last) begin
        drain_d = 1'b0;
      end
      if (mode_switch) begin
        switch_wait_d = 1'b0;
      end
    end
  end

  // UPDATE TRACKING
  // A batch's update is live from its last beat until tic_lms is done, and its outcome waits
  // for the swap that carries it. A commit at the guard start either merges with it (store
  // load now, build after the update) or drops it, and tic_lms then ends the dropped update
  // after its divisions.
  logic outcome;

  assign update_live_d = (update_live_q && !update_drop && !update_end) ||
      (batch_last_i && applied.cal_en);
  assign update_swap_d = (update_swap_q && !swap_i) || update_end;
  assign outcome = update_swap_q && swap_i;

  // CALIBRATION STATE
  // The state follows the settings taken at a commit point in the same clock as they apply.
  // Hold is left only by an update of a batch that ended after hold was entered, because an
  // update still running at an abort measured the input before the disturbance. The framer
  // abandons the batch that an abort hits, so such a batch also started after the hold.
  logic leave_hold;

  assign leave_hold = state_q != CAL_HOLD || hold_batch_q;

  always_comb begin
    state_d = state_q;
    hold_from_d = hold_from_q;
    run_d = run_q;
    if (!applied_d.cal_en) begin
      state_d = CAL_OFF;
      run_d   = '0;
    end else if (state_q == CAL_OFF || mode_change) begin
      state_d = CAL_ACQUIRE;
      run_d   = '0;
    end else if (abort_hit || (outcome && outcome_rejected_q)) begin
      run_d = '0;
      if (state_q != CAL_HOLD) begin
        state_d = CAL_HOLD;
        hold_from_d = state_q;
      end
    end else if (outcome) begin
      if (!leave_hold) begin
        run_d = '0;
      end else begin
        run_d = outcome_converged_q ? run_q + run_t'(1) : '0;
        if (run_q == run_t'(TRACK_RUN)) begin
          run_d = run_q;
        end
        unique case (state_q)
          CAL_HOLD: state_d = hold_from_q;
          CAL_ACQUIRE: begin
            if (outcome_converged_q && run_q == run_t'(TRACK_RUN - 1)) begin
              state_d = CAL_TRACK;
            end
          end
          default:  state_d = state_q;
        endcase
      end
    end
  end

  always_comb begin
    hold_batch_d = hold_batch_q;
    if (abort_hit || (state_d == CAL_HOLD && state_q != CAL_HOLD)) begin
      hold_batch_d = 1'b0;
    end else if (batch_last_i) begin
      hold_batch_d = 1'b1;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q              <= 1'b1;
      regs_seen_q         <= 1'b0;
      applied_q           <= APPLIED_RESET;
      request_q           <= 1'b1;
      rollback_request_q  <= 1'b0;
      abort_request_q     <= 1'b0;
      active_q            <= 1'b0;
      guard_wait_q        <= 1'b0;
      apply_active_q      <= 1'b0;
      drain_q             <= 1'b0;
      drain_count_q       <= '0;
      switch_wait_q       <= 1'b0;
      switch_rollback_q   <= 1'b0;
      mode_next_q         <= MODE_16WAY;
      load_q              <= 1'b0;
      rollback_q          <= 1'b0;
      rollback_open_q     <= 1'b0;
      rollback_done_q     <= 1'b0;
      snapshot_q          <= 1'b0;
      accept_q            <= 1'b0;
      build_q             <= 1'b0;
      build_open_q        <= 1'b0;
      commit_done_q       <= 1'b0;
      mode_done_q         <= 1'b0;
      state_q             <= CAL_OFF;
      calibrating_q       <= 1'b0;
      hold_from_q         <= CAL_ACQUIRE;
      hold_batch_q        <= 1'b0;
      run_q               <= '0;
      update_live_q       <= 1'b0;
      update_swap_q       <= 1'b0;
      outcome_converged_q <= 1'b0;
      outcome_rejected_q  <= 1'b0;
      ref_clear_q         <= 1'b0;
      enter_track_q       <= 1'b0;
      enter_hold_q        <= 1'b0;
      reject_q            <= 1'b0;
    end else begin
      boot_q             <= 1'b0;
      regs_seen_q        <= regs_seen_q || !regs_iso_i;
      applied_q          <= applied_d;
      request_q          <= request_d;
      rollback_request_q <= rollback_request_d;
      abort_request_q    <= abort_request_d;
      active_q           <= active_d;
      guard_wait_q       <= guard_wait_d;
      apply_active_q     <= apply_active_d;
      drain_q            <= drain_d;
      drain_count_q      <= drain_count_d;
      switch_wait_q      <= switch_wait_d;
      if (mode_change) begin
        mode_next_q <= req.mode;
        switch_rollback_q <= rollback_point;
      end else if (mode_switch) begin
        switch_rollback_q <= 1'b0;
      end
      load_q          <= load_issue;
      rollback_q      <= rollback_issue;
      build_q         <= build_issue;
      build_open_q    <= build_q || (build_open_q && !swap_i);
      rollback_open_q <= rollback_q || (rollback_open_q && !swap_i);
      rollback_done_q <= rollback_open_q && swap_i;
      snapshot_q      <= batch_first_i;
      accept_q        <= outcome && !outcome_rejected_q;
      commit_done_q   <= apply_active_q && swap_i && !switch_wait_q;
      mode_done_q     <= drain_last;
      state_q         <= state_d;
      calibrating_q   <= state_d != CAL_OFF;
      hold_from_q     <= hold_from_d;
      hold_batch_q    <= hold_batch_d;
      run_q           <= run_d;
      update_live_q   <= update_live_d;
      update_swap_q   <= update_swap_d;
      if (update_end) begin
        outcome_converged_q <= update_converged_i;
        outcome_rejected_q  <= update_rejected_i;
      end
      ref_clear_q   <= mode_change;
      enter_track_q <= state_d == CAL_TRACK && state_q != CAL_TRACK;
      enter_hold_q  <= state_d == CAL_HOLD && state_q != CAL_HOLD;
      reject_q      <= outcome && outcome_rejected_q;
    end
  end

  // OUTPUTS
  logic all_override;

  assign all_override = applied.stages.gain == STAGE_OVERRIDE
                     && applied.stages.offset == STAGE_OVERRIDE
                     && applied.stages.skew == STAGE_OVERRIDE;

  assign drain_o = drain_q;
  assign load_o = load_q;
  assign rollback_o = rollback_q;
  assign snapshot_o = snapshot_q;
  assign accept_o = accept_q;
  assign build_o = build_q;
  // tic_qual gates its registered abort and hold with calibrating_o in the clock in which they
  // show, so an abort shows only in a clock whose state is not off, the clock after a disabling
  // commit point included. The gate has a flop of its own, because the decode of cal_state_o
  // fans out to every setting of tic_qual and would put that tree on a path into other units.
  assign cal_state_o = state_q;
  assign calibrating_o = calibrating_q;
  // Host-owned coefficients count only once their commit has swapped, so the neutral banks
  // after a core reset are never marked fit.
  assign coef_ok_o = state_q == CAL_TRACK
                  || (!applied.cal_en && all_override && !request_q && !apply_active_q);
  assign update_live_o = update_live_q;
  assign ref_clear_o = ref_clear_q;
  assign commit_done_o = commit_done_q;
  assign mode_done_o = mode_done_q;
  assign enter_track_o = enter_track_q;
  assign enter_hold_o = enter_hold_q;
  assign reject_o = reject_q;
  assign rollback_done_o = rollback_done_q;

  always_comb begin
    status_o.cal_state = state_q;
    status_o.mode = applied.mode;
    status_o.commit_pending = request_q || apply_active_q;
    status_o.bank_sel = bank_sel_i;
    status_o.epoch = epoch_i;
  end

  // ASSERTIONS
  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `TIC_ASSERT_INIT(drain_covers_build, LATENCY + BUILD_CLOCKS_MAX + 2 <= MODE_DRAIN_CLOCKS)
  `TIC_ASSERT(calibrating_matches_state, clk_i, rst_ni, calibrating_q == (state_q != CAL_OFF))
  `TIC_ASSERT(swap_has_build, clk_i, rst_ni, swap_i |-> build_open_q)
  `TIC_ASSERT(one_build_per_swap, clk_i, rst_ni, build_q |-> !build_open_q)
  `TIC_ASSERT(no_swap_before_switch, clk_i, rst_ni, switch_wait_q |-> !swap_i)
  `TIC_ASSERT(switch_finds_coef_idle, clk_i, rst_ni, mode_switch |-> !build_busy_i)
  // tic_coef shows busy from the clock after a request, which commit_busy does not cover.
  `TIC_ASSERT(no_commit_before_busy, clk_i, rst_ni,
              load_q || rollback_q || build_q |-> !commit_point)
  `TIC_ASSERT_INIT(guard_wait_fits, GUARD_WAIT_CLOCKS_MAX + BUILD_CLOCKS_MAX + 3 < GUARD_CLOCKS)
  `TIC_ASSERT(guard_wait_ends_in_guard, clk_i, rst_ni, batch_first_i |-> !guard_wait_q)
  `TIC_ASSERT(rollback_one_per_swap, clk_i, rst_ni, rollback_q |-> !rollback_open_q)
  `TIC_ASSERT(rollback_drops_update, clk_i, rst_ni, rollback_point |=> !update_live_q)
  `TIC_ASSERT(drain_ends_after_swap, clk_i, rst_ni, drain_last |-> !active_q)
  `TIC_ASSERT_INIT(update_fits_guard, UPDATE_CLOCKS_MAX < FIRST_ACCUM_CLOCKS)
  `TIC_ASSERT(update_done_when_live, clk_i, rst_ni, update_done_i |-> update_live_q)
  `TIC_ASSERT(one_update_at_a_time, clk_i, rst_ni,
              batch_last_i |-> !update_live_q && !update_swap_q)
  `TIC_ASSERT(update_swaps_before_batch, clk_i, rst_ni,
              batch_first_i |-> !update_live_q && !update_swap_q)
  `TIC_ASSERT(update_builds_after_done, clk_i, rst_ni, build_q |-> !update_live_q)
  `TIC_ASSERT(update_not_in_commit_build, clk_i, rst_ni,
              update_end |-> !build_open_q && !build_q && !switch_wait_q)
  `TIC_ASSERT(
      state_known, clk_i, rst_ni,
      state_q == CAL_OFF || state_q == CAL_ACQUIRE || state_q == CAL_TRACK || state_q == CAL_HOLD)
  `TIC_ASSERT(hold_returns_below, clk_i, rst_ni,
              hold_from_q == CAL_ACQUIRE || hold_from_q == CAL_TRACK)
  `TIC_ASSERT(abort_enters_hold, clk_i, rst_ni,
              abort_hit && !mode_change && applied_d.cal_en |=> state_q == CAL_HOLD)
  `TIC_ASSERT(
      hold_left_by_later_batch, clk_i, rst_ni,
      state_q == CAL_HOLD && state_d == hold_from_q && !mode_change |-> hold_batch_q && outcome)

`ifndef SYNTHESIS
  // independent counts of the drain length and of a commit while no batch can run
  int   drain_run_q;
  int   idle_wait_q;
  logic no_batch;
  logic no_batch_held;
  logic chain;  // commit requested or swapping
  logic chain_new;  // request that takes a later commit point than the one pending
  logic held_carry_q;  // commits counted under a hold that has fallen since
  logic idle_point_q;  // commit point taken while no batch could run, swap still to come
  logic guard_since_hold_q;
  logic guard_since_hold;

  assign no_batch_held = applied.cal_en && hold_i && !batch_last_i && !update_live_q &&
      !update_swap_q;
  assign no_batch = !applied.cal_en || no_batch_held;
  assign chain = host_pending || active_q;
  assign chain_new = (host_apply || host_rollback) && (!host_pending || commit_point);
  assign guard_since_hold = guard_since_hold_q || guard_start_i;

  // Commits counted under a hold keep their bound after the hold falls, without the clocks up
  // to the guard start, which waits for the next beat. A commit behind another counts from that
  // one's swap, so every swap restarts the count. A commit point taken while no batch could run
  // is counted to its swap even when it enables calibration.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_run_q <= 0;
      idle_wait_q <= 0;
      held_carry_q <= 1'b0;
      idle_point_q <= 1'b0;
      guard_since_hold_q <= 1'b0;
    end else begin
      drain_run_q <= drain_o ? drain_run_q + 1 : 0;
      held_carry_q <= chain && !drain_q && !regs_iso_i &&
          (no_batch_held || (held_carry_q && !chain_new && !batch_first_i));
      idle_point_q <= chain && !drain_q && !regs_iso_i && !swap_i &&
          (idle_point_q || (commit_point && no_batch));
      guard_since_hold_q <= !hold_i && guard_since_hold;
      if (!chain || drain_q || regs_iso_i || swap_i) begin
        idle_wait_q <= 0;
      end else if (no_batch || idle_point_q || (held_carry_q && !hold_i && guard_since_hold)) begin
        idle_wait_q <= idle_wait_q + 1;
      end else if (!held_carry_q || hold_i) begin
        idle_wait_q <= 0;
      end
    end
  end

  `TIC_ASSERT(drain_length, clk_i, rst_ni,
              (!drain_o && drain_run_q != 0) |-> drain_run_q == MODE_DRAIN_CLOCKS)
  `TIC_ASSERT(mode_moves_after_last_beat, clk_i, rst_ni,
              applied_d.mode != applied.mode |-> drain_run_q == LATENCY - 1)
  `TIC_ASSERT(idle_commit_bound, clk_i, rst_ni, idle_wait_q < COMMIT_IDLE_CLOCKS)

  // clocks from a batch's last beat to the swap of its update
  int update_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_clocks_q <= 0;
    end else if (batch_last_i) begin
      update_clocks_q <= 1;
    end else if (update_live_q || update_swap_q) begin
      update_clocks_q <= update_clocks_q + 1;
    end
  end

  `TIC_ASSERT(update_clock_bound, clk_i, rst_ni,
              (update_live_q || update_swap_q) |-> update_clocks_q <= UPDATE_CLOCKS_MAX)

  // swap since the core's reset, so that no batch accumulates on the neutral banks
  logic swapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swapped_q <= 1'b0;
    end else if (swap_i) begin
      swapped_q <= 1'b1;
    end
  end

  `TIC_ASSERT(reset_commit_before_batch, clk_i, rst_ni, batch_first_i |-> swapped_q || swap_i)

  // a guard start that finds the previous commit busy is kept for the pending one
  logic guard_kept;

  assign guard_kept = guard_start_i && host_pending && regs_ready && !drain_q && commit_busy;

  `TIC_ASSERT(guard_start_keeps_commit, clk_i, rst_ni, guard_kept |=> guard_wait_q || commit_point)

  // every commit point swaps before the next one
  logic commit_swap_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_swap_due_q <= 1'b0;
    end else if (commit_point) begin
      commit_swap_due_q <= 1'b1;
    end else if (swap_i) begin
      commit_swap_due_q <= 1'b0;
    end
  end

  `TIC_ASSERT(commit_swaps_before_next, clk_i, rst_ni, commit_point |-> !commit_swap_due_q)

  // every rollback swaps within a build's time
  int rollback_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_clocks_q <= 0;
    end else if (rollback_q) begin
      rollback_clocks_q <= 1;
    end else if (rollback_open_q) begin
      rollback_clocks_q <= rollback_clocks_q + 1;
    end
  end

  `TIC_ASSERT(rollback_swaps, clk_i, rst_ni,
              rollback_open_q |-> rollback_clocks_q <= BUILD_CLOCKS_MAX)

  // a commit pending at a guard start swaps before the batch's first accumulated beat
  logic guard_point_due_q;  // pending at the guard start, commit point not yet taken
  logic guard_swap_due_q;  // its commit point taken, swap not yet seen
  logic guard_point_due;
  int   guard_wait_clocks_q;

  assign guard_point_due = (guard_point_due_q || guard_start_i) && host_pending && !regs_iso_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_point_due_q <= 1'b0;
      guard_swap_due_q <= 1'b0;
      guard_wait_clocks_q <= 0;
    end else begin
      guard_point_due_q <= guard_point_due && !commit_point;
      if (guard_point_due && commit_point) begin
        guard_swap_due_q <= 1'b1;
      end else if ((active_q && swap_i && !switch_wait_q) || regs_iso_i) begin
        guard_swap_due_q <= 1'b0;
      end
      guard_wait_clocks_q <= guard_wait_q ? guard_wait_clocks_q + 1 : 0;
    end
  end

  `TIC_ASSERT(guard_commit_before_batch, clk_i, rst_ni,
              batch_first_i |-> !guard_point_due_q && !guard_swap_due_q)
  `TIC_ASSERT(guard_wait_bound, clk_i, rst_ni, guard_wait_clocks_q <= GUARD_WAIT_CLOCKS_MAX)
`endif

endmodule
