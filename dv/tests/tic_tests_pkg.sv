package tic_tests_pkg;

  import tic_pkg::*;
  import tic_reg_pkg::*;
  import tic_ref_pkg::*;
  import tic_src_pkg::*;
  import tic_qual_pkg::*;
  import tic_tb_pkg::*;
  import tic_capture_pkg::*;

  // SHARED STEPS
  // calibration off, every stage in override with random values, core released
  task automatic host_setup(tic_env env, mode_e mode = MODE_16WAY, int outside_percent = 0);
    env.start();
    env.set_ctrl(1'b0, mode);
    env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
    randomize_ovr(env, 16, outside_percent);
    env.release_core();
    env.wait_swaps_seen(1000);
  endtask

  task automatic randomize_ovr(tic_env env, int channels, int outside_percent = 0);
    bounds_t bounds = env.requested().bounds;
    int first = $urandom_range(0, 15);
    for (int k = 0; k < channels; k++)
      env.set_ovr((first + k) % 16, env.random_param(bounds, outside_percent));
  endtask

  function automatic void use_tone(tic_env env, real amplitude, int cycles, int record = 4096);
    tic_src_tone tone = new(
        amplitude, tic_src_tone::coherent_freq(cycles, record), $urandom_range(0, 628) / 100.0
    );
    env.drv.kind = tic_adc_driver::SRC_MODEL;
    env.drv.set_source(tone);
  endfunction

  function automatic void use_noise(tic_env env, real rms);
    tic_src_band_noise noise = new(env.drv.conv.generator(), rms, 0.001, 0.49, 64);
    env.drv.kind = tic_adc_driver::SRC_MODEL;
    env.drv.set_source(noise);
  endfunction

  // commit with random override values, then wait for the swap on the output
  task automatic random_commit(tic_env env, string what, int outside_percent = 0,
                               int unsigned wait_max = 1000);
    randomize_ovr(env, $urandom_range(1, 16), outside_percent);
    env.commit(what);
    env.wait_commit_done(what, wait_max, (env.sb.last_epoch + env.sb.pending.size()) % 256);
    env.wait_swaps_seen(wait_max);
  endtask

  // qualified bits of the output beat of an input cycle, 16-way
  function automatic logic [15:0] qual_of_input(tic_env env, int unsigned cycle);
    int unsigned at = cycle + LATENCY;
    if (!env.mon.tvalid_at.exists(at) || !env.mon.tvalid_at[at]) return 16'hxxxx;
    return env.mon.tuser_at[at][15:0];
  endfunction

  // The flag of input cycle c must clear exactly the beats c - 6 to c + 6 (16-way, clean data).
  function automatic void check_qual_window(tic_env env, int unsigned cycle, string what);
    for (int d = -QUAL_REACH_BEATS - 1; d <= QUAL_REACH_BEATS + 1; d++) begin
      logic [15:0] q = qual_of_input(env, cycle + d);
      logic [15:0] expected = (d < -QUAL_REACH_BEATS || d > QUAL_REACH_BEATS) ? 16'hFFFF : 16'h0;
      tb_check(q === expected, $sformatf(
               "%s at input cycle %0d: beat %0d has qualified 0x%04h, expected 0x%04h",
               what,
               cycle,
               d,
               q,
               expected
               ));
    end
  endfunction

  `include "test_reg_map.svh"
  `include "test_host_banks.svh"
  `include "test_bounds.svh"
  `include "test_bypass.svh"
  `include "test_cal_commit.svh"
  `include "test_latency.svh"
  `include "test_reset_core.svh"
  `include "test_reset_apb.svh"
  `include "test_valid_drop.svh"
  `include "test_flags.svh"
  `include "test_mode_8way.svh"
  `include "test_soak.svh"
  `include "test_sb_selfcheck.svh"
  `include "test_cal_states.svh"
  `include "test_cal_loop.svh"
  `include "test_cal_phase_wrap.svh"
  `include "test_cal_valid_drop.svh"
  `include "test_cal_mu_midbatch.svh"
  `include "test_cal_depth.svh"
  `include "test_cal_ref_power.svh"
  `include "test_cal_slew.svh"
  `include "test_cal_stage_ctrl.svh"
  `include "test_cal_slip.svh"
  `include "test_cal_rollback.svh"
  `include "test_cal_rollback_auto.svh"
  `include "test_cal_track_rule.svh"
  `include "test_cal_hold.svh"
  `include "test_cal_hold_restart.svh"
  `include "test_cal_hold_8way.svh"
  `include "test_cal_qual_latch.svh"
  `include "test_cal_rollback_abort.svh"
  `include "test_cal_offset_track.svh"
  `include "test_cal_commit_held.svh"
  `include "test_cal_commit_guard.svh"
  `include "test_cal_collide.svh"
  `include "test_converge.svh"
  `include "test_converge_8way_reset.svh"
  `include "test_skew_error.svh"
  `include "test_skew_limit.svh"
  `include "test_interf_common.svh"
  `include "test_interf_fs16_reset.svh"
  `include "test_interf_spread.svh"
  `include "test_interf_duty.svh"
  `include "test_cal_clip.svh"
  `include "test_mode_switch.svh"
  `include "test_reset_track.svh"
  `include "test_cal_phase_wrap_8way.svh"
  `include "test_cal_mu_midbatch_8way.svh"
  `include "test_irq.svh"
  `include "test_capture.svh"
  `include "test_capture_collide.svh"
  `include "test_capture_sources.svh"
  `include "test_duty.svh"
  `include "test_held_last_beat.svh"
  `include "test_apb_reset_batch.svh"
  `include "test_abort_rollback_done.svh"
  `include "test_soak_cal.svh"
  `include "test_clip_count_in_hold.svh"
  `include "test_clip_after_hold.svh"
  `include "test_held_mode_change_gated.svh"
  `include "test_cal_ref_power_converge.svh"
  `include "test_cal_depth_stuck.svh"
  `include "test_reset_in_apb_reset.svh"
  `include "test_reset_apb_commit.svh"
  `include "test_cal_div_zero_interval.svh"
  `include "test_cal_div_ovf_dropped.svh"
  `include "test_mode_drain.svh"
  `include "test_commit_mode_ovr.svh"
  `include "test_drain_clip_8way.svh"
  `include "test_counter_strobe.svh"
  `include "test_clamp_count.svh"
  `include "test_held_update.svh"
  `include "test_held_rollback.svh"
  `include "test_cal_commit_guard_rollback.svh"
  `include "test_reset_edge.svh"
  `include "test_capture_apb_reset.svh"
  `include "test_held_mode_write.svh"
  `include "test_capture_reset_edge.svh"
  `include "test_commit_idle_ovr.svh"
  `include "test_commit_chain.svh"
  `include "test_status_swap_read.svh"
  `include "test_capture_trigger_apb_reset.svh"
  `include "test_reset_first_access.svh"
  `include "test_drain_rollback.svh"
  `include "test_qual_write.svh"
  `include "test_reg_strobe.svh"
  `include "test_capture_end.svh"
  `include "test_counter_read_edge.svh"
  `include "test_history_enable_edge.svh"
  `include "test_cal_host_writes.svh"
  `include "test_clamp_clock.svh"
  `include "test_abort_rollback_apply.svh"
  `include "test_drain_reset.svh"
  `include "test_mode_first_abort.svh"
  `include "test_mode_batch_end.svh"
  `include "test_capture_mode.svh"
  `include "test_mode_enable_switch.svh"
  `include "test_cal_slip_run.svh"
  `include "test_drain_ovr_reset.svh"
  `include "test_commit_chain_gap.svh"
  `include "test_nominal_edge.svh"

  task automatic run_test(string name, tic_env env);
    case (name)
      "reg_map": test_reg_map(env);
      "host_banks": test_host_banks(env);
      "test_mode": begin
        env.test_mode = 1'b1;
        test_host_banks(env);
      end
      "bounds": test_bounds(env);
      "bypass": test_bypass(env);
      "cal_commit": test_cal_commit(env);
      "latency": test_latency(env);
      "reset_core": test_reset_core(env);
      "reset_apb": test_reset_apb(env);
      "valid_drop": test_valid_drop(env);
      "flags": test_flags(env);
      "mode_8way": test_mode_8way(env);
      "soak": test_soak(env);
      "sb_selfcheck": test_sb_selfcheck(env);
      "cal_states": test_cal_states(env);
      "cal_phase_wrap": test_cal_phase_wrap(env);
      "cal_valid_drop": test_cal_valid_drop(env);
      "cal_mu_midbatch": test_cal_mu_midbatch(env);
      "cal_depth": test_cal_depth(env);
      "cal_ref_power": test_cal_ref_power(env);
      "cal_slew": test_cal_slew(env);
      "cal_stage_ctrl": test_cal_stage_ctrl(env);
      "cal_slip": test_cal_slip(env);
      "cal_rollback": test_cal_rollback(env);
      "cal_rollback_auto": test_cal_rollback_auto(env);
      "cal_track_rule": test_cal_track_rule(env);
      "cal_hold": test_cal_hold(env);
      "cal_hold_restart": test_cal_hold_restart(env);
      "cal_hold_8way": test_cal_hold_8way(env);
      "cal_qual_latch": test_cal_qual_latch(env);
      "cal_rollback_abort": test_cal_rollback_abort(env);
      "cal_offset_track": test_cal_offset_track(env);
      "cal_commit_held": test_cal_commit_held(env);
      "cal_commit_held_guard": test_cal_commit_held_guard(env);
      "cal_commit_enable_guard": test_cal_commit_enable_guard(env);
      "cal_commit_guard_window": test_cal_commit_guard_window(env);
      "cal_collide": test_cal_collide(env);
      "cal_collide_abort", "cal_collide_off", "cal_collide_mode", "cal_collide_merge",
          "cal_collide_merge_point":
      test_cal_collide_abort(env, name);
      "converge": test_converge(env);
      "converge_8way": test_converge_8way(env);
      "skew_error": test_skew_error(env);
      "skew_limit": test_skew_limit(env);
      "skew_limit_8way": test_skew_limit_8way(env);
      "interf_tone1": test_interf(env, name, INTERF_TONE, 1);
      "interf_tone3": test_interf(env, name, INTERF_TONE, 3);
      "interf_clip": test_interf(env, name, INTERF_CLIP);
      "interf_impulse": test_interf(env, name, INTERF_IMPULSE);
      "interf_off": test_interf(env, name, INTERF_OFF);
      "interf_slip": test_interf(env, name, INTERF_SLIP);
      "interf_tone1_8way": test_interf(env, name, INTERF_TONE, 1, MODE_8WAY);
      "interf_tone3_8way": test_interf(env, name, INTERF_TONE, 3, MODE_8WAY);
      "interf_clip_8way": test_interf(env, name, INTERF_CLIP, 0, MODE_8WAY);
      "interf_impulse_8way": test_interf(env, name, INTERF_IMPULSE, 0, MODE_8WAY);
      "interf_off_8way": test_interf(env, name, INTERF_OFF, 0, MODE_8WAY);
      "interf_slip_8way": test_interf(env, name, INTERF_SLIP, 0, MODE_8WAY);
      "interf_fs16_reset": test_interf_fs16_reset(env);
      "interf_spread": test_interf_spread(env, name, MODE_16WAY, 1'b0);
      "interf_spread_auto": test_interf_spread(env, name, MODE_16WAY, 1'b1);
      "interf_spread_8way": test_interf_spread(env, name, MODE_8WAY, 1'b0);
      "interf_spread_8way_auto": test_interf_spread(env, name, MODE_8WAY, 1'b1);
      "interf_duty": test_interf_duty(env);
      "cal_clip": test_cal_clip(env);
      "mode_switch": test_mode_switch(env);
      "cal_phase_wrap_8way": test_cal_phase_wrap_8way(env);
      "cal_mu_midbatch_8way": test_cal_mu_midbatch_8way(env);
      "irq": test_irq(env);
      "capture": test_capture(env);
      "capture_8way": test_capture_8way(env);
      "capture_history": test_capture_history(env);
      "capture_reset": test_capture_reset(env);
      "capture_slip": test_capture_slip(env);
      "capture_collide": test_capture_collide(env);
      "capture_sources": test_capture_sources(env);
      "duty": test_duty(env);
      "held_last_beat_disable": held_last_beat(env, 1'b0);
      "held_last_beat_mode": held_last_beat(env, 1'b1);
      "apb_reset_batch": apb_reset_batch(env);
      "abort_rollback_done": abort_rollback_done(env);
      "soak_cal": test_soak_cal(env);
      "clip_count_in_hold": clip_count_in_hold(env);
      "clip_after_hold": clip_after_hold(env);
      "held_mode_change_gated": held_mode_change_gated(env);
      "reset_track": test_reset_track(env, name, MODE_16WAY);
      "reset_track_8way": test_reset_track(env, name, MODE_8WAY);
      "cal_ref_power_converge": test_cal_ref_power_converge(env);
      "cal_depth_stuck": test_cal_depth_stuck(env);
      "converge_8way_reset": test_converge_8way_reset(env);
      "reset_in_apb_reset": reset_in_apb_reset(env);
      "reset_apb_commit": test_reset_apb_commit(env);
      "cal_div_zero_interval": test_cal_div_zero_interval(env);
      "cal_div_ovf_dropped": test_cal_div_ovf_dropped(env);
      "mode_drain": test_mode_drain(env);
      "commit_mode_ovr": test_commit_mode_ovr(env);
      "drain_clip_8way": test_drain_clip_8way(env);
      "counter_strobe": test_counter_strobe(env);
      "clamp_count": test_clamp_count(env);
      "held_update_rollback", "held_update_mode", "held_update_disable", "held_update_apply":
      test_held_update(env, name);
      "held_rollback_apply", "held_rollback_mode", "held_rollback_disable":
      test_held_rollback(env, name);
      "cal_commit_guard_rollback": test_cal_commit_guard_rollback(env);
      "apb_reset_edge": test_apb_reset_edge(env);
      "core_release_clip": test_core_release_clip(env);
      "capture_apb_reset": test_capture_apb_reset(env);
      "held_mode_write": test_held_mode_write(env);
      "capture_reset_edge": test_capture_reset_edge(env);
      "commit_off_ovr": test_commit_off_ovr(env);
      "commit_behind_ovr": test_commit_behind_ovr(env);
      "commit_held_ovr": test_commit_held_ovr(env);
      "commit_chain": test_commit_chain(env);
      "held_rollback_chain": test_held_rollback_chain(env);
      "status_swap_read": test_status_swap_read(env);
      "capture_trigger_apb_reset": test_capture_trigger_apb_reset(env);
      "reset_first_access": test_reset_first_access(env);
      "core_release_capture": test_core_release_capture(env);
      "drain_rollback_apply", "drain_rollback_cal": test_drain_rollback(env, name);
      "qual_write": test_qual_write(env);
      "reg_strobe": test_reg_strobe(env);
      "capture_end_trigger": test_capture_end_trigger(env);
      "irq_w1c_edge": test_irq_w1c_edge(env);
      "counter_read_edge": test_counter_read_edge(env);
      "history_enable_edge": test_history_enable_edge(env);
      "cal_host_writes": test_cal_host_writes(env);
      "clamp_clock": test_clamp_clock(env);
      "clamp_reset": test_clamp_reset(env);
      "abort_rollback_apply": test_abort_rollback_apply(env, 1'b0);
      "abort_rollback_reject": test_abort_rollback_apply(env, 1'b1);
      "drain_core_reset": test_drain_core_reset(env);
      "drain_apb_reset": test_drain_apb_reset(env);
      "drain_reset_mode_done": test_drain_reset_mode_done(env);
      "mode_first_abort": test_mode_first_abort(env);
      "mode_batch_end": test_mode_batch_end(env);
      "capture_mode_switch": test_capture_mode_switch(env);
      "mode_enable_switch": test_mode_enable_switch(env);
      "cal_slip_run", "cal_slip_run_clear", "cal_slip_run_8way": test_cal_slip_run(env, name);
      "drain_ovr_reset": test_drain_ovr_reset(env);
      "commit_chain_apply": test_commit_chain_off(env, 1'b0);
      "commit_chain_rollback": test_commit_chain_off(env, 1'b1);
      "commit_chain_auto": test_commit_chain_auto(env, MODE_16WAY);
      "commit_chain_auto_8way": test_commit_chain_auto(env, MODE_8WAY);
      "nominal_edge": test_nominal_edge(env);
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

endpackage
