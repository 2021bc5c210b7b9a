Verification plan
=================

The block has one transaction-level reference model, ``dv/ref/tic_ref_pkg.sv``,
written from ``doc/interface.rst`` without reading the RTL. The top-level
testbench (``dv/tb``) drives the converter model of ``dv/ref/tic_src_pkg.sv``
and checks every sample and TUSER bit of every output beat against the model.
The hardest units also have testbenches of their own in ``dv/unit``, each with
its own model of the specification. Expected values never come from the
design.

Running
-------

``make test`` runs ``dv/run_units.sh`` (unit testbenches, the models'
self-tests, the filter package and register header checks, the spur sweep
and the float loop model) beside ``dv/run_tests.sh`` (the top-level tests on
fixed seeds), and fails when either has a failure. A test listed in
``dv/tests/known_issues.txt`` (by its name, or as ``name:seed`` for one
seed) still runs and is reported, but does not fail the run. ``make mutants`` runs the deliberate test bugs of
``dv/mutants/mutants.tsv``. Every testbench is built with Verilator's
``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` on its seed, so flops without a reset and
uninitialized variables start from random values.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``reg_map``
     - reset values, RW fields and PSTRB merges, PSLVERR for unmapped, read-only,
       out-of-range and neutral-excluding bound writes, W1C, enables,
       ``irq_o``, counter clear
   * - ``host_banks``, ``test_mode``
     - random override values committed mid-traffic with calibration off,
       tone, noise and random data, bit-exact output, one epoch step per
       commit, ``CNT_SWAP``, ``LIVE_*`` against the model store
   * - ``bounds``
     - override values beyond the bounds are clamped, narrowed bounds
       re-clamp the store, ``CNT_CLAMP`` and ``IRQ_STATUS.CLAMP``
   * - ``bypass``
     - each stage bypassed in turn is a bit-exact pass-through
   * - ``cal_commit``
     - with calibration on, a commit swaps in the next guard and never in
       an accumulated beat, merged commits give one swap
   * - ``cal_states``
     - the closed loop from reset with 2^12 batches through acquire, track, a
       slip abort and hold on a frozen and on an automatic skew stage, a
       merged commit, a mode change and a disable. ``STATUS``, the counters and the interrupt
       bits are compared with the scoreboard's model after every batch.
   * - ``cal_phase_wrap``
     - an oscillator that wraps between every pair of channels in each batch
       gives no slip, and four skew updates match the model
   * - ``cal_valid_drop``
     - ``adc_valid`` low for one clock in mid-batch, in the last guard clock
       and in the last accumulated clock aborts once, counts in
       ``CNT_ABORT_INVALID`` and not in ``CNT_SLIP``, and the loop returns to
       track
   * - ``cal_mu_midbatch``
     - ``MU`` written in the middle of a batch is used from the next batch on,
       and the update of the batch in progress keeps the old value
   * - ``cal_depth``
     - a full-scale square wave at depth 2^12 and then 2^18, with one channel
       stuck at code 0, so that the power sums pass 2^48
   * - ``cal_depth_stuck``
     - with the tone test on (``FRACTION = 1``, ``SHIFT = 4``), one channel
       stuck at code 0 from the guard of a 2^18 batch aborts in the first
       sub-block with ``CNT_ABORT_TONE`` at 1, the state holds and the store
       stays as it was, and once the channel is released the hold ends and a
       2^18 batch starts
   * - ``cal_ref_power``
     - a reference power just below and just above 2^38, with every gain step
       equal to ``-rnd(E, 2 + MU.gain)`` of the divider's quotient
   * - ``cal_ref_power_converge``
     - gain errors of up to 3 % from reset with the reference power 5 % below
       2^38, then new errors with it 5 % above. In each of six updates on
       either side every channel's residual gain error, against the rms of
       the corrected gains, must be ``1 - 2^-MU.gain`` of the one before
       within 10 % of it and 0.06 %, keep its sign while above 0.24 %, and
       end below 0.2 %.
   * - ``cal_slew``
     - one channel that needs +3 % gain with ``SLEW_GAIN = 300`` rises at the
       limit without overshoot and settles within 0.1 % of the needed ratio
   * - ``cal_stage_ctrl``
     - bypass, override and freeze per stage while calibrating, no drift of a
       stage that is not automatic, ``COMMIT_DONE``, and a bit-exact
       pass-through with every stage bypassed
   * - ``cal_slip``
     - a phase jump in track aborts its batch and holds, leaves the store
       alone, counts one slip, one slip abort and no rejected batch, sets
       ``SLIP``, ``HOLD`` and ``ABORT``, and the first clean batch after the
       hold returns to track
   * - ``cal_rollback``
     - host rollbacks while calibrating after accepted batches, after a bound
       change (last-good outside the new bounds, clamped and counted) and after
       a switch to 8-way mode (bank rebuilt for the mode), and a rollback with
       ``APPLY`` in one write. Each drops the update in flight, leaves
       ``COMMIT_PENDING`` clear, and the next accepted update starts from the
       restored store.
   * - ``cal_rollback_auto``
     - with ``ROLLBACK_AUTO``, gain frozen and offset in override, a slip
       aborts a batch, and only the skew stage takes last-good. ``ROLLBACK``,
       ``HOLD``, ``ABORT``, ``CNT_ROLLBACK`` and ``CNT_ABORT_SLIP``, then
       recovery.
   * - ``cal_rollback_abort``
     - with ``ROLLBACK_AUTO`` and an offset override, an interference abort
       rolls back the automatic stages within the idle commit bound and keeps
       the host offsets
   * - ``cal_track_rule``
     - track only after two converged updates in a row: from reset, after a
       hold entered from acquire by a slip, and after each of a 16-to-8 and an
       8-to-16 switch
   * - ``cal_hold``
     - aborts by interference in acquire, in track and in a guard, by invalid
       input in track, and one abort for a train of pulses. The framer restarts
       within the hold bound, ``CNT_ABORT_*``, ``ABORT`` and ``HOLD`` match the
       model, and hold returns to the state it came from.
   * - ``cal_hold_restart``
     - an interference pulse in a batch, and a second one on the fifth beat
       before the guard that follows the hold, whose cause comes after the
       hold has fallen. The guard's first sub-block is clean and must end the
       second hold. The test computes that clock by hand and checks the
       model's prediction against it, and the scoreboard compares both holds
       with the framer.
   * - ``cal_hold_8way``
     - one interference pulse in an 8-way batch. The abort clock, the hold end
       and the guard after it, whose first beat the framer shows one clock
       later than in 16-way mode, are computed by hand in the test and checked
       against the model's prediction, which the scoreboard compares with the
       framer. The retried batch returns the state.
   * - ``cal_qual_latch``
     - ``QUAL_FLOOR`` written far above a quiet tone's power in the middle of
       a batch that took the floor off at its guard start. The batch's last
       sub-block must pass, the next guard's first sub-block raises the power
       abort at the clock computed in the test, and the floor written back to
       0 ends the hold.
   * - ``cal_offset_track``
     - a tone at fs/16 of 0.5 % of full scale in track passes the tone test
       and is rejected by ``QUAL_SPREAD.OFFSET_TRACK``, the offsets keep their
       values, and the loop returns to track once the tone is gone
   * - ``cal_commit_held``
     - a commit and a rollback while an interference train holds the framer
       off for three batch periods each swap within 128 clocks, and the loop
       resumes after the train
   * - ``cal_commit_held_guard``
     - two ``APPLY`` writes while held, placed from the measured hold length
       so that the hold falls and the guard starts while the first commit is
       still building. The second commit must take that guard and swap within
       128 clocks of its write, with the epoch two steps on, and the store and
       the first update after the hold match the model. The override offsets
       form a ramp of 16 steps, and ``OFFSET_MAX`` is written on every
       transfer from the second ``APPLY`` to 40 clocks after the hold falls,
       each time just below another step of the ramp, so the re-clamp of the
       frozen offsets shows which bound the second commit took. The test
       requires writes on both sides of its commit point, and a third commit
       takes the rest.
   * - ``cal_commit_enable_guard``
     - an enabling commit followed by a second ``APPLY`` two clocks later, so
       that the first guard starts before the enabling commit swaps. The
       second commit must swap in that guard, before its first accumulated
       beat, and the store and the next two updates match the model.
   * - ``cal_commit_guard_window``
     - the enabling commit and second ``APPLY`` of ``cal_commit_enable_guard``,
       followed by an ``OVR_OFFSET`` or ``OFFSET_MAX`` write on every transfer
       from the guard start to well after the enabling swap. The bound moves
       between half and full range, so that the clamp shows which bound was
       taken. Writes before the clock after that swap must act in the second
       commit and later ones in a third. The test requires writes of both
       kinds on both sides of the commit point, and the swaps, ``LIVE_*`` and
       the output match the model.
   * - ``cal_collide``
     - commit and rollback collisions of "Where requests meet" in
       ``doc/interface.rst`` at depth 2^12, each write placed on its clock
       from the framer timing: a second ``APPLY`` from two clocks before to
       two after a commit point, a second ``ROLLBACK`` and a single one around
       a commit point, a host rollback at the commit point of a rejected update
       under ``ROLLBACK_AUTO``, and ``OVR_GAIN`` and ``STAGE`` writes around
       the commit point of a pending commit, with every stage in override.
       ``STATUS``, ``COMMIT_PENDING``, the store and bank of every swap, the
       counters and the interrupt bits against the scoreboard's model.
   * - ``cal_collide_abort``
     - aborts one and nine clocks after the commit point of a rejected update
       under ``ROLLBACK_AUTO`` (one rollback, one swap), aborts from two clocks
       before to two after the swap of the update that would enter track
       (hold, and the state it returns to), and aborts in the clock of a
       commit point that disables calibration or changes the mode and one
       clock after it
   * - ``cal_collide_off``, ``cal_collide_mode``
     - an abort one clock before a commit point that disables calibration or
       changes the mode, each from reset on its own
   * - ``cal_collide_merge``
     - an abort under ``ROLLBACK_AUTO`` with a host rollback pending, which
       gives one rollback and one swap
   * - ``latency``
     - latency of 53 clocks on marker beats with calibration off, in 16-way
       mode and after a core reset and a register file reset in it, and in
       8-way mode and after a core reset in it
   * - ``reset_core``, ``reset_apb``
     - each reset alone in mid-traffic in 16-way mode with calibration off,
       with an APB transfer in the first clock after it ends
   * - ``reset_track``, ``reset_track_8way``
     - the loop at depth 2^12 in track in 16-way or 8-way mode, then a core
       reset and later a register file reset, each alone in the middle of a
       batch, with an APB transfer whose setup is in the first clock after
       the pin rises. After the core reset the state is acquire in the
       requested mode until two converged updates. The register file reset
       keeps track in 16-way mode, and in 8-way mode it keeps 8-way beats up
       to its commit point, drains to 16-way mode with ``MODE_DONE`` and
       restarts acquire. The latency is measured on marker beats before and
       after each reset and drain.
   * - ``reset_in_apb_reset``
     - a core reset released while ``presetn_i`` is still low, with the
       registers at their defaults. The core must run a whole batch on the
       register reset values with no abort, and the loop goes on after the
       register file returns.
   * - ``reset_apb_commit``
     - with calibration off, a transfer issued while ``presetn_i`` is low,
       which completes in the clock of the automatic commit of the reset
       values. A ``CTRL`` write that clears ``CAL_EN`` must be taken by that
       commit, so the state stays off with one swap and no guard starts for a
       batch period. An ``APPLY`` written the same way is the same commit,
       with one swap and ``CNT_SWAP`` at 1.
   * - ``cal_div_zero_interval``
     - a stopped oscillator from reset at depth 2^12 with ``NOMINAL`` off, so
       every batch ends with an interval sum of 0 and every skew division
       overflows. In 16-way and then in 8-way mode only the skew part is
       rejected. ``LIVE_SKEW`` stays 0, the gain and offset steps that follow
       on the divider match the model, ``DIV_OVF`` and ``HOLD`` are set and
       the state is hold. With the oscillator restarted in a guard, the hold
       ends and the loop reaches track.
   * - ``cal_div_ovf_dropped``
     - a mid-scale batch in track, whose gain divisions divide by a zero
       reference, with its update dropped in turn by a host rollback, by a
       commit to 8-way mode and by a disable. Each time ``DIV_OVF`` must be
       set, with no ``HOLD``, no ``ABORT``, no ``CNT_REJECT`` step and the
       state that the rollback, the mode change or the disable gives. After
       an enable the next two batches must give their updates. The
       scoreboard expects ``DIV_OVF`` for every dropped update whose gain or
       skew divisions overflow in the model, in the mode of its own batch.
   * - ``held_update_rollback``, ``held_update_mode``,
       ``held_update_disable``, ``held_update_apply``
     - at depth 2^12 in track, a host rollback, a commit to 8-way mode, a
       disabling commit or a plain ``APPLY`` written 20 clocks after a commit
       point with nothing pending, and an interference abort 80, 95 or 110
       clocks after that point, while the update of the batch that has just
       ended still runs, and then one clock before, in and after the clock
       of that update's swap. The abort holds the framer, so the request
       takes its commit point after the update's swap ("Commits while held"
       in ``doc/calibration.rst``). The update must be used and swap on its
       own, without ``COMMIT_DONE`` or ``ROLLBACK`` and with
       ``COMMIT_PENDING`` still set for a commit, and the request then swaps
       within 128 clocks (plus the drain for a mode change). A rollback
       restores the store that corrected the batch of that update. An abort
       after the update's swap finds no update running, so the request's
       commit point falls in the abort's own clock, and a mode change or a
       disable there leaves the state to the commit without ``HOLD``. For
       contrast, the same request written 100 clocks before the commit point,
       with an abort 90 clocks after it, drops the update (or merges with it
       for ``APPLY``) in one swap, and the interference in the drain or with
       calibration off gives no abort. The swap clocks are taken from
       ``swap_o`` of u_coef, and ``STATUS`` is polled every two clocks for
       the epoch steps, ``COMMIT_PENDING`` and the state. ``CNT_SWAP``,
       ``CNT_ROLLBACK``, ``CNT_REJECT``, the interrupt bits and the store are
       checked against these rules and against the scoreboard's model.
       ``held_update_rollback`` repeats the contrast and the abort at 90 with
       a mid-scale batch whose gain divisions overflow, where ``DIV_OVF`` is
       set either way and only the used update counts in ``CNT_REJECT``.
   * - ``valid_drop``, ``flags``
     - zero samples and invalid flags, clip and interference flags, and the
       qualified window of six beats around each
   * - ``mode_8way``
     - a commit to 8-way mode and back, the drain, and bit-exact output in
       8-way mode
   * - ``soak``
     - a random mix of the above on two seeds
   * - ``soak_cal``
     - the loop from reset at depth 2^12 under a seeded random mix, placed at
       random offsets from guard starts, batch ends and update swaps: commits
       of random ``MU``, leakage, ``CONV``, ``QUAL_*``, bounds that include the
       neutral values, slew limits, stage controls, ``BATCH.DUTY`` 0 to 3 and
       ``ROLLBACK_AUTO``, merged commits, host rollbacks, ``APPLY`` with
       ``ROLLBACK``, mode switches both ways, disables, interference pulses and
       trains, clip bursts, impulses, the input switched off, phase slips and
       glitches, ``adc_valid`` drops, ``test_mode_i`` toggles, each reset alone
       with an APB transfer in the first clock after it, and host captures with
       their words checked. Every beat is checked by the scoreboard, and
       ``LIVE_*``, ``STATUS``, the counters and the interrupt bits are compared
       with its model at quiet points. The limits of the mix are in
       "Calibration soak" below.
   * - ``sb_selfcheck``
     - the scoreboard reports a deliberately wrong bank
   * - ``converge``
     - calibration from reset with the default registers, the converter model
       with the float loop model's noise and oscillator, a mismatch draw and
       one coherent tone. The 16,384 samples ending at input clock 131,072
       (counted from the first valid beat) carry epoch 8, every interleaving
       spur in them is below -60 dBc (``scripts/spur_fft.py``, four-term
       Blackman-Harris window, seven bins per tone), and their SNDR is within
       1.0 dB of the float loop model run on the same converter parameters.
       CI runs six tone and pattern pairs, ``make converge`` all 7 tones by
       5 patterns.
   * - ``converge_8way``
     - the same in 8-way mode. Calibration starts from reset in 16-way mode,
       and a commit of ``CTRL.MODE = 1`` follows at once with every other
       register at its default. It lands in the next guard, so the update of
       the first 16-way batch is dropped. Clocks count from the first clock of
       the first 8-way beat. The mismatch patterns run over the even channels,
       with skews of +-0.1 Ts (16-way periods) and a tone up to 0.85 of the
       8-way Nyquist, while the odd channels get scrambled codes and flags and
       skews of +-0.4 Ts. A batch period is still 16,640 clocks, so the
       16,384 output samples (2,048 clocks) ending at clock 131,072 follow
       seven updates and carry epoch 9, one more for the mode commit. The
       spur limit and the SNDR margin are those of ``converge``, against the
       float loop model in 8-way mode. CI runs two seeds.
   * - ``converge_8way_reset``
     - as ``converge_8way``, but ``CTRL.MODE = 1`` is written before the core
       leaves reset, so the first beat is an 8-way beat and the window ends
       131,072 samples per channel after the reset. The window carries epoch
       8, the reset commit and seven updates. CI runs one seed, 0.85 of
       Nyquist with random skews.
   * - ``skew_error``
     - ``LIVE_SKEW`` after each of seven updates from reset against the
       converter's skews less their mean, at most 5e-4 Ts rms per channel,
       one epoch step per batch, no slip and no rejected batch.
       ``make converge`` repeats it on every skew pattern.
   * - ``skew_limit``
     - split skews of +-0.15 Ts and a tone at 0.9 of Nyquist from reset. The
       worst spur of the window may be at most 1.5 dB above the float loop
       model's for the same draw, and the SNDR must be within 1.0 dB of it.
   * - ``mode_switch``
     - the loop from reset at depth 2^12 to track in 16-way mode, a commit to
       8-way mode while tracking and one back, with the odd channels given
       new errors while they are ignored. At each switch the last old beat
       and a gap of exactly 129 clocks ("Mode drain"), ``MODE_DONE``, no slip, no qualified beat before the bank of the update
       that enters track (two converged updates in the new mode), a 16K-point
       window in track with every interleaving spur below -60 dBc, and the
       latency found by correlating output and input beats on both sides of
       the drain
   * - ``cal_phase_wrap_8way``, ``cal_mu_midbatch_8way``
     - ``cal_phase_wrap`` and ``cal_mu_midbatch`` in 8-way mode from reset,
       with wraps between every pair of active channels, and the odd channels
       scrambled and sampling far from their place
   * - ``irq``
     - every interrupt source that the core raises, each with its enable and
       ``irq_o``, and each bit against the model's events since its last
       clear. ``irq_o`` against the OR of status and enables for every
       single enable. A W1C and a counter write in the clock of a slip
       (found from ``irq_o``) and one clock later. The interrupt state over
       both resets, and reads of ``STATUS``, ``LIVE_*`` and ``CAP_STATUS``
       with their setup in the first clock after the core reset and one clock
       earlier
   * - ``capture``
     - host trigger with its enable, every word of both buffers against the
       driven input beats and the output beats of the same slots, counted from
       the trigger clock, ``BUSY`` and ``DONE`` to the clock, ``SOURCE``,
       ``CAPTURE_DONE`` and ``irq_o``, a missed trigger, a corrected read
       served at once before the first corrected word, and raw and corrected
       reads during the fill that complete four clocks after the buffer's
       last word with the new capture's word
   * - ``capture_8way``
     - the same contents in 8-way mode, and reads during a fill that take
       the next clock without a slot, old words before the fill reaches them
   * - ``capture_history``
     - one record per swap with the model's bank and the epoch over more than
       one lap of the ring, ``HIST_NEXT``, ``HIST_FULL``, reads near a swap
       that wait at most four clocks, and no record with ``HISTORY`` clear
   * - ``capture_reset``
     - a core reset under a waiting ``CAP_DATA`` read, PSLVERR without wait
       states in reset, ``CAP_CTRL`` and ``CAP_ADDR`` kept, ``CAP_STATUS``
       cleared, and a capture after the release
   * - ``capture_slip``
     - with calibration running and only ``CAP_CTRL.SLIP`` set, a host trigger
       starts nothing and a phase glitch in an accumulated clock starts a
       capture with ``SOURCE`` slip, whose word 0 is the fourth beat after the
       glitched one
   * - ``capture_collide``
     - ``CAP_DATA`` reads against history records, clock by clock, with the
       swap clock found from the first output beat of its epoch (50 clocks
       later). A read of the record being written, of each of its four
       words, with the first take clock from two clocks before the record to
       two after it, and a read of another record at the same offsets. Each
       completes in ``p + 6``, or in ``t + 8`` when it meets the record, with
       the previous word before the record and the whole new record after
       it. ``HIST_NEXT`` and ``HIST_FULL`` are read with their setup in every
       clock from ``t + 1`` to ``t + 6`` over alternate swaps. Raw, corrected
       and ``RAM = 3`` reads during a record complete in ``p + 6``.
       ``HISTORY`` turned off and on by a ``CAP_CTRL`` write whose access
       clock is ``t - 1`` or ``t``, with a history read behind it. A host
       trigger in the swap clock with a history read and a raw read behind
       it, a swap while a raw read waits for a fill, and, with calibration at
       depth 2^12, an abort trigger placed one clock after an update's swap
       while a history read waits for its record
   * - ``capture_sources``
     - with calibration running at depth 2^12, ``COMMIT.CAPTURE`` written
       together with ``APPLY`` and then with ``ROLLBACK`` starts its capture
       in the write's access clock while the commit swaps at its own commit
       point with ``COMMIT_DONE`` or ``ROLLBACK``, and a host trigger during
       ``BUSY`` sets ``MISSED``. A host trigger aimed at the clock of an abort
       trigger starts one capture with ``SOURCE`` host and abort. A phase
       glitch that aborts its batch starts at the earlier of its slip and
       abort triggers, with both in ``SOURCE`` when they share the clock and
       ``MISSED`` when they do not, and a host trigger aimed at the slip
       trigger gives host and slip in ``SOURCE``. Each capture is checked for
       ``BUSY`` and ``DONE`` to the clock and for its first and last words
       against the driven and output beats
   * - ``duty``
     - ``BATCH.DUTY = 3`` at depth 2^12 from reset: one batch and one swap in
       every four batch periods (one more for each rejected update), track,
       two spur windows in track one active batch apart, a clipped sample in
       an idle period that clears the qualified bits of exactly the six beats
       either side, an interference pulse in an active batch and a rejected
       update in track (``QUAL_SPREAD.OFFSET_TRACK = 1``) that each retry the
       batch in the next period, with ``test_mode_i`` toggled through the run,
       the framing, the abort and the hold checked to the clock and every beat
       bit-exact against the scoreboard
   * - ``held_last_beat_disable``, ``held_last_beat_mode``
     - a commit that disables calibration, or changes the mode, is pending
       when an interference abort reaches the framer in the clock of a
       batch's last beat. The commit's swap must be the last one, and the
       state must be off, or acquire after the mode change.
   * - ``apb_reset_batch``
     - an APB reset across a guard start at depth 2^12. The batch that
       starts in the reset keeps the depth written before it, so the next
       guard follows one batch period later.
   * - ``abort_rollback_done``
     - with ``ROLLBACK_AUTO`` and every update rejected by
       ``QUAL_SPREAD.GAIN``, an interference abort in the clock in which an
       update is done gives one rollback and one swap
   * - ``clip_count_in_hold``
     - with ``QUAL_CLIP.LIMIT`` at 8, two rounds of four clips in a batch and
       an interference abort, the second with four more clips in the clean
       sub-block after the disturbed one. No beat is accumulated in the hold,
       so in both rounds the hold must fall within 522 clocks of the disturbed
       beat leaving gocorr.
   * - ``clip_after_hold``
     - with ``QUAL_CLIP.LIMIT`` at 16, fifteen clips in a batch and an
       interference abort. One more clip falls on a beat between the fall of
       the hold and the next guard, which is not accumulated, so no abort
       follows.
   * - ``held_mode_change_gated``
     - an interference abort early in a sub-block and a change to 8-way mode
       written after the estimator clock has stopped in the hold. When the
       gate reopens at the next guard, no estimator accumulates a beat before
       the batch starts, which the assertions of tic_gain_est check.
   * - ``interf_tone1``, ``interf_tone3``, ``interf_clip``,
       ``interf_impulse``, ``interf_off``, ``interf_slip``
     - the interference scenarios of "Interference scenarios" below, each
       from reset to convergence, a disturbance and the recovery, with the
       spur degradation and the recovery time measured
   * - ``interf_fs16_reset``
     - a tone at exactly fs/16 from reset for two default batch periods. The
       store stays neutral, only the reset commit swaps, the state never
       reaches track and ``CNT_ABORT_TONE`` counts. When the sky tone arrives,
       the first update swaps within the recovery bound, after seven updates
       every interleaving spur is below -60 dBc, and track follows within
       three more updates.
   * - ``interf_duty``
     - impulses at 64 random clocks over eight batch periods with
       ``BATCH.DUTY = 3`` and ``QUAL_IMPULSE.THRESH = 6000``, no limit. The
       qualified bits of the 13 beats around each impulse and the beat after
       it are clear, every other beat is qualified in track, and neither
       ``ABORT`` nor ``HOLD`` is raised.
   * - ``cal_clip``
     - with ``QUAL_CLIP.LIMIT = 4`` and the impulse test off, five codes at
       full scale in one accumulated beat abort the batch with
       ``CNT_ABORT_CLIP`` alone, ``CNT_CLIP`` counts five, and the abort
       trigger captures with ``SOURCE`` abort. After the hold, phase steps in
       two batches in a row each abort by slip, the second dropping the skew
       estimator's reference, and calibration is then turned off in hold.
   * - ``mode_drain``
     - a commit to 8-way mode and one back, each at a guard start while
       tracking at depth 2^12, then two more pairs of switches with
       calibration off. ``m_axis_tvalid_o`` is checked in every clock from 20
       before the last old beat to 20 after the first new one against the
       row of the switch in the output table of "Mode drain", and ``irq_o``
       (only ``MODE_DONE`` enabled) is low from C and rises in C + 131. At
       the guard starts C is known, and in 8-way mode it is the first clock
       of a pair. ``IRQ_STATUS.MODE_DONE`` is read with setup clocks C + 129
       and C + 131 on the first switch and C + 128 and C + 130 on the second,
       so it must read 0 up to C + 129 and 1 from C + 130. With calibration
       off C is found from the first new beat, and it must be the clock after
       the write, as nothing is in flight, with the rest of the row in
       agreement. The two 8-to-16 writes are one clock apart relative to the
       pairs, and the test fails unless C falls on the first clock of a pair
       in one and on the second in the other, so all three rows are checked.
   * - ``commit_mode_ovr``
     - every stage in override while calibrating, and four commits that
       alternate the mode at guard starts. Each has three ``OVR_GAIN`` writes
       at fixed access clocks from C - 2 to C + 140, and in each direction
       one commit has a write in C + 52 and another one in C + 53. A write up
       to C + 52 must be taken and a later one must not, checked in the
       model, in ``LIVE_GAIN``, and by the scoreboard in the store and bank
       of the swap and in the output beats.
   * - ``commit_off_ovr``
     - with calibration off and every stage in override, an ``APPLY`` with
       nothing in flight, whose commit point P is the clock after its write,
       with ``OVR_*`` writes in P - 3, P + 1 and P + 3, and an ``APPLY``
       written in the drain of a mode commit with calibration off, whose
       commit point is C + 129. Over a switch to 8-way mode and one back the
       writes fall on every clock from P - 3 to P + 3, and the test fails
       unless the mode commit swaps before C + 129.
   * - ``commit_behind_ovr``
     - with calibration off and every stage in override, an ``APPLY`` two or
       three clocks after another, so that it waits for the first one's swap,
       and an ``OVR_*`` write on each of the next 40 transfers, every one to
       another register. The test takes the swap clock from ``swap_o`` of
       u_coef, so P is the clock after it, and fails unless the two passes
       have writes in P - 1, P and P + 1.
   * - ``commit_held_ovr``
     - the cases of ``commit_off_ovr`` (nothing in flight) and
       ``commit_behind_ovr`` with calibration on at depth 2^12, every stage in
       override, while an interference train holds the framer off, and the
       loop resumes after the train.
       In these three tests a write whose access clock is before P must be
       taken and a later one must not. The whole store is checked against
       that rule at ``LIVE_*`` and in the model, whose commit point must be
       the test's, and the scoreboard checks the store and bank of every swap
       against u_coef and every output beat.
   * - ``drain_clip_8way``
     - calibration from reset in 8-way mode and a commit to 16-way mode at a
       guard start, with full-scale codes on clocks from C - 4 to C + 140.
       ``CNT_CLIP`` counts the even channels of the last 8-way pair and the
       codes after the input resumes, and nothing of the pair that starts at
       C, which the drain turns into a bubble, or of the drain (6 in all).
   * - ``counter_strobe``
     - ``CNT_CLIP`` and ``CNT_SWAP`` cleared by a write with one PSTRB bit
       set, for each byte, and with two, whatever the data. A write without
       strobes leaves them as they are.
   * - ``clamp_count``
     - one channel held by ``SLEW_GAIN`` and then by ``GAIN_MAX`` in four
       updates, and two commits that load an override value above
       ``GAIN_MAX``. Each such value counts once in ``CNT_CLAMP``, also when
       slew limit and bound both act and when the store already held the
       bound.

   * - ``held_rollback_apply``, ``held_rollback_mode``,
       ``held_rollback_disable``
     - with ``ROLLBACK_AUTO`` at depth 2^12, a plain ``APPLY``, a commit to
       8-way mode or a disabling commit written in the middle of a batch, and
       an interference abort 300 clocks later. The hold gives the commit its
       commit point at the abort, and the abort's rollback swaps after it.
       Exactly two swaps of u_coef must follow, the second within 128 clocks
       of the first, or of the end of the drain (128 clocks after the abort)
       for the mode change, and the store, state and counters match the
       model.
   * - ``held_mode_write``
     - an interference train that holds the framer off for three batch
       periods at depth 2^12, and a commit to 8-way mode and one back to
       16-way mode written while it is held and no update runs. Each must
       take its commit point at once and drain, so ``COMMIT_PENDING`` clears
       with the new mode in ``STATUS`` within the idle commit bound and the
       drain, ``MODE_DONE`` is set, and the store matches the model.
   * - ``cal_commit_guard_rollback``
     - the enabling commit and second ``APPLY`` of
       ``cal_commit_enable_guard``, with every stage in override and new
       values before each enable so that the store differs from last-good,
       and a host ``ROLLBACK`` placed on a clock measured from the enabling
       swap of the round before. A rollback whose access clock is the swap
       clock or earlier must act in the second commit, so ``CNT_ROLLBACK``
       has risen by the time ``STATUS`` shows both swaps, and one in the
       commit point or later must wait for the next guard and drop the first
       batch's update. The rounds go on until the swap clock and the clock
       after it have both been hit.
   * - ``apb_reset_edge``
     - six register file resets while the core streams, each with an
       ``IRQ_ENABLE`` read set up in clock r + 1 to r + 6 of the release
       clock r. The register file leaves its reset in r + 3, so reads set up
       before it must complete in r + 4 and later ones one clock after their
       setup, all with the reset value. A last reset has a ``CTRL`` write set
       up in r + 3, in the access clock of the automatic commit, which must
       take it and leave calibration off with one swap.
   * - ``core_release_clip``
     - clipped codes on every input clock from r - 4 to r + 11 around a core
       release in clock r, in 16-way and then in 8-way mode. ``CNT_CLIP``
       must count exactly the clips of the clocks from r + 3 on (the even
       channels in 8-way mode), and the first valid beat must be that of
       clock r + 3, or of the pair that it starts.
   * - ``capture_reset_edge``
     - a core reset under a raw ``CAP_DATA`` read that waits for a fill. The
       first clock of the core's reset, in which ``STATUS.CORE_RESET`` first
       reads 1, is found with ``STATUS`` reads set up one to four clocks
       after the pin falls, each in a reset of its own. The pin then falls
       200 clocks after a trigger, and once so that this first clock is the
       clock before the read's data would arrive. The read must complete with
       PSLVERR in the clock after that first clock.
   * - ``capture_apb_reset``
     - a register file reset 30 clocks after a host trigger, under a raw
       ``CAP_DATA`` read that waits for the fill, which the host gives up in
       the reset. The next read, of another word, must return its own slice
       of the new capture, once requested during the fill (completing four
       clocks after the last raw word) and once after the capture has ended
       (with five wait states).
   * - ``skew_limit_8way``
     - the split pattern at +-0.15 Ts (16-way periods) over the even channels
       and a tone at 0.9 of the 8-way Nyquist, reached as in
       ``converge_8way``. Every interleaving spur of the window must be below
       -60 dBc and the SNDR within 1.0 dB of the float loop model.
Corner cases and invariants
---------------------------

Each corner case, invariant and target of the block has a top-level test.
Where a point is also proved or checked in a unit testbench, the last
column names it. The scoreboard checks every beat of every test bit-exact
against the model's bank of the epoch in its TUSER, at an input-to-output
distance of exactly ``LATENCY``, so every test also checks the single bank
and the latency of every beat.

.. list-table::
   :header-rows: 1

   * - Case
     - Top-level tests
     - Elsewhere
   * - a tone at exactly fs/16
     - ``interf_fs16_reset`` (from reset), ``interf_tone1`` (in track),
       ``cal_offset_track`` (0.5 % of full scale in track)
     - ``dv/unit/qual``
   * - a phase wrap between two channels in one clock
     - ``cal_phase_wrap``, ``cal_phase_wrap_8way`` (a wrap at every channel
       pair in the accumulated clocks, counted by the test)
     - ``dv/unit/skew_est``
   * - a 16-to-8 mode switch while tracking
     - ``mode_switch``, ``cal_track_rule``, ``cal_rollback`` (rollback after
       the switch)
     -
   * - skew at its limit near 0.9 of Nyquist
     - ``skew_limit`` (against the float loop model, -60 dBc is not met, see
       the known issues of the README), ``skew_limit_8way``
     - ``make spur`` (float and bit-accurate cascade)
   * - a change to ``MU`` in the middle of a batch
     - ``cal_mu_midbatch``, ``cal_mu_midbatch_8way``
     - ``dv/unit/ingest``
   * - active coefficients always from one complete bank
     - every test, through the scoreboard
     - proofs ``coef_bank`` and ``coef_whole``, and ``coef_build`` (bounded,
       lanes 0 and 15). Their twins in ``tic_coef_checks`` are bound only in
       the coef unit testbench, not in the top-level build.
   * - no coefficient leaves its programmed bounds
     - ``bounds``, ``cal_rollback``, ``soak``, ``soak_cal``, and the assertion
       ``store_within_bounds`` of tic_coef in every test
     - proofs ``coef_store`` and ``builder_bounds``, ``dv/unit/coef``
   * - the gearbox loses and duplicates no sample
     - every 8-way test, through the scoreboard, and the gearbox assertions
       of tic_ingest in every test
     - proof ``ingest_gearbox``, ``dv/unit/ingest``
   * - latency fixed at 53 clocks, the same in both modes and across resets
     - ``latency``, ``mode_switch``, ``reset_track``, ``reset_track_8way``
       (marker beats), and the scoreboard in every test
     -
   * - the interference scenarios with the 3 dB and one-batch figures
     - ``interf_tone1``, ``interf_tone3``, ``interf_clip``,
       ``interf_impulse``, ``interf_off``, ``interf_slip``, with the recovery
       bound ``N + 962`` as one batch
     - ``dv/unit/qual``
   * - the spur target in both modes within 128K samples per channel
     - ``converge`` (six tone and pattern pairs), ``converge_8way_reset``
       (from the core reset), ``converge_8way`` (two seeds, counted from
       the mode commit one batch period after the reset)
     - ``make converge`` (7 tones by 5 patterns in each mode, not in CI)
   * - each reset alone in mid-traffic, an access in the first clock after it
     - ``reset_core``, ``reset_apb``, ``reset_track``, ``reset_track_8way``,
       ``irq`` (core resources set up in release clock + 3, the first clock
       after the core reset), ``capture_reset``, ``capture_apb_reset``,
       ``soak_cal``, ``reset_apb_commit``,
       ``apb_reset_edge`` (setup in the first clock after the register file
       reset), ``core_release_clip`` (beats and clips of the first clock
       after the core reset)
     - ``dv/unit/lib`` (synchronizers)

Convergence sweep
-----------------

``make converge`` runs ``converge`` and ``converge_8way`` on the 35 seeds of
each in ``dv/tests/sweep.txt``, which cover the seven tones by the five skew
patterns, and ``skew_error`` on its four patterns. It is not part of CI. The
six ``converge`` and two ``converge_8way`` seeds of CI are among them and
give the same figures as in CI. On the present RTL all 74 runs pass. With
two jobs on a machine shared with layout runs, a run took 73 s of wall-clock
time on average and the sweep 47 minutes.

.. list-table::
   :header-rows: 1

   * - Figure
     - 16-way
     - 8-way
     - Target
   * - Worst interleaving spur of the window
     - -68.9 dBc (split, 0.75 of Nyquist)
     - -76.4 dBc (alternating, 0.75 of Nyquist)
     - below -60 dBc
   * - Largest SNDR difference from the float loop model
     - 0.41 dB below it
     - 0.18 dB below it
     - within 1.0 dB
   * - Worst skew estimate error of one default batch
     - 8.6e-5 Ts rms (random pattern)
     -
     - at most 5e-4 Ts rms

The +-0.15 Ts corner is not part of the sweep. ``skew_limit`` on its CI seed
751, run alone, gives -53.6 dBc against -53.4 dBc for the float loop model,
which misses -60 dBc (see the known issues of the README).

Interference scenarios
----------------------

Each scenario starts from reset with the converter model of ``converge``
(the mismatch pattern follows the seed) and a sky tone of 0.5 of full scale
on an odd window bin near 0.39 of Nyquist, which is 0.15 of a channel's own
rate. The ``QUAL_*`` fields are written before the core reset is released.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Meaning
   * - ``QUAL_CLIP.LIMIT``
     - 16
     - clipped samples per batch
   * - ``QUAL_IMPULSE.THRESH``, ``LIMIT``
     - 9830, 8
     - ``|h|`` above 0.3 of full scale, the sky's reaches 0.23, and eight
       impulses per batch
   * - ``QUAL_TONE.FRACTION``, ``SHIFT``
     - 1, 4
     - highpass power below 1/16 of the broadband power, the sky's is 0.21
   * - ``QUAL_FLOOR.FLOOR``
     - 65536
     - mean ``x^2`` below 256 LSB rms, the sky is at 11,585 LSB rms
   * - ``QUAL_SPREAD`` ``GAIN``, ``OFFSET``, ``SKEW``, ``OFFSET_TRACK``
     - 64, 64, 128, 128
     - 25 % of the mean highpass power, 1,024 LSB and 50 % of the mean
       interval, above the spreads of the uncorrected converter at its
       mismatch limits, and 8 LSB in track, well below the 164 LSB of a tone
       at fs/16 of 0.5 % of full scale

The loop converges with seven updates at the default depth, and the depth
is written to 2^12 during the seventh batch. The disturbance and the
recovery run at 2^12 to keep the run short. At that depth the worst spur of
a single bank wanders by several dB from one batch to the next, so the spur
level of a state is the worst interleaving spur of the mean power spectrum
of one window in each of eight banks (``spur_fft.py --average``). The
converged state takes the banks of the first eight updates from 2^12
batches, so it carries the same estimate noise as the banks after the
disturbance. Every single window must also be below -60 dBc. The disturbance
starts 1,200 clocks after the swap of the next update, in the middle of a
batch.

.. list-table::
   :header-rows: 1

   * - Test
     - Disturbance
     - Cause counted
   * - ``interf_tone1``, ``interf_tone3``
     - the sky replaced by a tone at exactly fs/16 or 3 fs/16 of 0.5 of full
       scale for three batch periods
     - ``CNT_ABORT_TONE``
   * - ``interf_clip``
     - five bursts of 256 clocks, 3,360 clocks apart, in which the input is
       overdriven to 1.5 of full scale, so 5 % of the samples from the first
       burst to the end of the last are clipped (the driver counts them)
     - ``CNT_ABORT_CLIP``
   * - ``interf_impulse``
     - a train of single-sample pulses of +-0.45 of full scale, every 997
       samples for three batch periods
     - ``CNT_ABORT_IMPULSE``, ``CNT_IMPULSE``
   * - ``interf_off``
     - the sky switched off for three batch periods, the converter's noise and
       offsets remain
     - ``CNT_ABORT_POWER``
   * - ``interf_slip``
     - the oscillator phase of every channel steps by three quarters of an
       interval from one clock on, which the skew estimator sees as one slip
     - ``CNT_ABORT_SLIP``

Each scenario checks the following.

* Nothing is learned while the disturbance lasts. ``LIVE_*`` read at its end
  equals ``LIVE_*`` read before it.
* The state goes to hold and returns to track, ``HOLD`` and ``ABORT`` are set
  (and ``SLIP`` after a slip), and the abort counter of the cause is not 0.
* Recovery. Clocks are counted from the last disturbed input clock, which is
  the clock after the last disturbed sample because its highpass still reads
  that sample (the slip clock itself for a slip), to the first beat of the
  bank whose swap returns the state to track. The bound of "Aborts and
  holds" in ``doc/calibration.rst`` is ``956 + N`` clocks from the last
  disturbed beat leaving gocorr, so in input clocks it is ``N + 962`` with
  the gocorr latency and the clock from the swap to the first beat of the
  new bank, 5,058 clocks at 2^12.
* Spurs. Eight windows are measured after the disturbance: the bank that it
  left in force, the recovered bank and the banks of the next six updates.
  The worst spur of their mean spectrum may be at most 3 dB above the
  converged state's.

Qualification and rollback in the scoreboard
---------------------------------------------

The scoreboard's model forms the impulse flags, the abort causes, the clip and
impulse counts of a batch and of every sub-block and the tone and power tests
of every sub-block from the gocorr output that it predicts, and the batch-end
rejects from its own statistics. The first slip of an accumulated batch in its
own skew estimator is a sample cause of the beat of that clock.

The model predicts the framer's ``abort_i`` and ``hold_i`` in every clock and
compares them with the design, and it frames the batches from its own
prediction. The timing follows "Aborts and holds" in ``doc/calibration.rst``
and the latencies of tic_qual in ``doc/units.rst``, read as follows where the
specification leaves a clock open.

* A beat reaches tic_qual in the clock in which it leaves gocorr. Its sample
  causes act 5 clocks later, and a sub-block's tone and power result 11
  clocks after the sub-block's last beat.
* The abort comes in the clock of the first cause while the state is not off
  and no hold is in force, and it carries every cause of that clock.
* The hold falls in the clock of the result of a clean sub-block, unless a
  beat of the next sub-block has acted by that clock. A beat acts 5 clocks
  after it arrives, whether it carries a sample cause or brings the
  sub-block's own clip or impulse count to its limit.
* The framer abandons the period in progress from the first beat that it
  shows after the abort, and starts a guard with the first beat that it shows
  after the hold has fallen.
* A commit's change of the state to or from off acts on qualification from
  the clock after its commit point, with or without a guard.

The first guard after a hold is also checked against the bound of the
specification, at least one sub-block and at most ``GOCORR_LATENCY + 523``
clocks after the last disturbed beat.

Last-good, the batch copy, host and automatic rollbacks, commits while held
and the state machine's abort rule are modelled exactly, and every swap they
cause is compared with u_coef and the output stream like any other.

Host requests are modelled to the clock. The commit point of a guard is the
clock in which its first beat leaves the framer (``INGEST_LATENCY`` after the
beat's input clock, one more in 8-way mode), and it takes every ``APPLY`` and
``ROLLBACK`` written before it as one rollback and one load, with the register
image of that clock. A commit that changes the mode takes its settings there
too, but the model loads the store ``LATENCY`` clocks later, with the
``OVR_*`` values of that clock, and builds the bank of the swap from that
store.

Without a guard, the commit point of a request is the first clock from the one
after its write on in which calibration is off or the hold is high, no swap is
in flight and no drain runs ("Commits" in ``doc/interface.rst``), and every
request written before it merges into it. The model takes the swap clocks from
u_coef, because the specification bounds a build but does not fix it. It takes
such a request two clocks after its commit point, once every register write up
to that point has been logged, so that the load takes the settings and
``OVR_*`` of the commit point's clock, and a mode change loads ``LATENCY``
clocks later as at a guard. While held, the model reaches a commit point up to
``LATENCY`` clocks late, so the last swap counts even after the output has
shown it, and a request whose hold has fallen by its commit point is left to
the guard that follows. A gate-level run has no swap probe, so there a request
behind a swap takes the clock after its write once the output has shown that
swap. A request that meets a guard start while a commit taken with calibration
off or while held is still in flight has its commit point in the clock after
that commit's swap as u_coef shows it, and takes the register image of that
clock (see "Commits" in ``doc/interface.rst``). While held, a request waits
for that swap in the same way. The model runs ``LATENCY`` clocks behind the
input, so it fails the case where that swap has not yet been seen when it
reaches the guard start.

An update's outcome is placed in the clock after the swap that u_coef shows,
because the specification bounds that swap but does not fix it. An abort whose
clock is not later than that swap comes first, so the state the hold returns
to is the one before the update. An abort in the clock of a commit point that
disables calibration or changes the mode leaves the state to the commit, and
no abort may follow a disabling commit point. The rollback that an abort
requests under ``ROLLBACK_AUTO`` merges with a pending host rollback, while a
pending commit without one swaps first and the rollback then swaps on its own.

The duty cycle is predicted from the rules of "Duty cycle" in
``doc/calibration.rst``. The model decides at every guard start whether the
period is active, feeds the estimators and the update only in active periods,
and runs qualification in both kinds. It expects ``batch_last`` and a
``CNT_BATCH`` step only at the end of an active batch, and a guard start from
the framer at every period. An abandoned active period and a rejected update
make the next period active, and a rejected update in the guard of an idle
period turns that period active at once.

Calibration soak
----------------

``soak_cal`` runs 100,000 clocks after the reset commit, which takes about
15 seconds, and ``+SOAK_CLOCKS=n`` sets another length. CI runs six seeds
(8, 53, 61, 84, 1101 and 1109). Longer runs on many seeds are made by calling the
testbench binary directly. ``+SOAK_NO_ROLLBACK_AUTO`` leaves
``CTRL.ROLLBACK_AUTO`` clear for the whole run.

The converter carries a tone of half full scale, whose own highpass reaches
0.3 of full scale and 37 % of its power. The random ``QUAL_IMPULSE`` and
``QUAL_TONE`` values therefore stay above it, except for a threshold below it
without a limit, which flags most samples but aborts nothing. The register
file reset is placed only while batches run, because with calibration off its
commit would start a batch at once at the reset depth.

The mix keeps to what the scoreboard's model can place. Where the
specification defines an outcome that the model does not follow to the clock,
the mix leaves the case out:

* Every ``COMMIT`` write and every write of the batch settings keeps 12
  clocks from a guard start, because the model fails a write within 8 clocks
  of one.
* Batch settings are written only while batches run or with calibration off,
  never while the framer is held or before the first guard after an enable,
  a reset or a drain, because that guard start is not predicted.
* A commit is written while another is pending only while batches run and at
  least 400 clocks before the next guard start, so that the register writes
  before it cannot straddle the commit point. With calibration off or while
  held, the next commit waits for the swap of the last. An abort can still
  fall among those writes and give the pending commit its commit point there,
  so every write of the soak goes to the scoreboard's image log, from which
  the model takes the settings of each commit point's own clock. No such merge is
  tried within 600 clocks of a scheduled disturbance or 300 clocks after an
  abort, because an abort during the writes moves the commit point of the
  pending commit into them. Seeds 1109 and 1114 found this, and 1109 runs in
  CI since.
* The register file reset is placed only with no commit pending and no guard
  start within 72 clocks, because it changes the batch settings at once.
* Capture words are compared only when no commit is pending and no clock of
  the capture's span has ``adc_valid`` low.
* ``LIVE_*`` is compared only with no commit, rollback or update in flight,
  no disturbance within 600 clocks and no guard start near the reads.

Seed sweep
~~~~~~~~~~

The random tests were also run on new seeds outside CI, with a ``LIST`` file
of ``name seed`` lines, ``JOBS=2`` and ``COVERAGE=0``: ``soak_cal`` on seeds
1101 to 1140, ``soak`` on 2101 to 2120, ``host_banks`` on 3001 to 3020 and
``bounds`` on 3101 to 3120. The seeds are not part of CI, except 1101 and
1109 of ``soak_cal``, which found faults of the scoreboard.

A first pass on 1101 to 1120, before the commit point without a guard was
given in ``doc/interface.rst``, failed six ``soak_cal`` seeds. In 1101, 1111,
1118 and 1119 an abort's automatic rollback behind a held commit that changed
the mode swapped about 175 clocks after the abort, later than the 128 clocks
that the specification gave then. The specification now lets such a rollback
wait for the end of the drain, and the scoreboard counts its bound from there.
In 1109 and 1114 an abort fell while the settings of a merged commit were
being written, and the commit point that the hold gave the pending commit
took some of them, while the scoreboard had taken the image of the commit's
own write. ``soak_cal`` therefore logs every write in the scoreboard's image
log. The later seeds found that a core reset must drop ``MODE_DONE`` of a
drain that it cuts off (1109), and that a batch whose last beat left the
framer just before a core reset may have been counted in ``CNT_BATCH``
(1127).

The last pass ran on the merge of main at 9615c9f, with the scoreboard's
commit point without a guard, and the seeds whose failure the drain bound
explained were run again once it was in. Every ``soak``, ``host_banks`` and
``bounds`` seed passed, as did CI's six ``soak_cal`` seeds and 37 of the 40
new ones. Three are open:

* 1111 finds only one quiet point in its 100,000 clocks, below the three that
  the soak requires, because its disturbances hold the framer for most of the
  run. Nothing disagrees with the model.
* 1130 has an abort in clock 25436, which gives a pending commit to another
  mode its commit point, and a host commit written in 25446. The abort's
  rollback and the host commit both wait for the drain. The design swaps the
  host commit first (25611) and the rollback 130 clocks later, while the
  model takes the rollback first, so the stores of both swaps differ and the
  model's later enable never swaps. ``doc/interface.rst`` does not give the
  order of an abort's rollback and a later host commit that wait for the
  same drain, so we have not decided whether the design or the model is
  wrong.
* 1138 counts 14,233 impulses in ``CNT_IMPULSE`` against 14,221 to 14,224 in
  the model, over 78,000 clocks that include changes of
  ``QUAL_IMPULSE.THRESH`` with calibration off. Such a change takes effect
  within four clocks, and the model takes it in a fixed clock, so the
  difference may be the model's.

Formal proofs
-------------

We prove three invariants of the core with SymbiYosys on the units at the
sizes of ``tic_pkg`` (16 lanes, 18-bit coefficients):

* The active coefficients always come from one complete bank. The bank that
  gocorr and skewcorr read through a beat's stamp is never written while a
  beat stamped with it is in flight, and a swap flips the whole bank at once.
* No coefficient leaves its programmed bounds, in the store or in a built
  bank.
* The ingest gearbox loses and duplicates no sample.

Each proof in ``dv/formal`` has a harness that instantiates the unit, states
the input rules as assumptions and the invariant as immediate assertions.
The Yosys front end takes neither implications nor sequences, so every
property is written over registers that the harness keeps itself. The four
tic_coef harnesses share ``tic_formal_coef_unit``, which holds tic_coef and
its input rules, and drive it with one free input bundle
(``coef_inputs_t``). Every proved assertion also runs as a concurrent
assertion in Verilator, as listed under "Concurrent twins" below.

The harnesses and their twins share one copy of every reference model. The
expected lane of a swap (clamp, bypass and the 8-way ``r``) and the range
checks are functions of ``tic_formal_coef_pkg``. The beats in flight
(``tic_formal_flight``), the build state seen from the ports
(``tic_formal_build_state``), the fields written since a build started
(``tic_formal_built_fields``) and the settings held through a build
(``tic_formal_settled``) are small modules of ``dv/formal``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - What it proves
     - Engine
     - Result
   * - ``ingest_gearbox``
     - tic_ingest
     - every output beat equals the beat of a model of the pairing rule,
       three clocks after the clock that completes it
     - abc pdr
     - unbounded
   * - ``coef_bank``
     - tic_coef
     - neither bank changes while a beat stamped with it is in flight, a bank
       changes only at a swap that makes it active, and the select flips at
       each swap and at no other time
     - abc pdr
     - unbounded
   * - ``coef_whole``
     - tic_coef
     - at a swap every field of every lane of the new bank was written by the
       build that the swap ends, after its last restart
     - abc pdr
     - unbounded
   * - ``coef_build``
     - tic_coef
     - at a swap lanes 0 and 15 of the new active bank hold the gain, offset
       and ``r`` built from the store and settings of the clock before, within
       the bounds of that clock
     - smtbmc bitwuzla
     - bounded, 60 clocks
   * - ``coef_store``
     - tic_coef
     - every store value lies within the bounds in force after any mix of
       loads, rollbacks and candidates
     - smtbmc bitwuzla
     - k-induction, k = 3
   * - ``builder_bounds``
     - tic_coef_builder
     - a finished build lies within the bounds for any store content
     - smtbmc bitwuzla
     - k-induction, k = 48

The in-flight span of a beat is ``GOCORR_LATENCY + SKEWCORR_LATENCY``
clocks from its stamp, and the harness stamps a beat in every clock with
``bank_sel_o``, as gocorr does. tic_coef re-clamps the store on every change
of the bounds, with or without a load, so the bounds are in force from the
clock after they change.

Input rules
~~~~~~~~~~~

The harnesses assume only what the specification and the units' own
assertions require of the inputs:

* A reset in the first clock, and any reset after it.
* Bounds that contain the neutral values, and slew limits that are not
  negative.
* Applied settings that hold while a build runs, no candidate registered
  while a build runs or in the clock of a rollback.
* A mode that changes only in the second or a later clock of a drain.

Reductions
~~~~~~~~~~

Every proof runs on the full-size unit. Where a proof did not close in
about five minutes, parts were replaced by free values (cut points), which
only adds behaviour, or the comparison was narrowed:

* ``coef_bank`` cuts the builder's bank and done outputs, so a build may end
  at any time with any value. The assertions compare bit 0 of every field
  of every lane, because with free build values any write can change them.
* ``coef_whole`` and ``coef_build`` cut the last-good store and the
  builder's multiplier product. ``coef_whole`` watches the builder's write
  strobes through hierarchical references.
* ``coef_build`` compares two lanes, 0 and 15, in one model, and leaves out
  ``q`` and ``c``. The comparison of all 16 lanes did not pass the first
  possible swap of its base case in ten minutes. We also gave the harness
  a free lane index, so that one proof covers whichever lane the solver
  picks. With the same engine, cut points and depth, run with ``sby`` on a
  copy of the harness, it was stopped at a CPU-time limit of 1,500 s in
  step 53 of 60, while ``make formal`` proves lanes 0 and 15 to 60 clocks
  in 774 s. ``coef_whole`` covers every lane, and the concurrent form in
  ``tic_coef_checks`` compares all 16 lanes in simulation.
* ``builder_bounds`` cuts the multiplier product, and the store input is free
  in every clock.

The wide data of tic_coef defeats abc pdr on the builder's 32-step sequence
when values are compared, so those proofs use k-induction. The depth of
``builder_bounds`` is longer than one build, after which no state that the
induction starts from can still hide a stale lane.

``coef_build`` stays a bounded proof of 60 clocks on lanes 0 and 15. Its
60 clocks cover a reset, loads, rollbacks and restarts, one complete build
and its swap, but not a second swap, which comes at least one read-only
window later. The induction fails at 60 clocks from states that no reset
reaches (the read-only counter past its limit, or the build state set while
the builder is idle). With those excluded it can still start from a finished
build whose bank holds values that the store never had, so closing it would
take an invariant for every builder stage in flight (the store read, the
clamp, ``r`` and the lanes already written) against the store, which the
harness does not state. A run of lane 0 with abc pdr was stopped after ten
minutes on a loaded machine, still converting the model to an AIG. One lane
takes more than ten minutes of solver time at 60 clocks, so all 16 lanes do
not fit in 15 minutes.

Concurrent twins
~~~~~~~~~~~~~~~~

The tic_coef twins are in ``tic_coef_checks``, which
``dv/formal/tic_coef_bind.sv`` binds into every tic_coef instance of a build
that compiles both files (the coef unit testbench does). The bind connects
the unit's build state, swap and builder write strobes by name, so the twins
of ``coef_whole`` and ``builder_bounds`` watch the same signals as the
proofs. The twin of ``builder_bounds`` checks the builder as tic_coef drives
it. The twins of ``coef_build`` compare all 16 lanes.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assertion
     - Concurrent twin
   * - ``ingest_gearbox``
     - ``gearbox_beat_expected``
     - ``gearbox_beat_per_clock``, ``gearbox_16way_lanes``,
       ``gearbox_8way_lanes``, ``valid_in_slot`` and ``bubble_zero`` in
       tic_ingest
   * - ``coef_bank``
     - ``bank_a_stable_in_flight``, ``bank_b_stable_in_flight``,
       ``bank_a_written_by_swap``, ``bank_b_written_by_swap``,
       ``select_flips_on_swap``
     - the same names in ``tic_coef_checks``, on every bit of the banks
   * - ``coef_whole``
     - ``swap_bank_whole``
     - ``swap_bank_whole``
   * - ``coef_build``
     - ``build_state_mirrored``, ``swap_lane_built``,
       ``swap_lane_within_bounds``
     - ``build_state_mirrored``, ``swap_bank_complete``,
       ``swap_bank_within_bounds``
   * - ``coef_store``
     - ``store_within_bounds``
     - ``store_within_bounds`` in ``tic_coef_checks`` and in tic_coef
   * - ``builder_bounds``
     - ``built_bank_within_bounds``
     - ``built_bank_within_bounds``

The tic_ingest twins check each beat against the unit's own converted
samples, so the conversion from codes and the mode field of a beat are
proved but not checked again in simulation.

Running
~~~~~~~

``make formal`` runs ``dv/formal/run.sh``, which runs every proof, up to
four at a time, and prints PASS or FAIL per proof and one
``N passed, N failed`` line. Every process of a proof may use 60 minutes of
CPU time, and a proof may take three hours of wall-clock time. The limit is
on CPU time because in CI on two cores the longest solver run shares its
core with the builds and runs of the other targets, and a wall-clock limit
of 60 minutes stopped ``coef_build`` at step 50 of 60 in such a run.
``JOBS``, ``FORMAL_TIMEOUT`` (CPU seconds), ``FORMAL_WALL_TIMEOUT``
(seconds) and ``FORMAL_BUILD`` (the log folder, ``build/formal`` by
default) override these. A proof fails when any of its tasks errors, times
out or ends undecided. The target is part of CI, where ``coef_build`` takes most of its
time (see "Continuous integration" below).

Coverage
--------

``make test`` builds the top-level testbench with Verilator's line, branch
and user coverage (``COVERAGE=0`` turns it off), and every run writes its own
data file to ``build/tb/coverage``. Line and branch counters are placed in
``rtl/`` only. ``dv/coverage.vlt`` turns them off in the testbench, the models
and Verilator's std package, which leaves the covergroups and cover
properties of ``dv/tb`` in place. A run that ends on ``$fatal``, a known
issue included, still writes its data through an exit callback
(``dv/tb/tic_coverage_exit.sv``), so its stimulus counts. A run killed at its
time limit or by a crash leaves none, and ``make coverage`` then fails and
names it.

``make coverage`` runs ``scripts/coverage.py``, which leaves the merging and
counting to ``verilator_coverage`` and writes every file it makes next to the
run data:

* ``--write merged.dat`` merges the runs of the last ``make test``.
* The line and branch points of ``rtl/`` go to ``rtl_code.dat``, and the
  branch points without those on excluded lines to ``rtl_branches.dat``. In
  both, the parameter set and instance path of a point are replaced by its
  file, so the tool adds up the counts of one source position.
* ``--write-info rtl_code.info`` gives the line figure. A source line counts
  once, and is hit when a point on it or on a statement that spans it was
  hit. Excluded lines are then dropped.
* ``--report summary,hier`` on ``rtl_branches.dat`` gives the branch figure,
  per file and in total.
* The cover points of ``dv/tb`` and of the RTL go to ``plan.dat``. Its
  ``--report summary`` gives the covergroup and user totals, and its
  ``--annotate-points`` listing names the points never hit.
* ``--annotate annotated`` writes the annotated sources of the whole merge.

Dropping records from a data file is the way the ``verilator_coverage``
manual gives to leave points out. The script prints lines and branches per
RTL file and in total, the largest holes (``--uncovered`` lists every one)
and every cover point that was never hit. It fails when
``verilator_coverage`` fails or a report has no summary, and passes when all
of the following hold:

* at least 90 % of the lines and 90 % of the branches of ``rtl/`` are hit,
  each counted over the whole design after exclusions,
* every exclusion matches at least one line or branch,
* every cover point of the test plan below and of the RTL is hit.

We count a point of a module once per source position, merged over every
instance and parameter set, so a branch on a parameter counts as hit when
any instance takes each side. Only the top-level tests count. Every unit runs
at the top level, so a line that only a unit testbench reaches is either
unreachable in the block, and is then excluded with its reason, or a hole in
the top-level tests. The unit testbenches and the mutant runs are built
without coverage.

Verilator places a line point on each block of procedural statements and a
branch point on each side of an ``if``, a ``case`` item and a conditional
operator. Continuous assignments carry none, and expression and toggle
coverage are not collected, so the line figure counts the source lines of
statement blocks.

The counters cost CPU time in every top-level run, which we measured with
the testbench built with and without them, the same seeds run side by side
on a loaded machine:

.. list-table::
   :header-rows: 1

   * - Run
     - CPU time without coverage
     - CPU time with coverage
   * - ``cal_depth`` seed 317
     - 31.8 s
     - 38.7 s
   * - ``converge`` seed 706
     - 19.1 s
     - 23.1 s
   * - ``interf_clip`` seed 809
     - 44.2 s
     - 49.5 s
   * - ``irq`` seed 421
     - 14.0 s
     - 13.8 s
   * - ``mode_switch`` seed 401
     - 17.3 s
     - 23.5 s
   * - ``skew_limit`` seed 751
     - 23.5 s
     - 25.9 s
   * - total
     - 149.8 s
     - 174.6 s

That is 17 % over these runs, measured with counters in every file,
far less than a second simulation of the whole suite, so ``make test``
carries the counters and ``make coverage`` adds only the merge (about 4 s of
CPU time). The longest run stays near 40 s of CPU time, well inside the
600 s limit of a run. With the line and branch counters in ``rtl/`` only,
the same six runs took 7 % less CPU time than with counters in every file
(see "Continuous integration"), and ``irq`` seed 421 gave the same line,
branch and cover point report from a data file of 221 kB instead of 581 kB.

The top-level tests of ``make test`` (run as ``make test-top``, all 81
passing) give the following with the exclusions below, measured by
``make coverage``.

.. list-table::
   :header-rows: 1

   * - Measure
     - Hit
     - Target
   * - Lines of ``rtl/``
     - 2503 of 2503 (100 %)
     - 90 %
   * - Branches of ``rtl/``
     - 800 of 800 (100 %)
     - 90 %
   * - Cover points
     - 84 of 84
     - all

Every cover point is hit. The collision cases of "Where requests meet" and
"Reading the buffers" come from ``cal_collide``, ``cal_collide_abort``,
``cal_collide_merge``, ``capture_collide`` and ``capture_sources``.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` holds one exclusion per line as
``file | source text | reason``. Every line of the file that contains the
source text is left out, both as a line and as a branch. An exclusion that
matches nothing fails the run, so that a stale one is noticed when the RTL
changes. The file holds these kinds of exclusion:

