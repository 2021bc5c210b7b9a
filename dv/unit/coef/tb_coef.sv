// Unit testbench of tic_coef against a model of the store rules and the bank build.
module tb_coef #(
    parameter int READ_ONLY_CLOCKS = tic_pkg::GOCORR_LATENCY + tic_pkg::SKEWCORR_LATENCY
);

  import tic_pkg::*;

  localparam int NUM_CLOCKS = 60000;
  localparam int NUM_PARAMS = 3;
  localparam int BUILD_CLOCKS_MAX = 64;

  typedef longint params_t[NUM_PARAMS];
  typedef params_t model_store_t[NUM_CHANNELS];

  logic clk;
  logic rst_n = 1'b0;
  applied_t applied;
  store_t ovr;
  logic regs_iso = 1'b0;
  store_t ovr_held;  // overrides of the last clock without isolation
  logic regs_iso_q = 1'b0;  // isolation in the timing of ovr
  logic load = 1'b0;
  logic rollback = 1'b0;
  logic snapshot = 1'b0;
  logic accept = 1'b0;
  logic cand_valid = 1'b0;
  logic [LANE_IDX_W-1:0] cand_chan = '0;
  chan_param_t cand = '0;
  logic [2:0] cand_en = '0;
  logic build = 1'b0;
  logic build_busy;
  logic swap;
  logic bank_sel;
  logic [EPOCH_W-1:0] epoch;
  bank_t bank_a;
  bank_t bank_b;
  store_t store;
  logic [5:0] clamp_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tic_coef #(
      .READ_ONLY_CLOCKS(READ_ONLY_CLOCKS)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .applied_i    (applied),
      .ovr_i        (ovr),
      .regs_iso_i   (regs_iso),
      .load_i       (load),
      .rollback_i   (rollback),
      .snapshot_i   (snapshot),
      .accept_i     (accept),
      .cand_valid_i (cand_valid),
      .cand_chan_i  (cand_chan),
      .cand_i       (cand),
      .cand_en_i    (cand_en),
      .build_i      (build),
      .build_busy_o (build_busy),
      .swap_o       (swap),
      .bank_sel_o   (bank_sel),
      .epoch_o      (epoch),
      .bank_a_o     (bank_a),
      .bank_b_o     (bank_b),
      .store_o      (store),
      .clamp_count_o(clamp_count)
  );

  // MODEL
  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint saturate18(longint value);
    return clamp(value, -131072, 131071);
  endfunction

  // parameter 0 is the gain, 1 the offset and 2 the skew
  function automatic longint bounded(applied_t settings, int param, longint value);
    bounds_t bounds;
    bounds = settings.bounds;
    case (param)
      0: return clamp(value, longint'(bounds.gain_min), longint'(bounds.gain_max));
      1: return clamp(value, longint'(bounds.offset_min), longint'(bounds.offset_max));
      default: return clamp(value, longint'(bounds.skew_min), longint'(bounds.skew_max));
    endcase
  endfunction

  function automatic longint slew_limit(applied_t settings, int param);
    case (param)
      0: return longint'(settings.slew.gain);
      1: return longint'(settings.slew.offset);
      default: return longint'(settings.slew.skew);
    endcase
  endfunction

  function automatic stage_ctrl_e stage_of(applied_t settings, int param);
    case (param)
      0: return settings.stages.gain;
      1: return settings.stages.offset;
      default: return settings.stages.skew;
    endcase
  endfunction

  function automatic params_t split(chan_param_t value);
    params_t result;
    result[0] = longint'(value.gain);
    result[1] = longint'(value.offset);
    result[2] = longint'(value.skew);
    return result;
  endfunction

  function automatic lane_coef_t build_lane(model_store_t source, applied_t settings, int lane);
    lane_coef_t result;
    int chan;
    longint gain;
    longint offset;
    longint skew;
    longint r;
    longint q;
    longint c;

    chan   = settings.mode == MODE_8WAY ? 2 * (lane % 8) : lane;
    gain   = bounded(settings, 0, source[chan][0]);
    offset = bounded(settings, 1, source[chan][1]);
    skew   = bounded(settings, 2, source[chan][2]);
    if (settings.stages.gain == STAGE_BYPASS) gain = 65536;
    if (settings.stages.offset == STAGE_BYPASS) offset = 0;
    if (settings.stages.skew == STAGE_BYPASS) skew = 0;
    r = settings.mode == MODE_8WAY ? (skew + 1) >>> 1 : skew;
    q = saturate18((r * r + (longint'(1) << 15)) >>> 16);
    c = saturate18((r * q * 87381 + (longint'(1) << 31)) >>> 32);

    result.gain = gain_t'(gain);
    result.offset = offset_t'(offset);
    result.r = skew_t'(r);
    result.q = skew_t'(q);
    result.c = skew_t'(c);
    return result;
  endfunction

  function automatic bank_t build_bank(model_store_t source, applied_t settings);
    bank_t bank;
    for (int lane = 0; lane < NUM_LANES; lane++) bank[lane] = build_lane(source, settings, lane);
    return bank;
  endfunction

  // STIMULUS
  function automatic applied_t draw_applied();
    applied_t settings;
    settings.cal_en = 1'($urandom);
    settings.rollback_auto = 1'($urandom);
    settings.mode = mode_e'($urandom_range(1));
    settings.stages.gain = stage_ctrl_e'($urandom_range(3));
    settings.stages.offset = stage_ctrl_e'($urandom_range(3));
    settings.stages.skew = stage_ctrl_e'($urandom_range(3));
    case ($urandom_range(
        3
    ))
      0: begin  // register defaults
        settings.bounds.gain_min   = 57344;
        settings.bounds.gain_max   = 73728;
        settings.bounds.offset_min = -16384;
        settings.bounds.offset_max = 16384;
        settings.bounds.skew_min   = -32768;
        settings.bounds.skew_max   = 32768;
      end
      1: begin  // full range
        settings.bounds.gain_min   = -131072;
        settings.bounds.gain_max   = 131071;
        settings.bounds.offset_min = -524288;
        settings.bounds.offset_max = 524287;
        settings.bounds.skew_min   = -131072;
        settings.bounds.skew_max   = 131071;
      end
      2: begin  // only the neutral value
        settings.bounds.gain_min   = GAIN_ONE;
        settings.bounds.gain_max   = GAIN_ONE;
        settings.bounds.offset_min = 0;
        settings.bounds.offset_max = 0;
        settings.bounds.skew_min   = 0;
        settings.bounds.skew_max   = 0;
      end
      default: begin
        settings.bounds.gain_min   = gain_t'(65536 - $urandom_range(196608));
        settings.bounds.gain_max   = gain_t'(65536 + $urandom_range(65535));
        settings.bounds.offset_min = offset_t'(-$urandom_range(524288));
        settings.bounds.offset_max = offset_t'($urandom_range(524287));
        settings.bounds.skew_min   = skew_t'(-$urandom_range(131072));
        settings.bounds.skew_max   = skew_t'($urandom_range(131071));
      end
    endcase
    case ($urandom_range(
        3
    ))
      0: settings.slew = '0;
      1: begin
        settings.slew.gain   = 131071;
        settings.slew.offset = 524287;
        settings.slew.skew   = 131071;
      end
      default: begin
        settings.slew.gain   = gain_t'($urandom_range(8192));
        settings.slew.offset = offset_t'($urandom_range(32768));
        settings.slew.skew   = skew_t'($urandom_range(40000));
      end
    endcase
    return settings;
  endfunction

  function automatic longint draw_value(int param, longint near);
    longint width;
    width = param == 1 ? 20 : 18;
    case ($urandom_range(
        4
    ))
      0: return -(longint'(1) << (width - 1));
      1: return (longint'(1) << (width - 1)) - 1;
      2: return near + longint'($urandom_range(20000)) - 10000;
      default: begin
        longint value;
        value = longint'($urandom) & ((longint'(1) << width) - 1);
        if (value >= (longint'(1) << (width - 1))) value -= longint'(1) << width;
        return value;
      end
    endcase
  endfunction

  function automatic chan_param_t draw_param(params_t near);
    chan_param_t value;
    value.gain   = gain_t'(draw_value(0, near[0]));
    value.offset = offset_t'(draw_value(1, near[1]));
    value.skew   = skew_t'(draw_value(2, near[2]));
    return value;
  endfunction

  // CHECKER STATE
  model_store_t model;
  model_store_t model_batch;  // store taken by the last snapshot
  model_store_t model_good;  // last-good store
  bounds_t model_bounds;  // bounds of the previous clock, zero after a reset
  int bound_reclamps = 0;  // clocks that re-clamped the store on a bound change alone
  int errors = 0;
  int swaps = 0;
  int window_limited = 0;
  longint free_build = longint'(BUILD_CLOCKS_MAX);  // shortest build not held by the window
  int restarts = 0;
  int merged_loads = 0;
  int loaded_updates = 0;  // builds after a load and candidates into the loaded store
  int count_total = 0;
  int cands_applied = 0;
  int q_saturated = 0;
  int c_saturated = 0;
  int eight_way_builds = 0;
  int bypass_builds = 0;
  int rollbacks = 0;
  int rollback_restored = 0;  // values that a rollback changed
  int rollback_clamped = 0;  // last-good values clamped to the present bounds
  int rollback_loads = 0;  // rollbacks in the clock of a load
  int rollback_updates = 0;  // rollbacks of a loaded store that took candidates
  int rollback_8way = 0;
  bit stage_combos[64];  // stage controls seen by a rollback that was built

  function automatic model_store_t neutral_model();
    model_store_t value;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) value[chan] = split(neutral_chan_param());
    return value;
  endfunction

  function automatic void reset_model();
    model = neutral_model();
    model_batch = neutral_model();
    model_good = neutral_model();
    model_bounds = '0;
  endfunction

  // host values near the present store of the model
  function automatic store_t draw_store();
    store_t host;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) host[chan] = draw_param(model[chan]);
    return host;
  endfunction

  task automatic end_pulses();
    load = 1'b0;
    build = 1'b0;
    rollback = 1'b0;
    snapshot = 1'b0;
    accept = 1'b0;
    cand_valid = 1'b0;
  endtask

  // STORE MODEL
  // One clock of store writes. The candidate registered in the previous clock is limited
  // against the present value, then a rollback takes last-good into the automatic stages,
  // a load takes the host values into the override stages, and both re-clamp every value.
  // A change of the bounds re-clamps every value as well, with or without a load.
  // The batch copy and last-good move at the end of the clock.
  task automatic model_write(input applied_t settings, input store_t host, input logic load_now,
                             input logic rollback_now, input logic snapshot_now,
                             input logic accept_now, input logic cand_now,
                             input logic [LANE_IDX_W-1:0] cand_chan_now,
                             input chan_param_t cand_now_value, input logic [2:0] cand_en_now,
                             output int count);
    model_store_t next;
    params_t requested;
    logic bounds_moved;
    bounds_moved = settings.bounds != model_bounds;
    if (bounds_moved && !load_now && !rollback_now) bound_reclamps++;
    model_bounds = settings.bounds;
    next = model;
    count = 0;
    requested = split(cand_now_value);
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      params_t loaded;
      loaded = split(host[chan]);
      for (int param = 0; param < NUM_PARAMS; param++) begin
        logic hit;
        logic flag;
        hit  = cand_now && cand_chan_now == LANE_IDX_W'(chan) && cand_en_now[param];
        flag = 1'b0;
        if (hit) begin
          longint stepped;
          longint present;
          present = model[chan][param];
          stepped = clamp(requested[param], present - slew_limit(settings, param),
                          present + slew_limit(settings, param));
          next[chan][param] = bounded(settings, param, stepped);
          flag = stepped != requested[param] || next[chan][param] != stepped;
          cands_applied++;
        end
        if (load_now || rollback_now || bounds_moved) begin
          longint source;
          source = next[chan][param];
          if (load_now && stage_of(settings, param) == STAGE_OVERRIDE) begin
            source = loaded[param];
            flag   = 1'b0;
          end else if (rollback_now && stage_of(settings, param) == STAGE_AUTO) begin
            source = model_good[chan][param];
            flag   = 1'b0;
            if (source != model[chan][param]) rollback_restored++;
          end
          next[chan][param] = bounded(settings, param, source);
          if (next[chan][param] != source) begin
            flag = 1'b1;
            if (rollback_now && stage_of(settings, param) == STAGE_AUTO) rollback_clamped++;
          end
        end
        if (flag) count++;
      end
    end
    if (accept_now) model_good = model_batch;
    if (snapshot_now) model_batch = model;
    model = next;
    if (rollback_now) begin
      rollbacks++;
      if (load_now) rollback_loads++;
    end
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, what);
  endtask

  task automatic check_store();
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      params_t got;
      got = split(store[chan]);
      for (int param = 0; param < NUM_PARAMS; param++) begin
        if (got[param] != model[chan][param]) begin
          fail($sformatf(
               "store channel %0d param %0d is %0d, expected %0d",
               chan,
               param,
               got[param],
               model[chan][param]
               ));
        end
      end
    end
  endtask

  task automatic check_bank(bank_t got, bank_t want, string name);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (got[lane] != want[lane]) begin
        fail($sformatf(
             "%s lane %0d is g %0d o %0d r %0d q %0d c %0d, expected g %0d o %0d r %0d q %0d c %0d",
             name,
             lane,
             int'(got[lane].gain),
             int'(got[lane].offset),
             int'(got[lane].r),
             int'(got[lane].q),
             int'(got[lane].c),
             int'(want[lane].gain),
             int'(want[lane].offset),
             int'(want[lane].r),
             int'(want[lane].q),
             int'(want[lane].c)
             ));
      end
    end
  endtask

  // RESET IN MID-OPERATION
  // Builds with negative skews in the store are cut by a core reset at every clock
  // from their request to their swap. The reset must return the store and both banks
  // to neutral and the epoch to 0, no swap may follow until a new build, and that
  // build must swap in a bank equal to the model.
  logic dir_sel;
  logic [EPOCH_W-1:0] dir_epoch;
  bank_t dir_active;
  bank_t dir_shadow;
  bank_t dir_expected;
  logic dir_pending;
  logic dir_loaded;  // store written, build not yet requested
  logic dir_cand_valid;  // candidate registered by the DUT in this clock
  logic [LANE_IDX_W-1:0] dir_cand_chan;
  chan_param_t dir_cand;
  logic [2:0] dir_cand_en;
  int dir_counts[$];
  int mid_resets = 0;
  int busy_resets = 0;
  int post_reset_builds = 0;

  function automatic bank_t neutral_bank_value();
    bank_t bank;
    for (int lane = 0; lane < NUM_LANES; lane++) bank[lane] = neutral_lane_coef();
    return bank;
  endfunction

  function automatic applied_t negative_skew_applied(mode_e mode);
    applied_t settings;
    settings = draw_applied();
    settings.mode = mode;
    settings.stages.skew = STAGE_OVERRIDE;
    settings.bounds.skew_min = -131072;
    settings.bounds.skew_max = 131071;
    return settings;
  endfunction

  function automatic store_t negative_skew_store();
    store_t host;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      host[chan] = draw_param(model[chan]);
      host[chan].skew = $urandom_range(3) == 0 ? skew_t'(-131072) :
          skew_t'(-1 - longint'($urandom_range(131070)));
    end
    return host;
  endfunction

  task automatic check_reset_state(string where);
    check_store();
    check_bank(bank_a, neutral_bank_value(), {"bank A ", where});
    check_bank(bank_b, neutral_bank_value(), {"bank B ", where});
    if (bank_sel !== 1'b0 || epoch !== '0 || swap !== 1'b0 || build_busy !== 1'b0 ||
        clamp_count !== '0) begin
      fail({"control outputs not at their reset values ", where});
    end
  endtask

  // One clock with the checks of the random phase. The requests driven before it are
  // modelled first, and every pulse ends after the edge. dir_clock() hands the clock to one
  // process and waits for it, because Verilator inlines a task at every call, and the model
  // and bank checks inlined at all 12 calls made most of the 11.5 MB of C++.
  bit dir_wanted = 1'b0;

  task automatic dir_clock();
    dir_wanted = 1'b1;
    wait (!dir_wanted);
  endtask

  initial forever begin
    int   count;
    logic start;
    wait (dir_wanted);
    model_write(applied, regs_iso_q ? ovr_held : ovr, load, rollback, snapshot, accept, dir_cand_valid, dir_cand_chan,
                dir_cand, dir_cand_en, count);
    dir_counts[dir_counts.size()-1] = count;
    start = build || ((load || rollback) && dir_pending);
    if (start) begin
      dir_expected = build_bank(model, applied);
      dir_pending = 1'b1;
      dir_loaded = 1'b0;
      if (rollback) begin
        stage_combos[{applied.stages.skew, applied.stages.offset, applied.stages.gain}] = 1'b1;
      end
    end else if (load || rollback) begin
      dir_loaded = 1'b1;
    end
    if (cand_valid && (dir_pending || start)) fail("testbench sent a candidate during a build");
    if (!regs_iso_q) ovr_held = ovr;
    regs_iso_q = regs_iso;
    dir_cand_valid = cand_valid;
    dir_cand_chan = cand_chan;
    dir_cand = cand;
    dir_cand_en = cand_en;

    @(posedge clk);
    #1;
    end_pulses();
    check_store();
    if (clamp_count != 6'(dir_counts[0])) begin
      fail($sformatf("clamp count %0d, expected %0d", clamp_count, dir_counts[0]));
    end
    void'(dir_counts.pop_front());
    dir_counts.push_back(0);
    if (swap) begin
      if (!dir_pending) fail("swap without a build since the reset");
      dir_shadow = dir_active;
      dir_active = dir_expected;
      dir_sel = !dir_sel;
      dir_epoch = dir_epoch + 1'b1;
      dir_pending = 1'b0;
    end
    if (bank_sel !== dir_sel) fail("bank select");
    if (epoch !== dir_epoch) fail("epoch");
    if (build_busy !== (dir_pending || dir_loaded)) begin
      fail($sformatf("build busy is %0b", build_busy));
    end
    check_bank(dir_sel ? bank_b : bank_a, dir_active, "active bank");
    check_bank(dir_sel ? bank_a : bank_b, dir_shadow, "shadow bank");
    dir_wanted = 1'b0;
  end

  // Load negative skews and request a build at the next edge.
  task automatic dir_start(mode_e mode);
    applied = negative_skew_applied(mode);
    ovr = negative_skew_store();
    load = 1'b1;
    build = 1'b1;
    cand_valid = 1'b0;
  endtask

  // Clocks from the request to the swap of a build started by dir_start.
  task automatic dir_finish(output int clocks);
    clocks = 0;
    do begin
      dir_clock();
      clocks++;
    end while (dir_pending && clocks <= BUILD_CLOCKS_MAX);
    if (dir_pending) begin
      fail("no swap within the build bound");
      dir_pending = 1'b0;
    end
  endtask

  task automatic dir_reset(int clocks);
    rst_n = 1'b0;
    end_pulses();
    reset_model();
    for (int chan = 0; chan < NUM_CHANNELS; chan++) ovr_held[chan] = neutral_chan_param();
    regs_iso_q = 1'b0;
    repeat (clocks) begin
      @(posedge clk);
      #1;
      check_reset_state("in reset");
    end
    rst_n = 1'b1;
    dir_sel = 1'b0;
    dir_epoch = '0;
    dir_active = neutral_bank_value();
    dir_shadow = neutral_bank_value();
    dir_expected = neutral_bank_value();
    dir_pending = 1'b0;
    dir_loaded = 1'b0;
    dir_cand_valid = 1'b0;
    dir_counts = '{0, 0};
    check_reset_state("after reset");
    // nothing may swap without a new build
    repeat (BUILD_CLOCKS_MAX + 1) dir_clock();
  endtask

  task automatic reset_sweep();
    for (int m = 0; m < 2; m++) begin
      mode_e mode;
      int span;
      int clocks;
      mode = mode_e'(m);
      dir_reset(4);
      dir_start(mode);
      dir_finish(span);
      // A reset pulse lasts at least four clocks, and each further clock moves the
      // state that the datapath flops without reset hold at the release.
      for (int len = 4; len <= 7; len++) begin
        for (int offset = 1; offset <= span; offset++) begin
          repeat (READ_ONLY_CLOCKS) dir_clock();
          dir_start(mode);
          repeat (offset) dir_clock();
          if (offset < span && !dir_pending) fail("build ended before its reset");
          if (build_busy) busy_resets++;
          mid_resets++;
          dir_reset(len);
          dir_start(mode);
          dir_finish(clocks);
          if (dir_epoch != EPOCH_W'(1) || dir_sel != 1'b1) fail("first swap after reset");
          post_reset_builds++;
        end
      end
    end
  endtask

  // ROLLBACK CASES
  // Every stage control combination rolls back after a bound change and a mode change,
  // and again after a load and candidates, as the core does when a rejected update
  // follows a host commit.
  function automatic applied_t wide_applied(mode_e mode);
    applied_t settings;
    settings = draw_applied();
    settings.mode = mode;
    settings.stages.gain = STAGE_OVERRIDE;
    settings.stages.offset = STAGE_OVERRIDE;
    settings.stages.skew = STAGE_OVERRIDE;
    settings.bounds.gain_min = -131072;
    settings.bounds.gain_max = 131071;
    settings.bounds.offset_min = -524288;
    settings.bounds.offset_max = 524287;
    settings.bounds.skew_min = -131072;
    settings.bounds.skew_max = 131071;
    return settings;
  endfunction

  task automatic dir_build(output int clocks);
    build = 1'b1;
    dir_finish(clocks);
    repeat (READ_ONLY_CLOCKS) dir_clock();
  endtask

  int after_reset_rollbacks = 0;

  task automatic rollback_sweep();
    int clocks;
    // last-good is neutral after a reset
    dir_reset(4);
    applied = wide_applied(MODE_16WAY);
    ovr = draw_store();
    load = 1'b1;
    dir_build(clocks);
    applied.stages = '0;
    rollback = 1'b1;
    dir_build(clocks);
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (store[chan] != neutral_chan_param()) fail("rollback after reset is not neutral");
    end
    after_reset_rollbacks++;

    for (int combo = 0; combo < 64; combo++) begin
      stage_ctrls_t stages;
      mode_e first_mode;
      stages.gain = stage_ctrl_e'(combo % 4);
      stages.offset = stage_ctrl_e'((combo / 4) % 4);
      stages.skew = stage_ctrl_e'(combo / 16);
      first_mode = mode_e'(combo % 2);

      // a last-good store from host values in full-range bounds
      applied = wide_applied(first_mode);
      ovr = draw_store();
      load = 1'b1;
      dir_build(clocks);
      snapshot = 1'b1;
      dir_clock();
      accept = 1'b1;
      dir_clock();

      // new host values, bounds and mode, then a rollback alone
      applied = draw_applied();
      applied.mode = mode_e'(!first_mode);
      applied.stages = stages;
      ovr = draw_store();
      load = 1'b1;
      dir_build(clocks);
      rollback = 1'b1;
      dir_build(clocks);

      // a load, candidates for the automatic stages, then a rollback with its build
      applied = draw_applied();
      applied.mode = mode_e'(!first_mode);
      applied.stages = stages;
      ovr = draw_store();
      load = 1'b1;
      dir_clock();
      for (int k = 0; k < 3; k++) begin
        cand_valid = 1'b1;
        cand_chan = LANE_IDX_W'($urandom);
        cand = draw_param(model[cand_chan]);
        cand_en = {stages.skew == STAGE_AUTO, stages.offset == STAGE_AUTO,
                   stages.gain == STAGE_AUTO};
        dir_clock();
      end
      dir_clock();
      rollback = 1'b1;
      load = combo % 3 == 0;  // apply and rollback in one write
      rollback_updates++;
      dir_build(clocks);
    end
  endtask

  // BOUND CHANGE CASES
  // A commit that changes the mode applies narrower bounds without a load, and the override
  // load follows at the mode switch. The store must hold the new bounds from the next clock.
  int bound_checks = 0;

  task automatic check_within_bounds(string where);
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      params_t got;
      got = split(store[chan]);
      for (int param = 0; param < NUM_PARAMS; param++) begin
        if (bounded(applied, param, got[param]) != got[param]) begin
          fail($sformatf("%s: channel %0d param %0d at %0d outside the bounds", where, chan, param,
                         got[param]));
        end
      end
    end
    bound_checks++;
  endtask

  task automatic bound_change_cases();
    int clocks;
    dir_reset(4);
    for (int k = 0; k < 16; k++) begin
      applied_t narrow;
      // a store of host values in full-range bounds
      applied = wide_applied(mode_e'(k % 2));
      ovr = draw_store();
      load = 1'b1;
      dir_build(clocks);

      // the commit point: new bounds, stages and mode, no load
      narrow = draw_applied();
      applied.bounds = narrow.bounds;
      applied.stages = narrow.stages;
      dir_clock();
      check_within_bounds("clock after the bound change");
      repeat (LATENCY) dir_clock();
      check_within_bounds("end of the drain");

      // the mode switch: override load and build
      applied.mode = mode_e'(!applied.mode);
      ovr = draw_store();
      load = 1'b1;
      dir_build(clocks);
      check_within_bounds("after the switch");
    end
  endtask

  // REGISTER-FILE RESET CASES
  // A load while the register file is isolated takes the overrides of the last clock before
  // the isolation, whatever ovr_i carries then, and a load after it takes ovr_i again. As from
  // the register file, ovr_i changes to the reset values one clock after the isolation flag
  // rises and keeps them until one clock after it falls.
  int iso_loads = 0;

  task automatic isolation_cases();
    int clocks;
    store_t kept;
    dir_reset(4);
    for (int k = 0; k < 8; k++) begin
      applied = wide_applied(mode_e'(k % 2));
      ovr = draw_store();
      kept = ovr;
      dir_clock();
      regs_iso = 1'b1;
      dir_clock();
      if (k % 2 == 0) begin
        for (int chan = 0; chan < NUM_CHANNELS; chan++) ovr[chan] = neutral_chan_param();
      end else begin
        ovr = draw_store();
      end
      repeat (k) dir_clock();
      load = 1'b1;
      dir_build(clocks);
      if (store != kept) fail($sformatf("load %0d clocks into the isolation", k));
      iso_loads++;
      regs_iso = 1'b0;
      load = 1'b1;
      dir_build(clocks);
      if (store != kept) fail("load in the clock after the isolation");
      kept = ovr;
      load = 1'b1;
      dir_build(clocks);
      if (store != kept) fail("load after the isolation");
    end
  endtask

  initial begin
    int seed;
    bank_t neutral_bank;
    bank_t expected_bank;
    bank_t active_bank;
    bank_t shadow_bank;
    logic expected_sel;
    logic [EPOCH_W-1:0] expected_epoch;
    logic build_pending;
    logic busy_model;
    longint request_clock;
    longint last_swap_clock;
    int counts[$];
    logic prev_cand_valid;
    logic [LANE_IDX_W-1:0] prev_cand_chan;
    chan_param_t prev_cand;
    logic [2:0] prev_cand_en;
    int build_delay;  // clocks to a planned build, -1 for none
    logic load_waiting;  // loaded, build not yet requested
    int load_cands;  // candidates taken since that load

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    applied = draw_applied();
    applied.stages = '0;
    ovr = '0;
    neutral_bank = neutral_bank_value();
    reset_model();

    // RESET
    repeat (3) @(posedge clk);
    #1;
    check_reset_state("in the first reset");
    rst_n = 1'b1;

    expected_sel = 1'b0;
    expected_epoch = '0;
    active_bank = neutral_bank;
    shadow_bank = neutral_bank;
    expected_bank = neutral_bank;
    build_pending = 1'b0;
    busy_model = 1'b0;
    request_clock = 0;
    last_swap_clock = -1000;
    counts = '{0, 0};
    prev_cand_valid = 1'b0;
    prev_cand_chan = '0;
    prev_cand = '0;
    prev_cand_en = '0;
    build_delay = -1;
    load_waiting = 1'b0;
    load_cands = 0;

    for (longint clock = 0; clock < longint'(NUM_CLOCKS); clock++) begin
      int count;
      applied_t next_applied;
      logic start;

      @(posedge clk);
      #1;

      // OUTPUT CHECKS
      check_store();
      if (clamp_count != 6'(counts[0])) begin
        fail($sformatf("clamp count %0d, expected %0d", clamp_count, counts[0]));
      end
      void'(counts.pop_front());

      if (swap) begin
        if (!build_pending) fail("swap without a build");
        if (clock - request_clock > longint'(BUILD_CLOCKS_MAX)) begin
          fail($sformatf("swap %0d clocks after the build request", clock - request_clock));
        end
        if (clock - last_swap_clock < longint'(READ_ONLY_CLOCKS)) begin
          fail($sformatf(
               "shadow bank written %0d clocks after it went out of use", clock - last_swap_clock));
        end
        if (clock - last_swap_clock == longint'(READ_ONLY_CLOCKS)) window_limited++;
        if (clock - last_swap_clock > longint'(BUILD_CLOCKS_MAX)) begin
          if (clock - request_clock < free_build) free_build = clock - request_clock;
        end
        shadow_bank = active_bank;
        active_bank = expected_bank;
        expected_sel = !expected_sel;
        expected_epoch = expected_epoch + 1'b1;
        last_swap_clock = clock;
        build_pending = 1'b0;
        busy_model = 1'b0;
        swaps++;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (expected_bank[lane].q == skew_t'(131071)) q_saturated++;
          if (expected_bank[lane].c == skew_t'(131071) || expected_bank[lane].c == skew_t'(-131072))
            c_saturated++;
        end
      end else if (build_pending && clock - request_clock > longint'(BUILD_CLOCKS_MAX)) begin
        fail("no swap within the build bound");
        build_pending = 1'b0;
      end
      if (bank_sel !== expected_sel) fail("bank select");
      if (epoch !== expected_epoch) fail("epoch");
      if (build_busy !== busy_model) fail($sformatf("build busy is %0b", build_busy));
      check_bank(expected_sel ? bank_b : bank_a, active_bank, "active bank");
      check_bank(expected_sel ? bank_a : bank_b, shadow_bank, "shadow bank");

      // STIMULUS
      // A rollback never meets a registered candidate, because it replaces the update.
      load = 1'b0;
      build = 1'b0;
      rollback = 1'b0;
      snapshot = $urandom_range(39) == 0;
      accept = $urandom_range(39) == 0;
      cand_valid = 1'b0;
      cand_en = 3'($urandom);
      cand_chan = LANE_IDX_W'($urandom);
      cand = draw_param(model[cand_chan]);
      next_applied = applied;

      if (swap && $urandom_range(2) == 0) begin
        // follow a swap closely, so the read-only window sets the pace
        build_delay = $urandom_range(1) != 0 ? 0 : $urandom_range(12);
      end

      if (build_pending) begin
        // restart a running build now and then
        if ($urandom_range(600) == 0) begin
          build = 1'b1;
          restarts++;
        end else if ($urandom_range(600) == 0) begin
          load = 1'b1;
          restarts++;
        end else if ($urandom_range(600) == 0) begin
          rollback = 1'b1;
          restarts++;
        end
        if (build || load || rollback) begin
          if ($urandom_range(1) != 0) next_applied = draw_applied();
          ovr = draw_store();
        end
      end else if (build_delay == 0) begin
        build = 1'b1;
        load = $urandom_range(1) != 0;
        rollback = !prev_cand_valid && $urandom_range(2) == 0;
        if (load || $urandom_range(3) == 0) next_applied = draw_applied();
        if (load) ovr = draw_store();
        build_delay = -1;
      end else if (build_delay > 0) begin
        build_delay--;
        cand_valid = $urandom_range(3) != 0;
      end else begin
        case ($urandom_range(
            199
        ))
          0: begin  // load now and build later
            load = 1'b1;
            next_applied = draw_applied();
            ovr = draw_store();
            build_delay = $urandom_range(1) != 0 ? $urandom_range(3) + 1 : $urandom_range(60) + 1;
            cand_valid  = $urandom_range(1) != 0;
          end
          1, 2: build_delay = 0;
          3: begin  // roll back now, with or without a load, and build later
            if (!prev_cand_valid) begin
              rollback = 1'b1;
              load = $urandom_range(1) != 0;
              if (load) begin
                next_applied = draw_applied();
                ovr = draw_store();
              end
              build_delay = $urandom_range(8) + 1;
            end
          end
          default: cand_valid = $urandom_range(3) != 0;
        endcase
      end

      start = build || ((load || rollback) && build_pending);
      if (load && prev_cand_valid) merged_loads++;

      // the commit and update merge: a load, candidates into the loaded store, then the build
      if (build && load_waiting && load_cands > 0) loaded_updates++;
      if (rollback && load_waiting && load_cands > 0) rollback_updates++;
      if (start) load_waiting = 1'b0;
      else if (load) load_waiting = 1'b1;
      if (load) load_cands = 0;
      else if (cand_valid) load_cands++;
      applied = next_applied;

      model_write(applied, ovr, load, rollback, snapshot, accept, prev_cand_valid, prev_cand_chan,
                  prev_cand, prev_cand_en, count);
      counts.push_back(count);
      count_total += count;

      prev_cand_valid = cand_valid;
      prev_cand_chan = cand_chan;
      prev_cand = cand;
      prev_cand_en = cand_en;

      // BUILD MODEL
      // The builder reads the store from the next clock on, with no candidate
      // landing while it runs.
      if (start) begin
        expected_bank = build_bank(model, applied);
        build_pending = 1'b1;
        request_clock = clock;
        if (applied.mode == MODE_8WAY) eight_way_builds++;
        if (rollback && applied.mode == MODE_8WAY) rollback_8way++;
        if (applied.stages.gain == STAGE_BYPASS || applied.stages.offset == STAGE_BYPASS ||
            applied.stages.skew == STAGE_BYPASS) begin
          bypass_builds++;
        end
        build_delay = -1;
      end
      if (load || build || rollback) busy_model = 1'b1;
      if (build_pending || build) begin
        cand_valid = 1'b0;
        prev_cand_valid = 1'b0;
      end
    end

    reset_sweep();
    rollback_sweep();
    bound_change_cases();
    isolation_cases();

    $display("%0d swaps (%0d paced by the read-only window), %0d restarts", swaps, window_limited,
             restarts);
    $display("%0d builds in 8-way mode, %0d with a bypassed stage", eight_way_builds,
             bypass_builds);
    $display("%0d candidate values, %0d clamped values, %0d loads merged with a candidate",
             cands_applied, count_total, merged_loads);
    $display("%0d builds of a loaded store that took candidates", loaded_updates);
    $display("%0d lanes with q saturated, %0d with c saturated", q_saturated, c_saturated);
    $display("read-only window %0d clocks, shortest free build %0d clocks", READ_ONLY_CLOCKS,
             free_build);
    $display("%0d resets in mid-operation (%0d during a build), %0d builds checked after them",
             mid_resets, busy_resets, post_reset_builds);
    $display("%0d rollbacks, %0d with a load, %0d after candidates, %0d built in 8-way mode",
             rollbacks, rollback_loads, rollback_updates, rollback_8way);
    $display("%0d values restored, %0d of them clamped to the present bounds", rollback_restored,
             rollback_clamped);
    $display("%0d re-clamps on a bound change alone, %0d bound checks", bound_reclamps,
             bound_checks);
    $display("%0d loads in a register-file reset", iso_loads);
    if (longint'(READ_ONLY_CLOCKS) > free_build && window_limited == 0) begin
      fail("no swap was held by the read-only window");
    end
    if (swaps < 300 || restarts == 0 || eight_way_builds == 0 ||
        bypass_builds == 0 || count_total == 0 || merged_loads == 0 || loaded_updates == 0 ||
        q_saturated == 0 ||
        c_saturated == 0 || busy_resets == 0 || post_reset_builds != mid_resets ||
        rollback_restored == 0 || rollback_clamped == 0 || rollback_loads == 0 ||
        rollback_updates == 0 || rollback_8way == 0 || after_reset_rollbacks == 0 ||
        bound_reclamps == 0 || iso_loads == 0) begin
      fail("stimulus did not reach every case");
    end
    foreach (stage_combos[combo]) begin
      if (!stage_combos[combo]) fail($sformatf("no rollback with stage controls %0d", combo));
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
