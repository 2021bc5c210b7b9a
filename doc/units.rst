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
       ``epoch``, ``coef_ok``, ``guard``, ``batch_first``, ``batch_last``,
       ``batch_stop`` (the framer left the batch in progress), and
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
   * - ``retry_i``
     - in
     - logic
     - pulse, the update of the last active batch had a rejected part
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
   * - ``est_en_o``
     - out
     - logic
     - clock enable of the estimators and the update path
   * - ``clip_count_o``
     - out
     - 5 bits
     - clipped samples of the beat on ``beat_o``, zero for a bubble

The framer frames idle periods of the duty cycle like active ones but leaves
out their ``batch_first`` and ``batch_last``. A batch left in its accumulation
by an abort or a stop gets ``batch_stop`` on the beat of that clock, which
carries no other batch marker. ``guard_start_o`` pulses for
every period. ``est_en_o`` is registered with ``beat_o`` and is high from the
first guard beat of an active period (or from the clock after a ``retry_i``
that turned its guard active). After the period it stays high for 255 clocks,
starting with the clock that shows the period's last beat, or with the clock
after the one in which the period was abandoned. The rules are in
"Duty cycle" of ``doc/calibration.rst``.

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
     - mode, stage controls, bounds and slew in force, from the flop of core
       control (``coef_applied_o``)
   * - ``ovr_i``
     - in
     - ``store_t``
     - host override values
   * - ``regs_iso_i``
     - in
     - logic
     - isolation of the register file reset. ``ovr_i`` carries the reset
       values from the clock after the flag rises to the clock after it
       falls, and a load in those clocks takes the copy of ``ovr_i`` from
       the clock before them
   * - ``load_i``
     - in
     - logic
     - pulse, load override stages and re-clamp the store
   * - ``rollback_i``
     - in
     - logic
     - pulse, take last-good into the automatic stages and re-clamp the store
   * - ``snapshot_i``
     - in
     - logic
     - pulse, copy the store into the batch copy
   * - ``accept_i``
     - in
     - logic
     - pulse, the batch copy becomes last-good
   * - ``cand_valid_i``, ``cand_chan_i``, ``cand_i``, ``cand_en_i``
     - in
     - logic, 4 bits, ``chan_param_t``, 3 bits
     - automatic candidate, one channel per clock, per-stage enables (gain,
       offset, skew in bits 0 to 2), through clamp and slew
   * - ``build_i``
     - in
     - logic
     - pulse, build the shadow bank from the store and swap
   * - ``build_busy_o``
     - out
     - logic
     - high from the clock after ``load_i``, ``rollback_i`` or ``build_i``
       to the swap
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
tic_coef re-clamps the store by itself in every clock in which ``applied_i``
carries bounds that differ from those of the clock before, so the store holds
the applied bounds from the next clock whether or not a load comes with the
change. The RTL asserts that.

A commit merged with an update reaches tic_coef as a ``load_i`` pulse, then
the update's candidates, then one ``build_i`` pulse. The unit stays busy from
the load to the swap, and the candidates land in the loaded store with the
applied slew and bounds. A candidate registered in the clock of ``build_i``
is in the bank. No candidate may arrive while a build runs, and the RTL
asserts that.