* Branches whose body is a ``return`` from a function (the saturation in
  tic_gocorr and tic_coef_builder, the leading-one search in tic_div).
  Verilator 5.052 never counts them, although the block and ``else`` counts
  show that the saturating ones are taken.
* The ``default`` of the LMS state ``case``, whose enum uses every code.
* Counter saturation at 2^32, which needs 2^28 clocks of the fastest event.
  The regs unit testbench presets the counters and checks it.
* The read wait counter of tic_capture, which exists only for an assertion.
* The framer's case of a retry while an active batch accumulates. A retry
  comes with an update's outcome, within the asserted 178 clocks of the
  update path, so always inside the next 256-clock guard.

Test-plan cover points
~~~~~~~~~~~~~~~~~~~~~~

The covergroups of ``dv/tb/tic_coverage.svh`` are sampled by the stream
monitor in every clock, from the APB and stream ports and from the
scoreboard's model. Verilator runs covergroups but returns 0 from
``get_coverage()`` and ignores ``binsof``, so each bin stands alone for one
plan item and the hit counts are read from the data file. The collision
cases depend on commit points and buffer ports that the pins do not show, so
they are concurrent cover properties of small modules that
``dv/tb/tic_cover_regs.sv``, ``tic_cover_ctrl.sv`` and
``tic_cover_capture.sv`` bind into the register file, core control and
capture unit. The binds connect internal signals of those units by name, so
a rename there must be followed in the bind.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins
     - Sampled from
   * - ``irq_cg``
     - each of the ten ``IRQ_STATUS`` bits
     - a read of ``IRQ_STATUS`` that returns the bit set
   * - ``abort_cg``
     - clip, impulse, interference, invalid, slip, tone, power
     - the scoreboard's model logging a ``CNT_ABORT_*`` event
   * - ``capture_cg``
     - host, abort, slip, several sources in one capture, ``MISSED``
     - a read of ``CAP_STATUS`` with ``DONE`` set
   * - ``mode_cg``
     - 16-to-8 and 8-to-16
     - a segment that the scoreboard opens after a mode change
   * - ``stage_cg``
     - auto, freeze, override and bypass for each of gain, offset and skew
     - ``STAGE`` as a ``COMMIT.APPLY`` write takes it
   * - ``state_cg``
     - off to acquire, acquire to track, acquire to hold, track to hold,
       hold to acquire, hold to track, track to acquire, and acquire, track
       and hold to off
     - the scoreboard's state log
   * - ``buffer_cg``
     - raw, corrected and history reads served at once and after a wait,
       and reads of ``CAP_ADDR.RAM = 3``
     - ``CAP_DATA`` reads, a wait being a completion later than six clocks
       after the setup
   * - ``tic_cover_regs``
     - a counter write and an event of that counter in one clock, a W1C
       and an event of a cleared bit in one clock, a setup in the first
       clock after each reset, a core access in core reset, a core reset
       under a waiting ``CAP_DATA`` read
     - tic_reg_file
   * - ``tic_cover_ctrl``
     - ``APPLY`` merged with a pending commit and written at the commit
       point, settings written while a commit is pending, ``ROLLBACK``
       merged and written at the commit point, ``APPLY`` with ``ROLLBACK``,
       ``CAPTURE`` with either, a host rollback that drops the update in
       flight, an abort rollback merged with a host rollback and with the
       rollback of a rejected update, an abort at a commit that disables
       calibration, at a mode change and at an update's outcome
     - tic_core_ctrl
   * - ``tic_cover_capture``
     - a trigger while busy, several sources in one clock, a read served at
       once, a read that waits for a 16-way fill, a corrected read before
       the first corrected word, a read between 8-way words, a history read
       that waits for a record, a trigger and a history swap while a read
       waits, a read of no buffer
     - tic_capture

