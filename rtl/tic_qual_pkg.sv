// Qualification thresholds and abort causes of tic_qual.
package tic_qual_pkg;

  import tic_pkg::*;
  import tic_reg_pkg::*;

  // FIELD WIDTHS
  localparam int QUAL_COUNT_W = 16;
  localparam int TONE_FRACTION_W = 4;
  localparam int TONE_SHIFT_W = 4;
  localparam int POWER_FLOOR_W = 24;
  localparam int SPREAD_W = 8;

  // SUB-BLOCKS
  localparam int SUBBLOCK_SAMPLES = 256;  // per channel, one guard long in both modes
  localparam int SUBBLOCK_LOG2 = 8;

  // CAUSES (bit order of CNT_ABORT_CLIP to CNT_ABORT_POWER)
  typedef enum int {
    CAUSE_CLIP    = 0,
    CAUSE_IMPULSE = 1,
    CAUSE_INTERF  = 2,
    CAUSE_INVALID = 3,
    CAUSE_SLIP    = 4,
    CAUSE_TONE    = 5,
    CAUSE_POWER   = 6
  } abort_cause_e;

  localparam int NUM_CAUSES = NUM_ABORT_CAUSES;

  typedef logic [NUM_CAUSES-1:0] cause_mask_t;

  // PARTS (bit order of tic_lms rejected_o)
  localparam int PART_GAIN = 0;
  localparam int PART_OFFSET = 1;
  localparam int PART_SKEW = 2;
  localparam int NUM_PARTS = 3;

  typedef logic [NUM_PARTS-1:0] part_mask_t;

  // QUAL_* fields, a value of 0 turns its check off
  typedef struct packed {
    logic [QUAL_COUNT_W-1:0] clip_limit;  // QUAL_CLIP[15:0], clipped samples per batch
    logic [SAMPLE_W-1:0] impulse_thresh;  // QUAL_IMPULSE[15:0], on |h| in sample LSBs
    logic [QUAL_COUNT_W-1:0] impulse_limit;  // QUAL_IMPULSE[31:16], impulses per batch
    logic [TONE_FRACTION_W-1:0] tone_fraction;  // QUAL_TONE[3:0], F of F / 2^S
    logic [TONE_SHIFT_W-1:0] tone_shift;  // QUAL_TONE[11:8], S
    logic [POWER_FLOOR_W-1:0] power_floor;  // QUAL_FLOOR[23:0], mean x^2 in LSB^2
    logic [SPREAD_W-1:0] spread_gain;  // QUAL_SPREAD[7:0], 1/256 of mean highpass power
    logic [SPREAD_W-1:0] spread_offset;  // QUAL_SPREAD[15:8], 16 output LSBs
    logic [SPREAD_W-1:0] spread_skew;  // QUAL_SPREAD[23:16], 1/256 of mean interval
    logic [SPREAD_W-1:0] spread_offset_track;  // QUAL_SPREAD[31:24], 1/16 output LSB
  } qual_cfg_t;

  // register words to fields
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits are ignored
  function automatic qual_cfg_t qual_cfg_from_words(data_t clip_word, data_t impulse_word,
                                                    data_t tone_word, data_t floor_word,
                                                    data_t spread_word);
    qual_cfg_t cfg;
    cfg.clip_limit = clip_word[QUAL_CLIP_LIMIT_SHIFT+:QUAL_COUNT_W];
    cfg.impulse_thresh = impulse_word[QUAL_IMPULSE_THRESH_SHIFT+:SAMPLE_W];
    cfg.impulse_limit = impulse_word[QUAL_IMPULSE_LIMIT_SHIFT+:QUAL_COUNT_W];
    cfg.tone_fraction = tone_word[QUAL_TONE_FRACTION_SHIFT+:TONE_FRACTION_W];
    cfg.tone_shift = tone_word[QUAL_TONE_SHIFT_SHIFT+:TONE_SHIFT_W];
    cfg.power_floor = floor_word[QUAL_FLOOR_SHIFT+:POWER_FLOOR_W];
    cfg.spread_gain = spread_word[QUAL_SPREAD_GAIN_SHIFT+:SPREAD_W];
    cfg.spread_offset = spread_word[QUAL_SPREAD_OFFSET_SHIFT+:SPREAD_W];
    cfg.spread_skew = spread_word[QUAL_SPREAD_SKEW_SHIFT+:SPREAD_W];
    cfg.spread_offset_track = spread_word[QUAL_SPREAD_OFFSET_TRACK_SHIFT+:SPREAD_W];
    return cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