A rollback reaches tic_coef as a ``rollback_i`` pulse together with
``build_i``. With ``load_i`` in the same clock the rollback acts first and
the load second, and both select stages by the ``applied_i`` of that clock.
``snapshot_i`` and ``accept_i`` act at the end of their clock, so a rollback
in the clock of ``accept_i`` still restores the previous last-good, and an
``accept_i`` in the clock of ``snapshot_i`` takes the previous batch copy. The
RTL asserts that no candidate is registered in the clock of ``rollback_i`` and
that every value written into the store lies within the applied bounds.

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
   * - ``nominal_o``
     - out
     - ``nominal_t``
     - ``NOMINAL`` as written, read by skew_est without a commit
   * - ``ovr_o``
     - out
     - ``store_t``
     - override values, a write showing one clock after its access clock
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
   * - ``run_cfg_o``
     - out (core)
     - ``run_cfg_t``
     - applied mode, calibration enable and stage controls
   * - ``coef_applied_o``
     - out (core)
     - ``applied_t``
     - all applied settings for tic_coef, which differ from ``run_cfg_o``
       only in the first clock after the core's reset, where they hold the
       reset values
   * - ``drain_o``, ``load_o``, ``build_o``
     - out (core)
     - logic
     - mode-change drain, store load and build requests
   * - ``cal_state_o``, ``coef_ok_o``
     - out (core)
     - ``cal_state_e``, logic
     - calibration state (for tic_qual), coefficient fitness
   * - ``calibrating_o``
     - out (core)
     - logic
     - state not off, from a flop of its own, which gates the hold, abort
       and cause of tic_qual
   * - ``guard_start_i``
     - in (core)
     - logic
     - first guard beat from the framer, the commit point while calibrating
   * - ``batch_first_i``, ``batch_last_i``
     - in (core)
     - logic
     - markers of the framed beat, the start of accumulation and the end of a
       batch whose update follows
   * - ``update_done_i``, ``update_converged_i``, ``update_rejected_i``
     - in (core)
     - logic
     - tic_lms has written the update's candidates, and its outcome
   * - ``update_live_o``
     - out (core)
     - logic
     - from the batch's last beat to ``update_done_i``, low from a commit
       point that drops the update
   * - ``ref_clear_o``
     - out (core)
     - logic
     - pulse, clears skew_est's reference (mode change)
   * - ``hold_i``, ``abort_i``
     - in (core)
     - logic
     - ``hold_o`` and ``abort_o`` of tic_qual, for the state, the automatic
       rollback and the commit point while held
   * - ``build_busy_i``, ``swap_i``, ``bank_sel_i``, ``epoch_i``
     - in (core)
     - logic, logic, logic, 8 bits
     - coefficient unit state
   * - ``commit_done_o``, ``mode_done_o``, ``status_o``
     - out (core)
     - logic, logic, ``core_status_t``
     - events and status for the register file
   * - ``enter_track_o``, ``enter_hold_o``, ``reject_o``
     - out (core)
     - logic
     - pulses in the clock after an update's swap, for ``CONVERGED``,
       ``HOLD`` and ``CNT_REJECT``

tic_core_ctrl issues ``load_o`` at every commit point and ``build_o`` in the
clock after it, except when an update is live at the commit point and the
commit keeps the mode and the calibration enable. Then ``build_o`` waits for
``update_done_i`` and one swap serves both. An update that is not merged is
built in the clock after ``update_done_i``. The state machine follows
"States" in ``doc/calibration.rst`` and takes an update's outcome at its
swap and an abort in the clock after ``abort_i``. While ``hold_i`` is high and
no update is running, a pending commit takes its commit point without a guard.
A commit pending at ``guard_start_i`` while an earlier commit is still
building or waiting for its swap (``build_busy_i`` or its own active flag)
keeps that guard in ``guard_wait_q`` and takes its commit point in the clock
after the swap.
Because ``build_busy_i`` rises only in the clock after ``load_o``,
``rollback_o`` or ``build_o``, a commit point must not fall in a clock in
which one of them is high, which the RTL asserts. This holds because no guard
starts in the clock after an update's ``update_done_i``.
A core that leaves its reset inside a register-file reset takes its pending
commit with the register file's reset values, while a commit requested before
the register file entered its reset waits for that reset to end.
An abort under ``ROLLBACK_AUTO`` leaves a rollback request that waits for a
commit point like a host rollback, unless the rollback of a rejected update
serves it first. The RTL asserts that the swap of an update comes at most
178 clocks after the batch's last beat and before the next
``batch_first_i``, that a commit with calibration off or while held keeps
the bound of "Commits" in ``doc/interface.rst``, also when the hold falls
before its commit point, and that no ``batch_first_i`` comes before the
first swap after a core reset. The count of that bound
(``idle_commit_bound``) stays at 0 through a drain and restarts at every
swap, so each commit is counted from its write (a rollback of an abort from
the abort) or from the swap or drain end that it waits for. It also asserts
that a guard start with a commit pending is kept unless an earlier commit is
still in flight, that such a commit waits at most 67 clocks for the earlier
swap, and that every commit pending at a guard start swaps before the next
``batch_first_i``.

