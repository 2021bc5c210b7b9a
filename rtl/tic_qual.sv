// Batch qualification: sample flags, aborts and holds for the framer, and batch-end rejects.
`include "tic_assert.svh"

module tic_qual
  import tic_pkg::*;
  import tic_qual_pkg::*;
#(
    localparam int POWER_W = STAT_POWER_W,
    localparam int OFFSET_SUM_W = STAT_OFFSET_W,
    localparam int SKEW_SUM_W = STAT_SKEW_W,
    localparam int COUNT_W = $clog2(NUM_LANES + 1),
    localparam int DIFF_SQ_W = 2 * SAMPLE_W
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  beat_t                                            beat_i,           // gocorr output
    input  cal_state_e                                       cal_state_i,
    input  logic                                             calibrating_i,    // state not off
    /* verilator lint_off UNUSEDSIGNAL */  // only the depth is read
    input  batch_cfg_t                                       batch_cfg_i,      // framed settings
    /* verilator lint_on UNUSEDSIGNAL */
    input  qual_cfg_t                                        qual_cfg_i,
    input  logic                                             slip_i,
    input  logic                                             gain_valid_i,
    input  logic        [NUM_CHANNELS-1:0][     POWER_W-1:0] highpass_sum_i,
    input  logic                                             offset_valid_i,
    input  logic        [NUM_CHANNELS-1:0][OFFSET_SUM_W-1:0] offset_sum_i,
    input  logic                                             skew_valid_i,
    input  logic        [NUM_CHANNELS-1:0][  SKEW_SUM_W-1:0] skew_sum_i,
    output lane_mask_t                                       qual_o,
    output logic                                             abort_o,
    output logic                                             hold_o,
    output cause_mask_t                                      cause_o,
    output logic        [     COUNT_W-1:0]                   impulse_count_o,
    output beat_side_t                                       square_side_o,    // beat of diff_sq_o
    output logic        [   NUM_LANES-1:0][   DIFF_SQ_W-1:0] diff_sq_o,
    output logic                                             reject_valid_o,
    output part_mask_t                                       reject_o
);

  localparam int HALF_LANES = NUM_LANES / 2;
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int SAMPLE_SQ_W = 2 * SAMPLE_W - 1;
  localparam int HP_W = DIFF_SQ_W + SUBBLOCK_LOG2 + 1;
  localparam int BB_W = SAMPLE_SQ_W + SUBBLOCK_LOG2;
  localparam int FLAG_DELAY = 3;
  localparam int TAG_W = 3;
  localparam int TAG_IN_BATCH = 0;
  localparam int TAG_BATCH_LAST = 1;
  localparam int TAG_DIRTY = 2;
  localparam int SUBBLOCK_W = SUBBLOCK_LOG2;

  // causes other than the sub-block tests
  localparam cause_mask_t SAMPLE_CAUSES =
      ~(cause_mask_t'(1) << CAUSE_TONE) & ~(cause_mask_t'(1) << CAUSE_POWER);

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [QUAL_COUNT_W-1:0] count_t;
  typedef logic [SUBBLOCK_W-1:0] subblock_t;

  // CALIBRATION STATE
  // Core control gives its state from a flop, so the flops below are loaded as for a
  // calibrating core, and the state of the clock in which they are read replaces their values
  // while calibration is off (no hold, no abort, the QUAL_* values of the previous clock). The
  // outputs are the same, clock for clock, as those of flops loaded with the next state.
  logic calibrating;
  qual_cfg_t cfg_off_q;  // QUAL_* of the previous clock

  assign calibrating = cal_state_i != CAL_OFF;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_off_q <= '0;
    end else begin
      cfg_off_q <= qual_cfg_i;
    end
  end

  // INPUT STAGE
  // The slip of a clock arrives one clock ahead of its beat, and in 8-way mode the first clock
  // of a pair one clock earlier still, so a slip waits for the next slot.
  beat_side_t side_1_q;
  lanes_t data_1_q;
  logic slip_0_q;
  logic slip_1_q;
  logic slip_wait_q;
  logic slip_1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_1_q <= '0;
      slip_0_q <= 1'b0;
      slip_1_q <= 1'b0;
      slip_wait_q <= 1'b0;
    end else begin
      side_1_q <= beat_i.side;
      slip_0_q <= slip_i;
      slip_1_q <= slip_0_q;
      if (side_1_q.slot) begin
        slip_wait_q <= 1'b0;
      end else if (slip_1_q) begin
        slip_wait_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_1_q <= beat_i.data;
  end

  assign slip_1 = side_1_q.slot && (slip_1_q || slip_wait_q);

  // IMPULSE THRESHOLD
  // Latched at each guard start, and followed directly while no batch can run.
  logic guard_prev_1_q;
  logic guard_start_1;
  logic [SAMPLE_W-1:0] thresh_q;
  logic [SAMPLE_W-1:0] thresh;
  logic hold_q;
  logic hold;

  assign guard_start_1 = side_1_q.valid && side_1_q.guard && !guard_prev_1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_prev_1_q <= 1'b0;
      thresh_q <= '0;
    end else begin
      if (side_1_q.slot) begin
        guard_prev_1_q <= side_1_q.guard;
      end
      thresh_q <= (guard_start_1 || hold) ? qual_cfg_i.impulse_thresh : thresh;
    end
  end

  assign thresh = calibrating ? thresh_q : cfg_off_q.impulse_thresh;

  // HIGHPASS
  // In 8-way mode lane j + 8 follows lane j of its own beat, and lane j follows lane j + 8 of
  // the previous beat. A sample without a known predecessor gets a difference of 0.
  logic history_q;
  mode_e history_mode_q;
  lanes_t prev_data_q;
  lanes_t earlier;
  lane_mask_t known;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= 1'b0;
      history_mode_q <= MODE_16WAY;
    end else if (side_1_q.valid) begin
      history_q <= 1'b1;
      history_mode_q <= side_1_q.mode;
    end else if (side_1_q.slot) begin
      history_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (side_1_q.valid) begin
      prev_data_q <= data_1_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      earlier[lane] = prev_data_q[lane];
      known[lane]   = side_1_q.valid && history_q && history_mode_q == side_1_q.mode;
      if (side_1_q.mode == MODE_8WAY) begin
        if (lane < HALF_LANES) begin
          earlier[lane] = prev_data_q[lane+HALF_LANES];
        end else begin
          earlier[lane] = data_1_q[lane-HALF_LANES];
          known[lane]   = side_1_q.valid;
        end
      end
    end
  end

  beat_side_t side_2_q;
  lanes_t data_2_q;
  diff_t [NUM_LANES-1:0] diff_2_q;
  logic slip_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_2_q <= '0;
      slip_2_q <= 1'b0;
    end else begin
      side_2_q <= side_1_q;
      slip_2_q <= slip_1;
    end
  end

  always_ff @(posedge clk_i) begin
    data_2_q <= data_1_q;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      diff_2_q[lane] <= known[lane] ? DIFF_W'(data_1_q[lane]) - DIFF_W'(earlier[lane]) : '0;
    end
  end

  // SQUARES AND IMPULSES
  beat_side_t side_3_q;
  logic slip_3_q;
  lane_mask_t impulse_3_q;
  logic [COUNT_W-1:0] clip_pop_3_q;
  logic [NUM_LANES-1:0][DIFF_SQ_W-1:0] hp_sq_3_q;
  logic [NUM_LANES-1:0][SAMPLE_SQ_W-1:0] bb_sq_3_q;
  logic signed [DIFF_W:0] thresh_twice;
  logic [COUNT_W-1:0] clip_pop;

  assign thresh_twice = {1'b0, thresh, 1'b0};

  always_comb begin
    clip_pop = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      clip_pop = clip_pop + COUNT_W'(side_2_q.clip[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_3_q <= '0;
      slip_3_q <= 1'b0;
      impulse_3_q <= '0;
      clip_pop_3_q <= '0;
    end else begin
      side_3_q <= side_2_q;
      slip_3_q <= slip_2_q;
      clip_pop_3_q <= clip_pop;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        impulse_3_q[lane] <= side_2_q.valid && (thresh != '0) &&
            ((DIFF_W + 1)'(diff_2_q[lane]) > thresh_twice ||
             (DIFF_W + 1)'(diff_2_q[lane]) < -thresh_twice);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      hp_sq_3_q[lane] <= DIFF_SQ_W'((2 * DIFF_W)'(diff_2_q[lane]) * (2 * DIFF_W)'(diff_2_q[lane]));
      bb_sq_3_q[lane] <= SAMPLE_SQ_W'(
          (2 * SAMPLE_W)'(data_2_q[lane]) * (2 * SAMPLE_W)'(data_2_q[lane]));
    end
  end

  // SAMPLE FLAGS
  tic_qual_flags #(
      .DELAY(FLAG_DELAY)
  ) u_flags (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .side_i   (side_3_q),
      .impulse_i(impulse_3_q),
      .qual_o   (qual_o)
  );

  // BATCH WINDOW
  logic accum_3;

  tic_batch_window u_window (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .side_i (side_3_q),
      .accum_o(accum_3),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // SUB-BLOCKS
  // A sub-block restarts at each guard start and batch start, so the guard is one sub-block
  // and a batch is a whole number of them. A bubble drops the partial sub-block.
  logic guard_prev_3_q;
  logic sub_start_3;
  logic sub_last_3;
  logic bubble_3;
  subblock_t sub_count_q;
  subblock_t sub_base;
  subblock_t sub_final;
  logic [NUM_LANES-1:0][HP_W-1:0] hp_acc_q;
  logic [NUM_LANES-1:0][BB_W-1:0] bb_acc_q;
  logic [NUM_LANES-1:0][HP_W-1:0] hp_sum;
  logic [NUM_LANES-1:0][BB_W-1:0] bb_sum;
  logic [NUM_LANES-1:0][HP_W-1:0] hp_snap_q;
  logic [NUM_LANES-1:0][BB_W-1:0] bb_snap_q;

  assign bubble_3 = side_3_q.slot && !side_3_q.valid;
  assign sub_start_3 = side_3_q.valid &&
      ((side_3_q.guard && !guard_prev_3_q) || side_3_q.batch_first);
  assign sub_base = sub_start_3 ? '0 : sub_count_q;
  assign sub_final = (side_3_q.mode == MODE_8WAY) ?
      subblock_t'(SUBBLOCK_SAMPLES / 2 - 1) : subblock_t'(SUBBLOCK_SAMPLES - 1);
  assign sub_last_3 = side_3_q.valid && sub_base == sub_final;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      hp_sum[lane] = (sub_start_3 ? '0 : hp_acc_q[lane]) + HP_W'(hp_sq_3_q[lane]);
      bb_sum[lane] = (sub_start_3 ? '0 : bb_acc_q[lane]) + BB_W'(bb_sq_3_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_prev_3_q <= 1'b0;
      sub_count_q <= '0;
      hp_acc_q <= '0;
      bb_acc_q <= '0;
    end else begin
      if (side_3_q.slot) begin
        guard_prev_3_q <= side_3_q.guard;
      end
      if (bubble_3) begin
        sub_count_q <= '0;
        hp_acc_q <= '0;
        bb_acc_q <= '0;
      end else if (side_3_q.valid) begin
        sub_count_q <= sub_last_3 ? '0 : sub_base + subblock_t'(1);
        hp_acc_q <= sub_last_3 ? '0 : hp_sum;
        bb_acc_q <= sub_last_3 ? '0 : bb_sum;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sub_last_3) begin
      hp_snap_q <= hp_sum;
      bb_snap_q <= bb_sum;
    end
  end

  // EVENT STAGE
  /* verilator lint_off UNUSEDSIGNAL */  // only the markers, mode and flags are read
  beat_side_t side_4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic accum_4_q;
  logic slip_4_q;
  logic sub_start_4_q;
  logic sub_last_4_q;
  logic [COUNT_W-1:0] clip_pop_4_q;
  logic [COUNT_W-1:0] impulse_pop_4_q;
  logic [COUNT_W-1:0] impulse_pop;

  always_comb begin
    impulse_pop = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      impulse_pop = impulse_pop + COUNT_W'(impulse_3_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_4_q <= '0;
      accum_4_q <= 1'b0;
      slip_4_q <= 1'b0;
      sub_start_4_q <= 1'b0;
      sub_last_4_q <= 1'b0;
      clip_pop_4_q <= '0;
      impulse_pop_4_q <= '0;
    end else begin
      side_4_q <= side_3_q;
      accum_4_q <= accum_3;
      slip_4_q <= slip_3_q;
      sub_start_4_q <= sub_start_3 || bubble_3;
      sub_last_4_q <= sub_last_3;
      clip_pop_4_q <= clip_pop_3_q;
      impulse_pop_4_q <= impulse_pop;
    end
  end

  // SETTINGS OF THE BATCH
  // Taken while the guard's first beat is in stage 3, so that the count limits of that beat in
  // stage 4 are already the guard's own, like those of the rest of its sub-block.
  qual_cfg_t cfg_q;
  qual_cfg_t cfg;
  logic guard_start_3;

  assign guard_start_3 = side_3_q.valid && side_3_q.guard && !guard_prev_3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= (guard_start_3 || hold) ? qual_cfg_i : cfg;
    end
  end

  assign cfg = calibrating ? cfg_q : cfg_off_q;

  // SUB-BLOCK TESTS
  logic [TAG_W-1:0] power_tag;
  logic [TAG_W-1:0] verdict_tag;
  logic verdict_valid;
  logic verdict_tone;
  logic verdict_power;
  logic block_dirty_q;  // event in the sub-block in progress
  logic block_dirty_d;
  logic next_dirty_q;  // event since the last sub-block ended
  mode_e snap_mode_q;
  logic snap_valid_q;
  logic [TAG_W-2:0] snap_tag_q;
  logic [TONE_FRACTION_W-1:0] snap_tone_fraction_q;
  logic [TONE_SHIFT_W-1:0] snap_tone_shift_q;
  logic [POWER_FLOOR_W-1:0] snap_power_floor_q;

  // The test settings go with the snapshot, because the next guard can start before the test
  // of the sub-block that ended the period.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q <= 1'b0;
      snap_mode_q <= MODE_16WAY;
      snap_tag_q <= '0;
      snap_tone_fraction_q <= '0;
      snap_tone_shift_q <= '0;
      snap_power_floor_q <= '0;
    end else begin
      snap_valid_q <= sub_last_3;
      if (sub_last_3) begin
        snap_mode_q <= side_3_q.mode;
        snap_tag_q[TAG_IN_BATCH] <= accum_3;
        snap_tag_q[TAG_BATCH_LAST] <= accum_3 && side_3_q.batch_last;
        snap_tone_fraction_q <= cfg.tone_fraction;
        snap_tone_shift_q <= cfg.tone_shift;
        snap_power_floor_q <= cfg.power_floor;
      end
    end
  end

  // The sample events of the sub-block's last beat are known with the snapshot, so its dirty
  // flag joins the tag there.
  assign power_tag = {block_dirty_d, snap_tag_q};

  tic_qual_power u_power (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (snap_valid_q),
      .mode_i         (snap_mode_q),
      .tag_i          (power_tag),
      .highpass_i     (hp_snap_q),
      .broadband_i    (bb_snap_q),
      .tone_fraction_i(snap_tone_fraction_q),
      .tone_shift_i   (snap_tone_shift_q),
      .power_floor_i  (snap_power_floor_q),
      .valid_o        (verdict_valid),
      .tag_o          (verdict_tag),
      .tone_o         (verdict_tone),
      .power_o        (verdict_power)
  );

  // COUNTS
  // Batch counts run over accumulated beats and abort when they reach their limit. Sub-block
  // counts only keep a hold from ending.
  count_t batch_clip_q;
  count_t batch_impulse_q;
  count_t sub_clip_q;
  count_t sub_impulse_q;
  count_t batch_clip_d;
  count_t batch_impulse_d;
  count_t sub_clip_d;
  count_t sub_impulse_d;
  logic   batch_clip_hit;
  logic   batch_impulse_hit;
  logic   sub_clip_hit;
  logic   sub_impulse_hit;

  function automatic count_t count_add(count_t base, logic [COUNT_W-1:0] step);
    logic [QUAL_COUNT_W:0] sum;
    sum = (QUAL_COUNT_W + 1)'(base) + (QUAL_COUNT_W + 1)'(step);
    return sum[QUAL_COUNT_W] ? '1 : sum[QUAL_COUNT_W-1:0];
  endfunction

  function automatic logic count_hit(count_t base, count_t next, count_t limit);
    return (limit != '0) && (base < limit) && (next >= limit);
  endfunction

  always_comb begin
    batch_clip_d = batch_clip_q;
    batch_impulse_d = batch_impulse_q;
    batch_clip_hit = 1'b0;
    batch_impulse_hit = 1'b0;
    if (accum_4_q) begin
      batch_clip_d = count_add(side_4_q.batch_first ? '0 : batch_clip_q, clip_pop_4_q);
      batch_impulse_d = count_add(side_4_q.batch_first ? '0 : batch_impulse_q, impulse_pop_4_q);
      batch_clip_hit =
          count_hit(side_4_q.batch_first ? '0 : batch_clip_q, batch_clip_d, cfg.clip_limit);
      batch_impulse_hit = count_hit(side_4_q.batch_first ? '0 : batch_impulse_q, batch_impulse_d,
                                    cfg.impulse_limit);
    end

    sub_clip_d = count_add(sub_start_4_q ? '0 : sub_clip_q, clip_pop_4_q);
    sub_impulse_d = count_add(sub_start_4_q ? '0 : sub_impulse_q, impulse_pop_4_q);
    sub_clip_hit = count_hit(sub_start_4_q ? '0 : sub_clip_q, sub_clip_d, cfg.clip_limit);
    sub_impulse_hit =
        count_hit(sub_start_4_q ? '0 : sub_impulse_q, sub_impulse_d, cfg.impulse_limit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_clip_q <= '0;
      batch_impulse_q <= '0;
      sub_clip_q <= '0;
      sub_impulse_q <= '0;
    end else begin
      batch_clip_q <= batch_clip_d;
      batch_impulse_q <= batch_impulse_d;
      sub_clip_q <= sub_last_4_q ? '0 : sub_clip_d;
      sub_impulse_q <= sub_last_4_q ? '0 : sub_impulse_d;
    end
  end

  // EVENTS
  cause_mask_t events;
  logic sample_dirty;

  always_comb begin
    events = '0;
    events[CAUSE_CLIP] = batch_clip_hit;
    events[CAUSE_IMPULSE] = batch_impulse_hit;
    events[CAUSE_INTERF] = side_4_q.valid && (side_4_q.interf != '0);
    events[CAUSE_INVALID] = side_4_q.valid && (side_4_q.invalid != '0);
    events[CAUSE_SLIP] = accum_4_q && slip_4_q;
    events[CAUSE_TONE] = verdict_valid && verdict_tone;
    events[CAUSE_POWER] = verdict_valid && verdict_power;
  end

  assign sample_dirty = ((events & SAMPLE_CAUSES) != '0) || sub_clip_hit || sub_impulse_hit;

  // HOLD AND ABORT
  // A hold ends with the verdict of a clean sub-block, and only while the sub-block that
  // follows it has no event yet.
  logic any_event;
  logic abort_d;
  logic hold_d;
  logic release_hold;
  cause_mask_t cause_d;

  assign release_hold = verdict_valid && !verdict_tag[TAG_DIRTY] && !verdict_tone &&
      !verdict_power && !next_dirty_q && !sample_dirty;
  assign any_event = events != '0;
  assign abort_d = !hold && any_event;

  always_comb begin
    cause_d = abort_d ? events : '0;

    hold_d  = hold;
    if (any_event) begin
      hold_d = 1'b1;
    end else if (release_hold) begin
      hold_d = 1'b0;
    end
  end

  // A restart drops the partial sub-block with its events, but the hold release still sees
  // every event since the last sub-block ended.
  assign block_dirty_d = (!sub_start_4_q && block_dirty_q) || sample_dirty;

  logic abort_q;
  cause_mask_t cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_dirty_q <= 1'b0;
      next_dirty_q <= 1'b0;
      hold_q <= 1'b0;
      abort_q <= 1'b0;
      cause_q <= '0;
    end else begin
      block_dirty_q <= sub_last_4_q ? 1'b0 : block_dirty_d;
      next_dirty_q <= sub_last_4_q ? 1'b0 : next_dirty_q || sample_dirty;
      hold_q <= hold_d;
      abort_q <= abort_d;
      cause_q <= cause_d;
    end
  end

  assign hold = calibrating && hold_q;

  // BATCH VERDICT
  // A batch that reaches its last beat although an abort cause hit it (because the framer had
  // already closed it) is rejected as a whole.
  logic batch_bad_q;
  logic batch_bad_d;
  logic collect_start;
  mode_e batch_mode_q;
  logic [DEPTH_LOG2_W-1:0] batch_depth_q;

  assign collect_start = accum_4_q && side_4_q.batch_last;

  always_comb begin
    batch_bad_d = batch_bad_q;
    if (accum_4_q && side_4_q.batch_first) begin
      batch_bad_d = 1'b0;
    end
    if (accum_4_q && (events & SAMPLE_CAUSES) != '0) begin
      batch_bad_d = 1'b1;
    end
    if (verdict_valid && verdict_tag[TAG_IN_BATCH] && (verdict_tone || verdict_power)) begin
      batch_bad_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_bad_q   <= 1'b0;
      batch_mode_q  <= MODE_16WAY;
      batch_depth_q <= '0;
    end else begin
      batch_bad_q <= batch_bad_d;
      if (accum_4_q && side_4_q.batch_first) begin
        batch_mode_q  <= side_4_q.mode;
        batch_depth_q <= batch_cfg_i.depth_log2;
      end
    end
  end

  // TRACK LIMIT
  // The offset track limit stays in force through a hold entered from track. A batch rejected by
  // it sends the state to hold, and the batches after it must still be judged by it.
  logic track_before_hold_q;  // last state before the present hold was track
  logic track_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_before_hold_q <= 1'b0;
    end else if (cal_state_i != CAL_HOLD) begin
      track_before_hold_q <= cal_state_i == CAL_TRACK;
    end
  end

  assign track_limit = cal_state_i == CAL_TRACK || (cal_state_i == CAL_HOLD && track_before_hold_q);

  // BATCH-END REJECTS
  logic verdict_ends_batch;

  assign verdict_ends_batch = verdict_valid && verdict_tag[TAG_BATCH_LAST];

  tic_qual_reject #(
      .POWER_W     (POWER_W),
      .OFFSET_SUM_W(OFFSET_SUM_W),
      .SKEW_SUM_W  (SKEW_SUM_W)
  ) u_reject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .collect_i     (collect_start),
      .sub_end_i     (sub_last_4_q),
      .verdict_i     (verdict_ends_batch),
      .bad_i         (batch_bad_q),
      .mode_i        (batch_mode_q),
      .depth_i       (batch_depth_q),
      .cfg_i         (cfg),
      .track_i       (track_limit),
      .gain_valid_i  (gain_valid_i),
      .highpass_sum_i(highpass_sum_i),
      .offset_valid_i(offset_valid_i),
      .offset_sum_i  (offset_sum_i),
      .skew_valid_i  (skew_valid_i),
      .skew_sum_i    (skew_sum_i),
      .reject_valid_o(reject_valid_o),
      .reject_o      (reject_o)
  );

  // OUTPUTS
  assign abort_o = calibrating_i && abort_q;
  assign hold_o = calibrating_i && hold_q;
  assign cause_o = calibrating_i ? cause_q : '0;
  assign impulse_count_o = impulse_pop_4_q;

  // The highpass squares also feed tic_gain_est, which takes them behind the estimator clock
  // gate, so they and their beat leave straight from flops of this ungated clock. The beat's
  // valid has a flop of its own, because the stage-3 valid fans out across this unit. Its input
  // is masked with the slot, which every valid beat has, so that synthesis keeps the two flops
  // apart.
  logic square_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= side_2_q.valid && side_2_q.slot;
    end
  end

  always_comb begin
    square_side_o = side_3_q;
    square_side_o.valid = square_valid_q;
  end
  assign diff_sq_o = hp_sq_3_q;

  // ASSERTIONS
  `TIC_ASSERT(abort_raises_hold, clk_i, rst_ni, abort_o |-> hold_o)
  `TIC_ASSERT(abort_only_at_onset, clk_i, rst_ni, abort_o |-> !$past(hold_o))
  `TIC_ASSERT(abort_has_cause, clk_i, rst_ni, abort_o == (cause_o != '0))
  `TIC_ASSERT(hold_ends_at_verdict, clk_i, rst_ni, $fell(hold_o) |-> $past(verdict_valid)
                                                   || !calibrating)
  `TIC_ASSERT(no_hold_when_off, clk_i, rst_ni, !calibrating |-> !hold_o && !abort_o)
  `TIC_ASSERT(gate_matches_state, clk_i, rst_ni, calibrating_i == calibrating)
  `TIC_ASSERT(square_beat_is_stage_3, clk_i, rst_ni, square_side_o == side_3_q)
  `TIC_ASSERT(batch_ends_sub_block, clk_i, rst_ni, collect_start |-> sub_last_4_q)
  `TIC_ASSERT(one_sub_block_at_a_time, clk_i, rst_ni, snap_valid_q |-> !verdict_valid)

  // Outside a hold and with calibration on, every beat of a sub-block meets the same count
  // limits, the guard's first beat included.
`ifndef SYNTHESIS
  count_t sub_clip_limit_q;  // limits of the sub-block in stage 4
  count_t sub_impulse_limit_q;
  logic   sub_followed_q;  // a hold or calibration off since it started
  logic   sub_checked;  // a later beat of such a sub-block in stage 4
  logic   sub_limits_same;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_clip_limit_q <= '0;
      sub_impulse_limit_q <= '0;
      sub_followed_q <= 1'b1;
    end else if (sub_start_4_q || sub_last_4_q) begin
      sub_clip_limit_q <= cfg.clip_limit;
      sub_impulse_limit_q <= cfg.impulse_limit;
      sub_followed_q <= hold || !calibrating;
    end else begin
      sub_followed_q <= sub_followed_q || hold || !calibrating;
    end
  end

  assign sub_checked = side_4_q.valid && !sub_start_4_q && !sub_followed_q && !hold && calibrating;
  assign sub_limits_same = cfg.clip_limit == sub_clip_limit_q &&
      cfg.impulse_limit == sub_impulse_limit_q;

  `TIC_ASSERT(sub_block_limits_fixed, clk_i, rst_ni, sub_checked |-> sub_limits_same)
`endif

endmodule