Mutants
-------

A mutant is a deliberate one-line fault, a test bug that shows whether a
test notices a change to the line. Every mutant is applied to a copy of the
RTL under ``build/mutants``, never to ``rtl/``. All of them are kept in one
table, ``dv/mutants/mutants.tsv``, with the unit, the class, the file and
line, the old and the new text, the test that must catch it, and for a
survivor its equivalence proof.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Test
     - Control rows
     - Datapath rows
   * - framer
     - tic_framer
     - ``dv/unit/ingest/run.sh``
     - 15
     - 0
   * - ingest
     - tic_ingest, tic_sync2
     - ``dv/unit/ingest/run.sh``
     - 0
     - 7
   * - regs
     - tic_reg_file, tic_core_ctrl
     - ``dv/unit/regs/run.sh``
     - 16
     - 0
   * - coef
     - tic_coef, tic_coef_builder
     - ``dv/unit/coef/run.sh``
     - 2
     - 8
   * - qual
     - tic_qual, tic_qual_flags, tic_qual_reject, tic_qual_power,
       tic_qual_spread
     - ``dv/unit/qual/run.sh``
     - 2
     - 4
   * - skewcorr
     - tic_skewcorr and its filter, stage, tree, window and line
     - ``dv/unit/skewcorr/run.sh``
     - 0
     - 8
   * - skew_est
     - tic_skew_est_seq, tic_skew_est
     - ``dv/unit/skew_est/run.sh``
     - 2
     - 1
   * - gocorr
     - tic_gocorr
     - ``dv/unit/gocorr/run.sh``
     - 0
     - 3
   * - capture
     - tic_capture
     - ``dv/unit/capture/run.sh``
     - 2
     - 0
   * - lms
     - tic_lms, tic_lms_step
     - ``dv/unit/lms/run.sh``
     - 1
     - 1
   * - gain_est
     - tic_batch_window, tic_gain_est
     - ``dv/unit/gain_est/run.sh``
     - 0
     - 1
   * - off_est
     - tic_off_est, tic_lane_fold
     - ``dv/unit/off_est/run.sh``
     - 0
     - 1
   * - div
     - tic_div
     - ``dv/unit/div/run.sh``
     - 0
     - 0
   * - lib
     - tic_rst_sync, tic_clock_gate, tic_ram_sp
     - ``dv/unit/lib/run.sh``
     - 0
     - 0
   * - core_cfg
     - tic_core_cfg
     - top-level ``reset_in_apb_reset``
     - 1
     - 0
   * - batch_align
     - tic_batch_align
     - top-level ``abort_rollback_done``, ``reset_core``
     - 2
     - 0
   * - top
     - tic_top
     - top-level, chosen by the line
     - 0
     - 0