In the first clock after the core's reset ``run_cfg_o`` passes the mode,
enable and stage controls of ``req_o`` straight through, so the first beats
already run in the requested mode. tic_coef reads ``coef_applied_o``
instead, which comes from a flop and holds the reset values in that clock.
Its store is neutral and no build runs then, so the banks and the store are
the same as with the requested settings, and the register file's outputs
stay out of the clamp paths of tic_coef.

tic_qual
--------

tic_qual forms the qualified bit of every beat, holds and aborts batches
through the framer, and rejects parts of a finished batch. It takes the gocorr
output and forms its own highpass, so none of it depends on estimator logic
that a duty cycle may gate. Its lane squares of the highpass also feed
tic_gain_est, so each square is formed once in the design. The rules are in
"Qualification and rejection" of ``doc/calibration.rst``. The thresholds come
as ``qual_cfg_t`` from ``tic_qual_pkg``, one field per ``QUAL_*`` field.
tic_core_cfg takes them in the clock in which the framer latches the batch
settings, and follows the register file while calibration is off, during a
drain or while the hold is high. tic_qual takes them again from its input
while the guard's first beat is in its stage 1 (for the impulse threshold)
and in its stage 3 (for the other tests), so that every test of that beat
already uses them, and it follows its input directly while calibration is
off or a hold is in force. The tone and power tests of a sub-block use the
values of its last beat, so the last sub-block of a period is tested with
its own values although the next guard has started. The clocks are given in
"Qualification settings" of ``doc/interface.rst``.
tic_qual is built from tic_qual_flags (flag window and delay line),
tic_qual_power (tone and power tests of a sub-block) and tic_qual_reject
(batch-end rejects, with one tic_qual_spread per statistic that scans one
channel per clock), and it shares tic_batch_window and tic_lane_fold with the
estimators.

.. list-table:: tic_qual
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``beat_i``
     - in
     - ``beat_t``
     - gocorr output
   * - ``cal_state_i``
     - in
     - ``cal_state_e``
     - calibration state, off selects the ``QUAL_*`` values of the previous
       clock, track and a hold entered from track apply the offset track limit
   * - ``calibrating_i``
     - in
     - logic
     - the state is not off, from core control's flop copy, equal to
       ``cal_state_i != CAL_OFF`` in every clock (asserted), low clears the
       hold and stops aborts
   * - ``batch_cfg_i``
     - in
     - ``batch_cfg_t``
     - framed settings, the depth is taken with the first accumulated beat
   * - ``qual_cfg_i``
     - in
     - ``qual_cfg_t``
     - ``QUAL_*`` fields
   * - ``slip_i``
     - in
     - 1
     - ``tic_skew_est.slip_o``, one clock ahead of its beat on ``beat_i``
       (two for the first clock of an 8-way pair)
   * - ``gain_valid_i``, ``highpass_sum_i``
     - in
     - 1, 16 x 49
     - from tic_gain_est
   * - ``offset_valid_i``, ``offset_sum_i``
     - in
     - 1, 16 x 34
     - from tic_off_est, signed
   * - ``skew_valid_i``, ``skew_sum_i``
     - in
     - 1, 16 x 48
     - ``result_valid_o`` and ``result_sum_o`` of tic_skew_est
   * - ``qual_o``
     - out
     - ``lane_mask_t``
     - qualified bits, aligned with ``tic_skewcorr.beat_o``
   * - ``abort_o``
     - out
     - 1
     - pulse, abandon the batch in progress (framer ``abort_i``, ``IRQ_STATUS.ABORT``)
   * - ``hold_o``
     - out
     - 1
     - level, start no batch (framer ``hold_i``)
   * - ``cause_o``
     - out
     - 7
     - pulses per cause in the order of ``CNT_ABORT_*`` (clip, impulse,
       interference, invalid, slip, tone, power), with ``abort_o``
   * - ``impulse_count_o``
     - out
     - 5
     - impulses of one beat, for ``CNT_IMPULSE``
   * - ``square_side_o``, ``diff_sq_o``
     - out
     - ``beat_side_t``, 16 x 32
     - a beat and the squares ``(x - x_prev)^2`` of its lanes, 0 without a
       known previous sample, for tic_gain_est
   * - ``reject_valid_o``, ``reject_o``
     - out
     - 1, 3
     - once per batch that reaches its last beat, rejected parts (gain,
       offset, skew in bits 0 to 2, as ``tic_lms.reject_i``)

