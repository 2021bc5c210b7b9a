// Batch framer, the last register stage of ingest.
`include "tic_assert.svh"

module tic_framer
  import tic_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  beat_t      beat_i,
    input  logic       drain_i,        // beat_i belongs to a drain
    input  logic       cal_en_i,
    input  logic       hold_i,
    input  logic       abort_i,
    input  batch_cfg_t batch_cfg_i,
    input  logic       retry_i,        // the update of the last active batch had a rejected part
    output beat_t      beat_o,
    output logic       guard_start_o,
    output batch_cfg_t batch_cfg_o,
    output logic       est_en_o        // clock enable of the estimators and the update path
);

  localparam int COUNT_W = DEPTH_LOG2_MAX;
  localparam int GUARD_BEATS_16WAY = GUARD_CLOCKS;
  localparam int GUARD_BEATS_8WAY = GUARD_CLOCKS / 2;
  localparam int DUTY_W = SHIFT_CODE_W;
  localparam int LINGER_CLOCKS = GUARD_CLOCKS;  // enable kept after an active period ends
  localparam int LINGER_W = $clog2(LINGER_CLOCKS + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [DUTY_W-1:0] duty_t;
  typedef logic [LINGER_W-1:0] linger_t;

  typedef enum logic [1:0] {
    FRAME_IDLE  = 2'd0,
    FRAME_GUARD = 2'd1,
    FRAME_ACCUM = 2'd2
  } frame_state_e;

  frame_state_e state_q;
  frame_state_e state_d;
  frame_state_e state_now;
  count_t count_q;
  count_t count_d;
  count_t accum_last_q;
  count_t accum_last_d;
  count_t guard_last;
  batch_cfg_t batch_cfg_q;
  beat_t beat_q;
  beat_t beat_d;
  logic guard_start_q;
  logic stop;
  logic advance;
  logic start;
  logic mark_guard;
  logic mark_first;
  logic mark_last;
  logic [DEPTH_LOG2_W-1:0] accum_log2;
  logic active_q;
  logic active_d;
  logic due_q;  // the next period must be active
  logic due_d;
  duty_t idle_run_q;  // idle periods completed since the last active batch
  duty_t idle_run_d;
  linger_t linger_q;
  linger_t linger_d;
  logic est_en_q;

  // CONTROL
  assign stop = !cal_en_i || hold_i || drain_i;
  assign advance = beat_i.side.slot && beat_i.side.valid;
  assign state_now = (stop || abort_i) ? FRAME_IDLE : state_q;
  assign start = !stop && advance && (state_now == FRAME_IDLE);

  assign guard_last = (beat_i.side.mode == MODE_8WAY) ?
      count_t'(GUARD_BEATS_8WAY - 1) : count_t'(GUARD_BEATS_16WAY - 1);

  always_comb begin
    state_d = state_now;
    count_d = count_q;
    mark_guard = 1'b0;
    mark_first = 1'b0;
    mark_last = 1'b0;

    unique case (state_now)
      FRAME_IDLE: begin
        count_d = '0;
        if (start) begin
          mark_guard = 1'b1;
          state_d = FRAME_GUARD;
          count_d = count_t'(1);
        end
      end
      FRAME_GUARD: begin
        if (advance) begin
          mark_guard = 1'b1;
          if (count_q == guard_last) begin
            state_d = FRAME_ACCUM;
            count_d = '0;
          end else begin
            count_d = count_q + count_t'(1);
          end
        end
      end
      FRAME_ACCUM: begin
        if (advance) begin
          mark_first = (count_q == '0);
          if (count_q == accum_last_q) begin
            mark_last = 1'b1;
            state_d   = FRAME_IDLE;
            count_d   = '0;
          end else begin
            count_d = count_q + count_t'(1);
          end
        end
      end
      default: begin
        state_d = FRAME_IDLE;
        count_d = '0;
      end
    endcase
  end

  // ACCUMULATION LENGTH
  // The limit is taken from the latched depth a clock late, which is safe
  // because every batch opens with at least 128 guard beats.
  assign accum_log2 = (beat_i.side.mode == MODE_8WAY) ?
      batch_cfg_q.depth_log2 - DEPTH_LOG2_W'(1) : batch_cfg_q.depth_log2;

  always_comb begin
    for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      accum_last_d[bit_index] = (bit_index < int'(accum_log2));
    end
  end

  // DUTY CYCLE
  // A period is active when DUTY idle periods have passed since the last active batch, or when
  // one is due. A stop, a restart and an abandoned active batch make one due, and a retry
  // during an idle guard turns that period active before its first accumulated beat.
  always_comb begin
    active_d = active_q;
    due_d = due_q || !cal_en_i || drain_i;
    idle_run_d = idle_run_q;

    if (state_q != FRAME_IDLE && state_now == FRAME_IDLE && active_q) begin
      due_d = 1'b1;
    end

    if (start) begin
      active_d = due_d || retry_i || (idle_run_q >= batch_cfg_i.duty);
      due_d = 1'b0;
    end else if (retry_i) begin
      if (state_now == FRAME_GUARD) begin
        active_d = 1'b1;
      end else if (!(state_now == FRAME_ACCUM && active_q)) begin
        due_d = 1'b1;
      end
    end

    if (mark_last) begin
      idle_run_d = active_d ? '0 : idle_run_q + duty_t'(1);
    end
  end

  // ESTIMATOR CLOCK ENABLE
  // The enable opens with the guard of an active period and stays open for a guard length after
  // the period ends, which covers the update and lets every unit see the next guard or abort.
  always_comb begin
    linger_d = (linger_q != '0) ? linger_q - linger_t'(1) : '0;
    if (active_d && state_d != FRAME_IDLE) begin
      linger_d = linger_t'(LINGER_CLOCKS);
    end
  end

  // OUTPUT BEAT
  always_comb begin
    beat_d = beat_i;
    if (!beat_i.side.valid) begin
      beat_d.data = '0;
      beat_d.side.clip = '0;
      beat_d.side.invalid = '0;
      beat_d.side.interf = '0;
    end
    beat_d.side.guard = mark_guard;
    beat_d.side.batch_first = mark_first && active_d;
    beat_d.side.batch_last = mark_last && active_d;
    beat_d.side.batch_stop = state_q == FRAME_ACCUM && state_now == FRAME_IDLE;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FRAME_IDLE;
      count_q <= '0;
      accum_last_q <= '0;
      batch_cfg_q <= '0;
      beat_q <= '0;
      guard_start_q <= 1'b0;
      active_q <= 1'b0;
      due_q <= 1'b1;
      idle_run_q <= '0;
      linger_q <= '0;
      est_en_q <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      accum_last_q <= accum_last_d;
      beat_q <= beat_d;
      guard_start_q <= start;
      active_q <= active_d;
      due_q <= due_d;
      idle_run_q <= idle_run_d;
      linger_q <= linger_d;
      est_en_q <= linger_d != '0;
      if (start) begin
        batch_cfg_q <= batch_cfg_i;
      end
    end
  end

  assign beat_o = beat_q;
  assign guard_start_o = guard_start_q;
  assign batch_cfg_o = batch_cfg_q;
  assign est_en_o = est_en_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  logic  prev_slot_guard_q;  // last slot beat on beat_o was a guard beat
  logic  batch_open_q;  // batch_first seen, batch_last not yet
  logic  depth_in_range;
  logic  any_marker;
  logic  live_q;  // a clock has passed since reset
  beat_t beat_in_q;
  logic  kept_beat;
  logic  kept_samples;

  assign depth_in_range = (batch_cfg_i.depth_log2 >= DEPTH_LOG2_W'(DEPTH_LOG2_MIN)) &&
      (batch_cfg_i.depth_log2 <= DEPTH_LOG2_W'(DEPTH_LOG2_MAX));
  assign any_marker = beat_o.side.guard || beat_o.side.batch_first || beat_o.side.batch_last;
  assign kept_beat = beat_o.side.valid == beat_in_q.side.valid &&
      beat_o.side.slot == beat_in_q.side.slot;
  assign kept_samples = beat_o.data == beat_in_q.data &&
      beat_o.side.invalid == beat_in_q.side.invalid && beat_o.side.mode == beat_in_q.side.mode;

  always_ff @(posedge clk_i) begin
    beat_in_q <= beat_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_slot_guard_q <= 1'b0;
      batch_open_q <= 1'b0;
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (beat_o.side.slot) begin
        prev_slot_guard_q <= beat_o.side.guard;
      end
      if (beat_o.side.guard || beat_o.side.batch_last) begin
        batch_open_q <= 1'b0;
      end else if (beat_o.side.batch_first) begin
        batch_open_q <= 1'b1;
      end
    end
  end

  `TIC_ASSERT(start_depth_in_range, clk_i, rst_ni, start |-> depth_in_range)
  `TIC_ASSERT(marker_on_valid_slot, clk_i, rst_ni,
              any_marker |-> (beat_o.side.valid && beat_o.side.slot))
  `TIC_ASSERT(guard_start_in_guard, clk_i, rst_ni, guard_start_o |-> beat_o.side.guard)
  `TIC_ASSERT(no_marker_in_guard, clk_i, rst_ni,
              beat_o.side.guard |-> !(beat_o.side.batch_first || beat_o.side.batch_last))
  `TIC_ASSERT(first_follows_guard, clk_i, rst_ni, beat_o.side.batch_first |-> prev_slot_guard_q)
  `TIC_ASSERT(first_not_last, clk_i, rst_ni, beat_o.side.batch_first |-> !beat_o.side.batch_last)
  `TIC_ASSERT(last_after_first, clk_i, rst_ni, beat_o.side.batch_last |-> batch_open_q)
  `TIC_ASSERT(guard_opens_batch, clk_i, rst_ni,
              (beat_o.side.guard && !prev_slot_guard_q) |-> guard_start_o)
  `TIC_ASSERT(guard_count, clk_i, rst_ni,
              (state_q == FRAME_GUARD) |-> (count_q < count_t'(GUARD_BEATS_16WAY)))
  `TIC_ASSERT(idle_run_in_range, clk_i, rst_ni, (mark_last && !active_d) |-> idle_run_q != '1)
  `TIC_ASSERT(active_batch_enabled, clk_i, rst_ni,
              (beat_o.side.batch_first || beat_o.side.batch_last) |-> est_en_o)
  `TIC_ASSERT(stop_outside_batch, clk_i, rst_ni,
              beat_o.side.batch_stop |-> !(beat_o.side.batch_first || beat_o.side.batch_last))
  `TIC_ASSERT(stop_seen_by_estimators, clk_i, rst_ni,
              (beat_o.side.batch_stop && batch_open_q) |-> est_en_o)
  `TIC_ASSERT(state_known, clk_i, rst_ni, state_q inside {FRAME_IDLE, FRAME_GUARD, FRAME_ACCUM})

  // SAMPLE PASS-THROUGH
  // The framer ends the gearbox path, so it must pass every beat and its samples unchanged.
  `TIC_ASSERT(keeps_beat, clk_i, rst_ni, live_q |-> kept_beat)
  `TIC_ASSERT(keeps_samples, clk_i, rst_ni, beat_o.side.valid |-> kept_samples)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
