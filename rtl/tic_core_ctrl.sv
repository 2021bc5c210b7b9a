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
    input  host_cmd_t                  cmd_i,          // rollback lands with the calibration loop
    /* verilator lint_on UNUSEDSIGNAL */
    // framer and coefficients
    input  logic                       guard_start_i,
    input  logic                       build_busy_i,
    input  logic                       swap_i,
    input  logic                       bank_sel_i,
    input  logic         [EPOCH_W-1:0] epoch_i,
    output applied_t                   applied_o,
    output logic                       drain_o,
    output logic                       load_o,
    output logic                       build_o,
    output cal_state_e                 cal_state_o,
    output logic                       coef_ok_o,
    // events and status
    output logic                       commit_done_o,
    output logic                       mode_done_o,
    output core_status_t               status_o
);

  localparam int DRAIN_COUNT_W = $clog2(MODE_DRAIN_CLOCKS + 1);
  localparam int BUILD_CLOCKS_MAX = 64;

  typedef logic [DRAIN_COUNT_W-1:0] drain_count_t;

  // Used only while the register file is in reset when the core leaves its own reset.
  localparam applied_t APPLIED_RESET = '{
      cal_en: 1'b1,
      mode: MODE_16WAY,
      stages: '{skew: STAGE_AUTO, offset: STAGE_AUTO, gain: STAGE_AUTO},
      bounds: '{
          gain_min: GAIN_MIN_DEFAULT,
          gain_max: GAIN_MAX_DEFAULT,
          offset_min: OFFSET_MIN_DEFAULT,
          offset_max: OFFSET_MAX_DEFAULT,
          skew_min: SKEW_MIN_DEFAULT,
          skew_max: SKEW_MAX_DEFAULT
      },
      slew: '{gain: SLEW_GAIN_DEFAULT, offset: SLEW_OFFSET_DEFAULT, skew: SLEW_SKEW_DEFAULT},
      rollback_auto: 1'b0
  };

  // STATE
  logic         boot_q;  // first clock after reset
  applied_t     applied_q;
  applied_t     applied_d;
  logic         request_q;  // waiting for its commit point
  logic         request_d;
  logic         active_q;  // past its commit point, waiting for the swap
  logic         active_d;
  logic         drain_q;
  logic         drain_d;
  drain_count_t drain_count_q;
  drain_count_t drain_count_d;
  logic         switch_wait_q;  // mode change, build deferred to the switch
  logic         switch_wait_d;
  mode_e        mode_next_q;
  logic         load_q;
  logic         build_q;
  logic         build_open_q;  // build issued, swap not yet seen
  logic         commit_done_q;
  logic         mode_done_q;
  cal_state_e   state_q;
  cal_state_e   state_d;

  // APPLIED SETTINGS
  // In the first clock after reset the requested settings pass straight through, so the first
  // beats already run in the requested mode.
  assign applied_o = (boot_q && !regs_iso_i) ? req_i : applied_q;

  // COMMIT POINT
  logic host_apply;
  logic commit_ready;
  logic commit_point;
  logic mode_change;
  logic mode_switch;
  logic drain_last;

  assign host_apply   = cmd_i.apply && !regs_iso_i;
  assign commit_ready = request_q && !active_q && !drain_q && !build_busy_i && !regs_iso_i;
  assign commit_point = commit_ready && (!applied_o.cal_en || guard_start_i);
  assign mode_change  = commit_point && (req_i.mode != applied_o.mode);

  // The last valid beat entered in the clock of the commit point, so it has left the output
  // LATENCY clocks after the first drain clock.
  assign mode_switch  = drain_q && switch_wait_q && drain_count_q == drain_count_t'(LATENCY - 1);
  assign drain_last   = drain_q && drain_count_q == drain_count_t'(MODE_DRAIN_CLOCKS - 1);

  always_comb begin
    applied_d = applied_o;
    if (commit_point) begin
      applied_d = req_i;
      applied_d.mode = applied_o.mode;
    end
    if (mode_switch) begin
      applied_d.mode = mode_next_q;
    end
  end

  assign request_d = (request_q && !commit_point) || host_apply;

  always_comb begin
    active_d = active_q;
    if (commit_point) begin
      active_d = 1'b1;
    end else if (swap_i && !switch_wait_q) begin
      active_d = 1'b0;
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

  // CALIBRATION STATE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CAL_OFF: begin
        if (applied_o.cal_en) begin
          state_d = CAL_ACQUIRE;
        end
      end
      CAL_ACQUIRE, CAL_TRACK, CAL_HOLD: begin
        if (!applied_o.cal_en) begin
          state_d = CAL_OFF;
        end
      end
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q        <= 1'b1;
      applied_q     <= APPLIED_RESET;
      request_q     <= 1'b1;
      active_q      <= 1'b0;
      drain_q       <= 1'b0;
      drain_count_q <= '0;
      switch_wait_q <= 1'b0;
      mode_next_q   <= MODE_16WAY;
      load_q        <= 1'b0;
      build_q       <= 1'b0;
      build_open_q  <= 1'b0;
      commit_done_q <= 1'b0;
      mode_done_q   <= 1'b0;
      state_q       <= CAL_OFF;
    end else begin
      boot_q        <= 1'b0;
      applied_q     <= applied_d;
      request_q     <= request_d;
      active_q      <= active_d;
      drain_q       <= drain_d;
      drain_count_q <= drain_count_d;
      switch_wait_q <= switch_wait_d;
      if (mode_change) begin
        mode_next_q <= req_i.mode;
      end
      load_q        <= (commit_point && !mode_change) || mode_switch;
      build_q       <= (commit_point && !mode_change) || mode_switch;
      build_open_q  <= build_q || (build_open_q && !swap_i);
      commit_done_q <= active_q && swap_i && !switch_wait_q;
      mode_done_q   <= drain_last;
      state_q       <= state_d;
    end
  end

  // OUTPUTS
  logic all_override;

  assign all_override = applied_o.stages.gain == STAGE_OVERRIDE
                     && applied_o.stages.offset == STAGE_OVERRIDE
                     && applied_o.stages.skew == STAGE_OVERRIDE;

  assign drain_o = drain_q;
  assign load_o = load_q;
  assign build_o = build_q;
  assign cal_state_o = state_q;
  // Host-owned coefficients count only once their commit has swapped, so the neutral banks
  // after a core reset are never marked fit.
  assign coef_ok_o = state_q == CAL_TRACK
                  || (!applied_o.cal_en && all_override && !request_q && !active_q);
  assign commit_done_o = commit_done_q;
  assign mode_done_o = mode_done_q;

  always_comb begin
    status_o.cal_state = state_q;
    status_o.mode = applied_o.mode;
    status_o.commit_pending = request_q || active_q;
    status_o.bank_sel = bank_sel_i;
    status_o.epoch = epoch_i;
  end

  // ASSERTIONS
  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `TIC_ASSERT_INIT(drain_covers_build, LATENCY + BUILD_CLOCKS_MAX + 2 <= MODE_DRAIN_CLOCKS)
  `TIC_ASSERT(swap_has_build, clk_i, rst_ni, swap_i |-> build_open_q)
  `TIC_ASSERT(one_build_per_swap, clk_i, rst_ni, build_q |-> !build_open_q)
  `TIC_ASSERT(no_swap_before_switch, clk_i, rst_ni, switch_wait_q |-> !swap_i)
  `TIC_ASSERT(switch_finds_coef_idle, clk_i, rst_ni, mode_switch |-> !build_busy_i)
  `TIC_ASSERT(commit_one_at_a_time, clk_i, rst_ni, commit_point |-> !active_q && !drain_q)
  `TIC_ASSERT(drain_ends_after_swap, clk_i, rst_ni, drain_last |-> !active_q || swap_i)
  `TIC_ASSERT(mode_moves_in_drain, clk_i, rst_ni,
              applied_d.mode != applied_o.mode |-> drain_q && !boot_q)

`ifndef SYNTHESIS
  // independent counts of the drain length and of a commit while calibration is off
  int drain_run_q;
  int idle_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_run_q <= 0;
      idle_wait_q <= 0;
    end else begin
      drain_run_q <= drain_o ? drain_run_q + 1 : 0;
      if (!status_o.commit_pending || applied_o.cal_en || drain_q || regs_iso_i) begin
        idle_wait_q <= 0;
      end else begin
        idle_wait_q <= idle_wait_q + 1;
      end
    end
  end

  `TIC_ASSERT(drain_length, clk_i, rst_ni,
              (!drain_o && drain_run_q != 0) |-> drain_run_q == MODE_DRAIN_CLOCKS)
  `TIC_ASSERT(idle_commit_bound, clk_i, rst_ni, idle_wait_q < COMMIT_IDLE_CLOCKS)
`endif

endmodule
