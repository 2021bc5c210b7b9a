// Shared types, widths and constants of the Bracket-TIADC core.
package tic_pkg;

  // SIZES
  localparam int NUM_LANES = 16;
  localparam int NUM_CHANNELS = 16;
  localparam int LANE_IDX_W = 4;
  localparam int CODE_W = 12;
  localparam int SAMPLE_W = 16;
  localparam int PHASE_W = 16;
  localparam int EPOCH_W = 8;
  localparam int NUM_ABORT_CAUSES = 7;  // qualification causes, CNT_ABORT_CLIP to CNT_ABORT_POWER
  localparam int LANE_COUNT_W = $clog2(NUM_LANES + 1);  // samples of one beat
  localparam int TDATA_W = NUM_LANES * SAMPLE_W;
  localparam int TUSER_W = NUM_LANES + EPOCH_W;
  localparam int CODE_MID = 2048;
  localparam int CODE_SHIFT = SAMPLE_W - CODE_W;

  // COEFFICIENT FORMATS
  localparam int NUM_PARAMS = 3;  // gain, offset and skew
  localparam int CLAMP_COUNT_W = $clog2(NUM_PARAMS * NUM_CHANNELS + 1);
  localparam int GAIN_W = 18;
  localparam int GAIN_FRAC = 16;
  localparam int OFFSET_W = 20;
  localparam int OFFSET_FRAC = 4;  // fraction bits of one output LSB
  localparam int SKEW_W = 18;
  localparam int SKEW_FRAC = 17;  // r, q and c, fractions of Ts

  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [SKEW_W-1:0] skew_t;

  localparam gain_t GAIN_ONE = gain_t'(1 << GAIN_FRAC);
  localparam offset_t OFFSET_ZERO = '0;
  localparam skew_t SKEW_ZERO = '0;

  // q = 2 r^2 and c = 16 r^3 / 3, matching E2 stored at 1/4 and E3 at 1/32
  localparam int Q_SHIFT = 16;
  localparam int C_SHIFT = 32;
  localparam int THIRD_MUL = 87381;  // round(2^18 / 3)
  localparam int E2_SCALE_LOG2 = 2;
  localparam int E3_SCALE_LOG2 = 5;

  // CASCADE FORMATS
  localparam int SIG_W = 19;  // s1 to s3
  localparam int SIG_FRAC = 2;
  localparam int FILT_W = 20;  // every filter output
  localparam int FILT_FRAC = 2;
  localparam int PROD_FRAC = SKEW_FRAC + FILT_FRAC;
  localparam int STAGE_ACC_W = 40;

  // LATENCY (clocks from the input clock that completes a beat to the output beat)
  localparam int INGEST_LATENCY = 3;
  localparam int GOCORR_LATENCY = 5;
  localparam int SKEWCORR_LATENCY = 45;
  localparam int LATENCY = INGEST_LATENCY + GOCORR_LATENCY + SKEWCORR_LATENCY;
  localparam int LATENCY_MAX = 64;

  // BATCHES
  localparam int GUARD_CLOCKS = 256;
  localparam int DEPTH_LOG2_MIN = 12;
  localparam int DEPTH_LOG2_MAX = 18;
  localparam int DEPTH_LOG2_DEFAULT = 14;
  localparam int DEPTH_LOG2_W = 5;
  localparam int SHIFT_CODE_W = 4;  // mu, leakage and duty codes
  localparam int CONV_THRESH_W = 16;
  localparam int MODE_DRAIN_CLOCKS = 128;
  localparam int COMMIT_IDLE_CLOCKS = 128;  // bound on a commit while no batch accumulates
  localparam int QUAL_REACH_BEATS = 6;

  // STATISTICS AND DIVISIONS
  localparam int STAT_POWER_W = 49;  // highpass power sum of one channel
  localparam int STAT_OFFSET_W = 34;  // sample sum of one channel
  localparam int STAT_SKEW_W = 48;  // interval sum of one channel
  localparam int DIV_OPERAND_W = 49;
  localparam int DIV_QUOT_W = 18;
  localparam int DIV_QUOT_FRAC = 17;

  // DIVIDER REQUEST KINDS (tag bits above the channel)
  localparam int DIV_KIND_W = 2;
  localparam logic [DIV_KIND_W-1:0] DIV_KIND_SKEW = DIV_KIND_W'(1);
  localparam logic [DIV_KIND_W-1:0] DIV_KIND_GAIN = DIV_KIND_W'(2);

  // MODES AND CONTROLS
  typedef enum logic {
    MODE_16WAY = 1'b0,
    MODE_8WAY  = 1'b1
  } mode_e;

  typedef enum logic [1:0] {
    STAGE_AUTO     = 2'd0,
    STAGE_FREEZE   = 2'd1,
    STAGE_OVERRIDE = 2'd2,
    STAGE_BYPASS   = 2'd3
  } stage_ctrl_e;

  typedef enum logic [1:0] {
    CAL_OFF     = 2'd0,
    CAL_ACQUIRE = 2'd1,
    CAL_TRACK   = 2'd2,
    CAL_HOLD    = 2'd3
  } cal_state_e;

  typedef struct packed {
    stage_ctrl_e skew;
    stage_ctrl_e offset;
    stage_ctrl_e gain;
  } stage_ctrls_t;

  // SAMPLES AND BEATS
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef sample_t [NUM_LANES-1:0] lanes_t;
  typedef logic [NUM_LANES-1:0] lane_mask_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef code_t [NUM_CHANNELS-1:0] codes_t;
  typedef phase_t [NUM_CHANNELS-1:0] phases_t;

  typedef struct packed {
    logic valid;  // beat carries samples
    logic slot;  // beat slot, every clock in 16-way and every other clock in 8-way
    mode_e mode;
    logic bank_sel;  // 0 bank A, 1 bank B
    logic [EPOCH_W-1:0] epoch;
    logic coef_ok;  // coefficients fit for qualified output
    logic guard;
    logic batch_first;
    logic batch_last;
    logic batch_stop;  // the framer left the batch in progress before this beat
    lane_mask_t clip;
    lane_mask_t invalid;
    lane_mask_t interf;
  } beat_side_t;

  typedef struct packed {
    beat_side_t side;
    lanes_t data;
  } beat_t;

  // per-clock phase vector for skew_est
  typedef struct packed {
    logic valid;  // adc_valid_i of that clock
    mode_e mode;
    logic first;  // first clock after reset or a mode change
    phases_t phase;
  } phase_vec_t;

  // COEFFICIENT STORE AND BANKS
  typedef struct packed {
    gain_t   gain;
    offset_t offset;
    skew_t   skew;
  } chan_param_t;

  typedef chan_param_t [NUM_CHANNELS-1:0] store_t;

  typedef struct packed {
    gain_t   gain;
    offset_t offset;
    skew_t   r;
    skew_t   q;
    skew_t   c;
  } lane_coef_t;

  typedef lane_coef_t [NUM_LANES-1:0] bank_t;

  typedef struct packed {
    gain_t   gain_min;
    gain_t   gain_max;
    offset_t offset_min;
    offset_t offset_max;
    skew_t   skew_min;
    skew_t   skew_max;
  } bounds_t;

  typedef struct packed {
    gain_t   gain;
    offset_t offset;
    skew_t   skew;
  } slew_t;

  // settings the core applies only through the commit path
  typedef struct packed {
    logic cal_en;
    mode_e mode;
    stage_ctrls_t stages;
    bounds_t bounds;
    slew_t slew;
    logic rollback_auto;
  } applied_t;

  // applied settings that the datapath units read
  typedef struct packed {
    logic cal_en;
    mode_e mode;
    stage_ctrls_t stages;
  } run_cfg_t;

  // settings latched at the first beat of every batch
  typedef struct packed {
    logic [DEPTH_LOG2_W-1:0]  depth_log2;
    logic [SHIFT_CODE_W-1:0]  duty;
    logic [SHIFT_CODE_W-1:0]  mu_gain;
    logic [SHIFT_CODE_W-1:0]  mu_offset;
    logic [SHIFT_CODE_W-1:0]  mu_skew;
    logic [SHIFT_CODE_W-1:0]  leak_gain;
    logic [SHIFT_CODE_W-1:0]  leak_offset;
    logic [SHIFT_CODE_W-1:0]  leak_skew;
    logic [CONV_THRESH_W-1:0] conv_thresh;
  } batch_cfg_t;

  // REGISTER FILE TO CORE
  typedef struct packed {
    phase_t max;  // zero turns the nominal window off
    phase_t min;
  } nominal_t;

  typedef struct packed {
    logic apply;  // pulse, apply requested settings and override values
    logic rollback;  // pulse, host rollback
    logic capture;  // pulse, host capture trigger
  } host_cmd_t;

  // CORE TO REGISTER FILE
  typedef struct packed {
    logic swap;  // one bank swap
    logic commit_done;  // a host command took effect
    logic mode_done;  // beats resumed after a mode change
    logic batch_done;  // a batch reached its last beat
    logic enter_track;  // the state entered track
    logic enter_hold;  // the state entered hold
    logic reject;  // an update with a rejected part swapped
    logic rollback;  // a swap carried a rollback
    logic slip;  // skew_est marked an accumulation clock as a slip
    logic div_ovf;  // a division of the loop overflowed
    logic batch_abort;  // qualification aborted the batch in progress
    logic [NUM_ABORT_CAUSES-1:0] abort_cause;  // causes seen this clock, CNT_ABORT_* order
    logic [LANE_COUNT_W-1:0] impulse_count;  // impulse samples this clock
    logic capture_done;  // a capture wrote its last corrected word
    logic [CLAMP_COUNT_W-1:0] clamp_count;  // values bound or slew clamped this clock
    logic [LANE_COUNT_W-1:0] sat_count;  // saturated output samples this clock
    logic [LANE_COUNT_W-1:0] clip_count;  // clipped input samples this clock
  } core_events_t;

  typedef struct packed {
    cal_state_e cal_state;
    mode_e mode;
    logic commit_pending;
    logic bank_sel;
    logic [EPOCH_W-1:0] epoch;
  } core_status_t;

  // HELPERS
  function automatic lane_coef_t neutral_lane_coef();
    lane_coef_t value;
    value.gain = GAIN_ONE;
    value.offset = OFFSET_ZERO;
    value.r = SKEW_ZERO;
    value.q = SKEW_ZERO;
    value.c = SKEW_ZERO;
    return value;
  endfunction

  function automatic chan_param_t neutral_chan_param();
    chan_param_t value;
    value.gain   = GAIN_ONE;
    value.offset = OFFSET_ZERO;
    value.skew   = SKEW_ZERO;
    return value;
  endfunction

  // physical channel that feeds a lane in a mode
  function automatic logic [LANE_IDX_W-1:0] lane_channel(mode_e mode, int lane);
    if (mode == MODE_8WAY) return LANE_IDX_W'(2 * (lane % 8));
    return LANE_IDX_W'(lane);
  endfunction

endpackage