That is 77 rows, 43 in control logic and 34 in the datapath. tic_top,
tic_core_cfg and tic_batch_align have no testbench of their own, so each of
their rows names the short test of ``dv/run_tests.sh`` that exercises what
the line does. The class follows the file, as listed in
``scripts/mutants.py``.

Drawing rows
~~~~~~~~~~~~

``scripts/mutants.py draw`` takes the units and, with ``--files``, a subset
of their files. It lists every line of design logic that holds an operator
of the fixed list below, leaving out declarations, assertions and blocks
compiled only in simulation, and picks ``--count`` lines per class with
``shuf`` on a random source made from ``--seed``. The fault of a line with
several operators is picked the same way. The operators are:

* ``==`` and ``!=``, ``&&`` and ``||``, ``&`` and ``|``, ``+`` and ``-``,
  ``1'b0`` and ``1'b1``, each turned into the other,
* ``>>>`` into ``>>``, ``<`` into ``<=``, ``>`` into ``>=`` and ``>=`` into
  ``>``,
* ``'0`` into ``'1``, and a ``!`` or ``~`` dropped.

The binary operators other than the logical ones count only between spaces.

The table is committed before any of its new rows is run, with the draw
command and seed in the commit message. Rows are only added. A row leaves
the table only when it does not build or its line is gone, and a later draw
only adds rows. The last draw (seed 20261221, 12 rows per class) covered the
17 files that had no row. Row 77 of it narrows a cast to ``IN_W - 1`` bits,
which the tic_skewcorr unit build rejects as a width warning, so it left the
table. Row 17 mutated the loop over channels that counted the clips of
tic_ingest. That loop is gone since the count is taken from the clip flags of
the beat, so the row left the table too.

