Design review
=============

The architecture was reviewed before design work, with concrete cases worked
through the plan and its budgets recomputed. A second review of the plan added
cases 18 to 23. Each row gives the failing case, its severity, the fix, and
the test or run that covers it. Tests named ``test_*`` are top-level tests run
by ``make test``. The other entries are unit testbenches in ``dv/unit``, RTL
assertions, which run in every top-level test, and make targets. Where a point
of a row is checked only by one of these, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A two-step cascade leaves spurs near -40 dBc for alternating
       +-0.1 Ts skews at 0.85 of Nyquist, even with ideal filters, because the
       third-order terms act on the images. The planned three steps still
       miss -60 dBc for the split and period-4 patterns ("Why four steps" in
       ``doc/filters.rst``).
     - serious
     - Four fixed-point steps, short differentiators in the first three and
       the 61-tap differentiator in the last, with second- and
       third-derivative branches. Lengths are set by the SciPy design.
     - ``make spur`` (float and bit-accurate sweep over alternating, split,
       period-4, period-8 and random patterns, both modes, and the corner),
       ``dv/unit/skewcorr`` and every top-level test bit-exact against the
       formulas, ``test_converge`` and ``test_converge_8way`` (RTL spurs from
       reset), ``test_skew_limit`` (the +-0.15 Ts corner at 0.9 of Nyquist,
       held to the float loop model because both miss -60 dBc there)
   * - 2
     - A leading-one shift as gain normalization makes the loop gain vary by
       up to two with input level, so the loop can diverge near a power of
       two.
     - serious
     - The gain error is normalized on the shared divider.
     - ``test_cal_ref_power`` (every gain step equals ``-rnd(E, 2 + MU.gain)``
       at reference powers 4 % below and 4 % above 2^38),
       ``test_cal_ref_power_converge`` (gain errors of up to 3 % converge at
       reference powers 5 % below and 5 % above 2^38, every channel's
       residual shrinking by ``1 - 2^-MU.gain`` in each update without a
       change of sign)
   * - 3
     - A slew-limited channel winds up the estimator store, then overshoots.
       Rollback of a bank but not the store applies a correction twice.
     - serious
     - Bounds and slew apply on the way into the store, which always equals
       what is in use. Rollback restores the store and rebuilds.
     - ``dv/unit/coef`` (clamp and slew into the store, rebuild from the
       store), ``test_bounds``, ``test_cal_slew`` (a channel that needs +3 %
       gain rises by at most the slew limit per batch and settles without
       overshoot), ``dv/unit/coef`` (rollback with every stage control,
       merged with a load and candidates), ``test_cal_rollback`` (host
       rollback followed by an accepted batch that starts from the restored
       store), ``test_cal_rollback_auto`` and ``test_cal_rollback_abort``
       (automatic rollback of a rejected and of an aborted batch)
   * - 4
     - Rollback after a mode switch or a bound change restores a bank built
       for the old mode or outside the new bounds.
     - serious
     - As 3, the rebuild uses the present mode and bounds.
     - ``test_bounds`` (a bound change re-clamps the store), ``dv/unit/coef``
       (rollback after a bound change and after a mode change, rebuilt for the
       present mode and bounds), ``test_cal_rollback`` (the same at the top
       level, with the bank and the store checked against the model and the
       bounds)
   * - 5
     - Rejecting a disturbed batch only at its end delays tracking by two
       batch periods.
     - serious
     - qual aborts at once and the framer restarts after the condition
       clears.
     - ``dv/unit/ingest`` (abort and hold restart the framer),
       ``test_interf_tone1``, ``test_interf_tone3``, ``test_interf_clip``,
       ``test_interf_impulse``, ``test_interf_off``, ``test_interf_slip``
       and their ``_8way`` forms (input clocks from the last disturbed clock
       to the first beat of the bank that returns the state to track, against
       ``N + 962``), ``test_interf_fs16_reset``,
       ``test_cal_hold`` (the scoreboard predicts every abort, hold end and
       following guard start to the clock, in this and every other test)
   * - 6
     - After a 16-to-8 switch every difference looks like a slip, and 8-way
       measurements leave the odd channels inconsistent.
     - serious
     - Slip reference in 16-way units scaled by mode, or the nominal range
       after a reset or mode change. Even channels referred to their stored
       mean.
     - ``test_mode_switch`` (16-to-8 and 8-to-16 switches while tracking, no
       slip, every update bit-exact, odd channels unchanged in 8-way mode
       and calibrated again after the return)
   * - 7
     - ``presetn_i`` alone in 8-way mode flips the mode under traffic.
       ``rst_ni`` alone leaves the state machine in track with neutral banks.
     - serious
     - Applied settings live in the core and change only through commits. A
       core reset sends the state machine to acquire.
     - ``test_reset_apb`` and ``test_reset_core`` (16-way, calibration off),
       ``test_reset_track`` and ``test_reset_track_8way`` (each reset alone in
       the middle of a batch while tracking, an APB access in the first clock
       after each release, acquire after the core reset in the mode
       requested, the register-file reset in 8-way mode taking effect through
       a drain at its commit point, and the latency measured on marker beats
       before and after each reset), ``test_latency`` (the latency after each
       reset with calibration off)
   * - 8
     - With a stage in bypass the estimators see uncorrected data and the
       store drifts to its bound.
     - serious
     - Only stages in automatic mode, not frozen and not rejected, are
       updated.
     - ``test_bypass`` (bypass is bit-exact), ``test_cal_stage_ctrl`` (each
       stage bypassed, overridden or frozen while calibrating keeps its store
       values, and the loop resumes on release)
   * - 9
     - Eight batch periods do not fit 128K samples per channel, so only seven
       updates count.
     - serious
     - Budget on seven updates with six needed.
     - ``test_converge`` and ``test_converge_8way`` (from reset with default
       registers, every interleaving spur below -60 dBc in the window ending
       at sample 131,072 per channel), ``test_converge_8way_reset`` (the same
       with the core leaving reset in 8-way mode, so the window ends 131,072
       samples per channel after the reset), ``make converge`` over 7 tones
       by 5 skew patterns in each mode
   * - 10
     - A depth or mu written in mid-batch is read by that batch's update.
     - minor
     - Batch settings are latched at the batch's first beat.
     - ``dv/unit/ingest`` (settings latched at the guard start),
       ``test_cal_mu_midbatch`` and ``test_cal_mu_midbatch_8way`` (MU written
       in mid-batch applies from the next batch's update), ``test_cal_depth``
       (the depth written in mid-batch, the update of that batch bit-exact)
   * - 11
     - A host commit just after a swap lands inside the next batch's
       accumulation.
     - minor
     - Host commits are deferred to the next guard and merged.
     - ``test_cal_commit``, ``dv/unit/regs``, ``test_soak_cal`` (commits and
       merged commits at random offsets from guard starts and swaps),
       ``test_cal_collide`` (commits, rollbacks and override and stage writes
       around the commit point, each with the outcome of its own clock),
       ``test_cal_commit_enable_guard`` (a commit pending at the first guard
       while the enabling commit still builds), ``test_cal_commit_guard_rollback``
       (a host rollback in the clock before and in the commit point of such a
       commit)
   * - 12
     - An impulse spreads through the cascade into neighbours sent as
       qualified.
     - minor
     - Disqualifying flags are stretched over +-6 beats.
     - ``test_flags`` (clip, invalid and interference flags),
       ``test_valid_drop`` (invalid clocks), ``test_interf_duty`` (the 13
       beats around each impulse), ``test_mode_8way`` (beats after the
       drain, whose TUSER bits the scoreboard checks), ``dv/unit/qual``
   * - 13
     - A 48-bit power sum wraps at depth 2^18 with a channel stuck at full
       scale.
     - minor
     - Power sums are 49 bits.
     - ``test_cal_depth`` (depths 2^12 and 2^18, one channel stuck at code 0,
       squared-difference sums of the other channels above 2^48, updates
       bit-exact), ``test_cal_depth_stuck`` (a channel stuck at code 0 from
       the guard of a 2^18 batch, with the tone test on, aborts in the first
       sub-block and nothing is learned). No batch sum of x^2 is kept, because
       the tone and power-floor tests work on sub-block sums, so the 49-bit
       batch sums are the highpass sums of ``test_cal_depth``.
   * - 14
     - Gain bounds that exclude 1 make bypass either not a pass-through or a
       bound violation.
     - minor
     - Such a bound write gets PSLVERR.
     - ``test_reg_map`` (each of the six bounds written one step past its
       neutral value and one merged by PSTRB past it gets PSLVERR and keeps
       its value), ``dv/unit/regs``
   * - 15
     - ``adc_valid_i`` low for one clock makes the next phase difference a
       slip.
     - minor
     - Differences spanning an invalid clock are skipped.
     - ``test_cal_valid_drop`` (one invalid clock while tracking, in
       mid-batch, in the last guard clock and in the last accumulated clock,
       with ``CNT_SLIP`` at 0 and the updates bit-exact)
   * - 16
     - Skew estimates with 1e-3 Ts rms error give a median spur of -59 dBc.
     - budget
     - Each channel's estimate from one default batch is within 5e-4 Ts rms.
     - ``test_skew_error`` (each channel's estimate from one default batch
       against the converter model's skew, figure in the README)
   * - 17
     - An update engine that needs five clocks per update does not fit the
       guard.
     - budget
     - One item per clock on the whole update path, worst case asserted.
     - the assertions ``update_clock_bound`` and
       ``update_swaps_before_batch`` in tic_core_ctrl, and the scoreboard's
       check that every automatic swap lands before the next batch's first
       accumulated beat, in every top-level test
   * - 18
     - A batch aborted in acquire sends the state to hold, and the next
       accepted batch moves it to track with half-corrected gains. A mode
       change has the same short cut.
     - serious
     - Hold returns to the state it came from, and track is reached only
       through the two-batch convergence test after a reset or mode change.
     - ``test_cal_track_rule`` (a hold from acquire and each mode switch
       need two converged updates), ``test_cal_hold`` (an abort in acquire
       returns to acquire), ``test_cal_collide_abort`` (an abort up to the
       clock of the swap of the update that would enter track returns to
       acquire), ``test_mode_switch`` (after each switch no beat
       is qualified before the bank of the second converged update in the
       new mode), each with the state and the qualified flag checked
       against the model
   * - 19
     - A weak tone at fs/16 passes qualification and is learned as channel
       offsets.
     - serious
     - A tight spread limit on the corrected channel means rejects the offset
       update in track and in a hold entered from track.
     - ``test_cal_offset_track`` (fs/16 tone at 0.5 % of full scale during
       track), ``test_interf_spread``, ``test_interf_spread_auto``,
       ``test_interf_spread_8way`` and ``test_interf_spread_8way_auto`` (a
       tone at k fs/16 of 1 to 2 % of full scale for eight batch periods
       after the limit is written in track, rejected in every batch and in
       the hold that the first reject causes), ``dv/unit/qual`` (the limit
       in track and in a hold entered from track, and not in a hold entered
       from acquire)
   * - 20
     - Rollback overwrites host override values and frozen coefficients.
     - serious
     - Rollback restores only stages in automatic mode and not frozen.
     - ``dv/unit/coef`` (rollback with all 64 stage control combinations
       restores only automatic stages), ``dv/unit/regs`` (automatic rollback
       on a rejected update), ``test_cal_rollback_auto`` (frozen gain and
       override offset kept on a rejected batch), ``test_cal_rollback_abort``
       (an override committed, then an aborted batch with automatic
       rollback)
   * - 21
     - Asynchronous assertion of one reset corrupts the domain that keeps
       running, which samples its signals on the same clock.
     - serious
     - Reset assertion is synchronized too, and the running domain isolates
       the other one a clock before its reset asserts.
     - ``dv/unit/lib`` (synchronizer timing and isolation order),
       ``test_reset_core``, ``test_reset_apb``, ``test_reset_track``,
       ``test_reset_track_8way``, ``test_soak_cal`` (each reset alone while
       the loop runs), ``test_apb_reset_edge`` (transfers set up in every
       clock from the register file reset's release to three clocks after
       its end), ``test_core_release_clip`` (the first beat and the clips
       counted after a core release, in both modes)
   * - 22
     - While a disturbance holds the framer off there is no guard, so host
       commits and rollbacks wait for the whole disturbance.
     - serious
     - With no batch accumulating, commits apply within the idle bound.
     - the assertion ``idle_commit_bound`` in tic_core_ctrl in every
       top-level test, ``dv/unit/regs`` (idle bound with calibration off
       and while held),
       ``test_cal_commit_held`` (a commit and a rollback during a held-off
       framer), ``test_soak_cal`` (random commits and rollbacks during
       random disturbances), ``test_cal_collide_merge`` (an abort's rollback
       merged with a pending host rollback), ``test_cal_commit_held_guard``
       (a commit pending when the hold falls during an earlier commit's build),
       ``test_held_rollback_apply``, ``test_held_rollback_mode`` and
       ``test_held_rollback_disable`` (an abort's automatic rollback behind a
       held commit, also one that drains), ``test_held_mode_write`` (mode
       changes written while held), ``test_commit_chain``,
       ``test_commit_chain_apply``, ``test_commit_chain_rollback``,
       ``test_commit_chain_auto``, ``test_commit_chain_auto_8way`` and
       ``test_held_rollback_chain`` (chains of three commits, each swap
       within 128 clocks of its write, its abort or the swap that it waits
       for)
   * - 23
     - Duty cycling gates the impulse detector, so impulses in idle periods
       leave as qualified.
     - serious
     - Highpass, impulse detector and power checks are never gated.
     - ``test_interf_duty`` (128 impulses over four batch periods with a
       duty cycle of 3, the qualified bits around each one checked),
       ``test_duty`` (a clipped sample in an idle period with a duty cycle
       of 3 clears the qualified bits around it)

Bandwidth-mismatch equalizer
----------------------------

The plan of the bandwidth-mismatch equalizer had a review of its own, which
found the cases below. The equalizer is not yet in the RTL, so each row is
covered today by the float model of "Bandwidth-mismatch loop" in
``doc/calibration_model.rst`` (``make bwmodel``, with a short form in
``make test``), and its RTL tests come with the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 24
     - A slow channel looks early below half Nyquist, so the planned update
       drove ``beta`` away from the mismatch, and the planned normalizer (the
       mean correlation) is zero at half Nyquist and negative above it.
     - serious
     - Correlations normalized by the two channels' own powers at the same
       tap, sign fixed in the model.
     - ``make bwmodel`` (detector gain per unit mu positive at every tone,
       tone sweep from reset below, at and above half Nyquist with gain and
       offset at their limits)
   * - 25
     - A difference of adjacent correlations is a second difference of the
       delays, whose loop gain varies 26 to 1 across patterns, and the
       detector's gain varies 14 to 1 across tones.
     - serious
     - Correlations integrated to positions like the skew sequencer, scaled
       by a slope measured in the same batch.
     - ``make bwmodel`` (gradient, alternating, split and random patterns
       over the tone sweep, window ending at sample 131,072 per channel)
   * - 26
     - Front-end filtering and skew do not commute, which leaves about
       -58.8 dBc with ``beta`` exactly equal to the mismatch.
     - serious
     - Two short cross-term branches in skewcorr.
     - ``scripts/design_bweq.py --sweep`` and ``make bwmodel`` (the
       alternating pattern with period-4 skews at 0.85 of Nyquist)
   * - 27
     - Band-limited noise gives about 3.5 % rms of estimate noise per
       default batch against the +-1 % to remove.
     - serious
     - A mu schedule that ends at 2^-7, and a noise settling target of 2^23
       samples per channel.
     - ``make bwmodel`` (noise runs to 2^23 samples per channel in both
       modes, then tones with the loop frozen)
   * - 28
     - With the skew stage in bypass or override, uncorrected skew reads as
       mismatch and drives ``beta`` to its bound.
     - serious
     - ``beta`` moves only while the skew stage is automatic and has an
       accepted update since reset or the last mode change.
     - ``make bwmodel`` (the rule is in the model's update), RTL test with
       the RTL
   * - 29
     - In 8-way mode leakage pulls the even channels' mean of ``beta``
       toward 0, F reaches beyond the flag stretch, and the output tap needs
       the swap earlier.
     - minor
     - Even channels referred to their stored mean, the flag stretch over
       the larger reach, and the update path restated from the output tap.
     - ``make bwmodel`` (8-way runs with the even-channel reference), RTL
       tests with the RTL