Latencies count as in ``tic_pkg`` from the clock a beat is on ``beat_i``.

.. list-table::
   :header-rows: 1

   * - Output
     - Clocks
   * - ``qual_o``
     - ``SKEWCORR_LATENCY``
   * - ``square_side_o``, ``diff_sq_o``
     - 3
   * - ``impulse_count_o``
     - 4
   * - ``abort_o``, ``hold_o``, ``cause_o`` from a beat
     - 5
   * - the same from a sub-block's tone or power test
     - 11 after the sub-block's last beat
   * - ``reject_valid_o``
     - ``C + 7`` after the last of the three statistics, at most 96 after the
       batch's last beat (asserted)

tic_qual keeps its own flag of whether the state before the present hold
was track, so the track limit needs no input beyond ``cal_state_i``.

A slip that arrives before its slot in 8-way mode waits for the slot. The
RTL asserts that an abort comes with the hold and only while no hold is in
force, that the hold ends only with a sub-block result or calibration off,
that every finished batch gets its reject within 96 clocks, and that every
beat of a sub-block meets the same count limits while calibration is on and
no hold has been in force since the sub-block started.

tic_core_cfg
------------

tic_core_cfg holds the register-file settings that the core takes without a
commit, ``QUAL_*`` and ``NOMINAL``. Both are taken only while the register
file is out of reset, so a reset of the register file alone leaves the core
with the last values it saw. At ``guard_start_i`` the batch copy of
``QUAL_*`` takes the value that the register file showed one clock earlier,
in the clock in which the framer latches ``batch_cfg_t``. It follows that
delayed value while calibration is off, during a drain and during a hold.
The RTL asserts that the batch copy is stable between those points and that
``nominal_o`` is stable while the register file is in reset.

.. list-table:: tic_core_cfg
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``regs_iso_i``
     - in
     - logic
     - isolation of the register file reset
   * - ``qual_cfg_i``, ``nominal_i``
     - in
     - ``qual_cfg_t``, ``nominal_t``
     - register file outputs
   * - ``guard_start_i``
     - in
     - logic
     - framer guard start
   * - ``cal_en_i``, ``drain_i``, ``hold_i``
     - in
     - logic
     - applied calibration enable, core control drain, qualification hold
   * - ``qual_cfg_o``
     - out
     - ``qual_cfg_t``
     - batch copy, to tic_qual
   * - ``nominal_o``
     - out
     - ``nominal_t``
     - ``NOMINAL`` range, to tic_skew_est

tic_batch_align
---------------

tic_batch_align carries the framed batches of ingest to tic_skew_est and
holds what the update engine needs of the batch that just ended.

* tic_skew_est takes the phase vector one clock late, with ``accum_i``,
  ``batch_last_i`` and ``abort_i`` formed from the framed beat at that delay.
  In 8-way mode ``skew_accum_o`` covers both clocks of every accumulated
  pair. ``skew_abort_o`` closes a batch that the framer leaves without its
  last beat, which happens on a guard, or on a hold, a drain or calibration
  off in the clock before.
* The framed settings and the mode are taken with ``batch_last`` and held
  for the update, because the framer shows the next batch's settings from
  the next clock.
* ``update_reject_o`` is the last ``reject_o`` of tic_qual, cleared at every
  batch's last beat. tic_qual answers at most 96 clocks after the last beat,
  and tic_lms samples the rejects as its candidate stream starts, after all
  divisions have returned and at most 11 clocks before the first candidate.

The RTL asserts that the answer is there at least 11 clocks before every
candidate and that the skew window is open at every batch's last beat.

