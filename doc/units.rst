Units and their interfaces
==========================

The core is a single-clock pipeline. ingest, gocorr and skewcorr form the
correction path, and every stage carries the beat sideband (``beat_side_t``
in ``rtl/tic_pkg.sv``) with its data, so batch markers, bank select, epoch
and sample flags stay aligned with their samples. The estimators tap the
gocorr output. Types named below are from ``tic_pkg``. Every unit resets
asynchronously on ``rst_ni`` (active low), which in the core is the
synchronized core reset and in the register file the synchronized APB reset.

Shared formats
--------------

.. list-table::
   :header-rows: 1

   * - Type
     - Contents
   * - ``beat_t``
     - 16 signed 16-bit lanes and ``beat_side_t``
   * - ``beat_side_t``
     - ``valid``, ``slot`` (beat slot strobe), ``mode``, ``bank_sel``,
       ``epoch``, ``coef_ok``, ``guard``, ``batch_first``, ``batch_last``, and
       per-sample ``clip``, ``invalid`` and ``interf`` masks
   * - ``bank_t``
     - per lane ``lane_coef_t``: gain, offset, r, q, c
   * - ``store_t``
     - per channel ``chan_param_t``: gain, offset, skew
   * - ``applied_t``
     - calibration enable, mode, stage controls, bounds, slew limits,
       rollback enable
   * - ``batch_cfg_t``
     - depth, duty cycle, step and leakage shifts, convergence threshold

A beat with ``valid`` low is a bubble. Its data and flags are zero. ``slot``
is high every clock in 16-way mode and every other clock in 8-way mode,
whether the beat is valid or not, and every window of the cascade and of the
flag stretcher moves on ``slot``. A valid beat always has ``slot`` high.

Correction path
---------------

.. list-table:: tic_ingest
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``adc_valid_i``, ``adc_code_i``, ``adc_ovr_i``, ``osc_phase_i``
     - in
     - top-level types
     - converter inputs, registered on entry
   * - ``ext_interf_i``
     - in
     - logic
     - asynchronous flag, synchronized inside
   * - ``mode_i``
     - in
     - ``mode_e``
     - applied mode, changes only while ``drain_i`` is high
   * - ``drain_i``
     - in
     - logic
     - level, emit bubbles, restart the gearbox pairing when it falls
   * - ``cal_en_i``
     - in
     - logic
     - framer runs while high
   * - ``batch_cfg_i``
     - in
     - ``batch_cfg_t``
     - requested batch settings, latched at each guard start
   * - ``hold_i``
     - in
     - logic
     - level, no batch starts while high
   * - ``abort_i``
     - in
     - logic
     - pulse, abandon the batch in progress
   * - ``beat_o``
     - out
     - ``beat_t``
     - converted, tagged and framed beat
   * - ``phase_o``
     - out
     - ``phase_vec_t``
     - per-clock phase vector for skew_est
   * - ``guard_start_o``
     - out
     - logic
     - pulse with the first guard beat on ``beat_o``
   * - ``batch_cfg_o``
     - out
     - ``batch_cfg_t``
     - settings of the batch on ``beat_o``
   * - ``clip_count_o``
     - out
     - 5 bits
     - clipped samples captured this clock

.. list-table:: tic_gocorr
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``beat_i``
     - in
     - ``beat_t``
     - from ingest
   * - ``bank_sel_i``, ``epoch_i``, ``coef_ok_i``
     - in
     - logic, 8 bits, logic
     - stamped on each beat at the input register
   * - ``bank_a_i``, ``bank_b_i``
     - in
     - ``bank_t``
     - both banks, the beat's stamp selects
   * - ``beat_o``
     - out
     - ``beat_t``
     - gain and offset corrected, after ``GOCORR_LATENCY`` clocks

.. list-table:: tic_skewcorr
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``beat_i``
     - in
     - ``beat_t``
     - from gocorr
   * - ``bank_a_i``, ``bank_b_i``
     - in
     - ``bank_t``
     - both banks
   * - ``beat_o``
     - out
     - ``beat_t``
     - corrected beat, ``SKEWCORR_LATENCY`` clocks later in both modes
   * - ``sat_count_o``
     - out
     - 5 bits
     - saturated samples of the valid beat on ``beat_o``

.. list-table:: tic_qual
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``side_i``
     - in
     - ``beat_side_t``
     - sideband at the gocorr output
   * - ``qual_o``
     - out
     - ``lane_mask_t``
     - qualified bits, aligned with ``tic_skewcorr.beat_o``

Coefficients and control
------------------------

