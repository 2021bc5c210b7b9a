// Input bundle and lane model of the tic_coef proof harnesses and their concurrent twins.
package tic_formal_coef_pkg;
  import tic_pkg::*;

  // Every input of tic_coef but the clock and reset, free in every clock
  typedef struct packed {
    applied_t              applied;
    store_t                ovr;
    logic                  regs_iso;
    logic                  load;
    logic                  rollback;
    logic                  snapshot;
    logic                  accept;
    logic                  cand_valid;
    logic [LANE_IDX_W-1:0] cand_chan;
    chan_param_t           cand;
    logic [2:0]            cand_en;     // gain, offset, skew
    logic                  build;
  } coef_inputs_t;

  // EXPECTED LANE
  // Gain, offset and r of a lane built from the store under the given settings. q and c are
  // not modelled and stay zero.
  function automatic lane_coef_t expected_lane(store_t store, applied_t applied, int lane);
    chan_param_t source;
    lane_coef_t value;
    skew_t skew;
    logic signed [SKEW_W:0] skew_plus_one;

    source = store[lane_channel(applied.mode, lane)];
    value = '0;

    value.gain = source.gain;
    if (value.gain < applied.bounds.gain_min) value.gain = applied.bounds.gain_min;
    if (value.gain > applied.bounds.gain_max) value.gain = applied.bounds.gain_max;
    if (applied.stages.gain == STAGE_BYPASS) value.gain = GAIN_ONE;

    value.offset = source.offset;
    if (value.offset < applied.bounds.offset_min) value.offset = applied.bounds.offset_min;
    if (value.offset > applied.bounds.offset_max) value.offset = applied.bounds.offset_max;
    if (applied.stages.offset == STAGE_BYPASS) value.offset = OFFSET_ZERO;

    skew = source.skew;
    if (skew < applied.bounds.skew_min) skew = applied.bounds.skew_min;
    if (skew > applied.bounds.skew_max) skew = applied.bounds.skew_max;
    if (applied.stages.skew == STAGE_BYPASS) skew = SKEW_ZERO;

    // 8-way r is half the clamped skew, rounded
    skew_plus_one = (SKEW_W + 1)'(skew) + (SKEW_W + 1)'(1);
    value.r = (applied.mode == MODE_8WAY) ? skew_t'(skew_plus_one >>> 1) : skew;
    return value;
  endfunction

  // COMPARISONS
  function automatic logic lane_matches(lane_coef_t actual, lane_coef_t expected);
    return actual.gain == expected.gain && actual.offset == expected.offset &&
        actual.r == expected.r;
  endfunction

  function automatic logic lane_within(lane_coef_t lane, bounds_t bounds);
    return lane.gain >= bounds.gain_min && lane.gain <= bounds.gain_max &&
        lane.offset >= bounds.offset_min && lane.offset <= bounds.offset_max &&
        lane.r >= bounds.skew_min && lane.r <= bounds.skew_max;
  endfunction

  function automatic logic channel_within(chan_param_t channel, bounds_t bounds);
    return channel.gain >= bounds.gain_min && channel.gain <= bounds.gain_max &&
        channel.offset >= bounds.offset_min && channel.offset <= bounds.offset_max &&
        channel.skew >= bounds.skew_min && channel.skew <= bounds.skew_max;
  endfunction

endpackage
