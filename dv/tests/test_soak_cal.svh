// CALIBRATION SOAK
localparam int SOAK_DEPTH = 12;
localparam int SOAK_PERIOD = GUARD_CLOCKS + (1 << SOAK_DEPTH);
localparam int SOAK_CLOCKS_DEFAULT = 100000;
localparam real SOAK_AMPLITUDE = 0.5;

// The scoreboard cannot place a host write within 8 clocks of a guard start, so every commit
// and batch settings write keeps this many clocks from one.
localparam int SOAK_GUARD_MARGIN = 12;

// a commit written while another is pending waits at most one batch period, plus its update
localparam int SOAK_COMMIT_WAIT = 2 * SOAK_PERIOD + MODE_DRAIN_CLOCKS + 1000;

typedef enum {
  SOAK_COMMIT,
  SOAK_SETTINGS,
  SOAK_ROLLBACK,
  SOAK_APPLY_ROLLBACK,
  SOAK_MODE,
  SOAK_ENABLE,
  SOAK_DISTURB,
  SOAK_TEST_MODE,
  SOAK_CORE_RESET,
  SOAK_APB_RESET,
  SOAK_CAPTURE,
  SOAK_QUIET_CHECK,
  SOAK_ACTIONS
} soak_action_e;

typedef enum {
  DISTURB_INTERF,
  DISTURB_TRAIN,
  DISTURB_CLIP,
  DISTURB_IMPULSE,
  DISTURB_OFF,
  DISTURB_SLIP,
  DISTURB_GLITCH,
  DISTURB_VALID,
  DISTURB_KINDS
} soak_disturb_e;