.. list-table:: tic_coef
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``applied_i``
     - in
     - ``applied_t``
     - mode, stage controls, bounds and slew in force
   * - ``ovr_i``
     - in
     - ``store_t``
     - host override values
   * - ``load_i``
     - in
     - logic
     - pulse, load override stages and re-clamp the store
   * - ``cand_valid_i``, ``cand_chan_i``, ``cand_i``, ``cand_en_i``
     - in
     - logic, 4 bits, ``chan_param_t``, 3 bits
     - automatic candidate, one channel per clock, per-stage enables (gain,
       offset, skew in bits 0 to 2), through clamp and slew
   * - ``build_i``
     - in
     - logic
     - pulse, build the shadow bank and swap
   * - ``build_busy_o``
     - out
     - logic
     - high from ``load_i`` or ``build_i`` to the swap
   * - ``swap_o``
     - out
     - logic
     - pulse in the clock the select flips
   * - ``bank_sel_o``, ``epoch_o``
     - out
     - logic, 8 bits
     - active bank and epoch, to gocorr
   * - ``bank_a_o``, ``bank_b_o``
     - out
     - ``bank_t``
     - the banks
   * - ``store_o``
     - out
     - ``store_t``
     - the store, for lms and readback
   * - ``clamp_count_o``
     - out
     - 6 bits
     - values clamped this clock

The shadow bank is written only after every beat stamped with it has left
skewcorr. A build takes at most 64 clocks from ``build_i`` to ``swap_o``.

.. list-table:: tic_regs (tic_reg_file in the APB domain, tic_core_ctrl in the core)
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - APB4 slave ports, ``irq_o``
     - 
     - 
     - as at the top level
   * - ``core_iso_i`` / ``regs_iso_i``
     - in
     - logic
     - the other domain is entering or in reset, ignore it
   * - ``req_o``
     - out
     - ``applied_t``
     - requested settings
   * - ``batch_cfg_o``
     - out
     - ``batch_cfg_t``
     - batch settings
   * - ``ovr_o``
     - out
     - ``store_t``
     - override values
   * - ``cmd_o``
     - out
     - ``host_cmd_t``
     - commit pulses
   * - ``events_i``
     - in
     - ``core_events_t``
     - counter and interrupt events
   * - ``status_i``
     - in
     - ``core_status_t``
     - core status
   * - ``store_i``
     - in
     - ``store_t``
     - live store readback
   * - ``applied_o``
     - out (core)
     - ``applied_t``
     - applied settings
   * - ``drain_o``, ``load_o``, ``build_o``
     - out (core)
     - logic
     - mode-change drain, store load and build requests
   * - ``cal_state_o``, ``coef_ok_o``
     - out (core)
     - ``cal_state_e``, logic
     - calibration state, coefficient fitness
   * - ``guard_start_i``
     - in (core)
     - logic
     - first guard beat from the framer, the commit point while calibrating
   * - ``build_busy_i``, ``swap_i``, ``bank_sel_i``, ``epoch_i``
     - in (core)
     - logic, logic, logic, 8 bits
     - coefficient unit state
   * - ``commit_done_o``, ``mode_done_o``, ``status_o``
     - out (core)
     - logic, logic, ``core_status_t``
     - events and status for the register file

Library
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Ports
     - Use
   * - ``tic_rst_sync``
     - ``clk_i``, ``rst_ni`` (pin), ``rst_no``, ``iso_o``
     - three-flop reset synchronizer, both edges, with an isolation output
       one clock ahead of the reset
   * - ``tic_sync2``
     - ``clk_i``, ``rst_ni``, ``d_i``, ``q_o``
     - two-flop synchronizer
   * - ``tic_clock_gate``
     - ``clk_i``, ``en_i``, ``test_mode_i``, ``clk_o``
     - latch-based clock gate
   * - ``tic_ram_sp``
     - ``clk_i``, ``ce_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``
     - single-port RAM, 256 by 256, ``fakeram7_256x256`` in synthesis

Calibration units
-----------------

The calibration loop runs on the gocorr output and on the phase vector. The
estimators, the divider and the update engine below are built and tested as
units, and are not yet connected in tic_top. tic_capture is not built.
Latencies count as in ``tic_pkg``.

.. list-table:: tic_div (latency 27, one request per clock)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``req_valid_i``, ``req_num_i``, ``req_den_i``
     - in
     - 1, 49, 49
     - request, signed numerator, unsigned denominator (zero overflows)
   * - ``req_chan_i``, ``req_kind_i``
     - in
     - 4, 2
     - tag
   * - ``res_valid_o``, ``res_quot_o``, ``res_ovf_o``
     - out
     - 1, 18, 1
     - ``round(num 2^17 / den)``, ties away from zero, saturated to 18 bits
       with the overflow flag
   * - ``res_chan_o``, ``res_kind_o``
     - out
     - 4, 2
     - tag passed through

.. list-table:: tic_gain_est (sums 6 clocks, impulse mask 3 clocks after the beat)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``beat_i``
     - in
     - ``beat_t``
     - gocorr output
   * - ``impulse_thresh_i``
     - in
     - 16
     - impulse threshold T on the highpass, in sample LSBs
   * - ``impulse_o``
     - out
     - 16
     - lane j set when ``|x - x_prev| > 2 T`` and the previous sample is known
   * - ``sums_valid_o``
     - out
     - 1
     - pulse after ``batch_last``
   * - ``highpass_sum_o``, ``broadband_sum_o``
     - out
     - 16 x 49
     - ``floor(sum (x - x_prev)^2 / 4)`` and ``sum x^2`` per channel, unsigned

