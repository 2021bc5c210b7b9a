// Coefficient store, lane banks A and B, bank builds and swaps.
`include "tic_assert.svh"

module tic_coef
  import tic_pkg::*;
#(
    // clocks a bank stays untouched after it goes out of use, raised only by testbenches
    parameter  int READ_ONLY_CLOCKS = GOCORR_LATENCY + SKEWCORR_LATENCY,
    localparam int COUNT_W          = CLAMP_COUNT_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  applied_t                     applied_i,
    input  store_t                       ovr_i,
    input  logic                         regs_iso_i,    // register file in reset
    input  logic                         load_i,
    input  logic                         rollback_i,
    input  logic                         snapshot_i,
    input  logic                         accept_i,
    input  logic                         cand_valid_i,
    input  logic        [LANE_IDX_W-1:0] cand_chan_i,
    input  chan_param_t                  cand_i,
    input  logic        [NUM_PARAMS-1:0] cand_en_i,     // gain, offset, skew
    input  logic                         build_i,
    output logic                         build_busy_o,
    output logic                         swap_o,
    output logic                         bank_sel_o,
    output logic        [   EPOCH_W-1:0] epoch_o,
    output bank_t                        bank_a_o,
    output bank_t                        bank_b_o,
    output store_t                       store_o,
    output logic        [   COUNT_W-1:0] clamp_count_o
);

  localparam int PARAM_GAIN = 0;
  localparam int PARAM_OFFSET = 1;
  localparam int PARAM_SKEW = 2;
  localparam int WIDE_W = OFFSET_W + 2;  // widest field plus a sum bit and margin
  localparam int NUM_VALUES = NUM_CHANNELS * NUM_PARAMS;
  localparam int SINCE_SWAP_W = $clog2(READ_ONLY_CLOCKS + 1);
  localparam int BUILD_CLOCKS_MAX = 64;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef wide_t [NUM_PARAMS-1:0] wide_params_t;
  typedef logic [NUM_PARAMS-1:0] param_mask_t;

  typedef enum logic [1:0] {
    COEF_IDLE     = 2'd0,
    COEF_LOADED   = 2'd1,  // store loaded, waiting for its build
    COEF_BUILDING = 2'd2
  } coef_state_e;

  function automatic wide_params_t widen(chan_param_t value);
    wide_params_t wide;
    wide[PARAM_GAIN]   = WIDE_W'(value.gain);
    wide[PARAM_OFFSET] = WIDE_W'(value.offset);
    wide[PARAM_SKEW]   = WIDE_W'(value.skew);
    return wide;
  endfunction

  function automatic chan_param_t narrow(wide_params_t wide);
    chan_param_t value;
    value.gain   = gain_t'(wide[PARAM_GAIN]);
    value.offset = offset_t'(wide[PARAM_OFFSET]);
    value.skew   = skew_t'(wide[PARAM_SKEW]);
    return value;
  endfunction

  // APPLIED LIMITS
  wide_params_t bound_lo;
  wide_params_t bound_hi;
  wide_params_t slew;
  param_mask_t  override;
  param_mask_t  restore;  // stages a rollback returns to last-good

  always_comb begin
    bound_lo[PARAM_GAIN] = WIDE_W'(applied_i.bounds.gain_min);
    bound_hi[PARAM_GAIN] = WIDE_W'(applied_i.bounds.gain_max);
    bound_lo[PARAM_OFFSET] = WIDE_W'(applied_i.bounds.offset_min);
    bound_hi[PARAM_OFFSET] = WIDE_W'(applied_i.bounds.offset_max);
    bound_lo[PARAM_SKEW] = WIDE_W'(applied_i.bounds.skew_min);
    bound_hi[PARAM_SKEW] = WIDE_W'(applied_i.bounds.skew_max);
    slew[PARAM_GAIN] = WIDE_W'(applied_i.slew.gain);
    slew[PARAM_OFFSET] = WIDE_W'(applied_i.slew.offset);
    slew[PARAM_SKEW] = WIDE_W'(applied_i.slew.skew);
    override[PARAM_GAIN] = applied_i.stages.gain == STAGE_OVERRIDE;
    override[PARAM_OFFSET] = applied_i.stages.offset == STAGE_OVERRIDE;
    override[PARAM_SKEW] = applied_i.stages.skew == STAGE_OVERRIDE;
    restore[PARAM_GAIN] = applied_i.stages.gain == STAGE_AUTO;
    restore[PARAM_OFFSET] = applied_i.stages.offset == STAGE_AUTO;
    restore[PARAM_SKEW] = applied_i.stages.skew == STAGE_AUTO;
  end

  // CANDIDATE INPUT
  logic cand_valid_q;
  logic [LANE_IDX_W-1:0] cand_chan_q;
  chan_param_t cand_q;
  param_mask_t cand_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_chan_q <= '0;
      cand_q <= '0;
      cand_en_q <= '0;
    end else begin
      cand_valid_q <= cand_valid_i;
      cand_chan_q <= cand_chan_i;
      cand_q <= cand_i;
      cand_en_q <= cand_en_i;
    end
  end

  // CANDIDATE LIMIT
  // The step is limited to the slew and the result then clamped to the bounds.
  // Every comparison is made against the present value or the candidate directly,
  // so the read, limit and write of one channel fit in a single clock and a
  // candidate may follow another for the same channel on the next clock.
  store_t store_q;
  wide_params_t cand_wide;
  wide_params_t present;
  wide_params_t cand_value;
  param_mask_t cand_limited;

  always_comb begin
    cand_wide = widen(cand_q);
    present   = widen(store_q[cand_chan_q]);
    for (int param = 0; param < NUM_PARAMS; param++) begin
      logic  below;
      logic  above;
      logic  under;
      logic  over;
      wide_t stepped;

      below = cand_wide[param] + slew[param] < present[param];
      above = cand_wide[param] - slew[param] > present[param];
      if (below) begin
        stepped = present[param] - slew[param];
        under = present[param] < bound_lo[param] + slew[param];
        over = present[param] > bound_hi[param] + slew[param];
      end else if (above) begin
        stepped = present[param] + slew[param];
        under = present[param] < bound_lo[param] - slew[param];
        over = present[param] > bound_hi[param] - slew[param];
      end else begin
        stepped = cand_wide[param];
        under = cand_wide[param] < bound_lo[param];
        over = cand_wide[param] > bound_hi[param];
      end

      if (under) cand_value[param] = bound_lo[param];
      else if (over) cand_value[param] = bound_hi[param];
      else cand_value[param] = stepped;
      cand_limited[param] = below || above || under || over;
    end
  end

  // BOUND CHANGE
  // A commit that changes the mode applies its bounds at the commit point but loads the store
  // only at the mode switch, so every change of the bounds re-clamps the store by itself.
  bounds_t bounds_q;
  logic bounds_moved;
  logic reclamp;

  assign bounds_moved = applied_i.bounds != bounds_q;
  assign reclamp = load_i || rollback_i || bounds_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bounds_q <= '0;
    end else begin
      bounds_q <= applied_i.bounds;
    end
  end

  // OVERRIDES IN A REGISTER-FILE RESET
  // A load while the register file is isolated takes the copy of the last clock before, because
  // ovr_i then carries the reset values. ovr_i shows a register one clock after the clock that
  // the isolation flag refers to, so the flag is delayed by a flop to cover those values
  // exactly. The select keeps the clock of an OVR write unchanged.
  logic   regs_iso_q;
  store_t ovr_held_q;
  store_t ovr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_iso_q <= 1'b0;
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        ovr_held_q[chan] <= neutral_chan_param();
      end
    end else begin
      regs_iso_q <= regs_iso_i;
      if (!regs_iso_q) begin
        ovr_held_q <= ovr_i;
      end
    end
  end

  assign ovr = regs_iso_q ? ovr_held_q : ovr_i;

  // STORE UPDATE
  // A load or a rollback re-clamps every value. The load takes the override stages
  // from the overrides and the rollback takes the automatic stages from last-good, so both in
  // one clock act as a rollback followed by a load. A candidate registered in the same
  // clock as a load still lands on its non-override values, which it has already
  // clamped.
  store_t store_d;
  store_t good_q;
  logic [NUM_VALUES-1:0] changed;
  logic [NUM_VALUES-1:0] outside;  // written outside the bounds, never expected

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      wide_params_t current;
      wide_params_t loaded;
      wide_params_t good;
      wide_params_t next;
      logic hit;

      current = widen(store_q[chan]);
      loaded = widen(ovr[chan]);
      good = widen(good_q[chan]);
      hit = cand_valid_q && cand_chan_q == LANE_IDX_W'(chan);
      for (int param = 0; param < NUM_PARAMS; param++) begin
        logic  take_cand;
        logic  take_host;
        logic  take_good;
        wide_t source;

        take_cand = hit && cand_en_q[param];
        take_host = load_i && override[param];
        take_good = rollback_i && restore[param];
        if (take_host) source = loaded[param];
        else if (take_good) source = good[param];
        else source = current[param];
        next[param] = take_cand ? cand_value[param] : current[param];
        changed[NUM_PARAMS*chan+param] = take_cand && cand_limited[param];
        if (reclamp && (take_host || take_good || !take_cand)) begin
          next[param] = source;
          changed[NUM_PARAMS*chan+param] = 1'b0;
          if (source < bound_lo[param]) begin
            next[param] = bound_lo[param];
            changed[NUM_PARAMS*chan+param] = 1'b1;
          end else if (source > bound_hi[param]) begin
            next[param] = bound_hi[param];
            changed[NUM_PARAMS*chan+param] = 1'b1;
          end
        end
        outside[NUM_PARAMS*chan+param] = (next[param] < bound_lo[param] ||
            next[param] > bound_hi[param]) && (take_cand || reclamp);
      end
      store_d[chan] = narrow(next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        store_q[chan] <= neutral_chan_param();
      end
    end else begin
      store_q <= store_d;
    end
  end

  // LAST-GOOD STORE
  // The batch copy holds the store that corrects the batch in flight. It becomes
  // last-good once that batch's update swaps without a rejected part.
  store_t batch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        batch_q[chan] <= neutral_chan_param();
        good_q[chan]  <= neutral_chan_param();
      end
    end else begin
      if (snapshot_i) begin
        batch_q <= store_q;
      end
      if (accept_i) begin
        good_q <= batch_q;
      end
    end
  end

  // CLAMP COUNT
  // Counted from registered flags, so the count follows the store change by a clock.
  logic [NUM_VALUES-1:0] changed_q;
  logic [COUNT_W-1:0] clamp_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q <= '0;
      clamp_count_q <= '0;
    end else begin
      changed_q <= changed;
      clamp_count_q <= COUNT_W'($countones(changed_q));
    end
  end

  // BUILD CONTROL
  // A load, rollback or build during a build restarts it, so the swap always reflects the
  // latest store. The swap waits until the shadow bank has been out of use for
  // READ_ONLY_CLOCKS, and the builder keeps its result until then.
  coef_state_e state_q;
  coef_state_e state_d;
  logic build_start;
  logic build_done;
  logic window_open;
  logic swap_go;
  logic [SINCE_SWAP_W-1:0] since_swap_q;
  bank_t built_bank;
  logic store_write;

  assign store_write = load_i || rollback_i;
  assign build_start = build_i || (store_write && state_q == COEF_BUILDING);
  assign window_open = since_swap_q >= SINCE_SWAP_W'(READ_ONLY_CLOCKS - 1);
  assign swap_go = state_q == COEF_BUILDING && build_done && window_open && !store_write &&
      !build_i;

  always_comb begin
    state_d = state_q;
    if (build_start) begin
      state_d = COEF_BUILDING;
    end else if (swap_go) begin
      state_d = COEF_IDLE;
    end else if (store_write) begin
      state_d = COEF_LOADED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= COEF_IDLE;
      since_swap_q <= SINCE_SWAP_W'(READ_ONLY_CLOCKS);
    end else begin
      state_q <= state_d;
      if (swap_go) begin
        since_swap_q <= '0;
      end else if (since_swap_q != SINCE_SWAP_W'(READ_ONLY_CLOCKS)) begin
        since_swap_q <= since_swap_q + 1'b1;
      end
    end
  end

  tic_coef_builder u_builder (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (build_start),
      .store_i (store_q),
      .mode_i  (applied_i.mode),
      .stages_i(applied_i.stages),
      .bounds_i(applied_i.bounds),
      .done_o  (build_done),
      .bank_o  (built_bank)
  );

  // BANKS
  bank_t bank_a_q;
  bank_t bank_b_q;
  logic bank_sel_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic swap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bank_a_q[lane] <= neutral_lane_coef();
        bank_b_q[lane] <= neutral_lane_coef();
      end
      bank_sel_q <= 1'b0;
      epoch_q <= '0;
      swap_q <= 1'b0;
    end else begin
      swap_q <= swap_go;
      if (swap_go) begin
        if (bank_sel_q) bank_a_q <= built_bank;
        else bank_b_q <= built_bank;
        bank_sel_q <= !bank_sel_q;
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign build_busy_o = state_q != COEF_IDLE;
  assign swap_o = swap_q;
  assign bank_sel_o = bank_sel_q;
  assign epoch_o = epoch_q;
  assign bank_a_o = bank_a_q;
  assign bank_b_o = bank_b_q;
  assign store_o = store_q;
  assign clamp_count_o = clamp_count_q;

  // CHECKS
`ifndef SYNTHESIS
  localparam int BUILD_CLOCKS_W = $clog2(BUILD_CLOCKS_MAX + 1);

  logic [BUILD_CLOCKS_W-1:0] build_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_clocks_q <= '0;
    end else if (build_start) begin
      build_clocks_q <= BUILD_CLOCKS_W'(1);
    end else if (state_q == COEF_BUILDING && build_clocks_q != BUILD_CLOCKS_W'(BUILD_CLOCKS_MAX))
    begin
      build_clocks_q <= build_clocks_q + 1'b1;
    end
  end

  bank_t [1:0] banks;
  bank_t active_bank;
  logic bounds_neutral;
  logic slew_positive;

  assign banks = {bank_b_q, bank_a_q};
  assign active_bank = bank_sel_q ? bank_b_q : bank_a_q;

  assign bounds_neutral = applied_i.bounds.gain_min <= GAIN_ONE &&
      applied_i.bounds.gain_max >= GAIN_ONE && applied_i.bounds.offset_min <= OFFSET_ZERO &&
      applied_i.bounds.offset_max >= OFFSET_ZERO && applied_i.bounds.skew_min <= SKEW_ZERO &&
      applied_i.bounds.skew_max >= SKEW_ZERO;
  assign slew_positive = applied_i.slew.gain >= 0 && applied_i.slew.offset >= 0 &&
      applied_i.slew.skew >= 0;

  logic store_inside;

  always_comb begin
    store_inside = 1'b1;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      store_inside &= store_q[chan].gain >= applied_i.bounds.gain_min &&
          store_q[chan].gain <= applied_i.bounds.gain_max &&
          store_q[chan].offset >= applied_i.bounds.offset_min &&
          store_q[chan].offset <= applied_i.bounds.offset_max &&
          store_q[chan].skew >= applied_i.bounds.skew_min &&
          store_q[chan].skew <= applied_i.bounds.skew_max;
    end
  end
`endif

  `TIC_ASSERT_INIT(count_holds_every_value, NUM_VALUES < (1 << COUNT_W))
  `TIC_ASSERT_INIT(
      read_only_within_bound,
      READ_ONLY_CLOCKS >= GOCORR_LATENCY + SKEWCORR_LATENCY && READ_ONLY_CLOCKS <= BUILD_CLOCKS_MAX)
  `TIC_ASSERT(build_within_bound, clk_i, rst_ni,
              state_q == COEF_BUILDING |-> build_clocks_q < BUILD_CLOCKS_W'(BUILD_CLOCKS_MAX))
  `TIC_ASSERT(shadow_bank_read_only, clk_i, rst_ni, swap_q |=> $stable(banks)
                                                    [* READ_ONLY_CLOCKS - 1])
  `TIC_ASSERT(select_holds_otherwise, clk_i, rst_ni, !swap_q |-> $stable(bank_sel_q))
  `TIC_ASSERT(active_bank_stable, clk_i, rst_ni, !swap_q |-> $stable(active_bank))
  `TIC_ASSERT(epoch_steps_on_swap, clk_i, rst_ni, swap_q |-> epoch_q == $past(epoch_q) + 1'b1)
  `TIC_ASSERT(epoch_holds_otherwise, clk_i, rst_ni, !swap_q |-> $stable(epoch_q))
  `TIC_ASSERT(swap_one_pulse, clk_i, rst_ni, swap_q |=> !swap_q)
  `TIC_ASSERT(applied_stable_in_build, clk_i, rst_ni,
              state_q == COEF_BUILDING && !build_start |-> $stable(applied_i))
  `TIC_ASSERT(candidates_before_build, clk_i, rst_ni, cand_valid_q |-> state_q != COEF_BUILDING)
  `TIC_ASSERT(no_candidate_in_rollback, clk_i, rst_ni, rollback_i |-> !cand_valid_q)
  `TIC_ASSERT(store_written_in_bounds, clk_i, rst_ni, outside == '0)
  `TIC_ASSERT(store_within_bounds, clk_i, rst_ni, !bounds_moved |-> store_inside)
  `TIC_ASSERT(bounds_hold_neutral, clk_i, rst_ni, bounds_neutral)
  `TIC_ASSERT(slew_not_negative, clk_i, rst_ni, slew_positive)

endmodule
