Calibration loop
================

The calibration loop estimates gain, offset and skew in the background and
writes its results into the coefficient store through the clamp and slew path
of tic_coef. Its estimators run on common batches framed by tic_ingest (see
"Batches" in ``doc/interface.rst``). The correction path, the store, the
banks, the commit path and the batch framer are built. The estimators, the
divider, the update engine, batch qualification, rollback and the track and
hold states are not built yet. The rules below bind them when they are, and
the known-issues list in the README names what is missing.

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

The calibration state is off, acquire, track or hold.

* Calibration disabled gives off. Enabling it, a core reset and a mode change
  give acquire.
* Acquire and track move to hold on an aborted or rejected batch. Hold
  returns to the state it came from on the next accepted batch, never further.
* Acquire moves to track only when every enabled parameter's update stayed
  below the convergence threshold for two accepted batches in a row, counted
  from the reset or mode change. A mode change or reset clears that count, so
  channels that were never calibrated in the new mode cannot be marked
  qualified by a short cut through hold.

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

Every accepted batch gives one update of each enabled parameter of each
active channel. The statistics come from the gocorr output, so they measure
the corrected signal, and the update adds a correction to the stored value.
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
* Skew. The target ``T_m`` is the divider's measurement of channel m. In
  8-way mode the floor of the mean of the stored skews of the even channels is
  added to it, so the odd channels keep their values and stay consistent. The
  step is ``dr = rnd(T_m - r_m, MU.skew)``.
* Leakage. With a leakage shift n above 0 the value after the step moves
  toward its neutral value by ``rnd(v - neutral, n)``.
* The candidate ``v + d`` is saturated to its format and sent to tic_coef,
  which applies the slew limit and then the bound clamp. A parameter is sent
  only for a stage in automatic mode, not frozen and not rejected.

``div`` is the shared divider, ``round(num 2^17 / den)`` with ties away from
zero, saturated to 18 bits with an overflow flag. A divider overflow rejects
the parameter it belongs to for that batch.

The state moves from acquire to track when, in two accepted batches in a row,
every enabled step ``|d|`` stays at or below ``CONV`` in the parameter's own
LSB. The update path handles one channel and parameter per clock. After the
batch's last clock the skew estimator issues its C divisions first, then the
gain divisions follow on consecutive clocks, and the candidate set reaches
tic_coef in C clocks. The build and swap must land before the next batch's
first accumulated beat, 256 clocks after its guard starts.
