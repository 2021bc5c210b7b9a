Calibration loop
================

The calibration loop estimates gain, offset and skew in the background and
writes its results into the coefficient store through the clamp and slew path
of tic_coef. Its estimators run on common batches framed by tic_ingest (see
"Batches" in ``doc/interface.rst``). The correction path, the store, the
banks, the commit path, the batch framer, the estimators, the divider and the
update engine are built and connected, and the loop is closed. Batch
qualification, aborts and rollback are not built yet. The rules below bind
them when they are, and the known-issues list in the README names what is
missing.

Flow
----

* skew_est takes each active channel's phase difference from its predecessor
  modulo 2^16, skips differences that span an invalid clock, a reset or a mode
  change, counts a difference outside the window around the reference interval
  as a slip, and accumulates per channel in 48 bits. After the batch it forms
  each channel's position error, removes the mean and issues the divisions.
* div is one pipelined normalizing divider with one issue per clock. It
  returns 18-bit signed fractions, saturating with an overflow flag.
* gain_est squares the ``(1 - z^-1) / 2`` highpass of each channel's own
  sequence and accumulates it, together with the broadband power, in 49-bit
  unsigned sums. off_est sums each channel's samples.
* lms updates one channel and parameter per clock. The reference is the mean
  over the active channels, the gain error is normalized on the divider so the
  loop gain is exactly mu, and leakage pulls toward the neutral value. It
  writes a complete candidate set into tic_coef during the next batch's guard,
  merged with any host commit into one build and one swap.

States
------

The calibration state is off, acquire, track or hold, and it is read in
``STATUS[1:0]`` (0 off, 1 acquire, 2 track, 3 hold).

* Calibration disabled gives off. Enabling it, a core reset and a mode change
  give acquire, and each clears the convergence run.
* An update is converged when every parameter it updates (one that gets
  candidates) has every step ``|d|`` at or below ``CONV`` in its own LSB. An
  update that updates no parameter is converged.
* A batch has a rejected part when a stage in automatic mode has its
  parameter rejected (see "Who is updated" below). Stages in freeze, override
  or bypass never make a batch rejected.
* In acquire, a converged update without a rejected part extends the run and
  any other update ends it. The second converged update in a row moves
  acquire to track.
* A batch with a rejected part (or, once aborts are built, an aborted batch)
  moves acquire or track to hold and clears the run. Hold returns to the state
  it came from with the next update that has no rejected part, never further.
  That update counts in the new run like any other, so a return to acquire
  needs one more converged update to reach track.
* Track stays in track on an update that is not converged.

An update's outcome takes effect in the clock after the swap that carries it,
so the state, the convergence run and the ``CONVERGED``, ``HOLD`` and
``CNT_REJECT`` events all change together. A commit acts earlier: the state
moves to off in the clock after the commit point that disables calibration,
and to acquire in the clock after the commit point that enables it or
changes the mode, before that commit's swap. The coefficient fitness follows
the state in the same clock, so beats between such a commit point and its
swap are not fit even though they still use the old bank.

A mode change or a core reset clears the run, so channels that were never
calibrated in the new mode cannot be marked qualified by a short cut through
hold.

Who is updated
~~~~~~~~~~~~~~

Only parameters of stages in automatic mode (not frozen, not in override,
not bypassed) and not rejected get candidates.

* The skew part of a batch is rejected when tic_skew_est reports its result
  not ok, which happens when any accumulation clock of the batch slipped or
  no difference was accepted.
* A parameter with a divider overflow on any channel is rejected for that
  batch (gain on a gain division, skew on a skew division).
* Qualification rejects are not built, so no other part is rejected yet.

Qualification and rejection
---------------------------

* qual aborts a batch as soon as a condition makes it useless: clip or impulse
  count over threshold, external interference, invalid input, a slip (skew
  part only), or, on sub-blocks of 256 samples per channel, a channel whose
  highpass power falls below a set fraction of its broadband power, or total
  power below a floor.
* At batch end qual rejects a parameter whose spread across channels exceeds
  its threshold. In track the offset update has a second, much tighter spread
  limit on the corrected channel means, set from the expected drift and the
  estimator noise. A weak tone at a multiple of fs/16, which passes the power
  tests, is then rejected instead of being learned as channel offsets.
* The highpass, the impulse detector and the sub-block power checks are never
  clock gated. The estimator duty cycle gates only the batch accumulators and
  the update logic, so the qualified flag stays valid for every sample in
  every batch period.

Commits and rollback
--------------------

Every batch that reaches its last accumulated beat while calibration stays
enabled and the mode unchanged gives exactly one update. After the batch's
last beat the skew estimator issues its divisions, the gain divisions of
tic_lms follow on the same divider, the candidates enter tic_coef through the
slew limit and the bound clamp, and one build and one swap follow, even when
no parameter changed.

The commit point while calibrating is the first beat of the guard, one beat
after the last beat of the batch whose update is still running. The commit
and that update are merged as follows.

* At the commit point the core applies the requested settings and loads the
  store (override stages from ``OVR_*``, every value re-clamped to the new
  bounds).
* The update of the batch that just ended arrives later in the same guard.
  tic_lms forms its candidates from the store as it is after the load and
  with the stage controls applied at the commit point, and tic_coef limits
  them with the applied slew and bounds.