Running
~~~~~~~

``make mutants`` runs ``scripts/mutants.py run`` on ``MUTANT_UNITS``. The rows
of one unit script, and all top-level rows, are built into one copy in which
each mutated line is switched at run time by ``+tic_mutant=N``. A line that
cannot be switched alone is switched with the rest of its statement. A
generate condition, a constant and a line of a copy that does not build are
run on a copy of their own. The copy must pass the tests of its rows with
no mutant selected. ``dv/run_tests.sh`` takes ``TEST_STEPS``,
``TEST_PLUSARGS`` and ``TEST_TAG`` for this, as the unit scripts take
``UNIT_STEPS``, ``UNIT_PLUSARGS`` and ``UNIT_TAG``.

A row is killed when its test fails, which includes a failed design
assertion and the testbench's cycle watchdog. A build error, a wall-clock
time-out and the CPU limit of a top-level run are no kill. A survivor of the
shared copy is run again on a copy of its own. It passes only with an
equivalence proof, which every run repeats, or as one of at most two waived
rows:

* ``eqy FILE`` fits a fault that any state washes out within a few clocks.
  The eqy partitions do not see reset values, and row 62, a reset value that
  the regs unit test kills, passes eqy.
* ``sby FILE`` is a SymbiYosys miter of the unmodified and the mutated
  module. Both start from one state, the reset may come in any clock,
  ``abc scorr`` merges the registers that the two copies share, and
  ``abc pdr`` proves the outputs equal. The miter of row 61 fails on row 62
  and passes on two copies of the unmodified module. A fault that shows at
  the ports of its module but not at the pins is proved with the units that
  read the changed signal in the miter, wired as in tic_top, and every other
  input free. A reset value whose effect dies out a few clocks after reset
  can instead be proved by convergence. Both copies start from reset with
  the same inputs, and a bounded check asserts the outputs equal in every
  clock and every register equal in the clock by which the effect is gone
  (``expose -dff`` makes the registers outputs of a second miter). From that
  clock the two copies run the same logic on the same inputs, so the bound
  covers every later clock. A register that can stay apart for any number
  of clocks is instead proved by induction, on every other register being
  equal and on the register being equal wherever it is read.

