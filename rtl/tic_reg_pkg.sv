// APB register map of the Bracket-TIADC core.
package tic_reg_pkg;

  import tic_pkg::*;

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  localparam data_t ID_VALUE = 32'h5449_4301;

  // CONTROL
  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_CTRL = 12'h004;
  localparam addr_t ADDR_STAGE = 12'h008;
  localparam addr_t ADDR_COMMIT = 12'h00C;
  localparam addr_t ADDR_BATCH = 12'h010;
  localparam addr_t ADDR_MU = 12'h014;
  localparam addr_t ADDR_CONV = 12'h018;
  localparam addr_t ADDR_NOMINAL = 12'h01C;

  // QUALIFICATION THRESHOLDS
  localparam addr_t ADDR_QUAL_CLIP = 12'h020;
  localparam addr_t ADDR_QUAL_IMPULSE = 12'h024;
  localparam addr_t ADDR_QUAL_TONE = 12'h028;
  localparam addr_t ADDR_QUAL_FLOOR = 12'h02C;
  localparam addr_t ADDR_QUAL_SPREAD = 12'h030;

  // BOUNDS AND SLEW
  localparam addr_t ADDR_GAIN_MIN = 12'h040;
  localparam addr_t ADDR_GAIN_MAX = 12'h044;
  localparam addr_t ADDR_OFFSET_MIN = 12'h048;
  localparam addr_t ADDR_OFFSET_MAX = 12'h04C;
  localparam addr_t ADDR_SKEW_MIN = 12'h050;
  localparam addr_t ADDR_SKEW_MAX = 12'h054;
  localparam addr_t ADDR_SLEW_GAIN = 12'h058;
  localparam addr_t ADDR_SLEW_OFFSET = 12'h05C;
  localparam addr_t ADDR_SLEW_SKEW = 12'h060;

  // STATUS AND INTERRUPTS
  localparam addr_t ADDR_STATUS = 12'h080;
  localparam addr_t ADDR_IRQ_STATUS = 12'h084;
  localparam addr_t ADDR_IRQ_ENABLE = 12'h088;

  // COUNTERS
  localparam addr_t ADDR_CNT_BASE = 12'h0C0;
  localparam int NUM_COUNTERS = 16;

  typedef enum logic [3:0] {
    CNT_BATCH         = 4'd0,
    CNT_ABORT_CLIP    = 4'd1,
    CNT_ABORT_IMPULSE = 4'd2,
    CNT_ABORT_INTERF  = 4'd3,
    CNT_ABORT_INVALID = 4'd4,
    CNT_ABORT_SLIP    = 4'd5,
    CNT_ABORT_TONE    = 4'd6,
    CNT_ABORT_POWER   = 4'd7,
    CNT_REJECT        = 4'd8,
    CNT_SLIP          = 4'd9,
    CNT_CLIP          = 4'd10,
    CNT_IMPULSE       = 4'd11,
    CNT_ROLLBACK      = 4'd12,
    CNT_SAT           = 4'd13,
    CNT_SWAP          = 4'd14,
    CNT_CLAMP         = 4'd15
  } counter_e;

  // PER-CHANNEL TABLES (base + 4 * channel)
  localparam addr_t ADDR_OVR_GAIN = 12'h100;
  localparam addr_t ADDR_OVR_OFFSET = 12'h140;
  localparam addr_t ADDR_OVR_SKEW = 12'h180;
  localparam addr_t ADDR_LIVE_GAIN = 12'h200;
  localparam addr_t ADDR_LIVE_OFFSET = 12'h240;
  localparam addr_t ADDR_LIVE_SKEW = 12'h280;

  // CAPTURE
  localparam addr_t ADDR_CAP_CTRL = 12'h300;
  localparam addr_t ADDR_CAP_STATUS = 12'h304;
  localparam addr_t ADDR_CAP_ADDR = 12'h308;
  localparam addr_t ADDR_CAP_DATA = 12'h310;

  // FIELDS
  localparam int CTRL_CAL_EN = 0;
  localparam int CTRL_MODE = 1;
  localparam int CTRL_ROLLBACK_AUTO = 2;

  localparam int COMMIT_APPLY = 0;
  localparam int COMMIT_ROLLBACK = 1;
  localparam int COMMIT_CAPTURE = 2;

  typedef enum int {
    IRQ_CONVERGED    = 0,
    IRQ_HOLD         = 1,
    IRQ_ABORT        = 2,
    IRQ_SLIP         = 3,
    IRQ_ROLLBACK     = 4,
    IRQ_CLAMP        = 5,
    IRQ_DIV_OVF      = 6,
    IRQ_CAPTURE_DONE = 7,
    IRQ_MODE_DONE    = 8,
    IRQ_COMMIT_DONE  = 9
  } irq_bit_e;

  localparam int NUM_IRQ = 10;

  // RESET VALUES
  localparam gain_t GAIN_MIN_DEFAULT = gain_t'(57344);  // 0.875
  localparam gain_t GAIN_MAX_DEFAULT = gain_t'(73728);  // 1.125
  localparam offset_t OFFSET_MIN_DEFAULT = offset_t'(-16384);  // -1024 LSB
  localparam offset_t OFFSET_MAX_DEFAULT = offset_t'(16384);
  localparam skew_t SKEW_MIN_DEFAULT = skew_t'(-32768);  // -0.25 Ts
  localparam skew_t SKEW_MAX_DEFAULT = skew_t'(32768);
  localparam gain_t SLEW_GAIN_DEFAULT = gain_t'(4096);
  localparam offset_t SLEW_OFFSET_DEFAULT = offset_t'(16384);
  localparam skew_t SLEW_SKEW_DEFAULT = skew_t'(32768);

  localparam data_t CTRL_RESET = data_t'(1 << CTRL_CAL_EN);
  localparam data_t STAGE_RESET = 32'h0000_0000;
  localparam data_t BATCH_RESET = data_t'(DEPTH_LOG2_DEFAULT);
  localparam data_t MU_RESET = 32'h0000_0011;
  localparam data_t CONV_RESET = 32'h0000_0040;

  localparam bounds_t BOUNDS_RESET = '{
      gain_min: GAIN_MIN_DEFAULT,
      gain_max: GAIN_MAX_DEFAULT,
      offset_min: OFFSET_MIN_DEFAULT,
      offset_max: OFFSET_MAX_DEFAULT,
      skew_min: SKEW_MIN_DEFAULT,
      skew_max: SKEW_MAX_DEFAULT
  };

  localparam slew_t SLEW_RESET = '{
      gain: SLEW_GAIN_DEFAULT,
      offset: SLEW_OFFSET_DEFAULT,
      skew: SLEW_SKEW_DEFAULT
  };

  // STAGE FIELDS
  localparam int STAGE_FIELD_W = 2;  // a stage_ctrl_e
  localparam int STAGE_GAIN_SHIFT = 0;
  localparam int STAGE_OFFSET_SHIFT = 2;
  localparam int STAGE_SKEW_SHIFT = 4;

  // BATCH SETTINGS (DEPTH_LOG2_W, SHIFT_CODE_W and CONV_THRESH_W bits)
  localparam int BATCH_DEPTH_SHIFT = 0;
  localparam int BATCH_DUTY_SHIFT = 8;
  localparam int MU_GAIN_SHIFT = 0;
  localparam int MU_OFFSET_SHIFT = 4;
  localparam int MU_SKEW_SHIFT = 8;
  localparam int MU_LEAK_GAIN_SHIFT = 16;
  localparam int MU_LEAK_OFFSET_SHIFT = 20;
  localparam int MU_LEAK_SKEW_SHIFT = 24;
  localparam int CONV_THRESH_SHIFT = 0;

  // QUALIFICATION FIELDS (widths in tic_qual_pkg)
  localparam int QUAL_CLIP_LIMIT_SHIFT = 0;
  localparam int QUAL_IMPULSE_THRESH_SHIFT = 0;
  localparam int QUAL_IMPULSE_LIMIT_SHIFT = 16;
  localparam int QUAL_TONE_FRACTION_SHIFT = 0;
  localparam int QUAL_TONE_SHIFT_SHIFT = 8;
  localparam int QUAL_FLOOR_SHIFT = 0;
  localparam int QUAL_SPREAD_GAIN_SHIFT = 0;
  localparam int QUAL_SPREAD_OFFSET_SHIFT = 8;
  localparam int QUAL_SPREAD_SKEW_SHIFT = 16;
  localparam int QUAL_SPREAD_OFFSET_TRACK_SHIFT = 24;

  // STATUS FIELDS
  localparam int STATUS_CAL_STATE_SHIFT = 0;
  localparam int STATUS_MODE_SHIFT = 2;
  localparam int STATUS_COMMIT_PENDING_SHIFT = 3;
  localparam int STATUS_BANK_SHIFT = 4;
  localparam int STATUS_EPOCH_SHIFT = 8;
  localparam int STATUS_CORE_RESET_SHIFT = 16;

  // BATCH, MU and CONV words to the settings that a batch latches
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits are ignored
  function automatic batch_cfg_t batch_cfg_from_words(data_t batch_word, data_t mu_word,
                                                      data_t conv_word);
    batch_cfg_t cfg;
    cfg.depth_log2 = batch_word[BATCH_DEPTH_SHIFT+:DEPTH_LOG2_W];
    cfg.duty = batch_word[BATCH_DUTY_SHIFT+:SHIFT_CODE_W];
    cfg.mu_gain = mu_word[MU_GAIN_SHIFT+:SHIFT_CODE_W];
    cfg.mu_offset = mu_word[MU_OFFSET_SHIFT+:SHIFT_CODE_W];
    cfg.mu_skew = mu_word[MU_SKEW_SHIFT+:SHIFT_CODE_W];
    cfg.leak_gain = mu_word[MU_LEAK_GAIN_SHIFT+:SHIFT_CODE_W];
    cfg.leak_offset = mu_word[MU_LEAK_OFFSET_SHIFT+:SHIFT_CODE_W];
    cfg.leak_skew = mu_word[MU_LEAK_SKEW_SHIFT+:SHIFT_CODE_W];
    cfg.conv_thresh = conv_word[CONV_THRESH_SHIFT+:CONV_THRESH_W];
    return cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam batch_cfg_t BATCH_CFG_RESET = batch_cfg_from_words(BATCH_RESET, MU_RESET, CONV_RESET);

  // CTRL and STAGE words, bounds and slew limits to the settings that a commit applies
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits are ignored
  function automatic applied_t applied_from_words(data_t ctrl_word, data_t stage_word,
                                                  bounds_t bounds, slew_t slew);
    applied_t applied;
    applied.cal_en = ctrl_word[CTRL_CAL_EN];
    applied.mode = mode_e'(ctrl_word[CTRL_MODE]);
    applied.stages.gain = stage_ctrl_e'(stage_word[STAGE_GAIN_SHIFT+:STAGE_FIELD_W]);
    applied.stages.offset = stage_ctrl_e'(stage_word[STAGE_OFFSET_SHIFT+:STAGE_FIELD_W]);
    applied.stages.skew = stage_ctrl_e'(stage_word[STAGE_SKEW_SHIFT+:STAGE_FIELD_W]);
    applied.bounds = bounds;
    applied.slew = slew;
    applied.rollback_auto = ctrl_word[CTRL_ROLLBACK_AUTO];
    return applied;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam applied_t APPLIED_RESET = applied_from_words(
      CTRL_RESET, STAGE_RESET, BOUNDS_RESET, SLEW_RESET
  );

endpackage