.. list-table:: tic_batch_align
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``side_i``
     - in
     - ``beat_side_t``
     - ingest output sideband
   * - ``phase_i``
     - in
     - ``phase_vec_t``
     - ingest phase vector
   * - ``batch_cfg_i``
     - in
     - ``batch_cfg_t``
     - framed settings
   * - ``cal_en_i``, ``drain_i``, ``hold_i``
     - in
     - logic
     - applied calibration enable, core control drain, qualification hold
   * - ``reject_valid_i``, ``reject_i``
     - in
     - logic, ``part_mask_t``
     - rejects of tic_qual
   * - ``cand_valid_i``
     - in
     - logic
     - tic_lms candidate, read by an assertion only
   * - ``skew_phase_o``
     - out
     - ``phase_vec_t``
     - phase vector one clock late
   * - ``skew_accum_o``, ``skew_batch_last_o``, ``skew_abort_o``
     - out
     - logic
     - window, last clock and abort of the batch, aligned with
       ``skew_phase_o``
   * - ``update_cfg_o``, ``update_mode_o``
     - out
     - ``batch_cfg_t``, ``mode_e``
     - settings and mode of the last finished batch
   * - ``update_reject_o``
     - out
     - ``part_mask_t``
     - rejected parts of the last finished batch, zero until tic_qual answers

Library
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Ports
     - Use
   * - ``tic_rst_sync``
     - ``clk_i``, ``rst_ni`` (pin), ``rst_no``, ``iso_o``
     - three-flop reset synchronizer, both edges. ``rst_no`` drives only
       reset pins. The isolation output rises one clock ahead of the reset
       and falls with it, and it serves the logic that reads the reset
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
estimators, the divider and the update engine below are built, tested as
units and connected in tic_top. Latencies count as in ``tic_pkg``.

tic_top connects them as follows.

* tic_off_est takes the gocorr output beat. tic_gain_est takes the lane
  squares of tic_qual with their beat (``square_side_o`` and ``diff_sq_o``).
  Both leave flops of the ungated clock and are registered again on the
  estimator clock, so a stopped clock only ever misses whole beats. The gate
  opens at the guard, well before the first accumulated beat reaches the
  estimator.
* tic_skew_est takes ingest's phase vector and the batch markers through
  tic_batch_align, and its ``NOMINAL`` range through tic_core_cfg.
* tic_lms takes its batch settings, mode and rejects from tic_batch_align,
  every statistic pulse of the estimators, and ``update_live_o`` of core
  control as ``live_i``. Its stage controls are the applied ones.
* ``hold_o`` and ``abort_o`` of tic_qual drive the framer's ``hold_i`` and
  ``abort_i`` and core control. ``cause_o``, ``abort_o`` and
  ``impulse_count_o`` feed ``CNT_ABORT_*``, ``IRQ_STATUS.ABORT`` and
  ``CNT_IMPULSE``, and ``abort_o`` also triggers capture.
* The two divider requesters drive their requests from flops, and each is
  gated by its own valid and merged by an OR. tic_skew_est announces every
  request a clock ahead, and tic_lms issues no gain request in the clock
  after an announce, so no path runs from one requester through the other
  to the divider. A collision is asserted never to happen.
* tic_gain_est, tic_off_est, tic_skew_est, tic_div and tic_lms share one
  tic_clock_gate. Its enable is ingest's ``est_en_o`` or'ed with core
  control's ``ref_clear_o`` and with the core's isolation flag, which holds
  the gate open through a core reset. ``est_en_o`` stays high after a batch
  ends for longer than any update takes, so it also covers the divisions of
  a dropped update.
  ``test_mode_i`` forces it open. ``retry_i`` of ingest is
  ``update_done_o`` of tic_lms with ``rejected_o`` not zero.

.. list-table:: tic_div (latency 28, one request per clock)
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
     - signed quotient with 17 fraction bits and its overflow flag
   * - ``res_chan_o``, ``res_kind_o``
     - out
     - 4, 2
     - tag passed through

Every request input ends at a flop of tic_div, so the merge of the two
requesters in tic_top and the 49-bit negation fall in different clocks. The
quotient is ``q = round(num 2^17 / den)``, and a tie (a remainder of exactly
half the denominator) rounds away from zero. The results are:

