// Input bundle of the tic_coef proof harnesses.
package tic_formal_coef_pkg;
  import tic_pkg::*;

  // Every input of tic_coef but the clock and reset, free in every clock
  typedef struct packed {
    applied_t              applied;
    store_t                ovr;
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

endpackage