The previous sample is the channel's own: lane j of the previous valid beat
in 16-way mode, and in 8-way mode lane j + 8 of the previous beat for lane j
and lane j of the same beat for lane j + 8. The first sample of a batch uses
the guard's last sample. Accumulation stops after 2^18 samples per channel.

.. list-table:: tic_off_est (sums 4 clocks after the beat)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``beat_i``
     - in
     - ``beat_t``
     - gocorr output
   * - ``sums_valid_o``, ``offset_sum_o``
     - out
     - 1, 16 x 34
     - pulse after ``batch_last``, signed sum of x per channel

.. list-table:: tic_skew_est
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``phase_i``
     - in
     - ``phase_vec_t``
     - every clock, odd channels ignored in 8-way mode
   * - ``accum_i``, ``batch_last_i``, ``abort_i``
     - in
     - 1 each
     - accumulation clocks, last clock (included), abort (wins)
   * - ``nominal_min_i``, ``nominal_max_i``
     - in
     - 16 each
     - ``NOMINAL`` range per 16-way sample, a maximum of 0 turns it off
   * - ``ref_clear_i``
     - in
     - 1
     - forget the reference interval
   * - ``slip_o``
     - out
     - 1
     - 3 clocks after an accumulation clock with a difference outside the
       window
   * - ``result_sum_o``, ``result_total_o``
     - out
     - 16 x 48, 48
     - per-channel interval sums and their total S
   * - ``result_accepted_o``, ``result_skipped_o``, ``result_slips_o``
     - out
     - 23, 23, 19
     - counts of differences and of slip clocks
   * - ``result_valid_o``, ``result_ok_o``
     - out
     - 1 each
     - results latched, and divisions follow
   * - ``ref_interval_o``
     - out
     - 16
     - reference interval per 16-way sample, 0 for none
   * - ``div_req_valid_o``, ``div_num_o``, ``div_den_o``, ``div_tag_o``
     - out
     - 1, 49, 49, 6
     - one division per active channel on consecutive clocks

The phase difference of each active channel is taken from its predecessor
modulo 2^16. A clock is skipped whole when it or the previous clock is invalid
or it is the first after a reset or mode change, and rejected whole when any
difference slips, so every channel's count stays equal. A difference passes
when it lies within ``R +- R/4`` (edges included), with R the reference, or
twice it in 8-way mode. The reference is the last accepted mean interval,
updated only from a batch with nothing skipped, and cleared by a reset,
``ref_clear_i``, a mode change, or two batches in a row that closed with a
slip. The sequencer divides ``2 (P_m C - m S)`` less its mean over the active
channels by ``2 S`` in 16-way mode and by ``S`` in 8-way mode, so the
quotient is the skew in 16-way sample periods, positive late. The last
request leaves at most 40 clocks after the batch's last clock.

.. list-table:: tic_lms
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``clear_i``
     - in
     - 1
     - drop the update in flight (mode change, reset, rollback)
   * - ``mode_i``, ``batch_cfg_i``
     - in
     - ``mode_e``, ``batch_cfg_t``
     - latched when the update opens, at the first statistic pulse
   * - ``stages_i``, ``reject_i``
     - in
     - ``stage_ctrls_t``, 3
     - latched as the candidate stream starts
   * - ``gain_valid_i``, ``highpass_sum_i``
     - in
     - 1, 16 x 49
     - from tic_gain_est
   * - ``offset_valid_i``, ``offset_sum_i``
     - in
     - 1, 16 x 34
     - from tic_off_est
   * - ``skew_valid_i``, ``skew_ok_i``, ``skew_req_i``
     - in
     - 1 each
     - tic_skew_est's result pulse, its ok flag and its division requests
   * - ``div_req_valid_o``, ``div_num_o``, ``div_den_o``, ``div_chan_o``,
       ``div_kind_o``
     - out
     - 1, 49, 49, 4, 2
     - gain divisions (kind 2), never in a clock with a skew request, zero
       when idle
   * - ``div_valid_i``, ``div_quot_i``, ``div_ovf_i``, ``div_chan_i``,
       ``div_kind_i``
     - in
     - 1, 18, 1, 4, 2
     - divider results, kind 1 skew and kind 2 gain
   * - ``store_i``
     - in
     - ``store_t``
     - the store from tic_coef
   * - ``cand_valid_o``, ``cand_chan_o``, ``cand_o``, ``cand_en_o``
     - out
     - 1, 4, ``chan_param_t``, 3
     - candidates on C consecutive clocks in channel order
   * - ``update_done_o``, ``converged_o``, ``busy_o``
     - out
     - 1 each
     - done 2 clocks after the last candidate, with the convergence result

The divider requests of tic_skew_est and tic_lms are merged by an OR after
each is gated by its own valid. The candidates reach tic_coef at most C + 12
clocks after the last statistic or division result.