.. list-table::
   :header-rows: 1

   * - Case
     - ``res_quot_o``
     - ``res_ovf_o``
   * - ``den = 0``, ``num >= 0`` (zero included)
     - 131071
     - 1
   * - ``den = 0``, ``num < 0``
     - -131072
     - 1
   * - ``q > 131071``
     - 131071
     - 1
   * - ``q < -131072``
     - -131072
     - 1
   * - otherwise (``q = -131072`` included)
     - ``q``
     - 0

The limits apply to ``q`` after rounding, so ``131071.5`` overflows and
``-131071.5`` gives -131072 without overflow. Results leave in request
order, the tag unchanged, and a reset drops the requests in flight.

.. list-table:: tic_gain_est (sums 3 clocks after the squares, 6 after the gocorr beat)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``side_i``
     - in
     - ``beat_side_t``
     - beat of the squares, ``tic_qual.square_side_o``
   * - ``diff_sq_i``
     - in
     - 16 x 32
     - ``(x - x_prev)^2`` per lane, ``tic_qual.diff_sq_o``
   * - ``sums_valid_o``
     - out
     - 1
     - pulse after ``batch_last``
   * - ``highpass_sum_o``
     - out
     - 16 x 49
     - ``floor(sum (x - x_prev)^2 / 4)`` per channel, unsigned

The previous sample is the channel's own: lane j of the previous valid beat
in 16-way mode, and in 8-way mode lane j + 8 of the previous beat for lane j
and lane j of the same beat for lane j + 8. The first sample of a batch uses
the guard's last sample. tic_qual squares a difference of 0 where the
previous sample is unknown, and tic_gain_est asserts that no batch starts on
such a sample. Accumulation stops after 2^18 samples per channel. At that
depth a channel toggling between the extremes gives a highpass sum below
2^48, so the sum cannot wrap. The offset sums of tic_off_est reach -2^33 at
most with a channel stuck at -32768.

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

Both estimators take their per-channel addends from tic_lane_fold, one
register stage that passes lane j to channel j in 16-way mode. In 8-way mode
it adds lanes j and j + 8 into channel 2 j and holds the odd channels at zero.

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
     - accumulation clocks (both clocks of each beat in 8-way mode), last
       clock (included), abort (wins)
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
   * - ``result_sum_o``
     - out
     - 16 x 48
     - per-channel interval sums
   * - ``result_valid_o``, ``result_ok_o``
     - out
     - 1 each
     - pulse C + 7 clocks after ``batch_last_i``, and whether divisions
       follow
   * - ``div_req_next_o``
     - out
     - 1
     - high in the clock before each ``div_req_valid_o``, from a flop
   * - ``div_req_valid_o``, ``div_num_o``, ``div_den_o``, ``div_tag_o``
     - out
     - 1, 49, 49, 6
     - one division per active channel on consecutive clocks

Each active channel's difference is its phase less its predecessor's,
modulo 2^16, so a wrap anywhere in the vector needs no special case. The
predecessor of channel 0 is the last active channel of the previous clock
(15, or 14 in 8-way mode). Only accumulation clocks are counted, and each
has one of three outcomes.

* Skipped, when the clock or the previous clock has ``phase_i.valid`` low,
  the clock has ``phase_i.first`` set, or its mode differs from the previous
  clock's. One invalid clock therefore skips two clocks and is never a slip.
* Slipped, when any active difference lies outside the window. ``slip_o``
  pulses 3 clocks later and nothing of the clock is accumulated.
* Accepted otherwise. Each active channel adds its difference to its 48-bit
  sum, so every channel ends the batch with the same count.

With a reference R held, a difference passes within ``R' +- floor(R'/2)``,
edges included, where R' is R in 16-way mode and 2R in 8-way mode (see "Slip
window" in ``doc/calibration.rst``). Without a
reference it passes within the ``NOMINAL`` range, doubled in 8-way mode, and
with a ``NOMINAL`` maximum of 0 every difference passes. ``NOMINAL`` is not
checked while a reference is held.