Every build, run and proof of a row has the same wall-clock limit
(``--timeout``, 3600 s by default). A proof that reaches it is stopped and
fails its row.

Row 26 changes a reset value in tic_ingest and is proved by a miter, which
fails on row 28 as it should. Row 3 changes the reset value of
``accum_last_q`` in tic_framer and is proved by a miter of tic_framer
(``dv/mutants/sby/3.sby``, about 2 s of CPU time), which fails when the
reset value of ``beat_q`` is changed instead. Row 2 changes the reset value
of ``word_q`` in tic_reg_file, which is read only with ``write_q``. The two
copies hold different words until the first setup phase after a reset, so
their registers never have to converge, and a miter of tic_reg_file was
stopped undecided after about 30 minutes of ``abc pdr``.
``dv/mutants/sby/2.sby`` proves by 3-induction from reset that every other
register is equal in the two copies and that ``word_q`` is equal whenever
``write_q`` is set. Run alone with ``sby``, it took 25 s (21 s of CPU time),
and ``time python3 scripts/mutants.py run --jobs 1 regs`` passed all 16 rows
of the unit in 89 s. The proof fails when ``write_q`` resets to 1 in both
copies, and when a read also sets ``write_q`` in one copy. Rows 2, 3 and 68
were waived before their proofs, and no row is waived now.