class tic_soak_cal_run;

  tic_env env;
  tic_capture_steps capture;
  int unsigned end_cycle;
  int unsigned disturb_until;  // last input clock that a scheduled disturbance touches
  int unsigned action_count[SOAK_ACTIONS];
  int unsigned disturb_count[DISTURB_KINDS];
  int unsigned live_checks;
  int unsigned words_checked;
  int unsigned merges;
  logic [31:0] cap_ctrl;
  bit no_rollback_auto;  // leaves CTRL.ROLLBACK_AUTO clear

  // SOURCES
  tic_src_tone tone;
  tic_src_gate gate;  // input off
  tic_src_impulse pulses;
  tic_src_sum mix;

  function new(tic_env env);
    this.env = env;
    capture  = new(env, "soak_cal");
  endfunction

  // SETUP
  task automatic setup();
    int unsigned clocks = SOAK_CLOCKS_DEFAULT;
    void'($value$plusargs("SOAK_CLOCKS=%d", clocks));
    no_rollback_auto = $test$plusargs("SOAK_NO_ROLLBACK_AUTO");
    tb_watchdog_cycles = clocks + 60000;
    tone = new(
        SOAK_AMPLITUDE,
        tic_src_tone::coherent_freq(
            1237, 16384
        ),
        env.drv.conv.generator().uniform_range(
            0.0, 2.0 * PI
        )
    );
    gate = new(tone, 0.0, 1.0);
    pulses = new();
    mix = new();
    mix.add(gate);
    mix.add(pulses);
    env.drv.kind = tic_adc_driver::SRC_MODEL;
    env.drv.set_source(mix);
    env.drv.conv.randomize_errors(0.02, 0.004, 0.05);
    env.drv.conv.noise_rms = 0.5;
    env.apb.wait_limit = CAP_READ_WAIT_MAX;
    // A hold can start while the settings of a merged commit are being written, and then moves
    // the commit point in among them, so the scoreboard takes each commit point's own image.
    env.log_images = 1'b1;
    env.start();
    env.write_reg(ADDR_BATCH, SOAK_DEPTH);
    env.release_core("core release, calibration from reset");
    env.wait_swaps_seen(2000);
    end_cycle = env.vif.cycle + clocks;
    $display("soak_cal: %0d clocks from cycle %0d", clocks, env.vif.cycle);
  endtask

  // MODEL STATE AT THE PINS
  function bit core_settled();
    return env.sb.released && !env.sb.reset_pending && env.sb.after_reset.size() == 0 &&
        env.sb.after_reset_requests.size() == 0;
  endfunction

  // a host commit or rollback is written and its swap has not reached the output
  function bit commit_in_flight();
    if (!core_settled() || env.sb.requests.size() != 0) return 1;
    foreach (env.sb.pending[i]) if (env.sb.pending[i].host) return 1;
    return 0;
  endfunction

  function bit design_held();
    return env.vif.framer_hold === 1'b1;
  endfunction

  function bit abort_since(int unsigned first);
    for (int unsigned q = first; q <= env.vif.cycle; q++)
    if (env.sb.abort_probe.exists(q)) return 1;
    return 0;
  endfunction

  // no guard start from back clocks before now to span + margin clocks after
  function bit guard_clear(int unsigned span, int unsigned back = SOAK_GUARD_MARGIN);
    int unsigned now = env.vif.cycle;
    int unsigned g;
    if (!env.sb.sched_on) return 0;
    g = env.sb.next_guard(now - back);
    return g > now + span + SOAK_GUARD_MARGIN;
  endfunction

  // calibration is off in the model and no enable is on its way
  function bit cal_idle();
    return !env.sb.applied.cal_en && !env.sb.sched_on && !env.sb.sched_wait_origin;
  endfunction

  // Batch settings are latched at guard starts, and the first guard after a hold or an enable
  // cannot be predicted, so they are written only inside a running schedule or with calibration
  // off.
  function bit settings_free(int unsigned span);
    if (!core_settled()) return 0;
    if (cal_idle()) return 1;
    if (env.sb.sched_wait_origin || env.sb.held || design_held()) return 0;
    if (abort_since(env.vif.cycle - 64)) return 0;
    return guard_clear(span);
  endfunction

  // A COMMIT write lands in the clock after it starts. While the framer is held the commit
  // point follows at once, so only the end of the hold is unpredictable.
  function bit commit_free(int unsigned span);
    if (!core_settled()) return 0;
    if (cal_idle()) return 1;
    if (design_held() && env.sb.held) return 1;
    if (env.sb.sched_wait_origin || env.sb.held || design_held()) return 0;
    return guard_clear(span);
  endfunction

  task automatic wait_settings_free(int unsigned span, output bit ok);
    int unsigned start = env.vif.cycle;
    ok = 1'b1;
    while (!settings_free(
        span
    )) begin
      if (env.vif.cycle - start > 4 * SOAK_PERIOD) begin
        ok = 1'b0;
        return;
      end
      env.vif.wait_cycles(1);
    end
  endtask

  task automatic wait_commit_free(int unsigned span, output bit ok);
    int unsigned start = env.vif.cycle;
    ok = 1'b1;
    while (!commit_free(
        span
    ) || env.vif.cycle < env.last_settings_write + 12) begin
      if (env.vif.cycle - start > 4 * SOAK_PERIOD) begin
        ok = 1'b0;
        return;
      end
      env.vif.wait_cycles(1);
    end
  endtask

  // Waits until the last host commit has swapped, so that new requested values cannot reach it.
  // A commit waits at most one batch period for its guard.
  task automatic wait_commit_done(string what);
    int unsigned start = env.vif.cycle;
    while (commit_in_flight()) begin
      if (env.vif.cycle - start > SOAK_COMMIT_WAIT) begin
        tb_fail($sformatf(
                "soak_cal: %s, a commit is still pending after %0d clocks", what, SOAK_COMMIT_WAIT
                ));
        return;
      end
      env.vif.wait_cycles(1);
    end
  endtask

  // TIMING AGAINST THE BATCH SCHEDULE
  // Moves to a random point relative to the next guard start, the end of the batch in progress
  // or the last swap, or just waits.
  task automatic random_timing();
    int unsigned now = env.vif.cycle;
    int unsigned g = env.sb.next_guard(now);
    int unsigned target = now;
    case ($urandom_range(
        0, 7
    ))
      0, 1: if (g != 0) target = g - $urandom_range(SOAK_GUARD_MARGIN + 2, 60);
      2: if (g != 0) target = g + $urandom_range(SOAK_GUARD_MARGIN, 200);
      3: if (g != 0) target = g + $urandom_range(120, 260);  // update swap
      4: target = now + $urandom_range(0, SOAK_PERIOD);
      default: target = now + $urandom_range(0, 400);
    endcase
    if (target > now && target < now + 3 * SOAK_PERIOD) env.vif.wait_cycles(target - now);
  endtask

  // RANDOM SETTINGS
  function stage_ctrl_e random_stage();
    int pick = $urandom_range(0, 99);
    if (pick < 55) return STAGE_AUTO;
    if (pick < 70) return STAGE_FREEZE;
    if (pick < 85) return STAGE_OVERRIDE;
    return STAGE_BYPASS;
  endfunction

  function logic [31:0] random_mu();
    logic [3:0] leak[3];
    foreach (leak[i]) leak[i] = ($urandom_range(0, 99) < 70) ? 4'h0 : 4'($urandom_range(3, 15));
    return {
      4'h0,
      leak[2],
      leak[1],
      leak[0],
      4'h0,
      4'($urandom_range(0, 4)),
      4'($urandom_range(0, 5)),
      4'($urandom_range(0, 5))
    };
  endfunction

  function logic [31:0] random_conv();
    case ($urandom_range(
        0, 3
    ))
      0, 1: return 32'h40;
      2: return 32'hFFFF;
      default: return 32'($urandom_range(16, 1024));
    endcase
  endfunction

  // The tone's own |h| reaches 0.3 of full scale, so a threshold above that sees only the
  // injected pulses. One below it flags most samples, and then has no limit, because every
  // batch would abort.
  function logic [31:0] random_impulse();
    int pick = $urandom_range(0, 19);
    if (pick < 10)
      return {
        16'(($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 16)),
        16'($urandom_range(10500, 14000))
      };
    if (pick < 11) return {16'h0, 16'($urandom_range(2000, 8000))};
    return 32'h0;
  endfunction

  // A fraction above the tone's highpass share of 0.37 would fail every sub-block.
  function logic [31:0] random_tone();
    if ($urandom_range(0, 1)) return 32'h0;
    return {20'h0, 4'($urandom_range(3, 6)), 4'h0, 4'($urandom_range(1, 2))};
  endfunction

  function logic [31:0] random_spread();
    case ($urandom_range(
        0, 4
    ))
      0, 1: return 32'h0;
      2, 3: return {8'd128, 8'd128, 8'd64, 8'd64};
      default: return $urandom();
    endcase
  endfunction

  task automatic write_batch_settings();
    env.write_reg(ADDR_BATCH, {20'h0, 4'($urandom_range(0, 3)), 3'h0, 5'(SOAK_DEPTH)});
    if ($urandom_range(0, 1)) env.write_reg(ADDR_MU, random_mu());
    if ($urandom_range(0, 1)) env.write_reg(ADDR_CONV, random_conv());
    if ($urandom_range(0, 1)) begin
      env.write_reg(ADDR_QUAL_CLIP, ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 64));
      env.write_reg(ADDR_QUAL_IMPULSE, random_impulse());
      env.write_reg(ADDR_QUAL_TONE, random_tone());
      env.write_reg(ADDR_QUAL_FLOOR, ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1000, 100000
                    ));
      env.write_reg(ADDR_QUAL_SPREAD, random_spread());
    end
    $display("[%0d] soak_cal: BATCH %h MU %h CONV %h QUAL %h %h %h %h %h", env.apb.last_end_cycle,
             env.image[ADDR_BATCH], env.image[ADDR_MU], env.image[ADDR_CONV],
             env.image[ADDR_QUAL_CLIP], env.image[ADDR_QUAL_IMPULSE], env.image[ADDR_QUAL_TONE],
             env.image[ADDR_QUAL_FLOOR], env.image[ADDR_QUAL_SPREAD]);
  endtask

  // CTRL, stages, bounds, slew and override values, applied by the next commit
  task automatic write_host_settings(bit change_mode, bit toggle_enable);
    logic [31:0] ctrl = env.image[ADDR_CTRL];
    if (change_mode) ctrl[CTRL_MODE] = !ctrl[CTRL_MODE];
    if (toggle_enable) ctrl[CTRL_CAL_EN] = !ctrl[CTRL_CAL_EN];
    if ($urandom_range(0, 2) == 0) ctrl[CTRL_ROLLBACK_AUTO] = !ctrl[CTRL_ROLLBACK_AUTO];
    if (no_rollback_auto) ctrl[CTRL_ROLLBACK_AUTO] = 1'b0;
    env.write_reg(ADDR_CTRL, ctrl);
    if ($urandom_range(0, 1)) env.set_stages(random_stage(), random_stage(), random_stage());
    if ($urandom_range(0, 2) == 0) begin
      if ($urandom_range(0, 1)) env.restore_bounds();
      else begin
        bounds_t b;
        b.gain_min   = gain_t'($urandom_range(50000, 65536));
        b.gain_max   = gain_t'($urandom_range(65536, 90000));
        b.offset_min = offset_t'(-$urandom_range(0, 30000));
        b.offset_max = offset_t'($urandom_range(0, 30000));
        b.skew_min   = skew_t'(-$urandom_range(0, 50000));
        b.skew_max   = skew_t'($urandom_range(0, 50000));
        env.set_bounds(b);
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      bit defaults = $urandom_range(0, 1);
      env.write_reg(ADDR_SLEW_GAIN, defaults ? 32'(4096) : $urandom_range(0, 8192));
      env.write_reg(ADDR_SLEW_OFFSET, defaults ? 32'(16384) : $urandom_range(0, 32768));
      env.write_reg(ADDR_SLEW_SKEW, defaults ? 32'(32768) : $urandom_range(0, 65536));
    end
    if ($urandom_range(0, 1)) randomize_ovr(env, $urandom_range(1, 16), 10);
  endtask

  // COMMIT WRITES
  // Writes COMMIT with APPLY, ROLLBACK and CAPTURE as asked, at a point the scoreboard can place,
  // and registers the swap. Returns the access clock, or 0 when no such point came.
  task automatic commit_bits(string what, bit apply, bit rollback, bit with_capture,
                             output int unsigned write_cycle);
    bit ok;
    logic [31:0] bits;
    bits = (32'(apply) << COMMIT_APPLY) | (32'(rollback) << COMMIT_ROLLBACK) |
        (32'(with_capture) << COMMIT_CAPTURE);
    write_cycle = 0;
    wait_commit_free(4, ok);
    if (!ok) begin
      $display("[%0d] soak_cal: %s skipped, no point clear of a guard start", env.vif.cycle, what);
      return;
    end
    env.apb.write(ADDR_COMMIT, bits);
    write_cycle = env.apb.last_end_cycle;
    $display("[%0d] soak_cal: %s (apply %0d rollback %0d capture %0d)", write_cycle, what, apply,
             rollback, with_capture);
    if (rollback) begin
      applied_t next_applied = env.requested();
      env.sb.host_commit(next_applied, env.ovr_values(), write_cycle, what, apply, 1'b1);
      env.last_clamp_count = env.sb.last_commit_clamps;
      if (apply) begin
        env.applied = next_applied;
        env.commits_expected++;
      end
    end else if (apply) env.commit_expect(what, write_cycle);
  endtask

  // Writes new settings and commits them. While a commit is pending and its guard is far
  // enough away, the new one merges with it.
  task automatic host_commit(string what, bit change_mode, bit toggle_enable, bit rollback);
    int unsigned write_cycle;
    bit merge = 1'b0;
    bit ok;
    if (commit_in_flight()) begin
      merge = env.sb.requests.size() != 0 && core_settled() && env.sb.sched_on &&
          !env.sb.held && !design_held() && guard_clear(400);
      if (!merge) wait_commit_done(what);
    end
    if (merge) merges++;
    else random_timing();
    if (!merge && $urandom_range(0, 1)) begin
      wait_settings_free(40, ok);
      if (ok) write_batch_settings();
    end
    write_host_settings(change_mode, toggle_enable);
    if (merge && !guard_clear(8)) begin
      // the writes ran into the guard, so the pending commit may have taken some of them
      wait_commit_done(what);
    end
    commit_bits(what, 1'b1, rollback, 1'b0, write_cycle);
    if (write_cycle == 0) wait_commit_done(what);
  endtask

  task automatic host_rollback(string what);
    int unsigned write_cycle;
    if (commit_in_flight()) wait_commit_done(what);
    random_timing();
    commit_bits(what, 1'b0, 1'b1, 1'b0, write_cycle);
  endtask

  task automatic settings_only();
    bit ok;
    random_timing();
    wait_settings_free(40, ok);
    if (ok) write_batch_settings();
  endtask

  // DISTURBANCES
  // A random input clock near the next guard start, the end of the batch in progress or inside
  // an accumulation.
  function int unsigned disturb_time();
    int unsigned now = env.vif.cycle;
    int unsigned g = env.sb.next_guard(now + 80);
    int unsigned at;
    if (g == 0) return now + $urandom_range(20, 2000);
    case ($urandom_range(
        0, 3
    ))
      0: at = g + $urandom_range(0, 40) - 20;
      1: at = g + GUARD_CLOCKS + $urandom_range(0, 40) - 20;
      default: at = g + $urandom_range(0, SOAK_PERIOD);
    endcase
    return (at < now + 20) ? now + 20 : at;
  endfunction

  function void note_until(int unsigned last);
    if (last > disturb_until) disturb_until = last;
  endfunction

  task automatic disturb();
    soak_disturb_e kind = soak_disturb_e'($urandom_range(0, DISTURB_KINDS - 1));
    int unsigned   at = disturb_time();
    int unsigned   length = 1;
    disturb_count[kind]++;
    case (kind)
      DISTURB_INTERF: begin
        length = $urandom_range(1, 4);
        env.drv.pulse_interf(at, length);
      end
      DISTURB_TRAIN: begin
        int count = $urandom_range(4, 30);
        int spacing = $urandom_range(60, 400);
        for (int k = 0; k < count; k++) env.drv.pulse_interf(at + k * spacing, 1);
        length = (count - 1) * spacing + 1;
      end
      DISTURB_CLIP: begin
        length = $urandom_range(1, 300);
        for (int unsigned k = 0; k < length; k++)
        if ($urandom_range(0, 1)) env.drv.force_ovr(at + k, 16'($urandom()));
        else env.drv.force_clip_code(at + k, 16'($urandom()) & 16'($urandom()));
      end
      DISTURB_IMPULSE: begin
        int count = $urandom_range(1, 6);
        for (int k = 0; k < count; k++) begin
          real height = real'($urandom_range(40, 90)) / 100.0;
          int unsigned c = at + $urandom_range(0, 200);
          pulses.add_pulse(env.drv.time_of_cycle(c) + real'($urandom_range(0, 15)), $urandom_range(
                           0, 1) ? height : -height);
          note_until(c + 1);
        end
        length = 201;
      end
      DISTURB_OFF: begin
        length = $urandom_range(100, 6000);
        gate.add_window(env.drv.time_of_cycle(at), env.drv.time_of_cycle(at + length));
      end
      DISTURB_SLIP: begin
        env.drv.osc_slip(at, $urandom_range(0, 15), 0.75 * env.drv.conv.osc.nominal);
      end
      DISTURB_GLITCH: begin
        env.drv.glitch_phase(at, $urandom_range(0, 15), $urandom_range(2000, 30000));
      end
      default: begin
        length = $urandom_range(1, 20);
        env.drv.drop_valid(at, length);
      end
    endcase
    note_until(at + length);
    $display("[%0d] soak_cal: %s at input clock %0d for %0d clocks", env.vif.cycle, kind.name(),
             at, length);
  endtask

  // RESETS
  // Each reset alone in mid-traffic, with an APB transfer whose setup is in the first clock
  // after the pin rises.
  task automatic core_reset();
    logic [31:0] value;
    random_timing();
    env.core_reset_pulse($urandom_range(4, 12), "core reset release");
    case ($urandom_range(
        0, 3
    ))
      // the core domain leaves reset three clocks after the pin
      0: env.apb.read(12'(ADDR_LIVE_GAIN + 4 * $urandom_range(0, 15)), value, 1'b1);
      1: env.apb.read_check(ADDR_CTRL, env.image[ADDR_CTRL], '1, "CTRL after a core reset");
      2: env.write_reg(ADDR_IRQ_ENABLE, $urandom());
      default: env.apb.read_check(ADDR_STATUS, 32'h1_0000, 32'h1_0000, "STATUS.CORE_RESET");
    endcase
    env.wait_swaps_seen(3000);
  endtask

  // The reset puts the batch settings back to their reset values at once, so it is placed
  // where no guard start can meet that change or the automatic commit after it.
  // With calibration off, the reset's commit would enable it and start a batch at once, at the
  // reset depth, so the reset is placed only while batches run.
  task automatic apb_reset();
    bit ok;
    if (cal_idle() || !env.image[ADDR_CTRL][CTRL_CAL_EN]) return;
    if (commit_in_flight()) wait_commit_done("register file reset");
    random_timing();
    wait_settings_free(60, ok);
    if (!ok || commit_in_flight() || cal_idle()) begin
      $display("[%0d] soak_cal: register file reset skipped", env.vif.cycle);
      return;
    end
    $display("[%0d] soak_cal: register file reset", env.vif.cycle);
    env.apb_reset_pulse($urandom_range(4, 12));
    cap_ctrl = '0;
    if ($urandom_range(0, 1)) env.write_reg(ADDR_BATCH, SOAK_DEPTH);
    else begin
      env.apb.read_check(ADDR_CTRL, 32'h1, '1, "CTRL in the first clock after a register reset");
      env.write_reg(ADDR_BATCH, SOAK_DEPTH);
    end
  endtask

  // CAPTURE
  // A host trigger, alone or with a commit. The words are checked only while the stream has
  // no gap and no invalid clock in the span of the capture.
  task automatic capture_action();
    cap_expect_t cap;
    int unsigned trigger;
    int unsigned last_busy;
    int unsigned first_done;
    bit check;
    mode_e mode;
    logic [31:0] ctrl = CAP_HOST | (($urandom_range(0, 1) != 0) ? CAP_HISTORY : 32'h0);
    if (ctrl != cap_ctrl) begin
      env.apb.write(ADDR_CAP_CTRL, ctrl);
      cap_ctrl = ctrl;
    end
    if (commit_in_flight()) wait_commit_done("capture");
    random_timing();
    check = !commit_in_flight() && env.sb.seg_open;
    for (int unsigned c = env.vif.cycle - LATENCY - 4; c < env.vif.cycle + 600; c++)
      if (env.drv.invalid_at.exists(c)) check = 1'b0;
    mode = env.sb.seg_mode;
    if ($urandom_range(0, 2) == 0 && check) begin
      // with a commit of the same settings, which can start no drain
      commit_bits("capture with a commit", 1'b1, 1'b0, 1'b1, trigger);
      if (trigger == 0) return;
    end else begin
      env.apb.write(ADDR_COMMIT, 32'h1 << COMMIT_CAPTURE);
      trigger = env.apb.last_end_cycle;
    end
    if (!check) return;
    capture.poll_end(trigger, mode, last_busy, first_done);
    capture.finish_capture(trigger, mode, cap, "soak capture");
    capture.check_end(cap, last_busy, first_done, 1'b0, "soak capture");
    capture.check_words(cap, '{0, $urandom_range(1, 254), 255}, "soak capture");
    words_checked += 3;
  endtask

  // QUIET POINT
  // No commit, rollback or update in flight, no disturbance near, and the next guard start far
  // enough away that the reads finish before it.
  function bit quiet();
    if (commit_in_flight() || env.sb.pending.size() != 0) return 0;
    if (env.vif.cycle < disturb_until + 600 || abort_since(env.vif.cycle - 300)) return 0;
    if (!env.sb.seg_open) return 0;
    if (cal_idle() || (env.sb.held && design_held())) return 1;
    // an update writes the store during its guard, before the model has seen that guard
    return guard_clear(500, GUARD_CLOCKS + LATENCY + 200);
  endfunction

  task automatic quiet_check(string what);
    logic [31:0] status;
    int unsigned start = env.vif.cycle;
    store_t store;
    while (!quiet()) begin
      if (env.vif.cycle - start > 4 * SOAK_PERIOD) begin
        $display("[%0d] soak_cal: %s skipped, no quiet point", env.vif.cycle, what);
        return;
      end
      env.vif.wait_cycles(1);
    end
    store = env.sb.live_store();
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      env.apb.read_check(12'(ADDR_LIVE_GAIN + 4 * m), 32'($signed(store[m].gain)), '1, $sformatf(
                         "%s LIVE_GAIN[%0d]", what, m));
      env.apb.read_check(12'(ADDR_LIVE_OFFSET + 4 * m), 32'($signed(store[m].offset)), '1,
                         $sformatf("%s LIVE_OFFSET[%0d]", what, m));
      env.apb.read_check(12'(ADDR_LIVE_SKEW + 4 * m), 32'($signed(store[m].skew)), '1, $sformatf(
                         "%s LIVE_SKEW[%0d]", what, m));
    end
    env.apb.read(ADDR_STATUS, status);
    tb_check(!status[3], $sformatf("soak_cal: %s, COMMIT_PENDING set", what));
    tb_check(
        int'(status[15:8]) == env.sb.last_epoch, $sformatf(
        "soak_cal: %s, STATUS epoch %0d, the model has %0d", what, status[15:8], env.sb.last_epoch
        ));
    env.cal_checkpoint(what);
    live_checks++;
  endtask

  // Prints every swap of u_coef with channel 0 of its store, to place a failure in the log.
  task automatic trace_swaps();
    forever begin
      env.vif.wait_cycles(1);
      if (env.vif.coef_swap === 1'b1 && env.vif.rst_n === 1'b1)
        $display(
            "[%0d] soak_cal: u_coef swap, epoch %0d before it, channel 0 gain %0d offset %0d skew %0d",
            env.vif.cycle,
            env.vif.coef_epoch,
            int'(env.vif.coef_store[0].gain),
            int'(env.vif.coef_store[0].offset),
            int'(env.vif.coef_store[0].skew)
        );
    end
  endtask

  // MAIN LOOP
  function soak_action_e pick_action();
    int weights[12] = '{14, 6, 6, 4, 4, 3, 16, 4, 3, 2, 4, 8};
    int total = 0;
    int pick;
    foreach (weights[i]) total += weights[i];
    pick = $urandom_range(0, total - 1);
    foreach (weights[i]) begin
      if (pick < weights[i]) return soak_action_e'(i);
      pick -= weights[i];
    end
    return SOAK_QUIET_CHECK;
  endfunction

  task automatic run();
    int k = 0;
    fork
      trace_swaps();
    join_none
    while (env.vif.cycle < end_cycle) begin
      soak_action_e action = pick_action();
      string what = $sformatf("action %0d %s", k, action.name());
      action_count[action]++;
      case (action)
        SOAK_COMMIT: host_commit(what, 1'b0, 1'b0, 1'b0);
        SOAK_SETTINGS: settings_only();
        SOAK_ROLLBACK: host_rollback(what);
        SOAK_APPLY_ROLLBACK: host_commit(what, 1'b0, 1'b0, 1'b1);
        SOAK_MODE: host_commit(what, 1'b1, 1'b0, $urandom_range(0, 3) == 0);
        SOAK_ENABLE: host_commit(what, 1'b0, 1'b1, 1'b0);
        SOAK_DISTURB: disturb();
        SOAK_TEST_MODE: begin
          env.vif.drive_point();
          env.vif.test_mode = !env.vif.test_mode;
        end
        SOAK_CORE_RESET: core_reset();
        SOAK_APB_RESET: apb_reset();
        SOAK_CAPTURE: capture_action();
        default: quiet_check(what);
      endcase
      // calibration left off for long is not the point of the soak
      if (!env.image[ADDR_CTRL][CTRL_CAL_EN] && $urandom_range(0, 2) == 0)
        host_commit("enable again", 1'b0, 1'b1, 1'b0);
      env.vif.wait_cycles($urandom_range(1, 1200));
      k++;
    end

    // END
    if (commit_in_flight()) wait_commit_done("end");
    if (env.vif.cycle < disturb_until + 600)
      env.vif.wait_cycles(disturb_until + 600 - env.vif.cycle);
    quiet_check("soak end");
    env.vif.wait_cycles(300);
    $display("soak_cal: %0d actions, %0d live checks, %0d capture words, %0d merged commits", k,
             live_checks, words_checked, merges);
    for (int i = 0; i < SOAK_ACTIONS; i++) begin
      soak_action_e action = soak_action_e'(i);
      $display("soak_cal: %s %0d", action.name(), action_count[i]);
    end
    for (int i = 0; i < DISTURB_KINDS; i++) begin
      soak_disturb_e kind = soak_disturb_e'(i);
      $display("soak_cal: %s %0d", kind.name(), disturb_count[i]);
    end
    tb_check(live_checks >= 3, $sformatf(
             "soak_cal: only %0d quiet points were found, the mix leaves no room", live_checks));
  endtask

endclass

task automatic test_soak_cal(tic_env env);
  tic_soak_cal_run soak = new(env);
  soak.setup();
  soak.run();
endtask