* One build and one swap then serve both. The swap steps the epoch once,
  counts once in ``CNT_SWAP`` and raises ``COMMIT_DONE``.
* With no update pending (the first batch after an enable, a core reset or a
  mode change) the build follows the load at once.
* A commit that changes the mode or disables calibration drops the update in
  flight and follows the drain rule or the rule for a disabled loop.

A swap that carries only an update does not raise ``COMMIT_DONE``.

Worst-case update time
~~~~~~~~~~~~~~~~~~~~~~

Clocks are counted from the clock in which the batch's last beat leaves the
framer (the ingest output). The next batch's first accumulated beat leaves it
257 clocks later in 16-way mode and 258 clocks later in 8-way mode. The bounds
below are for 16-way mode, which is the slower one.

.. list-table::
   :header-rows: 1

   * - Step
     - At most
     - Reason
   * - last skew division request
     - 41
     - one clock of phase alignment, then the sequencer's 40
   * - last gain division request
     - 57
     - C = 16 requests that wait only for skew requests
   * - last division result
     - 84
     - divider latency of 27
   * - update done
     - 112
     - 28 clocks of candidate stream and store write in tic_lms
   * - build request
     - 113
     - one register in tic_core_ctrl
   * - swap
     - 177
     - a build takes at most 64 clocks

The swap therefore lands at least 80 clocks before the next batch's first
accumulated beat. The RTL asserts both the 177-clock bound and that no batch
starts to accumulate while the previous batch's update has not swapped.

Rollback
~~~~~~~~

* Rollback copies the last-good store back only for stages in automatic mode
  and not frozen. Stages in override, freeze or bypass keep their present store
  values, so host values survive an automatic rollback.
* Whenever no batch is accumulating, because calibration is off or the framer
  is held off by a disturbance, host commits and rollbacks take effect within
  the same 128 clocks as when calibration is disabled. An automatic rollback on
  an abort follows the same rule.

Resets
------

Each reset pin is synchronized on assertion as well as on release (see
"Resets" in ``doc/interface.rst``). The domain that keeps running ignores the
other one from one clock before that one's internal reset asserts, so no
flop of the running domain samples a signal while it is being cleared.

Update arithmetic
-----------------

Every completed batch gives one update, and each parameter that gets
candidates (see "Who is updated") is updated on every active channel. The
statistics come from the gocorr output, so they measure the corrected
signal, and the update adds a correction to the stored value.
``rnd(v, s)`` is ``(v + 2^(s-1)) >>> s`` for ``s > 0`` and ``v`` for ``s = 0``.
The batch settings are the ones latched with the batch. C is the number of
active channels (16, or 8 in 8-way mode, channels 0, 2, ..., 14) and k the
batch depth.

* Gain. With ``P_m`` the highpass sum of channel m and ``P_ref`` the floor of
  the mean of ``P_m`` over the active channels, the divider returns
  ``E_m = div(P_m - P_ref, P_ref)``, which is twice the relative gain error
  in 17 fraction bits. The step is ``dG = -rnd(E_m, 2 + MU.gain)`` in gain
  LSBs, so the loop gain is exactly ``2^-MU.gain``.
* Offset. With ``S_m`` the sample sum of channel m and ``S_ref`` the floor of
  their mean, the step is ``dO = -rnd(S_m - S_ref, k + MU.offset - 4)`` in
  offset LSBs.
* Skew. The target ``T_m = div(N_m, D)`` is the divider's measurement of
  channel m from tic_skew_est. With ``I_m`` the accepted interval sum of
  channel m, ``Q_j`` the sum of ``I_m`` over the active channels from
  channel 0 up to the j-th, S the sum of all ``I_m``, and
  ``A_j = 2 (C Q_j - j S)``, the request of the j-th active channel is
  ``N = A_j - floor(sum of A / C)`` over ``D = 2 S`` in 16-way mode or
  ``D = S`` in 8-way mode. The mean is exact, because the sum of ``A_j`` is
  a multiple of C. In 8-way mode the floor of the mean of the stored skews
  of the even channels is added to ``T_m``, so the odd channels keep their
  values and stay consistent. The step is ``dr = rnd(T_m - r_m, MU.skew)``.
* Leakage. With a leakage shift n above 0 the value after the step moves
  toward its neutral value by ``rnd(v - neutral, n)``.
* The candidate ``v + d`` is saturated to its format and sent to tic_coef,
  which applies the slew limit and then the bound clamp.

``div(num, den)`` is the shared divider, ``round(num 2^17 / den)`` with
ties away from zero. A result outside -2^17 to 2^17 - 1, or any zero
denominator, saturates to the limit on the numerator's side (2^17 - 1 for a
numerator of 0) with the overflow flag, and that overflow rejects the
parameter it belongs to for that batch. A zero ``P_ref`` or a zero S
therefore rejects the gain or the skew part.

The skew part exists only when tic_skew_est reports its result ok, that is
with no slipped accumulation clock and at least one accepted difference
(the rules of the differences, the window and the reference are with
tic_skew_est in ``doc/units.rst``).

The update path handles one channel and parameter per clock. After the
batch's last clock the skew estimator issues its C divisions first, then the
gain divisions follow on consecutive clocks, and the candidate set reaches
tic_coef in C clocks. The bound on the whole path is in "Worst-case update
time" above.
