// A segment is a run of valid output beats between two gaps (core reset or mode drain). Every
// gap is long enough to empty the cascade, so each segment starts from a fresh model. Output
// beats are matched to input clocks by the fixed latency, and their bank comes from the epoch
// in TUSER and the banks that the model expects. The calibration loop is modelled on the same
// beats, so the banks of automatic updates are predicted from the output stream's own inputs.
class tic_scoreboard;

  localparam int unsigned NOT_SWAPPED = 32'hf000_0000;  // a swap the design has not made yet
  localparam int unsigned IMPULSE_EVENT_CLOCKS = 12;  // CNT_IMPULSE event after the input clock
  localparam int unsigned READ_LAG_CLOCKS = 2;  // event clock to the access clock of a read
  localparam int unsigned COMMIT_CLAMP_CLOCKS = 3;  // commit point to the clock its clamps count in
  localparam int unsigned BATCH_EVENT_CLOCKS = 3;  // CNT_BATCH and CNT_CLIP after the input clock
  localparam int unsigned SLIP_EVENT_CLOCKS = 7;  // CNT_SLIP after the accumulation clock
  localparam int unsigned SWAP_OUTPUT_CLOCKS = 50;  // swap clock to the first beat of the new bank

  // one expected swap
  typedef struct {
    bank_t bank;
    store_t store;
    int coef_ok;  // 1, 0, or -1 when the rule gives no answer
    bit cal_fit;  // coef_ok follows the calibration state
    int unsigned write_cycle;  // host write, or the guard start of an update alone
    bit cal_en;  // taken at a guard start
    bit mode_change;
    bit host;
    bit update;
    int unsigned guard;  // guard start that took it
    int unsigned accum_first;  // input cycle of the first accumulated beat after that guard
    int batch;  // batch whose update it carries
    int unsigned seq;  // swaps modelled up to and including this one
    cal_state_e state_before;
    cal_state_e state_after;
    bit rejected;
    bit entered_track;
    bit entered_hold;
    bit rollback;  // the swap carries a rollback
    bit commit_done;  // the swap carries COMMIT.APPLY
    int unsigned bound_from;  // a held commit's idle bound counts from here when later than its write
    string what;
  } commit_t;

  // host commit not yet taken by the core model
  typedef struct {
    applied_t applied;
    store_t ovr;
    int unsigned write_cycle;
    bit at_release;
    bit apply;
    bit rollback;
    string what;
  } request_t;

  // register image after a write whose access clock is cycle
  typedef struct {
    int unsigned cycle;
    applied_t applied;
    store_t ovr;
  } image_t;

  typedef struct {
    int unsigned cycle;
    batch_cfg_t  cfg;
    logic [15:0] nominal_min;
    logic [15:0] nominal_max;
    qual_cfg_t   qual;
    bit          reset;  // reset values at the end of a register-file reset
  } settings_t;

  // QUAL_* register values from a clock on
  typedef struct {
    int unsigned cycle;
    qual_cfg_t   qual;
  } qual_write_t;

  // the core's copy of QUAL_* and the values that the impulse test and the other tests use, in
  // one clock
  typedef struct {
    int unsigned clock;
    qual_cfg_t   copy;
    qual_cfg_t   impulse;
    qual_cfg_t   other;
  } qual_track_t;

  typedef struct {
    int unsigned lo;  // window of input cycles in which the event takes effect
    int unsigned hi;
    longint count;
    bit optional;  // the specification allows it but does not require it
    int unsigned clock;  // core clock of a commit point's clamps, 0 for the others
  } event_t;

  typedef enum int {
    EV_BATCH,
    EV_REJECT,
    EV_SLIP,
    EV_SWAP,
    EV_CLAMP,
    EV_CONVERGED,
    EV_HOLD,
    EV_DIV_OVF,
    EV_COMMIT_DONE,
    EV_MODE_DONE,
    EV_ROLLBACK,
    EV_ABORT,
    EV_IMPULSE,
    EV_ABORT_CLIP,  // CNT_ABORT_* in counter order
    EV_ABORT_IMPULSE,
    EV_ABORT_INTERF,
    EV_ABORT_INVALID,
    EV_ABORT_SLIP,
    EV_ABORT_TONE,
    EV_ABORT_POWER,
    EV_CLIP,  // logged only with log_sample_counts set
    EV_SAT,
    EV_COUNT
  } event_e;

  typedef struct {
    int unsigned lo;
    int unsigned hi;
    cal_state_e  state;
  } state_change_t;

  // one automatic update as the model applied it
  typedef struct {
    int batch;
    int unsigned guard;  // guard start that applied it
    int unsigned accum_first;  // first and last accumulated input clock of the batch
    int unsigned accum_last;
    batch_cfg_t cfg;  // latched at the batch's own guard start
    applied_t applied;
    store_t store_before;  // after the host load of that guard
    store_t store_after;
    tic_ref_cal_pkg::ref_stats_t stats;
    tic_ref_cal_pkg::ref_skew_result_t skew;
    tic_ref_cal_pkg::ref_update_t update;
    int clamps;
    bit host;  // a host commit was merged in the same guard
    cal_state_e state;  // after the update
    bit [2:0] qual_rejected;  // parts rejected by qualification
    qual_cfg_t qual;  // settings of the batch-end rejects
    bit track_limit;  // OFFSET_TRACK applied at the batch end
    bit rolled_back;  // automatic rollback instead of the update
    store_t last_good;  // after the update
  } update_record_t;

  typedef struct {
    int unsigned cycle;  // clock after the swap
    int epoch;
    bit bank_sel;
    store_t store;
    bank_t bank;
  } design_swap_t;

  typedef struct {
    int unsigned cycle;  // output cycle
    logic [255:0] tdata;
    logic [23:0] tuser;
    int coef_ok;
  } seen_t;

  // INPUT HISTORY
  ref_clock_t inputs[int unsigned];
  phases_t phases[int unsigned];

  // EPOCHS AND BANKS
  bank_t bank_of_epoch[int];
  store_t store_of_epoch[int];
  int coef_ok_of_epoch[int];
  bit cal_fit_of_epoch[int];
  int last_epoch;
  int unsigned epoch_first_cycle[int];  // output cycle of the first beat of each epoch
  commit_t pending[$];
  bit epoch0_after_reset;
  int reset_fitness = -1;  // of the neutral banks after a core reset
  commit_t after_reset[$];
  int unsigned swaps_seen;
  design_swap_t design_swaps[$];
  int unsigned seq_of_epoch[int];  // swaps_expected when the epoch's swap was modelled
  int unsigned unfit_from;  // beats of older epochs stamped from this input cycle are unfit
  int unsigned unfit_seq;
  bit unfit_valid;

  // CORE MODEL
  applied_t applied;
  store_t store;
  request_t requests[$];
  request_t after_reset_requests[$];
  image_t image_log[$];  // requested settings and OVR_* by write, for clock-exact commits
  applied_t release_applied;
  int unsigned release_cycle;
  bit released;
  int last_commit_clamps;  // values clamped by the last host commit taken
  int unsigned swaps_expected;
  int unsigned model_cycle;  // last input clock the model has processed
  settings_t settings[$];  // written, not yet in force
  settings_t live;
  int unsigned cfg_changed_cycle;

  // CALIBRATION MODEL
  tic_ref_cal_pkg::tic_ref_cal_stats stats;
  tic_ref_cal_pkg::tic_ref_skew_est skew_est;
  tic_ref_cal_pkg::tic_ref_cal_fsm fsm;
  bit clock_first;  // next clock is the first of a segment
  bit sched_on;
  bit sched_wait_origin;
  int unsigned enable_cycle;  // write of the commit that enabled calibration
  int unsigned guard_at;
  int unsigned accum_at;
  int unsigned last_at;
  batch_cfg_t batch_cfg;
  int batch_index;
  int unsigned guard_probe[int unsigned];  // guard starts seen at the framer, by input clock
  bit update_ready;
  tic_ref_cal_pkg::ref_stats_t update_stats;
  tic_ref_cal_pkg::ref_skew_result_t update_skew;
  batch_cfg_t update_cfg;
  int update_batch;
  int unsigned update_accum_first;
  int unsigned update_accum_last;
  int updates_done;
  update_record_t update_log[$];
  bit origin_after_gap;  // the next origin must be the first beat of the next segment
  int unsigned segment_first_clock;
  tic_ref_cal_pkg::tic_ref_duty duty;
  bit update_retry;  // the last update had a rejected part

  // QUALIFICATION AND ROLLBACK MODEL
  // Cleared, the model expects no abort, hold, qualification reject or CNT_ABORT_* and
  // CNT_IMPULSE step, as before tic_qual drove the framer and core control.
  static bit qual_connected = 1'b1;
  tic_ref_cal_pkg::tic_ref_qual_check qual_check;
  store_t last_good;
  store_t batch_copy;
  bit held;  // the framer is held off after an abort
  bit held_rollback_due;  // an abort's rollback waits with the held requests for an update's swap
  bit abort_rollback_waits;  // an abort's rollback alone waits for the swap of that update
  int unsigned abort_rollback_seq;  // and the swap that carries it
  int unsigned abort_rollback_guard;  // guard of that update
  store_t abort_rollback_undo;  // store before that rollback
  int abort_rollback_event;  // index of its clamps in the events, -1 for none
  bit origin_after_hold;  // the next origin ends a hold
  int unsigned last_dirty;  // input cycle of the last disturbed beat
  bit batch_hit;  // an abort cause hit an accumulated beat of the batch in progress
  bit skew_abort_due;
  bit slip_due;  // a slip waits for the beat of its clock
  bit guard_first_due;  // the next beat is the first of a guard and restarts the sub-block
  bit update_rejected_ready;
  bit [2:0] update_rejected;
  qual_cfg_t update_qual;
  bit update_track_limit;
  bit abort_probe[int unsigned];  // u_ingest.abort_i, by cycle
  bit hold_probe[int unsigned];  // u_ingest.hold_i
  bit last_probe[int unsigned];  // batch_last on u_ingest.beat_o
  int unsigned aborts_seen;
  cal_state_e abort_origin;  // state before the last abort
  int unsigned hold_from;  // cycle of the last abort
  int unsigned last_update_guard;  // input cycle at which the model took the last update
  bit last_update_rolled_back;
  int unsigned rollbacks_modelled;
  int unsigned last_point;  // commit point of the last host commit taken at a guard
  int unsigned host_rollback_from;  // guard start clock and commit point of the last host rollback
  int unsigned host_rollback_point;  // taken at a guard, 0 for none
  bit last_point_restart;  // that commit disabled calibration or changed the mode
  cal_state_e pre_update_state;  // state machine before the last update's outcome
  cal_state_e pre_update_resume;
  int pre_update_run;
  int unsigned popped_swap;  // swap clock of the last swap taken from the design probe
  int unsigned last_swapped_guard;  // guard of the last update seen on the output
  int unsigned last_update_swap;  // and the clock of its swap

  // MODE DRAIN LOAD
  // A commit that changes the mode takes its settings at the commit point and loads the store
  // LATENCY clocks later, with the OVR_* values of that clock. Writes are logged once they have
  // completed, so the load is taken two clocks after its own clock.
  bit drain_load_due;
  request_t drain_load;
  int unsigned drain_load_clock;
  int unsigned drain_load_from;  // writes logged after this clock reach the load, 0 for all
  int unsigned drain_end;  // last clock of the last drain
  int unsigned last_idle_point;  // commit point of the last request taken without a guard
  int unsigned drain_load_seq;  // swap that carries it

  // REGISTER FILE ISOLATION
  // The core ignores the register file from one clock before its reset asserts until the reset
  // ends, and a commit point or drain load in that span takes the image of the clock before it.
  typedef struct {
    int unsigned first;
    int unsigned last;
  } span_t;
  span_t isolation[$];

  // ROLLBACK BEHIND A DRAIN
  // An abort's rollback that waits for the end of a drain has its commit point in the clock
  // after it, and every request written before that clock acts in the same build and swap. The
  // model takes them two clocks after that point, once every write up to it has been logged.
  bit drain_rollback_due;
  int unsigned drain_rollback_point;
  int unsigned drain_rollback_write;
  string drain_rollback_what;

  // QUALIFICATION SETTINGS
  // Every test takes its QUAL_* value in a fixed clock after its beat's input clock, from the
  // registers, the core's copy or the value of the clock before ("Qualification settings" in
  // doc/interface.rst). The clocks up to the framer's clock of the model are known, and the few
  // clocks after it are predicted from the hold model, the batch schedule and the commit that
  // the next guard start will take.
  qual_write_t qual_writes[$];
  qual_track_t qual_known;  // up to the clock the model has settled
  bit qual_guard_cond[int unsigned];  // clocks in which the framer starts a guard
  bit qual_impulse_anchor[int unsigned];  // test clocks of a guard's first beat
  bit qual_other_anchor[int unsigned];
  int unsigned qual_off_from;  // predicted start of calibration off, 0 for none
  int unsigned qual_guard_next;  // predicted clock of the next guard start, 0 for none
  bit qual_hold_ahead[int unsigned];  // predicted hold levels after the hold model's clock

  // ABORT AND HOLD TIMING
  // tic_qual's clocks equal the framer's, and its abort_o and hold_o are the framer's inputs.
  tic_ref_cal_pkg::tic_ref_hold hold_model;
  int unsigned hold_time;  // clocks modelled up to here
  cause_mask_t abort_due[int unsigned];  // predicted aborts the framer has not shown yet
  bit abort_expected[int unsigned];
  bit hold_expected[int unsigned];
  int unsigned abort_scan;  // compared with the framer up to this clock
  int unsigned hold_scan;
  int unsigned compare_from;  // first clock of the open segment at tic_qual
  bit hold_mismatch;  // reported, not reported again until the levels agree
  bit hold_released;  // the hold has ended and the framer's guard is due
  int unsigned hold_end_at;
  int unsigned aborts_predicted;
  int unsigned hold_ends_predicted;
  bit cal_on_before;  // state not off before the last change of the state to or from off
  int unsigned cal_on_change;  // framer clock of that change

  // EXPECTED EVENTS
  event_t events[EV_COUNT][$];
  state_change_t state_log[$];

  // BATCH SCHEDULE (kept for the tests that read it)
  bit cal_schedule;
  int unsigned batch_origin;  // input cycle of the first guard of the present run
  int unsigned batch_period;
  int unsigned cal_period;  // not used by the model, the period comes from the latched depth

  // SEGMENT
  bit seg_open;
  mode_e seg_mode;
  mode_e next_mode;
  tic_ref_path path;
  tic_ref_qual qual;
  longint seg_slots;
  longint next_check;
  int unsigned last_valid_cycle;
  int unsigned previous_valid_cycle;  // valid beat before the present one, 0 at a segment start
  int unsigned swap_first;  // range of the swap clock of the last epoch seen on the output
  int unsigned swap_last;
  bit log_sample_counts;  // log CNT_CLIP and CNT_SAT per beat, for tests that read them exactly
  seen_t seen[longint];
  int unsigned segments;
  bit mode_done_due;

  // MODE CHANGES
  // A segment runs in the mode of the last mode change whose drain ended before its first input
  // clock. An idle commit is taken at the pins, a LATENCY ahead of the output, so a second
  // change can be taken before the segment of the first one opens.
  typedef struct {
    mode_e mode;
    int unsigned first;  // first input clock of the new mode, C + 129
  } mode_change_t;
  mode_change_t mode_changes[$];
  int unsigned early_guards;  // guards on old beats after a commit that enables and switches
  int unsigned switch_enable_point;  // commit point of that commit until its guard is checked

  // GAPS
  int unsigned gap_until;  // bubbles allowed up to this output cycle
  bit reset_pending;
  int unsigned reset_cycle;
  int unsigned last_gap_length;  // clocks with tvalid low before the open segment

  // SELF-CHECK
  bit corrupt_next_bank;  // perturbs the expected bank of the next swap
  bit corrupt_next_update;  // perturbs the model's store in the next automatic update
  int unsigned store_mismatches;

  // DESIGN PROBES
  // A gate-level run sees the design through its ports only and clears this. Swaps are then
  // checked on the output stream alone, without the store and banks of u_coef.
  bit design_probes = 1'b1;

  // STATS
  longint beats_checked;
  longint beats_qualified;
  longint sat_expected;
  int unsigned mismatches;
  int unsigned last_cycle;
  int unsigned store_checks;

  function new();
    path = new();
    qual = new();
    stats = new();
    skew_est = new();
    fsm = new();
    duty = new();
    qual_check = new();
    hold_model = new();
    last_good = ref_neutral_store();
    batch_copy = ref_neutral_store();
    core_reset_state();
    next_mode = MODE_16WAY;
    gap_until = 0;
    live.cycle = 0;
    live.cfg = default_cfg();
    live.nominal_min = '0;
    live.nominal_max = '0;
    live.qual = '0;
    store = ref_neutral_store();
    qual_known.clock = 0;
    qual_known.copy = '0;
    qual_known.impulse = '0;
    qual_known.other = '0;
  endfunction

  static function batch_cfg_t default_cfg();
    batch_cfg_t cfg = '0;
    cfg.depth_log2 = DEPTH_LOG2_W'(DEPTH_LOG2_DEFAULT);
    cfg.mu_gain = 4'h1;
    cfg.mu_offset = 4'h1;
    cfg.conv_thresh = 16'd64;
    return cfg;
  endfunction

  function void core_reset_state();
    bank_of_epoch.delete();
    store_of_epoch.delete();
    coef_ok_of_epoch.delete();
    cal_fit_of_epoch.delete();
    bank_of_epoch[0] = ref_neutral_bank();
    store_of_epoch[0] = ref_neutral_store();
    coef_ok_of_epoch[0] = -1;
    cal_fit_of_epoch[0] = 1'b0;
    seq_of_epoch[0] = swaps_expected;
    unfit_valid = 1'b0;
    last_epoch = 0;
    epoch0_after_reset = 1'b1;
    pending.delete();
  endfunction

  protected function void queue_mode(mode_e mode, int unsigned point);
    mode_change_t change;
    change.mode = mode;
    change.first = point + MODE_DRAIN_CLOCKS + 1;
    mode_changes.push_back(change);
    mode_done_due = 1'b1;
  endfunction

  // TEST CONTROLS
  function void allow_gap(int unsigned until_cycle);
    if (until_cycle > gap_until) gap_until = until_cycle;
  endfunction

  // rst_ni falls in this cycle
  function void core_reset(int unsigned cycle);
    reset_pending = 1'b1;
    released = 1'b0;
    reset_cycle = cycle;
    allow_gap(cycle + 2000);
  endfunction

  // rst_ni rises in this cycle, the core takes the requested settings and has a commit pending
  function void core_release(applied_t requested, store_t ovr, int unsigned cycle, string what);
    request_t r;
    release_applied = requested;
    release_cycle = cycle;
    next_mode = requested.mode;
    // an 8-way segment can close in the clock of the release, and its drain still counts then
    if (!reset_pending) mode_changes.delete();
    r.applied = requested;
    r.ovr = ovr;
    r.write_cycle = cycle;
    r.at_release = 1'b1;
    r.apply = 1'b1;
    r.rollback = 1'b0;
    r.what = what;
    // the reset commit is pending, so the neutral banks are never fit
    reset_fitness = 0;
    released = 1'b1;
    after_reset_requests.push_front(r);
    if (!reset_pending) apply_release();
  endfunction

  // The register file's reset values are in force from this cycle, at the end of a register-file
  // reset or at a core release inside one. In a register-file reset the core keeps the settings
  // from before it.
  function void register_reset(int unsigned cycle);
    settings_t s;
    s.cycle = cycle;
    s.cfg = default_cfg();
    s.nominal_min = '0;
    s.nominal_max = '0;
    s.qual = '0;
    s.reset = 1'b1;
    settings.push_back(s);
    qual_write(cycle, '0);
  endfunction

  protected function void qual_write(int unsigned cycle, qual_cfg_t qual);
    qual_write_t w;
    w.cycle = cycle;
    w.qual  = qual;
    qual_writes.push_back(w);
  endfunction

  function void settings_write(int unsigned cycle, batch_cfg_t cfg, logic [15:0] nominal_min,
                               logic [15:0] nominal_max, qual_cfg_t qual = '0);
    settings_t s;
    s.cycle = cycle;
    s.cfg = cfg;
    s.nominal_min = nominal_min;
    s.nominal_max = nominal_max;
    s.qual = qual;
    s.reset = 1'b0;
    settings.push_back(s);
    qual_write(cycle, qual);
  endfunction

  // COMMAND.APPLY written in write_cycle, with the settings and override values it will take
  function void host_commit(applied_t requested, store_t ovr, int unsigned write_cycle, string what,
                            bit apply = 1'b1, bit rollback = 1'b0);
    request_t r;
    r.applied = requested;
    r.ovr = ovr;
    r.write_cycle = write_cycle;
    r.at_release = 1'b0;
    r.apply = apply;
    r.rollback = rollback;
    r.what = what;
    if (reset_pending || !released) after_reset_requests.push_back(r);
    else begin
      requests.push_back(r);
      take_idle_requests();
    end
  endfunction

  // A test that writes registers close to a commit point logs every write here, and the
  // commit point then takes the image of its own clock instead of the one given with the request.
  function void image_write(int unsigned cycle, applied_t requested, store_t ovr);
    image_t entry;
    entry.cycle = cycle;
    entry.applied = requested;
    entry.ovr = ovr;
    image_log.push_back(entry);
  endfunction

  // The requested settings and OVR_* as they are in clock point, from the last write logged in
  // clock from or later. A transfer held in a register-file reset completes in the access clock
  // of the automatic commit, after the commit's own image was taken, so that clock is included.
  // Commit points are taken in order, so the writes before the last one ahead of a point are
  // dropped.
  protected function void image_at(int unsigned point, ref request_t r,
                                   input int unsigned from = 0);
    point = register_view(point);
    while (image_log.size() > 1 && image_log[1].cycle < point) void'(image_log.pop_front());
    if (image_log.size() == 0 || image_log[0].cycle >= point || image_log[0].cycle < from) return;
    r.applied = image_log[0].applied;
    r.ovr = image_log[0].ovr;
  endfunction

  // the register file's reset is entered with the clock before first, and isolation lasts
  // until isolation_end gives its last clock
  function void isolation_start(int unsigned first);
    span_t span;
    span.first = first;
    span.last = 32'hFFFF_FFFF;
    isolation.push_back(span);
  endfunction

  function void isolation_end(int unsigned last);
    if (isolation.size() != 0) isolation[$].last = last;
  endfunction

  // the clock whose register values the core uses in a clock
  function int unsigned register_view(int unsigned clock);
    foreach (isolation[i])
    if (clock >= isolation[i].first && clock <= isolation[i].last) return isolation[i].first - 1;
    return clock;
  endfunction

  function void set_batch_schedule(int unsigned origin, int unsigned period);
    cal_schedule = 1'b1;
    batch_origin = origin;
    batch_period = period;
  endfunction

  // input cycle of the next guard start after a cycle, 0 when no batch is framed
  function int unsigned next_guard(int unsigned cycle);
    int unsigned g;
    if (!sched_on) return 0;
    g = last_at + 1;
    while (g <= cycle) g += GUARD_CLOCKS + (1 << int'(live.cfg.depth_log2));
    return g;
  endfunction

  function store_t live_store();
    return store_of_epoch[last_epoch];
  endfunction

  function cal_state_e state();
    return fsm.state;
  endfunction

  // store after the last guard start the model has processed
  function store_t model_store();
    return store;
  endfunction

  protected function commit_t blank_commit();
    commit_t c;
    c.bank = ref_neutral_bank();
    c.store = ref_neutral_store();
    c.coef_ok = -1;
    c.cal_fit = 1'b0;
    c.write_cycle = 0;
    c.cal_en = 1'b0;
    c.mode_change = 1'b0;
    c.host = 1'b0;
    c.update = 1'b0;
    c.guard = 0;
    c.accum_first = 0;
    c.batch = -1;
    c.seq = 0;
    c.state_before = fsm.state;
    c.state_after = fsm.state;
    c.rejected = 1'b0;
    c.entered_track = 1'b0;
    c.entered_hold = 1'b0;
    c.rollback = 1'b0;
    c.commit_done = 1'b0;
    c.bound_from = 0;
    c.what = "";
    return c;
  endfunction

  // EVENTS
  protected function void log_event(event_e kind, int unsigned lo, int unsigned hi,
                                    longint count = 1, bit optional = 1'b0);
    event_t e;
    if (count == 0) return;
    e.lo = lo;
    e.hi = hi;
    e.count = count;
    e.optional = optional;
    e.clock = 0;
    events[kind].push_back(e);
  endfunction

  // The clamps of a commit point count together in clock at, which a core reset can cut off. The
  // commit of a core release without a guard has no clock in the specification, so it is given a
  // window from clock lo (at 0). The automatic rollbacks take the same window, which is looser
  // than the clocks the specification gives them (t - 43 and P + 3).
  protected function void log_commit_clamps(int unsigned at, longint count, int unsigned lo = 0);
    if (at == 0) begin
      log_event(EV_CLAMP, lo, lo + 2 * GUARD_CLOCKS + COMMIT_IDLE_CLOCKS, count);
      return;
    end
    log_event(EV_CLAMP, at + READ_LAG_CLOCKS, at + READ_LAG_CLOCKS, count);
    if (count != 0) events[EV_CLAMP][$].clock = at;
  endfunction

  // events certainly and possibly in force after cycle first and up to cycle last
  function void event_bounds(event_e kind, int unsigned first, int unsigned last,
                             output longint least, output longint most);
    least = 0;
    most  = 0;
    foreach (events[kind][i]) begin
      event_t e = events[kind][i];
      if (e.hi > first && e.lo <= last) most += e.count;
      if (!e.optional && e.lo > first && e.hi <= last) least += e.count;
    end
  endfunction

  // events certainly and possibly in force by a cycle, counted from the start of the run
  function void event_total(event_e kind, int unsigned cycle, output longint least,
                            output longint most);
    least = 0;
    most  = 0;
    foreach (events[kind][i]) begin
      event_t e = events[kind][i];
      if (e.lo <= cycle) most += e.count;
      if (!e.optional && e.hi <= cycle) least += e.count;
    end
  endfunction

  // the state read in a cycle, 1 when it can be right
  function bit state_possible(int unsigned cycle, cal_state_e seen_state,
                              output cal_state_e expected);
    cal_state_e prior = CAL_OFF;
    expected = CAL_OFF;
    foreach (state_log[i]) begin
      if (state_log[i].lo > cycle) break;
      if (cycle <= state_log[i].hi && seen_state == prior) begin
        expected = seen_state;
        return 1;
      end
      prior    = state_log[i].state;
      expected = prior;
    end
    return seen_state == expected;
  endfunction

  protected function void log_state(int unsigned lo, int unsigned hi, cal_state_e next);
    state_change_t s;
    s.lo = lo;
    s.hi = hi;
    s.state = next;
    state_log.push_back(s);
  endfunction

  // DESIGN PROBE
  // u_coef one clock after swap_o, kept until the output shows the epoch
  function void design_swap(int unsigned cycle, int epoch, bit bank_sel, store_t design_store,
                            bank_t design_bank);
    design_swap_t d;
    d.cycle = cycle;
    d.epoch = epoch;
    d.bank_sel = bank_sel;
    d.store = design_store;
    d.bank = design_bank;
    design_swaps.push_back(d);
  endfunction

  // u_ingest.guard_start_o, by the cycle in which the first guard beat leaves ingest
  function void design_guard(int unsigned cycle);
    guard_probe[cycle] = 1;
  endfunction

  // the framer started a guard with the beat whose first input clock is c
  protected function bit guard_seen(int unsigned c);
    return guard_probe.exists(c + INGEST_LATENCY + ((seg_mode == MODE_8WAY) ? 1 : 0));
  endfunction

  // PER CYCLE
  function void sample (int unsigned cycle, ref_clock_t clock_in, phases_t phase_in, bit tvalid,
                        logic [255:0] tdata, logic [23:0] tuser);
    last_cycle = cycle;
    inputs[cycle] = clock_in;
    phases[cycle] = phase_in;
    if (cycle >= 4096 && inputs.exists(cycle - 4096)) begin
      inputs.delete(cycle - 4096);
      phases.delete(cycle - 4096);
    end
    if (cycle >= 4096 && guard_probe.exists(cycle - 4096)) guard_probe.delete(cycle - 4096);
    if (drain_load_due && cycle >= drain_load_clock + 2) take_drain_load();
    take_drain_rollback();
    if (idle_request_waiting()) take_idle_requests();

    if (tvalid) begin
      take_beat(cycle, tdata, tuser);
    end else if (seg_open) begin
      bit expected_slot = (seg_mode == MODE_16WAY) || (cycle - last_valid_cycle >= 2);
      if (expected_slot) close_segment(cycle);
    end
    if (cycle >= LATENCY && cycle - LATENCY > model_cycle) model_cycle = cycle - LATENCY;
  endfunction

  protected function void take_beat(int unsigned cycle, logic [255:0] tdata, logic [23:0] tuser);
    ref_beat_in_t beat;
    int epoch = int'(tuser[23:16]);
    bank_t bank;
    seen_t record;
    int coef_ok;
    lane_mask_t impulse;
    int unsigned at = cycle - LATENCY;

    previous_valid_cycle = seg_open ? last_valid_cycle : 0;
    if (!seg_open) open_segment(cycle);
    else if (seg_mode == MODE_8WAY && cycle - last_valid_cycle != 2)
      tb_fail($sformatf(
              "sb: 8-way beat in cycle %0d, %0d clocks after the previous one",
              cycle,
              cycle - last_valid_cycle
              ));
    last_valid_cycle = cycle;

    if (!has_inputs(at)) begin
      tb_fail($sformatf("sb: output beat in cycle %0d has no input", cycle));
      return;
    end

    if (epoch != last_epoch) take_epoch(cycle, epoch);
    if (!bank_of_epoch.exists(epoch)) begin
      tb_fail($sformatf("sb: beat in cycle %0d carries unknown epoch %0d", cycle, epoch));
      bank_of_epoch[epoch] = ref_neutral_bank();
      store_of_epoch[epoch] = ref_neutral_store();
      coef_ok_of_epoch[epoch] = -1;
      cal_fit_of_epoch[epoch] = 1'b0;
    end
    bank = bank_of_epoch[epoch];
    coef_ok = beat_fitness(epoch, cycle, at);
    // an abort from track makes the beats stamped from the clock after it unfit, and the model
    // takes the abort only a few beats later
    if (coef_ok == 1 && abort_near(at)) coef_ok = -1;

    beat = input_beat(at);
    if (log_sample_counts)
      log_event(EV_CLIP, at + BATCH_EVENT_CLOCKS + READ_LAG_CLOCKS,
                at + BATCH_EVENT_CLOCKS + READ_LAG_CLOCKS, $countones(beat.clip));

    record.cycle = cycle;
    record.tdata = tdata;
    record.tuser = tuser;
    record.coef_ok = coef_ok;
    seen[seg_slots] = record;

    // the calibration model sees every clock of the beat, and gives the impulse flags
    if (seg_mode == MODE_8WAY) void'(cal_clock(at - 1, 1'b0, '0, beat));
    impulse = cal_clock(at, 1'b1, ref_gocorr_beat(beat.x, bank), beat);
    push_slot(1'b1, beat, bank, coef_ok, impulse);
    check_ready();
  endfunction

  protected function bit abort_near(int unsigned at);
    for (int unsigned q = at; q <= at + 2 * INGEST_LATENCY + 2; q++)
    if (abort_probe.exists(q)) return 1'b1;
    return 1'b0;
  endfunction

  // beat whose last input clock is at, with the 8-way pairing
  protected function bit has_inputs(int unsigned at);
    return inputs.exists(at) && (seg_mode == MODE_16WAY || inputs.exists(at - 1));
  endfunction

  protected function ref_beat_in_t input_beat(int unsigned at);
    if (seg_mode == MODE_16WAY) return ref_ingest_16(inputs[at]);
    return ref_ingest_8(inputs[at-1], inputs[at]);
  endfunction

  // Host coefficients are unfit while a commit is pending, which starts in the clock after its
  // write. Beats stamped within a few clocks of that point may go either way, and so may the
  // first two beats of an epoch whose fitness differs from the one before.
  protected function int beat_fitness(int epoch, int unsigned cycle, int unsigned input_cycle);
    int fit = coef_ok_of_epoch[epoch];
    int prior = coef_ok_of_epoch.exists(
        (epoch + 255) % 256
    ) ? coef_ok_of_epoch[(epoch+255)%256] : -1;
    if (epoch == 0 && epoch0_after_reset) fit = reset_fitness;
    // disabling calibration makes the old bank unfit from the commit point on
    if (unfit_valid && seq_of_epoch.exists(
            epoch
        ) && seq_of_epoch[epoch] <= unfit_seq && input_cycle + 2 >= unfit_from)
      return (input_cycle <= unfit_from + 12) ? -1 : 0;
    if (epoch_first_cycle.exists(
            epoch
        ) && cycle - epoch_first_cycle[epoch] < 2 * slot_clocks() && (fit != prior || fit == 1))
      return -1;
    if (cal_fit_of_epoch[epoch]) return fit;
    if (fit != 1 || pending.size() == 0 || !pending[0].commit_done) return fit;
    if (input_cycle + 4 < pending[0].write_cycle) return fit;
    if (input_cycle <= pending[0].write_cycle + 1) return -1;
    return 0;
  endfunction

  protected function int slot_clocks();
    return (seg_mode == MODE_8WAY) ? 2 : 1;
  endfunction

  protected function void push_slot(bit valid, ref_beat_in_t beat, bank_t bank, int coef_ok,
                                    lane_mask_t impulse = '0);
    path.push_beat(valid, beat.x, bank);
    // an unknown fitness is pushed as fit, then only the flag window is checked
    qual.push_slot(valid, beat.clip, beat.invalid, beat.interf | impulse, coef_ok != 0);
    seg_slots++;
  endfunction

  // A bank that is active only while the bubbles of a drain pass corrects no beat, such as the
  // bank of a mode commit whose drain is followed at once by the drain of a switch back. The
  // first beat after the gap then skips its epoch, and its swap is taken without a beat.
  protected function void take_epoch(int unsigned cycle, int epoch);
    int skipped = (epoch - last_epoch + 255) % 256;
    while (seg_slots == 0 && skipped > 0 && skipped < pending.size() && pending[0].mode_change)
    begin
      take_swap(cycle, (last_epoch + 1) % 256, 1'b1);
      skipped--;
    end
    take_swap(cycle, epoch, 1'b0);
  endfunction

  protected function void take_swap(int unsigned cycle, int epoch, bit beatless);
    commit_t c;
    int unsigned stamp_cycle = cycle - LATENCY;  // input cycle of the first beat
    if (epoch != ((last_epoch + 1) % 256)) begin
      tb_fail($sformatf("sb: epoch %0d follows %0d in cycle %0d", epoch, last_epoch, cycle));
      last_epoch = epoch;
      return;
    end
    if (pending.size() == 0) begin
      tb_fail($sformatf("sb: epoch %0d in cycle %0d without a commit or an update", epoch, cycle));
      last_epoch = epoch;
      return;
    end
    c = pending.pop_front();
    swaps_seen++;
    epoch0_after_reset = 1'b0;
    if (corrupt_next_bank) begin
      c.bank[5].gain += 4096;
      corrupt_next_bank = 1'b0;
    end
    bank_of_epoch[epoch] = c.bank;
    store_of_epoch[epoch] = c.store;
    coef_ok_of_epoch[epoch] = c.coef_ok;
    cal_fit_of_epoch[epoch] = c.cal_fit;
    seq_of_epoch[epoch] = c.seq;
    if (!beatless) epoch_first_cycle[epoch] = cycle;
    $display("[%0d] sb: epoch %0d %s output cycle %0d (%s, written in cycle %0d)", cycle, epoch,
             beatless ? "without a beat before" : "from", cycle, c.what, c.write_cycle);
    last_epoch = epoch;
    check_design_swap(c, epoch);
    if (c.update) begin
      last_swapped_guard = c.guard;
      last_update_swap = popped_swap;
      // the bank of an update whose outcome an abort overtook is never fit
      if (abort_before_outcome(c, popped_swap)) begin
        c.entered_track = 1'b0;
        c.entered_hold = 1'b0;
        c.state_after = c.state_before;
        c.coef_ok = 0;
        coef_ok_of_epoch[epoch] = 0;
      end
    end
    swap_events(c, stamp_cycle);
    if (beatless) return;

    // swap bound, measured on the input clock of the first beat of the new bank
    if (c.host && stamp_cycle + 2 < c.write_cycle)
      tb_fail($sformatf(
              "sb: %s swap reached input cycle %0d before its write in cycle %0d",
              c.what,
              stamp_cycle,
              c.write_cycle
              ));
    // a mode change adds the drain between the swap and the first beat of the new bank
    if (!c.cal_en && stamp_cycle > ((c.bound_from > c.write_cycle) ? c.bound_from : c.write_cycle) +
                                   COMMIT_IDLE_CLOCKS + (c.mode_change ? MODE_DRAIN_CLOCKS + 2 : 0))
      tb_fail($sformatf(
              "sb: %s written in cycle %0d swapped at input cycle %0d, later than %0d",
              c.what,
              c.write_cycle,
              stamp_cycle,
              COMMIT_IDLE_CLOCKS
              ));
    if (c.cal_en) begin
      int unsigned latest;
      if (c.update) latest = c.accum_first;
      else if (c.mode_change) latest = c.guard + MODE_DRAIN_CLOCKS + 8;
      else if (c.state_after == CAL_OFF) latest = c.guard + COMMIT_IDLE_CLOCKS;
      else latest = c.guard + GUARD_CLOCKS;
      if (stamp_cycle <= c.guard)
        tb_fail($sformatf(
                "sb: %s swap at input cycle %0d, not after its guard start at %0d",
                c.what,
                stamp_cycle,
                c.guard
                ));
      else if (stamp_cycle > latest)
        // design review finding 17, the update must swap before the next batch accumulates
        tb_fail(
        $sformatf(
            "sb: %s swap at input cycle %0d, %0d clocks after its guard start at %0d, later than %0d",
            c.what,
            stamp_cycle,
            stamp_cycle - c.guard,
            c.guard,
            latest
        ));
    end
  endfunction

  // u_coef after the swap against the model
  // The fields are cast to int for the messages, because Verilator formats a signed field of a
  // packed struct array together with the bits above it.
  protected function void check_design_swap(commit_t c, int epoch);
    design_swap_t d;
    if (!design_probes) return;
    if (design_swaps.size() == 0) begin
      tb_fail($sformatf("sb: epoch %0d on the output without a swap of u_coef", epoch));
      return;
    end
    d = design_swaps.pop_front();
    popped_swap = d.cycle - 1;
    store_checks++;
    if (d.epoch != epoch)
      tb_fail($sformatf(
              "sb: u_coef epoch_o %0d after the swap in cycle %0d, the output shows epoch %0d",
              d.epoch,
              d.cycle,
              epoch
              ));
    if (d.store != c.store || d.bank != c.bank) store_mismatches++;
    if (d.store != c.store)
      for (int m = 0; m < NUM_CHANNELS; m++)
      if (d.store[m] != c.store[m]) begin
        tb_fail($sformatf(
                "sb: %s, store of channel %0d after the swap in cycle %0d is gain %0d offset %0d skew %0d, expected %0d %0d %0d",
                c.what,
                m,
                d.cycle,
                int'(d.store[m].gain),
                int'(d.store[m].offset),
                int'(d.store[m].skew),
                int'(c.store[m].gain),
                int'(c.store[m].offset),
                int'(c.store[m].skew)
                ));
        break;
      end
    if (d.bank != c.bank)
      for (int lane = 0; lane < NUM_LANES; lane++)
      if (d.bank[lane] != c.bank[lane]) begin
        tb_fail($sformatf(
                "sb: %s, active bank lane %0d after the swap in cycle %0d is gain %0d offset %0d r %0d, expected %0d %0d %0d",
                c.what,
                lane,
                d.cycle,
                int'(d.bank[lane].gain),
                int'(d.bank[lane].offset),
                int'(d.bank[lane].r),
                int'(c.bank[lane].gain),
                int'(c.bank[lane].offset),
                int'(c.bank[lane].r)
                ));
        break;
      end
  endfunction

  // Counters, interrupts and state that change with a swap. CNT_SWAP counts in the swap clock t
  // and the others in t + 1. The first beat of the new bank leaves in t + 50, so t is exact when
  // the beat before it left in the clock before, one of two clocks in 8-way mode, and otherwise
  // only bounded by the write and the first beat.
  protected function void swap_events(commit_t c, int unsigned stamp_cycle);
    int unsigned lo = (c.host ? c.write_cycle : c.guard);
    int unsigned hi = stamp_cycle + 4;
    int unsigned swap_lo = lo;
    int unsigned swap_hi = hi;
    int unsigned state_lo = lo;
    int unsigned state_hi = hi;
    int unsigned output_cycle = stamp_cycle + LATENCY;
    swap_first = 0;
    swap_last = 0;
    if (previous_valid_cycle != 0 && output_cycle > previous_valid_cycle &&
        output_cycle - previous_valid_cycle <= slot_clocks()) begin
      swap_first = previous_valid_cycle + 1 - SWAP_OUTPUT_CLOCKS;
      swap_last = output_cycle - SWAP_OUTPUT_CLOCKS;
      swap_lo = swap_first + READ_LAG_CLOCKS;
      swap_hi = swap_last + READ_LAG_CLOCKS;
      lo = swap_lo + 1;
      hi = swap_hi + 1;
    end
    log_event(EV_SWAP, swap_lo, swap_hi);
    if (c.commit_done) log_event(EV_COMMIT_DONE, lo, hi);
    if (c.rollback) log_event(EV_ROLLBACK, lo, hi);
    if (c.update) begin
      log_event(EV_REJECT, lo, hi, longint'(c.rejected));
      log_event(EV_ABORT, lo, hi, longint'(c.rejected));
      log_event(EV_CONVERGED, lo, hi, longint'(c.entered_track));
      log_event(EV_HOLD, lo, hi, longint'(c.entered_hold));
    end
    if (c.state_after != c.state_before) log_state(state_lo, state_hi, c.state_after);
  endfunction

  // SEGMENTS
  protected function void open_segment(int unsigned cycle);
    if (segments > 0) last_gap_length = cycle - last_valid_cycle - 1;
    if (reset_pending) finish_reset();
    while (mode_changes.size() != 0 &&
           mode_changes[0].first + ((mode_changes[0].mode == MODE_8WAY) ? 1 : 0) <= cycle - LATENCY)
    begin
      mode_change_t change = mode_changes.pop_front();
      next_mode = change.mode;
      log_event(EV_MODE_DONE, change.first - 8, change.first + LATENCY + 8);
    end
    seg_open   = 1'b1;
    seg_mode   = next_mode;
    seg_slots  = 0;
    next_check = 0;
    seen.delete();
    path.reset();
    qual.reset();
    segments++;
    clock_first = 1'b1;
    stats.restart();
    qual_check.restart();
    segment_first_clock = cycle - LATENCY - ((seg_mode == MODE_8WAY) ? 1 : 0);
    compare_from = segment_first_clock + INGEST_LATENCY + GOCORR_LATENCY;
    hold_model.restart_block();
    mode_done_due = mode_changes.size() != 0;
  endfunction

  protected function void close_segment(int unsigned cycle);
    if (cycle > gap_until) tb_fail($sformatf("sb: unexpected bubble in output cycle %0d", cycle));

    // Beats lost in a core reset were valid inside the pipeline when the last beats left, so
    // they are pushed as valid with the last bank before the bubbles.
    if (reset_pending && cycle + 8 >= reset_cycle) begin
      int step = (seg_mode == MODE_8WAY) ? 2 : 1;
      int lost = 0;
      int unsigned last_input = reset_cycle + 2;
      // The input clocks after the commit point of a drain in progress give bubbles, so a reset
      // that meets the last beats of the old mode loses none after them.
      if (mode_changes.size() != 0 && mode_changes[0].first - MODE_DRAIN_CLOCKS - 1 < last_input)
        last_input = mode_changes[0].first - MODE_DRAIN_CLOCKS - 1;
      // tic_qual may have counted the impulses of the beats between gocorr and the output
      if (qual_connected)
        log_event(EV_IMPULSE, reset_cycle - LATENCY, reset_cycle + 64,
                  NUM_LANES * (SKEWCORR_LATENCY + 4), 1'b1);
      for (
          int unsigned at = last_valid_cycle - LATENCY + step;
          at <= last_input && lost <= tic_ref_stream::lag_slots() + QUAL_REACH_BEATS;
          at += step
      ) begin
        if (!has_inputs(at)) break;
        push_slot(1'b1, input_beat(at), bank_of_epoch[last_epoch], coef_ok_of_epoch[last_epoch]);
        lost++;
      end
      $display("[%0d] sb: the core reset in cycle %0d closes the segment, %0d beats lost up to input clock %0d",
               cycle, reset_cycle, lost, last_input);
      finish_reset();
    end

    path.flush();
    qual.flush();
    check_ready();
    seg_open = 1'b0;
  endfunction

  // The core model is reset once the old segment has been closed, and leaves reset when the
  // release has been seen too.
  protected function void finish_reset();
    int unsigned old_run = reset_cycle + 3;
    reset_pending = 1'b0;
    take_requests_before_reset();
    // A swap that the reset keeps from the output may still have been counted before it.
    foreach (pending[i]) begin
      int unsigned lo = (reset_cycle > 400) ? reset_cycle - 400 : 0;
      log_event(EV_SWAP, lo, old_run, 1, 1'b1);
      if (pending[i].commit_done) log_event(EV_COMMIT_DONE, lo, old_run, 1, 1'b1);
      if (pending[i].rollback) log_event(EV_ROLLBACK, lo, old_run, 1, 1'b1);
      if (pending[i].update) begin
        log_event(EV_REJECT, lo, old_run, longint'(pending[i].rejected), 1'b1);
        log_event(EV_ABORT, lo, old_run, longint'(pending[i].rejected), 1'b1);
        log_event(EV_CONVERGED, lo, old_run, longint'(pending[i].entered_track), 1'b1);
        log_event(EV_HOLD, lo, old_run, longint'(pending[i].entered_hold), 1'b1);
      end
    end
    // The reset can keep a guard start from the model while the design has already taken the
    // pending requests there and swapped in the clocks between the fall of rst_ni and the core's
    // reset, where the testbench sees no swap.
    if (sched_on && requests.size() != 0) begin
      int unsigned point = last_at + 1 + ((seg_mode == MODE_8WAY) ? 1 : 0) + INGEST_LATENCY;
      if (point > model_cycle + INGEST_LATENCY && point < old_run) begin
        bit apply;
        bit rollback;
        // The framer probe tells whether the guard started. Without it the clamps may or may
        // not count.
        bit started = !design_probes || guard_probe.exists(point);
        if (started) hidden_commit_clamps(point, apply, rollback, !design_probes);
        $display("[%0d] sb: the core reset in cycle %0d cuts off the guard commit at %0d%s",
                 last_cycle, reset_cycle, point, started ? "" : ", which the framer did not start");
        if (started) begin
          log_event(EV_SWAP, point, old_run + 4, 1, 1'b1);
          log_event(EV_COMMIT_DONE, point, old_run + 4, longint'(apply), 1'b1);
          log_event(EV_ROLLBACK, point, old_run + 4, longint'(rollback), 1'b1);
        end
      end
    end
    // The clamps of a commit point P count in clock P + 3, and a core reset whose first clock is
    // P + 4 or earlier drops all of them.
    for (int i = events[EV_CLAMP].size() - 1; i >= 0; i--)
    if (events[EV_CLAMP][i].clock != 0 && events[EV_CLAMP][i].clock + 1 >= old_run) begin
      $display("[%0d] sb: the core reset in cycle %0d drops %0d clamps of clock %0d", last_cycle,
               reset_cycle, events[EV_CLAMP][i].count, events[EV_CLAMP][i].clock);
      events[EV_CLAMP].delete(i);
    end
    // A batch whose last beat left the framer before the reset may have been counted, though
    // the reset kept its beats from the output and so from the model.
    if (sched_on && duty.active && model_cycle < last_at && last_at + INGEST_LATENCY < old_run)
      log_event(EV_BATCH, last_at, old_run, 1, 1'b1);
    // A drain that the reset cuts off before its beats resume may or may not have set MODE_DONE,
    // and the release takes the requested mode without one.
    if (mode_done_due) log_event(EV_MODE_DONE, (reset_cycle > 400) ? reset_cycle - 400 : 0, old_run,
                                 1, 1'b1);
    mode_done_due = 1'b0;
    mode_changes.delete();
    switch_enable_point = 0;
    core_reset_state();
    drain_load_due = 1'b0;
    drain_rollback_due = 1'b0;
    drain_end = 0;
    pending = after_reset;
    after_reset.delete();
    while (design_swaps.size() != 0 && design_swaps[0].cycle <= old_run)
    void'(design_swaps.pop_front());

    store = ref_neutral_store();
    last_good = ref_neutral_store();
    batch_copy = ref_neutral_store();
    held = 1'b0;
    held_rollback_due = 1'b0;
    abort_rollback_waits = 1'b0;
    origin_after_hold = 1'b0;
    hold_model.reset();
    abort_due.delete();
    hold_released = 1'b0;
    batch_hit = 1'b0;
    slip_due = 1'b0;
    qual_check.restart();
    requests.delete();
    skew_est.reset();
    stats.restart();
    update_ready = 1'b0;
    // an update whose swap the reset cut off is no longer running
    last_update_guard = 0;
    last_swapped_guard = 0;
    last_update_swap = 0;
    sched_on = 1'b0;
    sched_wait_origin = 1'b0;
    fsm.disable_cal();
    if (released) apply_release();
  endfunction

  protected function void apply_release();
    applied = release_applied;
    store = ref_neutral_store();
    requests = after_reset_requests;
    after_reset_requests.delete();
    if (applied.cal_en) begin
      fsm.restart();
      duty.restart();
      sched_wait_origin = 1'b1;
      origin_after_gap = 1'b1;
      enable_cycle = release_cycle;
    end
    log_state(reset_cycle, release_cycle + 8, fsm.state);
    take_idle_requests();
  endfunction

  // COMPARISON
  protected function void check_ready();
    while (next_check < seg_slots) begin
      logic [255:0] expected;
      int sat_count;
      bit q;
      if (!seen.exists(next_check)) begin  // lost in a reset
        if (!path.get_tdata(next_check, expected, sat_count)) break;
        next_check++;
        continue;
      end
      if (!path.get_tdata(next_check, expected, sat_count)) break;
      if (!qual.get_qual(next_check, q)) break;
      compare(seen[next_check], expected, sat_count, q);
      seen.delete(next_check);
      next_check++;
    end
  endfunction

  protected function void compare(seen_t record, logic [255:0] expected, int sat_count, bit q);
    logic [15:0] qbits = record.tuser[15:0];
    beats_checked++;
    sat_expected += sat_count;
    if (log_sample_counts)
      log_event(EV_SAT, record.cycle + READ_LAG_CLOCKS, record.cycle + READ_LAG_CLOCKS, sat_count);
    if (record.tdata !== expected) begin
      mismatches++;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        sample_t seen_sample = record.tdata[lane*16+:16];
        sample_t expected_sample = expected[lane*16+:16];
        if (seen_sample !== expected_sample) begin
          tb_fail($sformatf(
                  "sb: output cycle %0d lane %0d = %0d, expected %0d (epoch %0d)",
                  record.cycle,
                  lane,
                  seen_sample,
                  expected_sample,
                  record.tuser[23:16]
                  ));
          break;
        end
      end
    end
    if (qbits != '0 && qbits != '1)
      tb_fail(
          $sformatf(
          "sb: output cycle %0d qualified bits 0x%04h differ across the beat", record.cycle, qbits
          ));
    if (record.coef_ok >= 0) begin
      if (qbits != {16{q}})
        tb_fail($sformatf(
                "sb: output cycle %0d qualified 0x%04h, expected %0d (epoch %0d)",
                record.cycle,
                qbits,
                q,
                record.tuser[23:16]
                ));
    end else if (!q && qbits != '0)
      tb_fail($sformatf(
              "sb: output cycle %0d qualified 0x%04h next to a flagged or bubble beat",
              record.cycle,
              qbits
              ));
    if (qbits[0]) beats_qualified++;
  endfunction

  // CORE MODEL
  // fitness of the banks after a change of the applied settings or the state
  protected function void set_fitness(ref commit_t c);
    c.cal_fit = applied.cal_en;
    if (applied.cal_en) c.coef_ok = int'(fsm.state == CAL_TRACK);
    else
      c.coef_ok = int'(applied.stages.gain == STAGE_OVERRIDE &&
                       applied.stages.offset == STAGE_OVERRIDE &&
                       applied.stages.skew == STAGE_OVERRIDE);
  endfunction

  // REQUESTS WITHOUT A GUARD
  // With calibration off the commit point of a request is the first clock from the one after its
  // write on with no swap in flight and no drain running. Every request written before that clock
  // merges into it. The model takes it two clocks after the point, once every write up to the
  // point has been logged, so that the load takes the image of the commit point's clock.
  protected function void take_idle_requests();
    take_drain_rollback();
    if (drain_rollback_due) return;
    while (requests.size() != 0 && !reset_pending && !applied.cal_en) begin
      int unsigned point = idle_point(requests[0].write_cycle + 1);
      if (point == NOT_SWAPPED || last_cycle < point + 2) break;
      take_one_request(merge_requests(point), point, point - 1);
    end
  endfunction

  // an idle request waits for the model to take it
  function bit idle_request_waiting();
    return requests.size() != 0 && !reset_pending && !applied.cal_en;
  endfunction

  // first clock from t on with no swap in flight and no drain running
  protected function int unsigned idle_point(int unsigned t);
    int unsigned swap_clock = last_swap_clock();
    int unsigned point = t;
    if (swap_clock == NOT_SWAPPED) return NOT_SWAPPED;
    if (swap_clock >= point) point = swap_clock + 1;
    if (drain_end >= point) point = drain_end + 1;
    return point;
  endfunction

  // Requests written before a clock as one, with the image of the latest of them and the writes
  // logged after it up to that clock. A core release goes ahead of the requests written before
  // it, so the queue is not in write order there.
  protected function request_t merge_requests(int unsigned upto);
    request_t r = requests.pop_front();
    int unsigned image_from = r.write_cycle;
    while (requests.size() != 0 && requests[0].write_cycle < upto) begin
      request_t next = requests.pop_front();
      r.what = {r.what, " + ", next.what};
      r.rollback |= next.rollback;
      r.apply |= next.apply;
      r.at_release |= next.at_release;
      if (next.write_cycle >= image_from) begin
        r.applied = next.applied;
        r.ovr = next.ovr;
        image_from = next.write_cycle;
      end
    end
    image_at(upto, r, image_from);
    return r;
  endfunction

  // While the framer is held, every request written before the commit point acts at that point
  // with one swap, together with the rollback of an abort that finds them pending.
  protected function void take_held(int unsigned point, bit abort_rollback);
    request_t r;
    if (requests.size() == 0 || reset_pending || requests[0].write_cycle >= point) return;
    r = merge_requests(point);
    if (abort_rollback) r.what = {r.what, " + automatic rollback"};
    r.rollback |= abort_rollback;
    if (point > r.write_cycle) r.write_cycle = point;
    take_one_request(r, point, 0);
    take_idle_requests();
  endfunction

  protected function void take_one_request(request_t r, int unsigned point,
                                           int unsigned bound_from);
    if (drain_load_due) take_drain_load();
    begin
      commit_t c = blank_commit();
      bit was_enabled = applied.cal_en;
      bit was_on = fsm.state != CAL_OFF;
      bit mode_change = r.apply && r.applied.mode != applied.mode;
      c.write_cycle = r.write_cycle;
      c.bound_from  = bound_from;
      // while held, the idle bound counts from the swap of an update still running at the write
      if (held && was_enabled && running_update(r.write_cycle))
        c.bound_from = last_update_guard + INGEST_LATENCY + UPDATE_SWAP_CLOCKS;
      c.host = 1'b1;
      c.commit_done = r.apply;
      c.rollback = r.rollback;
      c.mode_change = mode_change;
      c.what = r.what;
      last_idle_point = point;
      // a mode change loads in the drain, LATENCY clocks on, with the OVR_* of that clock
      if (mode_change) begin
        reclamp_store(r.applied.bounds, point);
        applied = r.applied;
        r.write_cycle = point;
        drain_load_due = 1'b1;
        drain_load = r;
        drain_load_clock = point + LATENCY;
        drain_load_from = point - 1;
        drain_end = point + MODE_DRAIN_CLOCKS;
      end else take_request(r, r.at_release ? 0 : point + COMMIT_CLAMP_CLOCKS);
      if (was_enabled && !applied.cal_en) begin
        // disabling ends the hold at once
        fsm.disable_cal();
        held = 1'b0;
        sched_wait_origin = 1'b0;
        origin_after_hold = 1'b0;
        hold_released = 1'b0;
        unfit_valid = 1'b1;
        unfit_from = point;
        unfit_seq = swaps_expected;
      end else if (applied.cal_en && (!was_enabled || mode_change)) begin
        // enabled, the first batch starts with the first beat after the commit point
        fsm.restart();
        duty.restart();
        sched_wait_origin = 1'b1;
        origin_after_gap = mode_change;
        enable_cycle = point - 1;
        switch_enable_point = (!was_enabled && mode_change) ? point : 0;
      end
      note_cal_on(was_on, point + 1);
      if (mode_change) begin
        queue_mode(applied.mode, point);
        allow_gap(point + 1000);
      end
      c.state_after = fsm.state;
      c.store = store;
      c.bank = ref_build_bank(store, applied);
      set_fitness(c);
      push_swap(c);
      if (mode_change) drain_load_seq = swaps_expected;
    end
  endfunction

  // New bounds applied at a commit point re-clamp the store in the clock after it, also when the
  // load waits for a mode switch. The clamps count in clock point + 3.
  protected function void reclamp_store(bounds_t bounds, int unsigned point);
    int clamps = 0;
    if (bounds == applied.bounds) return;
    if (drain_load_due) take_drain_load();
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      chan_param_t value = ref_clamp_param(store[m], bounds);
      clamps += int'(value.gain != store[m].gain) + int'(value.offset != store[m].offset) +
          int'(value.skew != store[m].skew);
      store[m] = value;
    end
    log_commit_clamps(point + COMMIT_CLAMP_CLOCKS, clamps);
  endfunction

  protected function void load_store(request_t r, int unsigned count_at);
    last_commit_clamps = ref_commit_clamp_count(store, r.applied, r.ovr);
    store = ref_apply_commit(store, r.applied, r.ovr);
    applied = r.applied;
    log_commit_clamps(count_at, last_commit_clamps, r.write_cycle);
  endfunction

  // Rollback first and load second, both with the settings applied at that point. Their clamps
  // count in clock count_at.
  protected function void take_request(request_t r, int unsigned count_at);
    applied_t settings_in_force = r.apply ? r.applied : applied;
    if (r.rollback && r.apply) begin
      rollback_and_load(r, count_at);
      return;
    end
    if (r.rollback) rollback_store(settings_in_force, r.write_cycle, count_at);
    if (r.apply) load_store(r, count_at);
  endfunction

  // A rollback with a load gives every value once, from last-good, the override or the store,
  // and clamps it once, so an override value replaces the present one before the clamp counts.
  protected function void rollback_and_load(request_t r, int unsigned count_at);
    int clamps;
    store = rollback_load_result(r, clamps);
    applied = r.applied;
    last_commit_clamps = clamps;
    log_commit_clamps(count_at, clamps, r.write_cycle);
    rollbacks_modelled++;
  endfunction

  protected function store_t rollback_load_result(request_t r, output int clamps);
    store_t result;
    clamps = 0;
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      chan_param_t value = store[m];
      if (r.applied.stages.gain == STAGE_AUTO) value.gain = last_good[m].gain;
      if (r.applied.stages.offset == STAGE_AUTO) value.offset = last_good[m].offset;
      if (r.applied.stages.skew == STAGE_AUTO) value.skew = last_good[m].skew;
      if (r.applied.stages.gain == STAGE_OVERRIDE) value.gain = r.ovr[m].gain;
      if (r.applied.stages.offset == STAGE_OVERRIDE) value.offset = r.ovr[m].offset;
      if (r.applied.stages.skew == STAGE_OVERRIDE) value.skew = r.ovr[m].skew;
      result[m] = ref_clamp_param(value, r.applied.bounds);
      clamps += int'(value.gain != result[m].gain) + int'(value.offset != result[m].offset) +
          int'(value.skew != result[m].skew);
    end
    return result;
  endfunction

  // Clamps of the requests that a guard start at point takes, as guard_start counts them, with the
  // drain load of a mode change. They are logged in their own clocks, or as optional when the
  // guard start is not known.
  protected function void hidden_commit_clamps(int unsigned point, output bit apply,
                                               output bit rollback, input bit optional);
    request_t merged;
    int unsigned load_at = point + COMMIT_CLAMP_CLOCKS;
    int count;
    int reclamps = 0;
    store_t reclamped = store;
    apply = 1'b0;
    rollback = 1'b0;
    if (fold_guard_requests(point, merged) == 0) return;
    apply = merged.apply;
    rollback = merged.rollback;
    if (merged.apply) image_at(point, merged);

    // mode change, re-clamp at the point and the load in the drain
    if (merged.apply && merged.applied.mode != applied.mode) begin
      if (merged.applied.bounds != applied.bounds)
        for (int m = 0; m < NUM_CHANNELS; m++) begin
          reclamped[m] = ref_clamp_param(store[m], merged.applied.bounds);
          reclamps += int'(reclamped[m].gain != store[m].gain) +
              int'(reclamped[m].offset != store[m].offset) +
              int'(reclamped[m].skew != store[m].skew);
        end
      load_at = point + LATENCY + COMMIT_CLAMP_CLOCKS;
    end

    if (merged.rollback && merged.apply) begin
      store_t saved = store;
      store = reclamped;
      void'(rollback_load_result(merged, count));
      store = saved;
    end else if (merged.rollback)
      count = tic_ref_cal_pkg::ref_rollback_clamp_count(reclamped, last_good, applied);
    else count = ref_commit_clamp_count(reclamped, merged.applied, merged.ovr);
    if (optional) begin
      log_event(EV_CLAMP, point, load_at + READ_LAG_CLOCKS, reclamps + count, 1'b1);
      return;
    end
    log_commit_clamps(point + COMMIT_CLAMP_CLOCKS, reclamps);
    log_commit_clamps(load_at, count);
  endfunction

  // A request without a guard whose commit point P comes two clocks or more before the fall of
  // rst_ni keeps its clamps, though the model, which takes requests two clocks late, may not
  // have taken it when the fall stopped it.
  protected function void take_requests_before_reset();
    mode_e mode = next_mode;
    while (requests.size() != 0 && !applied.cal_en) begin
      int unsigned point = idle_point(requests[0].write_cycle + 1);
      if (point == NOT_SWAPPED || point + 2 > reset_cycle) break;
      take_one_request(merge_requests(point), point, point - 1);
    end
    if (released) next_mode = mode;
  endfunction

  // A rollback at a known commit point counts its clamps in clock count_at, and the others in a
  // window from lo.
  protected function void rollback_store(applied_t settings_in_force, int unsigned lo,
                                         int unsigned count_at = 0);
    int clamps;
    if (drain_load_due) take_drain_load();
    clamps = tic_ref_cal_pkg::ref_rollback_clamp_count(store, last_good, settings_in_force);
    store = tic_ref_cal_pkg::ref_rollback(store, last_good, settings_in_force);
    log_commit_clamps(count_at, clamps, lo);
    rollbacks_modelled++;
  endfunction

  protected function void push_swap(commit_t c);
    swaps_expected++;
    c.seq = swaps_expected;
    pending.push_back(c);
  endfunction

  // settings written up to a clock are in force at the framer from that clock on
  protected function void settings_until(int unsigned c);
    while (settings.size() != 0 && settings[0].cycle < c) begin
      if (settings[0].cfg != live.cfg && !settings[0].reset) cfg_changed_cycle = settings[0].cycle;
      live = settings.pop_front();
    end
  endfunction

  // The skew estimator compares the differences of clock c with the NOMINAL of clock c + 3, so
  // it takes writes up to access clock c + 2, ahead of the other settings.
  protected function void nominal_until(int unsigned c);
    settings_t s = live;
    foreach (settings[i]) begin
      if (settings[i].cycle >= c + 3) break;
      s = settings[i];
    end
    skew_est.nominal_min = longint'(s.nominal_min);
    skew_est.nominal_max = longint'(s.nominal_max);
  endfunction

  // CALIBRATION MODEL
  // One input clock, in order. The gocorr output is given for the clock that completes a beat.
  protected function lane_mask_t cal_clock(int unsigned c, bit beat_done, lanes_t g,
                                           ref_beat_in_t flags);
    phase_vec_t vec;
    tic_ref_cal_pkg::ref_skew_result_t skew_result;
    tic_ref_cal_pkg::ref_stats_t batch_stats;
    tic_ref_cal_pkg::ref_qual_beat_t qual_beat;
    bit guard, accum, last, period_last, first_beat;
    bit stats_closed, skew_closed;
    qual_cfg_t qual_spread = live.qual;
    longint slips_before, slips_now;
    int unsigned first_beat_clock;
    int unsigned probe = c + INGEST_LATENCY;  // the framer shows the beat of clock c here

    if (!inputs.exists(c) || !phases.exists(c)) return '0;
    settings_until(c);
    nominal_until(c);

    // ABORTS AND HOLDS
    qual_timing(c);
    if (held) take_held_requests(probe);

    // BATCH FRAMING
    // An enabling mode commit at the end of another drain has no old beat to start a guard on.
    if (c > switch_enable_point) switch_enable_point = 0;

    // After a hold the framer starts a guard with the first beat that it shows after the hold
    // falls, which in 8-way mode is a pair that starts at c.
    if (sched_wait_origin && origin_after_hold) begin
      if (hold_released && probe + ((seg_mode == MODE_8WAY) ? 1 : 0) > hold_end_at &&
          (seg_mode == MODE_16WAY || !beat_done)) begin
        if (!guard_seen(c))
          tb_fail($sformatf(
                  "sb: the hold falls in cycle %0d, the framer does not start a guard at input cycle %0d",
                  hold_end_at,
                  c
                  ));
        check_hold_origin(c);
        hold_released = 1'b0;
        sched_wait_origin = 1'b0;
        origin_after_hold = 1'b0;
        held = 1'b0;
        sched_on = 1'b1;
        batch_origin = c;
        guard_start(c);
        guard_first_due = 1'b1;
      end else if (guard_seen(c)) begin
        tb_fail($sformatf(
                "sb: the framer starts a guard at input cycle %0d, the model holds it %s",
                c,
                hold_released ? $sformatf("up to cycle %0d", hold_end_at) : "still"
                ));
      end
    end else if (sched_wait_origin && origin_after_gap && mode_changes.size() != 0 &&
                 c + MODE_DRAIN_CLOCKS < mode_changes[0].first) begin
      // The first batch waits for the first beat after the drain. A commit P with calibration
      // off that enables it and changes the mode starts a guard on the first old beat that
      // leaves the framer in P + 2 or later, which the drain then abandons. No other old beat
      // starts a guard.
      bit due = switch_enable_point != 0 && design_probes &&
                (seg_mode == MODE_16WAY || !beat_done) &&
                probe + ((seg_mode == MODE_8WAY) ? 1 : 0) >= switch_enable_point + 2;
      if (due) begin
        if (guard_seen(c)) begin
          early_guards++;
          $display("[%0d] sb: guard at input cycle %0d on an old beat of the mode commit at %0d",
                   last_cycle, c, switch_enable_point);
        end else
          tb_fail($sformatf(
                  "sb: the framer does not start a guard at input cycle %0d, the first old beat after the enabling mode commit at %0d",
                  c,
                  switch_enable_point
                  ));
        switch_enable_point = 0;
      end else if (guard_seen(c))
        tb_fail($sformatf(
                "sb: the framer starts a guard at input cycle %0d on an old beat, before the drain that ends with clock %0d",
                c,
                mode_changes[0].first - 1
                ));
    end else if (sched_wait_origin && guard_seen(c)) begin
      if (origin_after_gap && c != segment_first_clock)
        tb_fail($sformatf(
                "sb: first batch after a reset or mode change starts at input cycle %0d, the first beat is at %0d",
                c,
                segment_first_clock
                ));
      else if (!origin_after_gap && (c + INGEST_LATENCY < enable_cycle ||
                                     c > enable_cycle + COMMIT_IDLE_CLOCKS + 8))
        tb_fail($sformatf(
                "sb: first batch after enabling calibration in cycle %0d starts at input cycle %0d",
                enable_cycle,
                c
                ));
      sched_wait_origin = 1'b0;
      origin_after_hold = 1'b0;
      held = 1'b0;
      sched_on = 1'b1;
      batch_origin = c;
      cal_schedule = 1'b1;
      guard_start(c);
      guard_first_due = 1'b1;
    end else if (sched_on && c == last_at + 1) begin
      guard_start(c);
      guard_first_due = 1'b1;
    end else if (guard_seen(c)) begin
      tb_fail($sformatf("sb: the framer starts a guard at input cycle %0d, not expected", c));
    end
    if (sched_on && c == guard_at && !guard_seen(c))
      tb_fail($sformatf("sb: the framer does not start the expected guard at input cycle %0d", c));

    guard = sched_on && c < accum_at;
    accum = sched_on && duty.active && c >= accum_at && c <= last_at;
    last = accum && c == last_at;
    period_last = sched_on && c == last_at;
    first_beat_clock = accum_at + ((seg_mode == MODE_8WAY) ? 1 : 0);
    first_beat = accum && beat_done && c == first_beat_clock;

    // design review finding 17
    if (first_beat)
      foreach (pending[i])
      if (pending[i].update && pending[i].accum_first == c) begin
        tb_fail($sformatf(
                "sb: %s has not swapped by the first accumulated beat at input cycle %0d",
                pending[i].what,
                c
                ));
        pending[i].accum_first = c + 1000000;  // reported once
      end

    // the batch copy of the store is taken with the first accumulated beat
    if (first_beat) begin
      batch_copy = store;
      batch_hit  = 1'b0;
    end

    // QUALIFICATION
    qual_beat.impulse = '0;
    if (beat_done) begin
      qual_cfg_t cfg;
      if (guard_first_due) begin
        qual_guard_cond[c+3] = 1'b1;
        qual_impulse_anchor[c+10] = 1'b1;
        qual_other_anchor[c+12] = 1'b1;
      end
      cfg = qual_test_cfg(c);
      if (guard_first_due || first_beat) hold_model.restart_block();
      qual_beat = qual_check.push_beat(
          seg_mode,
          cfg,
          g,
          flags.clip,
          flags.invalid,
          flags.interf,
          guard_first_due,
          first_beat,
          accum && beat_done
      );
      guard_first_due = 1'b0;
      qual_spread = cfg;
      // The impulses count in clock c + 12, and a counter read shows the events up to the clock
      // before its setup clock, so they show from the read whose access clock is c + 14.
      if (qual_connected)
        log_event(EV_IMPULSE, c + IMPULSE_EVENT_CLOCKS + READ_LAG_CLOCKS,
                  c + IMPULSE_EVENT_CLOCKS + READ_LAG_CLOCKS, qual_beat.impulses);
    end

    // The estimators are idle while calibration is off, and the guard before the first
    // accumulation refills everything they carry from one clock to the next.
    if (!sched_on && !sched_wait_origin) begin
      if (beat_done) push_qual(c, qual_beat, accum);
      return qual_beat.impulse;
    end

    // SKEW ESTIMATOR
    vec.valid = inputs[c].adc_valid;
    vec.mode = seg_mode;
    vec.first = clock_first;
    vec.phase = phases[c];
    clock_first = 1'b0;
    slips_before = skew_est.slips_so_far();
    skew_closed = skew_est.push_clock(vec, accum, last, skew_abort_due, skew_result);
    skew_abort_due = 1'b0;
    slips_now = (skew_closed ? skew_result.slips : skew_est.slips_so_far()) - slips_before;
    if (slips_now > 0)
      log_event(EV_SLIP, c + SLIP_EVENT_CLOCKS + READ_LAG_CLOCKS,
                c + SLIP_EVENT_CLOCKS + READ_LAG_CLOCKS, slips_now);

    // A slip is a sample cause of the beat of its clock. In 8-way mode that beat completes on
    // the next clock.
    if (accum && skew_est.slip_cause) slip_due = 1'b1;
    if (beat_done) begin
      if (slip_due) qual_beat.causes[CAUSE_SLIP] = 1'b1;
      slip_due = 1'b0;
      push_qual(c, qual_beat, accum);
    end

    // GAIN AND OFFSET STATISTICS
    stats_closed = 1'b0;
    if (beat_done) begin
      beat_t beat = '0;
      beat.data = g;
      beat.side.valid = 1'b1;
      beat.side.slot = 1'b1;
      beat.side.mode = seg_mode;
      beat.side.guard = guard;
      beat.side.batch_first = first_beat;
      beat.side.batch_last = last;
      stats_closed = stats.push_beat(beat, batch_stats);
    end

    // IDLE PERIOD
    if (period_last && !duty.active) begin
      if (last_probe.exists(probe))
        tb_fail($sformatf("sb: batch_last in an idle period at input cycle %0d", c));
      duty.period_end();
    end

    if (last && duty.active) begin
      duty.period_end();
      if (!skew_closed || !stats_closed)
        tb_fail($sformatf("sb: model statistics did not close at input cycle %0d", c));
      if (!last_probe.exists(probe))
        tb_fail($sformatf("sb: the framer does not end the batch at input cycle %0d", c));
      log_event(EV_BATCH, c + BATCH_EVENT_CLOCKS + READ_LAG_CLOCKS,
                c + BATCH_EVENT_CLOCKS + READ_LAG_CLOCKS);
      update_ready = 1'b1;
      update_stats = batch_stats;
      update_skew = skew_result;
      update_cfg = batch_cfg;
      update_batch = batch_index;
      update_accum_first = accum_at;
      update_accum_last = last_at;

      // BATCH-END REJECTS
      update_rejected = tic_ref_cal_pkg::ref_spread_reject(
          seg_mode,
          qual_spread,
          int'(batch_cfg.depth_log2),
          fsm.track_limit(),
          batch_stats.highpass,
          batch_stats.offset,
          skew_result.interval
      );
      update_qual = qual_spread;
      update_track_limit = fsm.track_limit();
      if (batch_hit) update_rejected = 3'b111;
      if (!qual_connected) update_rejected = 3'b000;
      batch_hit = 1'b0;
    end
    return qual_beat.impulse;
  endfunction

  // QUALIFICATION SETTINGS
  // register values in clock t, from the writes whose access clock is before it
  protected function qual_cfg_t qual_register(int unsigned t);
    qual_cfg_t value = '0;
    foreach (qual_writes[i]) begin
      if (qual_writes[i].cycle >= t) break;
      value = qual_writes[i].qual;
    end
    return value;
  endfunction

  protected function bit qual_off(int unsigned t);
    return !cal_on_at(t) || (qual_off_from != 0 && t >= qual_off_from);
  endfunction

  protected function bit qual_hold(int unsigned t);
    if (t <= hold_time) return hold_expected.exists(t) && hold_expected[t];
    return qual_hold_ahead.exists(t) && qual_hold_ahead[t];
  endfunction

  // the copy takes the registers of the clock before while calibration is off, a drain runs, the
  // hold is high or the framer starts a guard
  protected function bit qual_copy_takes(int unsigned t);
    if (qual_off(t) || qual_hold(t) || qual_guard_cond.exists(t)) return 1'b1;
    if (drain_end != 0 && t + MODE_DRAIN_CLOCKS > drain_end && t <= drain_end) return 1'b1;
    return qual_guard_next != 0 && t == qual_guard_next;
  endfunction

  // one clock on: the copy and the two test values of clock q.clock + 1
  protected function void qual_step(ref qual_track_t q);
    int unsigned t = q.clock + 1;
    qual_cfg_t   copy_before = q.copy;
    if (qual_copy_takes(q.clock)) q.copy = qual_register(q.clock - 1);
    if (qual_off(t) || qual_hold(t - 1) || qual_impulse_anchor.exists(t)) q.impulse = copy_before;
    if (qual_off(t) || qual_hold(t - 1) || qual_other_anchor.exists(t)) q.other = copy_before;
    q.clock = t;
  endfunction

  // The settings of the tests of the beat of input clock c. The clocks up to the hold model's
  // are settled, and the later ones up to the count tests are predicted.
  protected function qual_cfg_t qual_test_cfg(int unsigned c);
    qual_cfg_t   cfg;
    qual_cfg_t   tone;
    qual_track_t q;
    if (qual_known.clock + 4096 < c) begin
      // after a long gap, such as a reset, the copy starts from the registers
      qual_known.clock = c - 16;
      qual_known.copy = qual_register(c - 16);
      qual_known.impulse = qual_known.copy;
      qual_known.other = qual_known.copy;
    end
    qual_off_from   = 0;
    qual_guard_next = 0;
    qual_hold_ahead.delete();
    while (qual_known.clock < hold_time) qual_step(qual_known);
    while (qual_writes.size() > 1 && qual_writes[1].cycle + 4 < qual_known.clock)
    void'(qual_writes.pop_front());
    if (qual_writes.size() == 1 && qual_writes[0].cycle + 4 < qual_known.clock &&
        qual_known.copy == qual_writes[0].qual && qual_known.impulse == qual_writes[0].qual &&
        qual_known.other == qual_writes[0].qual)
      return qual_known.copy;

    qual_predict(c, c + 12);
    q = qual_known;
    while (q.clock < c + 10) qual_step(q);
    cfg = q.impulse;
    while (q.clock < c + 11) qual_step(q);
    tone = q.other;
    qual_step(q);
    cfg.clip_limit = q.other.clip_limit;
    cfg.impulse_limit = q.other.impulse_limit;
    cfg.tone_fraction = tone.tone_fraction;
    cfg.tone_shift = tone.tone_shift;
    cfg.power_floor = tone.power_floor;
    cfg.spread_gain = q.other.spread_gain;
    cfg.spread_offset = q.other.spread_offset;
    cfg.spread_skew = q.other.spread_skew;
    cfg.spread_offset_track = q.other.spread_offset_track;
    return cfg;
  endfunction

  // The hold levels after the hold model's clock, the next guard start and a commit at it that
  // turns calibration off, as far as the model knows them now.
  protected function void qual_predict(int unsigned c, int unsigned last);
    tic_ref_cal_pkg::tic_ref_hold ahead;
    if (sched_on && !held) begin
      int unsigned first = last_at + 1 + ((seg_mode == MODE_8WAY) ? 1 : 0);
      int unsigned point = first + INGEST_LATENCY;
      if (first > c && first + 3 <= last) begin
        qual_guard_next = first + 3;
        foreach (requests[i])
        if (requests[i].write_cycle < point && requests[i].apply)
          qual_off_from = requests[i].applied.cal_en ? 0 : last_at + 1 + INGEST_LATENCY + 1;
      end
    end
    if (!qual_connected) return;
    ahead = new hold_model;
    for (int unsigned t = hold_time + 1; t <= last; t++)
    qual_hold_ahead[t] = ahead.step(longint'(t), !qual_off(t)).hold;
  endfunction

  // QUALIFICATION TIMING
  // A beat reaches tic_qual as it leaves gocorr. Its causes go to the hold model, and a cause on
  // an accumulated beat rejects the whole batch.
  protected function void push_qual(int unsigned c, tic_ref_cal_pkg::ref_qual_beat_t qual_beat,
                                    bit accum);
    cause_mask_t block_mask = cause_mask_t'((1 << CAUSE_TONE) | (1 << CAUSE_POWER));
    if (!qual_connected) return;
    if (qual_beat.causes != '0 || qual_beat.block_hit) last_dirty = c;
    if (qual_beat.causes != '0 && accum) batch_hit = 1'b1;
    hold_model.push_beat(longint'(c) + INGEST_LATENCY + GOCORR_LATENCY,
                         qual_beat.causes & ~block_mask, qual_beat.block_hit,
                         qual_beat.block_done, qual_beat.causes & block_mask);
  endfunction

  // the state moved to or from off, as the framer sees it from clock at
  protected function void note_cal_on(bit was_on, int unsigned at);
    if (was_on == (fsm.state != CAL_OFF)) return;
    cal_on_before = was_on;
    cal_on_change = at;
  endfunction

  protected function bit cal_on_at(int unsigned t);
    if (t < cal_on_change) return cal_on_before;
    return fsm.state != CAL_OFF;
  endfunction

  // Aborts and holds up to the clock in which the framer shows the beat of input clock c. Every
  // beat that acts by then has been pushed, because a beat's causes take 13 clocks from its input
  // clock. A predicted abort acts on the framer from the next beat on, which the model takes at
  // the clock whose beat the framer shows after it.
  protected function void qual_timing(int unsigned c);
    int unsigned upto = c + INGEST_LATENCY;
    while (hold_time < upto) begin
      tic_ref_cal_pkg::ref_hold_step_t step;
      // A commit point that turns calibration off drops the hold in the clock after it, so the
      // aborts and held requests of the clocks before act before this clock is predicted.
      take_aborts(c, hold_time);
      if (held) take_held_requests(hold_time + 1);
      hold_time++;
      step = hold_model.step(longint'(hold_time), qual_connected && cal_on_at(hold_time));
      hold_expected[hold_time] = step.hold;
      if (step.abort) begin
        abort_due[hold_time] = step.causes;
        abort_expected[hold_time] = 1'b1;
        aborts_predicted++;
      end
      if (step.hold_end) begin
        hold_released = 1'b1;
        hold_end_at = hold_time;
        hold_ends_predicted++;
      end
      if (hold_time >= 4096) begin
        if (hold_expected.exists(hold_time - 4096)) hold_expected.delete(hold_time - 4096);
        if (abort_expected.exists(hold_time - 4096)) abort_expected.delete(hold_time - 4096);
      end
    end

    // DESIGN AGAINST MODEL
    while (abort_scan < upto - 1) begin
      bit design_abort, model_abort;
      abort_scan++;
      if (abort_scan < compare_from) continue;
      design_abort = abort_probe.exists(abort_scan);
      model_abort  = abort_expected.exists(abort_scan);
      if (design_abort && !model_abort)
        tb_fail($sformatf("sb: the design aborts in cycle %0d, the model predicts no abort there",
                          abort_scan));
      else if (model_abort && !design_abort)
        tb_fail($sformatf(
                "sb: the model predicts an abort in cycle %0d (causes %b), the design does not abort",
                abort_scan,
                abort_due.exists(abort_scan) ? abort_due[abort_scan] : '0
                ));
    end
    while (hold_scan < upto - 1) begin
      bit agree;
      hold_scan++;
      if (hold_scan < compare_from || !hold_probe.exists(hold_scan) ||
          !hold_expected.exists(hold_scan))
        continue;
      agree = hold_probe[hold_scan] == hold_expected[hold_scan];
      if (!agree && !hold_mismatch)
        tb_fail($sformatf(
                "sb: hold %0d in cycle %0d, the model expects %0d",
                hold_probe[hold_scan],
                hold_scan,
                hold_expected[hold_scan]
                ));
      hold_mismatch = !agree;
    end

    take_aborts(c, upto - 1);
  endfunction

  // FRAMER
  protected function void take_aborts(int unsigned c, int unsigned last);
    int unsigned q;
    while (abort_due.first(q) && q <= last) begin
      cause_mask_t causes = abort_due[q];
      abort_due.delete(q);
      take_abort(c, q, causes);
    end
  endfunction

  protected function void take_abort(int unsigned c, int unsigned q, cause_mask_t causes);
    tic_ref_cal_pkg::ref_cal_events_t outcome;
    cal_state_e prior_state = fsm.state;
    int unsigned point;
    bit need_rollback;
    bit waiting;
    aborts_seen++;
    abort_origin = prior_state;
    hold_from = q;
    abort_rollback_waits = 1'b0;
    $display("[%0d] sb: abort in cycle %0d, causes %b, state %s", last_cycle, q, causes,
             prior_state.name());

    // EVENTS
    log_event(EV_ABORT, q - 2, q + 8);
    for (int i = 0; i < NUM_CAUSES; i++)
    if (causes[i]) log_event(event_e'(int'(EV_ABORT_CLIP) + i), q - 2, q + 8);

    // COMMIT OR UPDATE OUTCOME IN THE SAME CLOCK
    // A commit point in the clock of the abort that disables calibration or changes the mode
    // leaves the state to the commit, and once calibration is off no abort may come. An update
    // whose outcome is not in force before the abort's clock leaves the state in hold.
    if (!applied.cal_en) begin
      if (q != last_point || !last_point_restart)
        tb_fail($sformatf("sb: the design aborts in cycle %0d with calibration off", q));
      return;
    end
    // A request pending at the abort with no update running takes its commit point in the abort's
    // own clock, because the hold is high from there.
    if ((q == last_point && last_point_restart) || held_point_restarts(q)) outcome = '0;
    else begin
      undo_running_outcome(q);
      prior_state = fsm.state;
      abort_origin = prior_state;
      outcome = fsm.abort();
    end
    log_event(EV_HOLD, q - 2, q + 24, longint'(outcome.entered_hold));
    if (fsm.state != prior_state) log_state(q - 2, q + 24, fsm.state);
    // An update taken at the guard start may not have swapped yet, so the design can still be
    // in the state before it.
    if (prior_state == CAL_TRACK ||
        (pending.size() != 0 && pending[$].update && pending[$].state_before == CAL_TRACK)) begin
      unfit_valid = 1'b1;
      unfit_from  = q - INGEST_LATENCY;
      unfit_seq   = swaps_expected;
    end

    // FRAMER
    // A batch whose last beat has left the framer still gives its update, without a commit point.
    // The period in progress is abandoned from the beat of clock c on.
    if (update_ready) update_alone(q - INGEST_LATENCY);
    if (sched_on && c <= last_at) begin
      duty.period_abandoned();
      stats.abort();
      skew_abort_due = 1'b1;
      qual_check.end_batch();
      batch_hit = 1'b0;
    end
    sched_on = 1'b0;
    sched_wait_origin = 1'b1;
    origin_after_hold = 1'b1;
    held = 1'b1;
    if (!(hold_released && hold_end_at > q)) hold_released = 1'b0;

    // ROLLBACK
    // The abort's rollback waits for an update that is still running, and a rejected update's own
    // rollback serves it.
    // It merges with a pending host rollback only, and a pending commit without one swaps first.
    // Requests written before the hold take their commit point at the abort, or after the swap of
    // an update still running then, and count their bound from there.
    need_rollback = applied.rollback_auto && !(running_update(q) && last_update_rolled_back);
    // An abort from the guard start up to the commit point of a host rollback that the guard
    // takes, that point included, merges into that rollback and its swap.
    if (need_rollback && host_rollback_point != 0 && q >= host_rollback_from &&
        q <= host_rollback_point) begin
      $display(
          "[%0d] sb: the rollback of the abort in cycle %0d merges with the host rollback at %0d",
          last_cycle, q, host_rollback_point);
      need_rollback = 1'b0;
    end
    point = held_point(q);
    waiting = 1'b0;
    foreach (requests[i]) if (requests[i].write_cycle < q) waiting = 1'b1;
    if (waiting && point > q) begin
      held_rollback_due = need_rollback;
      return;
    end
    if (waiting) begin
      commit_held(q, need_rollback);
      return;
    end
    if (need_rollback) begin
      commit_t entry = blank_commit();
      entry.write_cycle = running_update(q) ? last_update_guard + UPDATE_SWAP_CLOCKS : q;
      if (drain_end >= entry.write_cycle) begin
        defer_drain_rollback(entry.write_cycle, q);
        return;
      end
      entry.rollback = 1'b1;
      entry.what = $sformatf("automatic rollback after the abort in cycle %0d", q);
      abort_rollback_undo = store;
      abort_rollback_event = events[EV_CLAMP].size();
      rollback_store(applied, q);
      if (events[EV_CLAMP].size() == abort_rollback_event) abort_rollback_event = -1;
      entry.state_after = fsm.state;
      entry.store = store;
      entry.bank = ref_build_bank(store, applied);
      set_fitness(entry);
      push_swap(entry);
      abort_rollback_waits = running_update(q);
      abort_rollback_seq   = swaps_expected;
      abort_rollback_guard = last_update_guard;
    end
  endfunction

  // A host ROLLBACK that is written up to the swap of the update that an abort's rollback waits
  // for merges with that rollback, whose commit point is the clock after that swap. A ROLLBACK
  // alone joins the rollback's swap. With APPLY the request keeps that commit point, and the
  // abort's rollback goes into its one build and swap instead of a swap of its own.
  protected function void merge_waiting_rollback();
    while (abort_rollback_waits && requests.size() != 0) begin
      int unsigned swap_clock = update_swap_clock();
      if (swap_clock == NOT_SWAPPED && last_update_guard == abort_rollback_guard) return;
      if (last_update_guard != abort_rollback_guard || !requests[0].rollback ||
          requests[0].at_release || requests[0].write_cycle > swap_clock) begin
        abort_rollback_waits = 1'b0;
        return;
      end
      if (requests[0].apply) begin
        withdraw_abort_rollback(requests[0].what);
        abort_rollback_waits = 1'b0;
        return;
      end
      $display("[%0d] sb: %s merges with the automatic rollback after the update's swap in %0d",
               last_cycle, requests[0].what, swap_clock);
      foreach (pending[i])
      if (pending[i].seq == abort_rollback_seq)
        pending[i].what = {pending[i].what, " + ", requests[0].what};
      void'(requests.pop_front());
    end
  endfunction

  // The abort's rollback, modelled at the abort as the last swap, is taken back so that the
  // request restores last-good from the store after the update's swap.
  protected function void withdraw_abort_rollback(string what);
    if (pending.size() == 0 || pending[$].seq != abort_rollback_seq) begin
      tb_fail($sformatf("sb: %s meets an abort's rollback that is not the last swap, not modelled",
                        what));
      return;
    end
    $display("[%0d] sb: the automatic rollback of %s merges into %s", last_cycle,
             pending[$].what, what);
    void'(pending.pop_back());
    swaps_expected--;
    rollbacks_modelled--;
    store = abort_rollback_undo;
    if (abort_rollback_event >= 0 && abort_rollback_event < events[EV_CLAMP].size())
      events[EV_CLAMP].delete(abort_rollback_event);
  endfunction

  // Held requests written before the commit point, with the abort's rollback when it is due. The
  // rollback merges with a pending host rollback only, and otherwise swaps after the commit.
  protected function void commit_held(int unsigned point, bit abort_rollback);
    bit merge = 1'b0;
    foreach (requests[i]) if (requests[i].rollback && requests[i].write_cycle < point) merge = 1'b1;
    merge &= abort_rollback;
    take_held(point, merge);
    if (abort_rollback && !merge && drain_end >= point) defer_drain_rollback(point, hold_from);
    else if (abort_rollback && !merge) begin
      commit_t entry = blank_commit();
      entry.write_cycle = point;
      entry.rollback = 1'b1;
      entry.what = $sformatf("automatic rollback after the abort in cycle %0d", hold_from);
      rollback_store(applied, point);
      entry.state_after = fsm.state;
      entry.store = store;
      entry.bank = ref_build_bank(store, applied);
      set_fitness(entry);
      push_swap(entry);
    end
  endfunction

  protected function void defer_drain_rollback(int unsigned write_cycle, int unsigned abort_cycle);
    drain_rollback_due = 1'b1;
    drain_rollback_point = drain_end + 1;
    drain_rollback_write = write_cycle;
    drain_rollback_what = $sformatf("automatic rollback after the abort in cycle %0d", abort_cycle);
  endfunction

  // The rollback restores last-good and a commit written during the drain loads on top, both with
  // the settings of that commit, in one build and one swap.
  protected function void take_drain_rollback();
    int unsigned point = drain_rollback_point;
    if (!drain_rollback_due || last_cycle < point + 2) return;
    drain_rollback_due = 1'b0;
    if (drain_load_due) take_drain_load();
    if (requests.size() != 0 && requests[0].write_cycle < point) begin
      request_t r = merge_requests(point);
      r.what = {drain_rollback_what, " + ", r.what};
      r.rollback = 1'b1;
      take_one_request(r, point, drain_end);
    end else begin
      commit_t entry = blank_commit();
      entry.write_cycle = drain_rollback_write;
      entry.bound_from = drain_end;
      entry.rollback = 1'b1;
      entry.what = drain_rollback_what;
      rollback_store(applied, drain_rollback_write, point + COMMIT_CLAMP_CLOCKS);
      entry.state_after = fsm.state;
      entry.store = store;
      entry.bank = ref_build_bank(store, applied);
      set_fitness(entry);
      push_swap(entry);
    end
  endfunction

  // While held, a request takes its commit point in the clock after its write, or in the clock
  // after the swap of an update or commit still in flight then. A hold that has fallen by that
  // clock leaves the request to the guard that follows.
  protected function void take_held_requests(int unsigned probe);
    int unsigned from;
    int unsigned point;
    take_drain_rollback();
    if (drain_rollback_due) return;
    if (!applied.cal_en || reset_pending) begin
      take_idle_requests();
      return;
    end
    if (requests.size() == 0 || requests[0].write_cycle >= probe) return;
    merge_waiting_rollback();
    if (requests.size() == 0 || requests[0].write_cycle >= probe) return;
    from = requests[0].write_cycle + 1;
    if (hold_from > from) from = hold_from;
    point = held_point(from);
    if (point >= probe) return;
    if (hold_expected.exists(point) && !hold_expected[point]) return;
    commit_held(point, held_rollback_due);
    held_rollback_due = 1'b0;
  endfunction

  // first clock from t on with no update running and no swap or drain in flight
  protected function int unsigned held_point(int unsigned t);
    int unsigned point = held_commit_point(t);
    if (point >= NOT_SWAPPED) return NOT_SWAPPED;
    return idle_point(point);
  endfunction

  // the requests written before an abort disable calibration or change the mode at its clock
  protected function bit held_point_restarts(int unsigned q);
    bit apply = 1'b0;
    applied_t requested;
    if (update_ready || held_point(q) != q) return 1'b0;
    foreach (requests[i])
    if (requests[i].write_cycle < q && requests[i].apply) begin
      apply = 1'b1;
      requested = requests[i].applied;
    end
    return apply && (!requested.cal_en || requested.mode != applied.mode);
  endfunction

  // swap clock of the last update, or a clock far ahead while the design has not swapped it
  protected function int unsigned update_swap_clock();
    if (last_swapped_guard == last_update_guard) return last_update_swap;
    foreach (pending[i])
    if (pending[i].update && pending[i].guard == last_update_guard) begin
      if (design_swaps.size() > i) return design_swaps[i].cycle - 1;
      return NOT_SWAPPED;
    end
    return 0;
  endfunction

  // Swap clock of the last commit taken with calibration off or while held, 0 when none is in
  // flight, or a clock far ahead while the design has not swapped it yet.
  protected function int unsigned earlier_swap_clock();
    int last = pending.size() - 1;
    if (last < 0 || pending[last].cal_en) return 0;
    if (design_swaps.size() > last) return design_swaps[last].cycle - 1;
    return NOT_SWAPPED;
  endfunction

  // Clock of the last swap, or NOT_SWAPPED while the design has not made it yet. The model takes
  // a held request up to LATENCY clocks late, so a swap that the output has already shown still
  // counts. A gate-level run has no swap probe, so there it waits for the output to show the swap
  // and then takes the clock after the write.
  protected function int unsigned last_swap_clock();
    int last = pending.size() - 1;
    if (last < 0) return popped_swap;
    if (design_swaps.size() > last) return design_swaps[last].cycle - 1;
    return NOT_SWAPPED;
  endfunction

  // a commit point in the hold at clock t waits for the swap of an update still running
  protected function int unsigned held_commit_point(int unsigned t);
    int unsigned swap_clock;
    if (updates_done == 0 || t < last_update_guard + INGEST_LATENCY) return t;
    swap_clock = update_swap_clock();
    return (swap_clock >= t) ? swap_clock + 1 : t;
  endfunction

  // The outcome of an update takes effect in the clock after its swap, so an abort whose own
  // clock is not later than the swap comes first, and the update then leaves the state in hold.
  protected function void undo_running_outcome(int unsigned q);
    int unsigned swap_clock = q + 1000;
    if (updates_done == 0 || q < last_update_guard + INGEST_LATENCY) return;
    if (last_swapped_guard == last_update_guard) swap_clock = last_update_swap;
    foreach (pending[i])
    if (pending[i].update && pending[i].guard == last_update_guard) begin
      if (design_swaps.size() > i) swap_clock = design_swaps[i].cycle - 1;
      if (swap_clock >= q) begin
        pending[i].entered_track = 1'b0;
        pending[i].entered_hold = 1'b0;
        pending[i].state_after = pending[i].state_before;
        pending[i].coef_ok = 0;
      end
    end
    if (swap_clock < q) return;
    fsm.state = pre_update_state;
    fsm.resume = pre_update_resume;
    fsm.run = pre_update_run;
    $display("[%0d] sb: abort in cycle %0d comes before the outcome of the update at guard %0d",
             last_cycle, q, last_update_guard);
  endfunction

  // an abort from the update's commit point up to its swap, which may already be on the output
  protected function bit abort_before_outcome(commit_t c, int unsigned swap_clock);
    if (!c.update || c.accum_first > c.guard + GUARD_CLOCKS + 1) return 1'b0;
    for (int unsigned q = c.guard + INGEST_LATENCY; q <= swap_clock; q++)
    if (abort_probe.exists(q)) return 1'b1;
    return 1'b0;
  endfunction

  protected function void update_alone(int unsigned c);
    commit_t entry = blank_commit();
    cal_update(entry, c);
    update_ready = 1'b0;
    // The abort has already moved the state, and an update running at an abort leaves it in hold
    // with the run at 0, accepted or not.
    fsm.state = pre_update_state;
    fsm.resume = pre_update_resume;
    fsm.run = pre_update_run;
    entry.entered_track = 1'b0;
    entry.entered_hold = 1'b0;
    entry.cal_en = 1'b1;
    entry.guard = c;
    entry.accum_first = c + 1000000;
    entry.write_cycle = c;
    entry.what = $sformatf("update of batch %0d after an abort", entry.batch);
    if (update_retry) void'(duty.retry(1'b0, 1'b1));
    update_retry = 1'b0;
    entry.state_after = fsm.state;
    entry.store = store;
    entry.bank = ref_build_bank(store, applied);
    set_fitness(entry);
    push_swap(entry);
  endfunction

  localparam int UPDATE_SWAP_CLOCKS = 178;

  // an update taken at a guard start may not have swapped by cycle q
  protected function bit running_update(int unsigned q);
    return updates_done != 0 && q < last_update_guard + INGEST_LATENCY + UPDATE_SWAP_CLOCKS;
  endfunction

  // the first guard after a hold, against the bound after the last disturbed beat
  // A drain in the hold drops the partial sub-block, so the bound counts from the first beat
  // after it.
  protected function void check_hold_origin(int unsigned g);
    int unsigned probe = g + INGEST_LATENCY;
    int unsigned from = (segment_first_clock > last_dirty) ? segment_first_clock : last_dirty;
    int unsigned latest = from + GOCORR_LATENCY + 2 * GUARD_CLOCKS + 11;
    // The framer takes the hold in the clock before it shows the guard beat, and a new abort may
    // raise it again in the clock that shows it.
    if (hold_probe.exists(probe - 1) && hold_probe[probe-1])
      tb_fail($sformatf("sb: the framer starts a guard at input cycle %0d with the hold high", g));
    // A beat disturbed just before the guard reaches tic_qual after the framer has started it,
    // and its abort then restarts that guard.
    if (g < last_dirty + GUARD_CLOCKS && g >= last_dirty + GOCORR_LATENCY + 6)
      tb_fail($sformatf(
              "sb: the framer starts a guard at input cycle %0d, less than a clean sub-block after the disturbed beat at %0d",
              g,
              last_dirty
              ));
    if (g > latest)
      tb_fail($sformatf(
              "sb: the framer starts a guard at input cycle %0d after the hold, the disturbed beat at %0d allows %0d",
              g,
              from,
              latest
              ));
  endfunction

  // u_ingest hold, abort and batch end, by the cycle of the framer
  function void design_framer(int unsigned cycle, bit abort_seen, bit hold, bit batch_last);
    if (abort_seen) abort_probe[cycle] = 1'b1;
    hold_probe[cycle] = hold;
    if (batch_last) last_probe[cycle] = 1'b1;
    if (cycle >= 4096) begin
      if (abort_probe.exists(cycle - 4096)) abort_probe.delete(cycle - 4096);
      if (hold_probe.exists(cycle - 4096)) hold_probe.delete(cycle - 4096);
      if (last_probe.exists(cycle - 4096)) last_probe.delete(cycle - 4096);
    end
  endfunction

  // Requests that a commit point takes, those at the head of the queue written before it or
  // pending from a core release, merged into one. Their number is returned and they stay queued.
  protected function int fold_guard_requests(int unsigned point, output request_t merged);
    int count = 0;
    int unsigned image_from = 0;
    while (count < requests.size() &&
           (requests[count].write_cycle < point || requests[count].at_release)) begin
      request_t r = requests[count];
      if (count == 0) begin
        merged = r;
        image_from = r.write_cycle;
      end else begin
        merged.rollback |= r.rollback;
        merged.at_release |= r.at_release;
        merged.write_cycle = r.write_cycle;
        if (r.apply && r.write_cycle >= image_from) begin
          image_from = r.write_cycle;
          merged.applied = r.applied;
          merged.ovr = r.ovr;
        end
        merged.apply |= r.apply;
      end
      count++;
    end
    return count;
  endfunction

  // commit point, the update of the batch that just ended, and the start of the next batch
  protected function void guard_start(int unsigned c);
    commit_t entry = blank_commit();
    bit took = 1'b0;
    bit mode_change = 1'b0;
    bit disabled = 1'b0;
    bit rolled_back = 1'b0;
    bit applied_commit = 1'b0;
    string took_what = "";
    request_t merged;
    int unsigned point = c + INGEST_LATENCY + ((seg_mode == MODE_8WAY) ? 1 : 0);
    int unsigned earlier = earlier_swap_clock();

    // COMMIT BEHIND AN EARLIER SWAP
    // A request that meets the build of a commit taken with calibration off or while held keeps
    // this guard, with its commit point in the clock after that swap. The model runs LATENCY
    // clocks behind the input, so the swap and every write before it must already be known.
    if (requests.size() != 0 && earlier >= point) begin
      if (earlier + 3 > last_cycle)
        tb_fail($sformatf(
                "sb: a commit at the guard start at %0d waits for a swap that the design has not made by cycle %0d, not modelled",
                c,
                last_cycle
                ));
      else point = earlier + 1;
    end

    // HOST COMMITS AND ROLLBACKS
    // The commit point is the clock in which the first guard beat leaves the framer. Every
    // request written before it merges into one rollback, then one load with the settings and
    // OVR_* of that clock. A write in that clock or later waits for the next commit point. A
    // mode change moves the load and the rollback into the drain, LATENCY clocks on, where they
    // take the OVR_* of that clock.
    repeat (fold_guard_requests(point, merged)) begin
      request_t r = requests.pop_front();
      took_what = (took_what == "") ? r.what : {took_what, " + ", r.what};
      took = 1'b1;
    end
    if (took) begin
      if (merged.apply) begin
        image_at(point, merged);
        mode_change = merged.applied.mode != applied.mode;
        disabled = !merged.applied.cal_en;
      end
      entry.write_cycle = merged.write_cycle;
      // a rollback that waits for a mode switch acts in the drain with the load, and its clamps
      // count from the commit point
      merged.write_cycle = c;
      if (mode_change) begin
        reclamp_store(merged.applied.bounds, point);
        applied = merged.applied;
        drain_load_due = 1'b1;
        drain_load = merged;
        drain_load_clock = point + LATENCY;
        drain_load_from = 0;
        drain_end = point + MODE_DRAIN_CLOCKS;
      end else take_request(merged, point + COMMIT_CLAMP_CLOCKS);
      rolled_back = merged.rollback;
      applied_commit = merged.apply;
      last_point = point;
      if (rolled_back) begin
        host_rollback_from  = c + INGEST_LATENCY;
        host_rollback_point = point;
      end
      last_point_restart = mode_change || disabled;
    end
    entry.rollback = rolled_back;
    entry.commit_done = applied_commit;

    // The end of a register-file reset is exact, so only host writes near a guard are ambiguous.
    foreach (settings[i])
    if (settings[i].cycle < c + 8 && !settings[i].reset &&
        (settings[i].cfg != live.cfg || settings[i].qual != live.qual))
      tb_fail($sformatf(
              "sb: batch settings written in cycle %0d, within 8 clocks of the guard start at %0d, are not predicted",
              settings[i].cycle,
              c
              ));
    if (cfg_changed_cycle + 8 >= c)
      tb_fail($sformatf(
              "sb: batch settings written in cycle %0d, within 8 clocks of the guard start at %0d, are not predicted",
              cfg_changed_cycle,
              c
              ));

    // UPDATE OF THE BATCH THAT ENDED
    // A host rollback drops the update, and the state and the run stay as they were.
    entry.host = took;
    if (update_ready && !mode_change && !disabled && !rolled_back) begin
      cal_update(entry, c);
    end else if (update_ready) begin
      // A dropped update still runs its divisions in the mode of its own batch, so their
      // overflow is reported as for a used one.
      tic_ref_cal_pkg::chan_sums_t steps;
      bit gain_ovf;
      bit skew_ovf;
      tic_ref_cal_pkg::ref_gain_steps(update_skew.mode, update_stats.highpass,
                                      int'(update_cfg.mu_gain), steps, gain_ovf);
      tic_ref_cal_pkg::ref_skew_steps(update_skew, store, int'(update_cfg.mu_skew), steps,
                                      skew_ovf);
      log_event(EV_DIV_OVF, c, c + GUARD_CLOCKS,
                longint'(gain_ovf || (update_skew.ok && skew_ovf)));
    end
    update_ready = 1'b0;

    if (disabled) begin
      bit was_on = fsm.state != CAL_OFF;
      fsm.disable_cal();
      note_cal_on(was_on, c + INGEST_LATENCY + 1);
      unfit_valid = 1'b1;
      unfit_from  = c;
      unfit_seq   = swaps_expected;
    end else if (mode_change) fsm.restart();

    // NEXT BATCH
    if (!disabled && !mode_change) begin
      batch_cfg = live.cfg;
      if (duty.guard_start(int'(batch_cfg.duty))) batch_index++;
      guard_at = c;
      accum_at = c + GUARD_CLOCKS;
      last_at = accum_at + (1 << int'(batch_cfg.depth_log2)) - 1;
      batch_period = GUARD_CLOCKS + (1 << int'(batch_cfg.depth_log2));

      // a rejected update ends in this guard and retries an idle period at once
      if (update_retry && duty.retry(1'b1, 1'b0)) batch_index++;
    end
    update_retry = 1'b0;

    if (took || entry.update) begin
      entry.host = took;
      entry.cal_en = 1'b1;
      entry.guard = c;
      entry.accum_first = accum_at + ((seg_mode == MODE_8WAY) ? 1 : 0);
      entry.mode_change = mode_change;
      if (!took) entry.write_cycle = c;
      if (!took && entry.rollback)
        entry.what = $sformatf(
            "update of batch %0d replaced by an automatic rollback", entry.batch
        );
      else if (!took) entry.what = $sformatf("update of batch %0d", entry.batch);
      else if (entry.update)
        entry.what = $sformatf("%s with the update of batch %0d", took_what, entry.batch);
      else entry.what = took_what;
      entry.state_after = fsm.state;
      entry.store = store;
      entry.bank = ref_build_bank(store, applied);
      set_fitness(entry);
      push_swap(entry);
      if (mode_change) drain_load_seq = swaps_expected;
    end

    if (disabled || mode_change) begin
      sched_on = 1'b0;
      sched_wait_origin = !disabled;
      origin_after_gap = 1'b1;
      duty.restart();
      if (mode_change) begin
        queue_mode(applied.mode, point);
        allow_gap(model_cycle + LATENCY + 1000);
      end
      take_idle_requests();
    end
  endfunction

  // The load of a mode change with the OVR_* image of its own clock, and the swap that carries it
  // built again from the loaded store.
  protected function void take_drain_load();
    request_t image = drain_load;
    drain_load_due = 1'b0;
    image_at(drain_load_clock, image, drain_load_from);
    drain_load.ovr = image.ovr;
    take_request(drain_load, drain_load_clock + COMMIT_CLAMP_CLOCKS);
    foreach (pending[i])
    if (pending[i].seq == drain_load_seq) begin
      pending[i].store = store;
      pending[i].bank  = ref_build_bank(store, applied);
    end
  endfunction

  // the update of the last batch, on the store after the host load
  protected function void cal_update(ref commit_t entry, input int unsigned c);
    tic_ref_cal_pkg::ref_update_t update;
    tic_ref_cal_pkg::ref_cal_events_t outcome;
    update_record_t record;
    int clamps;
    if (drain_load_due) take_drain_load();
    record.batch = update_batch;
    record.guard = c;
    record.accum_first = update_accum_first;
    record.accum_last = update_accum_last;
    record.cfg = update_cfg;
    record.applied = applied;
    record.store_before = store;
    record.stats = update_stats;
    record.skew = update_skew;
    record.host = entry.host;
    record.qual_rejected = update_rejected;
    record.qual = update_qual;
    record.track_limit = update_track_limit;
    update = tic_ref_cal_pkg::ref_cal_update(store, applied, update_cfg, update_stats, update_skew,
                                             update_rejected);
    clamps = tic_ref_cal_pkg::ref_cal_clamp_count(store, update, applied);
    store = tic_ref_cal_pkg::ref_cal_apply(store, update, applied);
    if (corrupt_next_update) begin
      store[3].gain += 1;
      corrupt_next_update = 1'b0;
    end
    log_event(EV_CLAMP, c, c + GUARD_CLOCKS, clamps);

    // LAST-GOOD AND AUTOMATIC ROLLBACK
    record.rolled_back = 1'b0;
    if (!update.rejected) last_good = batch_copy;
    else if (applied.rollback_auto) begin
      rollback_store(applied, c);
      entry.rollback = 1'b1;
      record.rolled_back = 1'b1;
    end
    record.last_good = last_good;
    last_update_guard = c;
    last_update_rolled_back = record.rolled_back;
    log_event(EV_DIV_OVF, c, c + GUARD_CLOCKS, longint'(update.gain_ovf || update.skew_ovf));
    // with the skew result not ok the skew divisions may or may not run
    if (!update_skew.ok) begin
      tic_ref_cal_pkg::chan_sums_t steps;
      bit overflow;
      tic_ref_cal_pkg::ref_skew_steps(update_skew, store, int'(update_cfg.mu_skew), steps,
                                      overflow);
      log_event(EV_DIV_OVF, c, c + GUARD_CLOCKS, longint'(overflow), 1'b1);
    end
    entry.update = 1'b1;
    entry.batch = update_batch;
    entry.rejected = update.rejected;
    pre_update_state = fsm.state;
    pre_update_resume = fsm.resume;
    pre_update_run = fsm.run;
    update_retry = update.rejected;
    outcome = fsm.update(update.converged, update.rejected);
    entry.entered_track = outcome.entered_track;
    entry.entered_hold = outcome.entered_hold;
    updates_done++;
    record.update = update;
    record.clamps = clamps;
    record.store_after = store;
    record.state = fsm.state;
    update_log.push_back(record);
    $display(
        "[%0d] sb: update of batch %0d at guard %0d, converged %0d, rejected %0d (qual %b), rollback %0d, state %s, slips %0d, skipped %0d, clamps %0d, host commit %0d",
        last_cycle, update_batch, c, update.converged, update.rejected, update_rejected,
        record.rolled_back, fsm.state.name(), update_skew.slips, update_skew.skipped, clamps,
        entry.host);
  endfunction

  // end of test, checks the open segment up to its last beat
  function void finish();
    if (seg_open) begin
      // the slots after the last beat are still in the pipeline, so compare only what the model
      // can settle with the inputs already seen
      int step = (seg_mode == MODE_8WAY) ? 2 : 1;
      for (int unsigned at = last_valid_cycle - LATENCY + step; at <= last_cycle; at += step) begin
        if (!has_inputs(at)) break;
        push_slot(1'b1, input_beat(at), bank_of_epoch[last_epoch], coef_ok_of_epoch[last_epoch]);
        if (at >= last_valid_cycle - LATENCY + 16 * step) break;
      end
      check_ready();
    end
    // a swap may still be on its way to the output
    if (pending.size() != 0 && pending[0].guard + GUARD_CLOCKS + LATENCY < last_cycle &&
        pending[0].write_cycle + COMMIT_IDLE_CLOCKS + MODE_DRAIN_CLOCKS + LATENCY + 8 < last_cycle)
      tb_fail($sformatf(
              "sb: %0d swaps never reached the output, first: %s", pending.size(), pending[0].what
              ));
    $display("sb: %0d updates modelled, %0d swaps checked against u_coef", updates_done,
             store_checks);
    $display("sb: %0d aborts and %0d hold ends predicted and compared with the framer",
             aborts_predicted, hold_ends_predicted);
  endfunction

endclass