``result_ok_o`` is set when the batch had no slipped clock and at least one
accepted difference. The divisions then follow even when S is 0, and that
case overflows in the divider. For the j-th active channel (j from 0) the
sequencer divides ``2 (C Q_j - j S)`` less its mean over the active channels
by ``2 S`` in 16-way mode and by ``S`` in 8-way mode, where ``Q_j`` is the
sum of the interval sums of the active channels up to the j-th and S is
their total. The quotient is then the skew in 16-way sample periods,
positive late. The requests leave on C
consecutive clocks in channel order, the first C + 9 clocks after
``batch_last_i``, so the last leaves at most 40 clocks after it (24 in 8-way
mode), which is asserted. ``div_req_next_o`` runs one clock ahead of
``div_req_valid_o`` from a flop of its own, so a unit that shares the
divider can yield from its own flops.

The reference is the mean interval ``floor(S / n)``, halved in 8-way mode,
with n the accepted count. It is taken only from a batch with no skipped and
no slipped clock. Its n is then C times the number of accumulation clocks,
which is a power of two for every batch the framer forms, and the RTL takes
no reference from a count that is not. A mean of 0 leaves it unchanged. The reference is cleared by
a reset, by ``ref_clear_i`` (which already applies to the vector of the same
clock), by a mode change, and by the second of two batches in a row that
closed with a slip, where an aborted batch with a slip counts too. Any batch
that closes without a slip, completed or aborted, ends that run, and a mode
change restarts it.

At the largest depth an interval sum stays below 2^34, S below 2^38 and
every numerator below 2^44 in magnitude, so none of the 48-bit sums or
49-bit requests can wrap.

.. list-table:: tic_lms
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``live_i``
     - in
     - 1
     - low once core control has dropped the update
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
   * - ``skew_valid_i``, ``skew_ok_i``, ``skew_req_next_i``
     - in
     - 1 each
     - tic_skew_est's result pulse, its ok flag and the announce of its next
       division request (``div_req_next_o``)
   * - ``div_req_valid_o``, ``div_num_o``, ``div_den_o``, ``div_chan_o``,
       ``div_kind_o``
     - out
     - 1, 49, 49, 4, 2
     - gain divisions (kind 2) from flops, never in the clock after
       ``skew_req_next_i``, the others valid only with ``div_req_valid_o``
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
   * - ``update_done_o``, ``converged_o``
     - out
     - 1 each
     - done 2 clocks after the last candidate, with the convergence result
   * - ``rejected_o``
     - out
     - 3
     - stages in automatic mode that got no candidates (gain, offset, skew),
       valid with ``update_done_o``

``converged_o`` is high when every parameter that got candidates stayed at or
below ``CONV`` on every channel, and also when no parameter got any.

An update opens on its first statistic pulse and always issues its gain
divisions. When ``live_i`` is low in the clock in which the last division
result is in, the update returns to idle without candidates and without
``update_done_o``. When ``live_i`` falls later, during the candidate stream
(a drop at a guard start that an abort has restarted), the stream stops and
the unit is idle in the next clock. A candidate already on ``cand_valid_o``
in the clock of the fall still goes out, and no ``update_done_o`` follows.
``live_i`` must rise only while the unit is idle, which is asserted.

The gain divisions go out in channel order. tic_lms takes one channel per
clock into its request registers, except in a clock with
``skew_req_next_i``, so a skew request is never delayed and a gain request
waits only for skew requests. The candidates reach tic_coef at most C + 12
clocks after the last statistic or division result.

tic_capture
-----------

tic_capture holds the three capture RAMs of "Capture" in
``doc/interface.rst``, each a ``tic_ram_sp``, and its types and register
fields are in ``tic_capture_pkg``. The packed structs ``cap_ctrl_t``,
``cap_sel_t`` and ``cap_status_t`` have the bit layout of ``CAP_CTRL``,
``CAP_ADDR`` and ``CAP_STATUS``, so the register file connects them without
reordering.

