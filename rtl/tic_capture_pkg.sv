// Capture buffer geometry, history record layout and the CAP_* register fields.
package tic_capture_pkg;

  import tic_pkg::*;

  // RAM GEOMETRY
  localparam int CAP_WORDS = 256;
  localparam int CAP_WORD_W = 256;
  localparam int CAP_ADDR_W = $clog2(CAP_WORDS);
  localparam int CAP_SLICE_W = 32;
  localparam int CAP_SLICES = CAP_WORD_W / CAP_SLICE_W;
  localparam int CAP_SLICE_IDX_W = $clog2(CAP_SLICES);

  // HISTORY RECORDS
  localparam int HIST_RECORD_WORDS = 4;
  localparam int HIST_LANES_PER_WORD = NUM_LANES / HIST_RECORD_WORDS;
  localparam int HIST_LANE_W = CAP_WORD_W / HIST_LANES_PER_WORD;
  localparam int HIST_RECORDS = CAP_WORDS / HIST_RECORD_WORDS;
  localparam int HIST_WORD_IDX_W = $clog2(HIST_RECORD_WORDS);
  localparam int HIST_RECORD_IDX_W = $clog2(HIST_RECORDS);

  // q and c follow from r, so a record keeps gain, offset and r of each lane
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    skew_t              r;
    offset_t            offset;
    gain_t              gain;
  } hist_lane_t;

  // REGISTER FIELDS
  typedef enum logic [1:0] {
    CAP_RAM_RAW     = 2'd0,
    CAP_RAM_CORR    = 2'd1,
    CAP_RAM_HISTORY = 2'd2,
    CAP_RAM_NONE    = 2'd3   // reads as zero
  } cap_ram_e;

  typedef struct packed {
    logic slip;
    logic batch_abort;
    logic host;
  } cap_trig_t;

  // CAP_CTRL[3:0]
  typedef struct packed {
    logic      history;
    cap_trig_t trig;
  } cap_ctrl_t;

  // CAP_ADDR[12:0]
  typedef struct packed {
    cap_ram_e                   ram;
    logic [CAP_ADDR_W-1:0]      word;
    logic [CAP_SLICE_IDX_W-1:0] slice;
  } cap_sel_t;

  // CAP_STATUS[12:0]
  typedef struct packed {
    logic                         hist_full;
    logic [HIST_RECORD_IDX_W-1:0] hist_next;
    cap_trig_t                    source;
    logic                         missed;
    logic                         done;
    logic                         busy;
  } cap_status_t;

endpackage