Results
~~~~~~~

Of the 23 rows of the last draw, 19 are killed by their tests (row 65 by
``reset_in_apb_reset``), and rows 57, 61, 68 and 74 are proved equivalent
by their miters. Rows 64, 66 and 69 are killed
by design assertions (tic_core_ctrl ``idle_commit_bound`` and
``drain_ends_after_swap``, tic_qual_spread ``high_not_below_low``) before
the testbench's own checks see them.

* Row 57 resets the rejects of tic_batch_align to all ones. They reach
  ``update_reject_o`` at once, but tic_lms reads them only as the candidate
  stream of an update starts, and it starts the stream only while
  ``update_live`` of tic_core_ctrl is high. ``update_live`` is set by a
  batch's last beat, and that beat also clears the rejects.
  ``dv/mutants/sby/57.sby`` proves this with tic_batch_align, tic_lms and
  tic_core_ctrl in the miter in about 3 s of CPU time. The results of
  tic_lms that tic_core_ctrl reads are free inputs there, because they
  depend on the rejects only through the candidate enables, which the miter
  compares. The same miter fails on the
  rejects set to all ones at the last beat (line 108), and on row 57 itself
  when ``live_i`` of tic_lms is tied high.
* Row 68 resets ``open_q`` of tic_batch_align to 1, which sends one abort to
  tic_skew_est in the second clock after a core reset. It holds nothing to
  drop then, because the beat and phase vector from tic_ingest come from
  flops that reset to zero, so no batch is open. A miter of the two units
  has 5,879 registers, and ``abc pdr`` was stopped undecided after 14
  minutes, because the accumulators of the two copies are equal only while
  the abort finds them empty. ``dv/mutants/sby/68.sby`` proves it by
  convergence instead, with tic_ingest, tic_batch_align and tic_skew_est
  wired as in tic_top and bounded at 7 clocks, the reset clock and six after
  it. The abort reaches the accumulators of tic_skew_est in the fifth clock
  after reset, and every register of the two copies is equal from the sixth.
  tic_skew_est runs on the gated estimator clock, which can drop any of its
  edges. Only the edges at the ends of the first two clocks take outputs of
  tic_batch_align from the miter, a reset held through the first clock
  stands for a dropped first edge, and every later edge takes free inputs.
  Run alone with ``sby`` on a loaded machine, the check took 22 s (15 s of
  CPU time). It fails when the registers are compared one clock earlier,
  when ``accepted_q`` of tic_skew_est resets to all ones in both copies (the
  abort then clears a count that the other copy keeps), when ``stop_q`` of
  tic_batch_align resets to 0 in both copies, and when ``counted`` of
  tic_skew_est takes ``||`` for ``&&`` in one copy only.
* Row 65 resets the QUAL_* pipeline of tic_core_cfg to all ones. Only a core
  that leaves its reset while the register file is still in reset can take
  it into a batch. ``reset_in_apb_reset`` was written for that case. It found
  that the RTL ran such a core on batch settings of zero and held its pending
  commit until the register file returned. With both fixed, the test passes
  and kills the row.

The rows of the last draw, run on their own with
``time python3 scripts/mutants.py run --jobs 2 batch_align core_cfg regs qual
skewcorr off_est gocorr --rows 57 ... 80`` on a loaded machine, took 1,055 s
of CPU time (11.4 minutes on two jobs). That includes the builds of six
shared copies, one of them the top-level testbench (308 s of wall-clock time),
the three survivors built again on copies of their own (about 95 s each with
a warm ccache) and the proofs of rows 61 (50 s) and 74 (113 s). In
``make mutants`` the unit copies are built for the older rows anyway, so the
rows add about the top-level builds, their runs and the two proofs. The miter
of row 26 took 274 s of CPU time in every run before ``abc scorr`` was added
to it, and takes 8 s now. The whole ``make mutants``
with ``JOBS=2`` on the same loaded machine took 1,262 s and 2,010 s of CPU
time, and ended with 74 rows passed and rows 57, 65 and 68 failed.
That run came before the proof of row 57. With it,
``time python3 scripts/mutants.py run --jobs 2 batch_align`` took 4.2 minutes
and 388 s of CPU time, including the top-level copy and row 68 on a copy of
its own, and passed row 57 on its proof and failed row 68. With the proof of
row 68, ``time python3 scripts/mutants.py run --jobs 1 batch_align`` took
7.6 minutes and 381 s of CPU time on a loaded machine and passed both rows on
their proofs.

Continuous integration
----------------------

``.ci/run`` is the test command of the project. It installs NumPy, SciPy and
ccache when they are missing and then runs the six targets of CI.
``make lint``, ``make elab``, ``make test``, ``make mutants`` and
``make formal`` do not depend on each other, so they run at the same time,
which keeps both cores of a two-core machine busy while the longest proof or
build of one of them finishes alone. ``make coverage`` follows, because it
reads the data of ``make test``. Each target prints its wall-clock and CPU
time, and the run ends with one ``N passed, N failed`` line over the summary
lines of every target. A target that prints no summary line counts as
failed, and so does one that exits with an error that its summary does not
show. Lint and elaboration print no summary and count by their exit status.

The run must finish within 60 minutes on two cores, which leaves little
margin, so we looked for CPU time that no check needs. These changes were
measured and kept:

.. list-table::
   :header-rows: 1

   * - Change
     - Before
     - After
   * - ``make lint`` and ``make elab`` side by side, pinned to two cores
       that also ran other jobs
     - 580 s one after the other
     - 394 s
   * - the file of the initial coroutine that calls ``run_test`` built at
       -O0 with two jobs too, as ``dv/run_tests.sh`` intends (Verilator's
       output groups had put it into a group built at -O1)
     - more than 1315 s of CPU time for its group, stopped unfinished
     - 77 s of CPU time for the file
   * - line and branch counters in ``rtl/`` only, six top-level runs of the
       coverage table above built both ways with three jobs and run side by
       side on six loaded cores
     - 229.1 s of CPU time
     - 212.3 s (7 % less)
   * - the per-clock work of tb_qual in one process that ``step()`` hands
       its clocks to
     - 29.3 MB of C++, 290 s of CPU time for the qual check
     - 1.2 MB, 39 s
   * - the same for ``drive_clock()`` of tb_skew_est
     - 13.9 MB, 195 s
     - 1.3 MB, 47 s
   * - the same for ``dir_clock()`` of tb_coef, both builds
     - 2 x 11.5 MB, 232 s
     - 2 x 3.1 MB, 120 s
   * - the same for ``step()`` of tb_capture
     - 6.8 MB, 61 s
     - 0.8 MB, 42 s
   * - lanes 0 and 15 of ``coef_build`` in one model, 60 clocks, started
       on the same loaded machine
     - 652 s of CPU time for lane 0 in a task of its own, the same again
       for lane 15
     - 798 s for both
   * - ``abc scorr`` ahead of ``abc pdr`` in the miters of mutant rows 3, 26
       and 61
     - 345 s, 347 s and 46 s of CPU time
     - 2 s, 8 s and 2 s
   * - miters with ``abc scorr`` and ``abc pdr`` in place of the eqy
       partitions of rows 29 and 74
     - 228 s and 110 s
     - 60 s and 1 s
   * - each equivalence proof of ``make mutants`` started in the job pool as
       soon as its row survives
     - all proofs at once after the last run, with the miters of rows 3 and
       26 the last to finish
     - proofs among the runs