.. list-table:: tic_capture
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``ctrl_i``
     - in
     - ``cap_ctrl_t``
     - ``CAP_CTRL`` as written, trigger enables and history enable
   * - ``trig_i``
     - in
     - ``cap_trig_t``
     - pulses: host (``COMMIT.CAPTURE``), batch abort, slip
   * - ``raw_slot_i``, ``raw_data_i``
     - in
     - logic, ``lanes_t``
     - beat slot strobe and data of the raw tap
   * - ``corr_data_i``
     - in
     - ``lanes_t``
     - data of the corrected tap, ``CORR_DELAY`` clocks behind the raw tap
   * - ``swap_i``, ``bank_sel_i``, ``epoch_i``
     - in
     - logic, logic, 8 bits
     - ``tic_coef.swap_o`` and the active bank and epoch in its clock
   * - ``bank_a_i``, ``bank_b_i``
     - in
     - ``bank_t``
     - both banks, ``bank_sel_i`` selects
   * - ``read_req_i``, ``read_sel_i``
     - in
     - logic, ``cap_sel_t``
     - pulse, read one slice, and ``CAP_ADDR`` with it
   * - ``read_valid_o``, ``read_data_o``
     - out
     - logic, 32 bits
     - pulse with the slice
   * - ``status_o``
     - out
     - ``cap_status_t``
     - ``CAP_STATUS``
   * - ``done_o``
     - out
     - logic
     - pulse with the rise of ``status_o.done``, for ``CAPTURE_DONE``

The corrected tap must carry the raw tap's beat exactly ``CORR_DELAY`` clocks
later. tic_top takes the raw tap at the ingest output and the corrected tap at
the skewcorr output, so it sets ``CORR_DELAY`` to ``GOCORR_LATENCY +
SKEWCORR_LATENCY`` (50) and asserts that the valid, slot and mode bits of the
two taps agree at that distance. The host trigger is ``host_cmd_t.capture``,
the abort trigger is ``core_events_t.batch_abort`` and the slip trigger is
``tic_skew_est.slip_o``. The swap, bank select, epoch and banks come from
tic_coef. While the register file is isolated, tic_top drops the host trigger
and drives ``ctrl_i`` as zero.

tic_reg_file connects to the unit through ``cap_ctrl_o``, ``cap_read_o`` and
``cap_sel_o`` (``CAP_CTRL``, the read request and ``CAP_ADDR``), and
``cap_valid_i``, ``cap_data_i`` and ``cap_state_i`` (the answer and
``CAP_STATUS``). It raises ``cap_read_o`` in the first access clock of a
``CAP_DATA`` read, takes an answer from the next clock on and completes the
transfer in the clock after the answer.

Timing counts clocks as in ``tic_pkg``. An enabled trigger in clock t starts a
capture when ``busy`` is low, and the raw beat of the first clock at or after
t with ``raw_slot_i`` high is word 0. A raw beat of clock c and the corrected
data of clock ``c + CORR_DELAY`` are written at the end of clocks ``c + 1``
and ``c + CORR_DELAY + 1``. When the corrected word 255 is taken in clock e,
``busy`` falls, ``done`` rises and ``done_o`` pulses in clock ``e + 1``. An
enabled trigger in a clock with ``busy`` high sets ``missed`` from the next
clock. A ``swap_i`` in clock t with ``ctrl_i.history`` high takes record word
k from clock ``t + k`` for k from 0 to 3, and ``hist_next`` steps in clock
``t + 4``. The active bank and ``epoch_i`` must hold for those four clocks,
which tic_coef's spacing of swaps guarantees, and both are asserted.

A read requested in clock t is pending from clock ``t + 1``. It takes its RAM
in the first pending clock s in which that RAM takes no raw, corrected or
history word, and ``read_valid_o`` pulses in clock ``s + 3`` with the word as
written up to clock s. The fastest read therefore answers in clock ``t + 4``.
A request may come in the clock of ``read_valid_o``. A request while a read
is open replaces it, and only the new one is answered, so the register file
does not need to track an answer across its own reset. It must end a waiting
``CAP_DATA`` transfer with PSLVERR when the core enters reset, because a core
reset drops the read. ``CAP_ADDR.RAM = 3`` reads 0 in the fastest time.

The RAMs are not reset. Control state, the port enables and the read pipeline
reset, so no RAM is written during a reset. The RTL asserts that a RAM port
never takes a read and a write together, that no read waits more than 256
clocks, and that the counters are at zero whenever no capture runs.