Verilator inlines a task at every call, so a testbench whose per-clock model
sits in a task called from many places compiles the model many times over.
In the four testbenches above the task now hands its clock to one process
and waits for it, with the same statements in the same order. Each prints
the same lines as before on its seed (925,519 checks of tb_qual), and
``scripts/mutants.py run --jobs 1 qual coef skew_est capture`` still
kills the same 19 rows and proves rows 29 and 35, in 548 s of CPU time. The
mutant copies of these units are built from the same testbenches, so
``make mutants`` saves about as much as ``make test``. The process costs a
little run time (7.9 s against 7.1 s of CPU time for tb_qual, both run side
by side). The unit figures are for one check built and run with ``JOBS=1``
and ccache off. Each of the four testbenches was also run once on a copy
with a fault planted in the model of its clock process, and each failed:

* tb_qual with the expected qualification taken one clock late (``qual``
  mismatches from clock 69),
* tb_skew_est with the last-beat and abort flags swapped in the call of its
  model (reference mismatches from cycle 4386),
* tb_coef with the bank select of its model left unflipped at a swap
  (``bank select`` and active bank errors at the first swap),
* tb_capture with the done pulse of its model held high (``done_o``
  mismatches from cycle 2).

``coef_build`` keeps its assertions, assumptions, cut points and depth, and
checks both lanes in every step of one unrolling instead of unrolling the
unit once per lane. Each lane keeps its own ``swap_lane_built`` and
``swap_lane_within_bounds``, and ``build_state_mirrored`` is asserted once
instead of once per task. On a copy of tic_coef_builder whose gain bypass
skips lane 0 the merged proof fails at step 47 in
``g_lane[0].swap_lane_built``, and with lane 15 skipped instead it fails at
step 47 in ``g_lane[1].swap_lane_built``. ``dv/formal/run.sh`` starts
``coef_build`` first, then ``builder_bounds`` (243 s) and the shorter
proofs. ``dv/run_units.sh`` and ``dv/run_tests.sh`` also start their
longest checks first, now with the coef builds, skewcorr and the float loop
model ahead among the units, and the interference tests and ``duty`` with
the convergence runs among the top-level tests.

The figures before for rows 3, 26 and 74 are the process times that sby and
eqy printed in the pinned run of 4643 s below, and those for rows 29 and 61
are runs alone on the loaded machine. ``abc scorr`` merges only registers that it
proves equal from the initial state, so a miter with it still fails on a copy
that differs. Each was run on such copies, and each failed: the miter of row
3 on row 47 and on reset values of 1 for ``est_en_q``, ``linger_q`` and
``beat_q``, that of row 26 on row 28, that of row 61 on row 62, that of row
29 on row 27 and that of row 74 on row 73. ``python3 scripts/mutants.py run
--jobs 2 framer ingest coef gocorr regs skew_est`` then passed all 53 rows of
those units in 280 s and 405 s of CPU time on the loaded machine, of which
the seven proofs took 114 s.

The following were measured and not taken:

* Other engines for lane 0 of ``coef_build`` at the same depth and with the
  same properties, all started on the same loaded machine (about 25 other
  jobs). ``smtbmc bitwuzla`` proved all 60 steps in 631 s of CPU time and
  spent 7 minutes of wall-clock time in step 46, where every engine slowed
  down. ``smtbmc yices`` reached step 46 sooner, but was still in it after
  11 minutes (197 s of CPU time in all) and was stopped.
  ``smtbmc boolector`` needed 187 s of CPU time to reach step 26, which
  bitwuzla reached in about a minute of wall-clock time. ``abc bmc3``
  reached step 45 in 35 s of CPU time after a two-minute conversion to an
  AIG, then spent 144 s of CPU time and 25 minutes in step 46 without
  finishing it.
* Splitting ``coef_build`` into more tasks saves no CPU time.
* ``smtbmc --stbv bitwuzla`` for lane 0 of ``coef_build`` took 74 s of CPU
  time to 35 clocks, against 62 s without it. ``abc pdr`` on lane 0 in prove
  mode, which would have been unbounded, was still in frame 46 after 360 s
  with obligations timing out and was stopped.
* Builds at -O0. The two coef builds took 28 s of CPU time each instead of
  50 s, but a run took 83 s instead of 9 s, and every mutant row of the unit
  runs it again. The fast files of the top-level copy of ``make mutants``
  compiled in 260 s instead of 322 s, which its slower test runs would take
  back.
* One eqy partition for all of tic_coef_builder (``merge *``) in place of
  the 2,400 of row 29 was still unfinished after 3.5 minutes and was stopped.
* ``smtbmc yices`` for ``builder_bounds`` was slower than bitwuzla in both
  its base case and its induction, and k-induction (smtbmc bitwuzla) for the
  miter of mutant 26 fails its induction step at 20 clocks, so that miter
  keeps abc pdr, now after ``abc scorr``.
* The transfer of tb_regs in one process shrinks its C++ only from 5.7 MB to
  4.2 MB, because its checks are inlined at every call as well.
* Verilator with four threads took no more CPU time than with one for the
  regs unit (18 s against 22 s to verilate), and one BLAS thread left the
  float loop model at 97 s of CPU time.

ccache already serves the Verilator run-time library to every unit and
mutant build of a run. The cache starts empty when the run gets a fresh
``HOME``, as in the pinned runs below.

``.ci/run`` on a clean clone, pinned to two cores with ``taskset`` and a
fresh ``HOME``, took the following (seconds of wall-clock time):

.. list-table::
   :header-rows: 1

   * - Run
     - lint
     - elab
     - test
     - mutants
     - formal
     - coverage
     - total
   * - before the first three changes above, cores 0 and 1, the other six
       running a layout and a test run
     - 27
     - 44
     - 1641
     - 908
     - 910
     - 1
     - 3534
   * - with those three, cores 6 and 7, which other jobs also used (load
       average 11 to 29 on the eight cores)
     - 71
     - 114
     - 2219
     - 968
     - 805
     - 3
     - 4119
   * - with every change above but the CPU-time limit of the proofs, lint and
       elab started with the other targets, cores 0 and 1, which other jobs
       also used (load average 14 to 36 on the eight cores)
     - 614
     - 941
     - 4616
     - 3898
     - 3817
     - 4
     - 4643
   * - commit 7c31ef0, with the scorr miters of the mutant proofs and the
       proofs started as rows survive, cores 0 and 1, which other jobs also
       used (load average 14 to 29 on the eight cores)
     - 358
     - 667
     - 3552
     - 1206
     - 3386
     - 3
     - 3560

The run with the changes passed all 166 checks and used 6012 s of CPU time
against 6667 s before, but it took 4119 s because the other jobs left it
about three quarters of its two cores (6012 s of CPU time in 4119 s). It
therefore does not show that the 60 minutes are met. Its proofs took 805 s,
of which ``coef_build`` took 714 s.

The last run got 5207 s of CPU time in 4643 s, a little more than one of
its two cores, and ended with 196 passed and 1 failed. The failure was
``coef_build``, which the wall-clock limit of 60 minutes stopped at step 50
of 60, so the proofs now have a limit on CPU time instead. The top-level
build finished only after 3190 s, because it shared the two cores with
about ten other jobs, and the top-level runs (1063 s of CPU time) came after
it. The 60 minutes are not met, and no run on two otherwise idle cores has
been made.

The run of 7c31ef0 passed all 209 checks in 3560 s, within the 60 minutes
by 40 s, and got 5137 s of CPU time in that time, about 1.4 of its two
cores. Its CPU time by target was 25 s for lint, 51 s for elab, 2435 s for
test, 1306 s for mutants, 1313 s for formal (811 s of them in
``coef_build``) and 3 s for coverage. Against the 8-core run of 2e31dc6
(24, 46, 2580, 2056, 1249 and 3 s, 5964 s in all) the mutants saved 750 s,
and against the pinned run before (2253 s) 947 s. The nine proofs of
``make mutants`` took 151 s of CPU time, against 1,154 s in the pinned run
before. ``make mutants`` finished after 1206 s instead of 3898 s, because
the miters of rows 3 and 26 no longer end it. ``make test`` finished last,
its top-level build done after 2048 s instead of 3190 s, and ``coef_build``
ended after 3386 s. ccache served 92 of 167 compilations, mostly the
Verilator run-time library of the builds after the first.

These were checked and left as they were:

* The top-level testbench built with coverage and two jobs took 530 s of
  CPU time, 477 s of it in gcc: 228 s for the two fast groups at -O1,
  93 s for the file of the initial coroutine at -O0, 84 s for the slow
  groups, 26 s for the two precompiled headers and 30 s for the run-time
  library. The switched copy of ``make mutants`` took 281 s in gcc, and
  ``make mutants`` on its three top-level rows took 348 s of CPU time in
  all. Its model cannot come from the cache (see below), and -O0 was
  measured before and not taken.
* The top-level mutant rows run ``reset_core``, ``abort_rollback_done`` and
  ``reset_in_apb_reset``, which take 1 to 8 s each, so stopping them at
  their first mismatch would save nothing. The unit runs of a mutant
  already stop at the first failing check.
* The line and branch counters are already limited to ``rtl/`` by
  ``dv/coverage.vlt``, and the cover points are needed in every file.
* The float loop model took 104 s of CPU time with the default BLAS
  threads and 106 s with one, so its threads waste nothing.
* ``JOBS`` is the number of cores for each of the five targets that run
  together, so two cores carry about ten jobs at the start. We left it,
  because enough jobs keep both cores busy while other jobs share the
  machine, and we have not measured what fewer jobs would change.

The CPU time of each target, before the changes above (the branch before
the merged ``coef_build``, the single-file skewcorr build and the new order
of CI) and after them, was as follows. The figures before are from
``/usr/bin/time -v make <target>`` with ``JOBS=2`` on a clean clone with a
fresh ``HOME``, with test, mutants and formal started together as in CI but
not pinned, at a load average of 20 to 35. The figures after are those
that the pinned run above printed.

.. list-table::
   :header-rows: 1

   * - Target
     - Before
     - After
   * - ``make lint``
     - 26 s
     - 27 s
   * - ``make elab``
     - 49 s
     - 51 s
   * - ``make test``
     - 2277 s
     - 2320 s
   * - ``make mutants``
     - 2973 s
     - 2253 s
   * - ``make formal``, without ``coef_build``
     - 478 s
     - 547 s
   * - ``coef_build`` alone
     - 652 s for each of two lanes, from the run noted above
     - 773 s for both lanes in one model, 60 clocks, passed in 834 s at a
       load average of about 14
   * - ``make coverage``
     - 3 s
     - 3 s

Both runs of ``make formal`` lost ``coef_build`` to the wall-clock limit,
and the CPU time of the stopped solvers is not in their figures. The
difference in ``make mutants`` comes mostly from the ``abc pdr`` miter of
row 3, whose run time varies from run to run. It had used 798 s of CPU time
and was still running after 98 minutes in the run before. The test figures
differ by 2 %, and the only change to them is the skewcorr build. So the
changes saved about
500 s of CPU time, almost all of it in ``coef_build``, and CI as a whole
uses about 6,000 s of CPU time. Two idle cores would need at least 50
minutes for that, which leaves little margin.

The largest consumers in the run after were the top-level runs (1063 s),
the ``coef_build`` proof, the two ``abc pdr`` miters of rows 3 and 26 in
``make mutants`` (each several hundred seconds then, 3 s and 11 s now),
the top-level build of ``make test`` and its switched copy in
``make mutants``, and the skewcorr
builds (three per run, with the copy of row 78). Every top-level mutant
row changes the RTL of the top-level build, so that build cannot be shared
with ``make test``. ccache served 70 of 155 compilations in the run
before, the Verilator run-time library of each build. The model of a mutant
copy differs from that of ``make test`` at least in its symbol table
header, which every model file includes, so no model file comes from the
cache.
