Calibration loop
================

The calibration loop estimates gain, offset and skew in the background and
writes its results into the coefficient store through the clamp and slew path
of tic_coef. Its estimators run on common batches framed by tic_ingest (see
"Batches" in ``doc/interface.rst``). The correction path, the store, the
banks, the commit path, the batch framer, the estimators, the divider and the
update engine are built and connected, and the loop is closed. tic_qual
holds the framer off while the input is unfit, aborts the batch in progress
and rejects parts of finished batches, and core control turns aborts and
rejects into the hold state and, when enabled, into rollbacks.

Flow
----

* skew_est takes each active channel's phase difference from its predecessor
  modulo 2^16, skips differences that span an invalid clock, a reset or a mode
  change, counts a difference outside the window around the reference interval
  as a slip, and accumulates per channel in 48 bits. After the batch it forms
  each channel's position error, removes the mean and issues the divisions.
* div is one pipelined normalizing divider with one issue per clock. It
  returns 18-bit signed fractions, saturating with an overflow flag.
* gain_est accumulates the squared ``(1 - z^-1) / 2`` highpass of each
  channel's own sequence, which qual forms, in 49-bit unsigned sums. off_est
  sums each channel's samples.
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
* An abort, or an update with a rejected part, moves acquire or track to hold
  and clears the run. An abort takes effect in the clock after ``abort_o``.
* Hold returns to the state it came from with the next update without a
  rejected part whose batch reached its last beat after hold was entered,
  never further. An update that was still running at an abort measured the
  input before the disturbance, so it leaves the state in hold and the run
  at 0 even when it is accepted. The update that ends a hold counts in the
  new run like any other, so a return to acquire needs one more converged
  update to reach track.
* Track stays in track on an update that is not converged.
* Only updates move the state and the run. The idle periods of a duty cycle
  give no update, so they neither extend nor end the run (see "Duty cycle"
  below).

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
* A part that tic_qual rejects at the batch end (see "Batch-end rejects"
  below) is rejected for that batch.

Qualification and rejection
---------------------------

tic_qual watches the gocorr output, the skew estimator's slips and the
statistics of each finished batch. It has three jobs: it marks every sample as
qualified or not, it stops the framer while the input is unfit for estimation,
and it rejects parts of a finished batch whose statistics disagree too much
across channels. Every threshold is a ``QUAL_*`` field (see "Registers" in
``doc/interface.rst``), and a field of 0 turns its check off. With the reset
values only interference, invalid input and slips abort a batch, and nothing
is rejected. A batch uses the ``QUAL_*`` values taken with its other settings
at the first beat of its guard. While calibration is off or the framer is
held, the tests follow the registers, so the test that ends a hold uses the
values written during it. The clock in which each test uses a written value is
given in "Qualification settings" of ``doc/interface.rst``.

We form the highpass ``h = (x - x_prev) / 2`` of each channel's own sequence
and its square inside tic_qual, and tic_gain_est takes the squares from there.
The highpass, the impulse detector and the sub-block tests are never clock
gated. The estimator duty cycle (see "Duty cycle" below) gates only the
estimators and the update logic, so the qualified bit and the abort causes
stay valid for every sample in every batch period. The predecessor of a
sample in lane j is lane j of the previous valid beat in 16-way mode. In
8-way mode it is lane j + 8 of the previous beat for lane j and lane j of the
same beat for lane j + 8. A sample whose predecessor is unknown, after a
bubble or a mode change, gets a difference of 0.

Sample flags
~~~~~~~~~~~~

A sample is an impulse when ``|h| > QUAL_IMPULSE.THRESH``, which is tested
exactly as ``|x - x_prev| > 2 THRESH``. A beat is flagged when it is a
bubble or any of its samples is clipped, invalid, interfered or an impulse.
Its qualified bit is set only when no flagged beat lies within six beat slots
before or after it and its coefficients are fit (track, or the host-owned case
of "Qualification flag" in ``doc/interface.rst``). A core reset and a mode
change always pass bubbles through the stream, so the window of a qualified
beat never holds a beat from before such a restart. With ``THRESH = 0`` the
qualified bit is exactly that of the interface specification.

Abort causes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
     - Threshold
   * - clip
     - the clipped samples in the accumulated beats of the batch reach the limit
     - ``QUAL_CLIP.LIMIT``
   * - impulse
     - the impulses in the accumulated beats of the batch reach the limit
     - ``QUAL_IMPULSE.LIMIT``
   * - interference
     - a valid beat has an interference flag
     - none
   * - invalid input
     - a valid beat has an invalid flag
     - none
   * - slip
     - tic_skew_est marks an accumulation clock of the batch as a slip
     - none
   * - tone
     - in a sub-block, an active channel has ``P_hp < F 2^-S P_bb``
     - ``QUAL_TONE.FRACTION`` (F), ``QUAL_TONE.SHIFT`` (S)
   * - power
     - in a sub-block, the mean of ``x^2`` over the samples of all active
       channels is below the floor
     - ``QUAL_FLOOR.FLOOR``

The batch and sub-block counts are 16 bits wide and saturate. Clip,
impulse, interference, invalid input and slip are the sample causes, and
tone and power are the sub-block causes.

A slip is taken on the beat of its accumulation clock, in the same clock as
the flags of that beat, so it aborts and holds exactly like interference on
that beat. Only accumulation clocks can slip, so no slip arrives while the
framer is held. A slipped batch has no skew result, and letting it run to
its end would delay the next accepted update by up to two batch periods, so
we abort it at once although its gain and offset statistics are still good.

A sub-block is 256 samples of each channel (256 beats in 16-way mode, 128 in
8-way mode). Sub-blocks restart at the first beat of every guard and of every
accumulation, so a guard is one sub-block and a batch is ``N / 256`` of them,
and a bubble drops the partial sub-block. With ``P_hp`` the sum of ``h^2`` and
``P_bb`` the sum of ``x^2`` of a channel over the sub-block, the tone test is
computed without rounding as ``sum (x - x_prev)^2 2^S < 4 F sum x^2``, and the
power test as ``sum x^2 < FLOOR 256 C`` summed over the C active channels. A
tone at exactly ``k fs/16`` is constant on every channel, so its highpass
power is the noise alone and it fails the tone test.

Aborts and holds
~~~~~~~~~~~~~~~~

While the calibration state is not off, the first abort cause raises
``abort_o`` for one clock together with ``hold_o``. The framer abandons the
batch in progress on the abort and starts no batch while the hold is high.
Further causes keep the hold high without new aborts. A sub-block is dirty
when it holds a beat with a sample cause (a slipped beat included), when its
own clip or impulse count reaches the batch limit, or when it fails the tone
or power test. The hold ends with the test result of a clean sub-block,
provided the sub-block after it has had no event yet. With c the input clock
of the clean sub-block's last beat, ``hold_o`` falls in clock c + 19 unless a
beat of the next sub-block has made that sub-block dirty by then (a beat of
input clock c' does so in clock c' + 13). The framer then starts the next
guard with the first beat that leaves it from clock c + 20 on (c + 21 in 8-way
mode). Calibration turned off ends the hold at once.

``hold_o`` therefore falls at most 522 clocks after the last disturbed beat
leaves gocorr, which is two sub-blocks of 256 clocks and the 11 clocks of the
sub-block test. The framer starts a guard on the next beat, so the first batch
after a disturbance has its last beat at most ``778 + N`` clocks after the
last disturbed beat (17,162 clocks at the default depth), one batch period
after the hold ends, and its update swaps at most 178 clocks later.

The recovery bound is therefore ``956 + N`` clocks (17,340 at the default
depth), from the clock in which the last disturbed beat leaves gocorr to the
swap of the first accepted update after it, with no new disturbance in
between. For a slip the last disturbed beat is the beat of the slipped
accumulation clock. In 8-way mode the first beat after the hold can come one
clock later, and the update path is shorter by more than that. While the hold is
high the framer is idle, so commits take their commit point at once (see
"Commits while held" below).

When the framer leaves a batch before its last beat (an abort, a hold, a
disable or a drain), it sets ``batch_stop`` on the beat of that clock.
tic_batch_window closes on that mark in tic_qual and in every estimator, so
neither that beat nor any later one is accumulated before the next
``batch_first``. The clip and impulse counts of the abandoned batch stop
there too.

A cause can reach tic_qual after the framer has already closed its batch,
because the abort takes about 11 clocks to come back to the framer. Such a
batch still reaches its last beat, and tic_qual rejects all three of its
parts, also when the cause is a slip. This includes an abort in the very clock
in which the batch's last beat leaves the framer, so that batch completes and
is rejected as a whole. The abort then restarts the next batch's guard, which
is harmless.

Batch-end rejects
~~~~~~~~~~~~~~~~~

At the end of every batch that reaches its last beat, tic_qual compares the
largest and smallest value of each statistic over the C active channels. No
mean is formed, so the limits are applied as below with k the batch depth.

.. list-table::
   :header-rows: 1

   * - Part
     - Statistic
     - Rejected when
   * - gain
     - highpass sums of tic_gain_est
     - ``(max - min) 256 C > GAIN sum``
   * - skew
     - interval sums of tic_skew_est
     - ``(max - min) 256 C > SKEW sum``
   * - offset
     - sample sums of tic_off_est
     - ``max - min > OFFSET 16 2^k``, or with the track limit
       ``(max - min) 16 > OFFSET_TRACK 2^k``

``GAIN`` and ``SKEW`` are limits on the spread relative to the mean in units
of 1/256. ``OFFSET`` limits the spread of the channel means in units of 16
output LSBs and ``OFFSET_TRACK`` in units of 1/16 LSB, all fields of
``QUAL_SPREAD``. Every part is rejected when an abort cause hit an
accumulated beat of the batch or a sub-block of the batch failed its tone or
power test.

The track limit applies while the state is track or a hold entered from
track, taking the state in force in clock c + 13, with c the input clock of
the batch's last beat (one clock after its ``QUAL_SPREAD`` value).
It stays in force through that hold because a batch that it rejects is what
moves the state to hold, and the batch after it would otherwise be judged
without the limit. A weak tone at a multiple of fs/16 that passes the tone
test in track shows as a spread of the channel means. Every batch with the
tone has its offset part rejected by ``OFFSET_TRACK``, so no offset is
learned from it and the state stays in hold, and the first batch after the
tone returns the state to track. A step in the converter's own offsets
beyond the track limit is held off in the same way, until the host raises or
clears ``OFFSET_TRACK`` or an enable, a core reset or a mode change returns
the state to acquire.

Commits and rollback
--------------------

Every batch that reaches its last accumulated beat while calibration stays
enabled and the mode unchanged gives exactly one update, unless a host
rollback drops it at the next commit point. After the batch's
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
  flight and follows the drain rule or the rule for a disabled loop. A host
  rollback drops it as well (see "Rollback" below).

A swap that carries only an update does not raise ``COMMIT_DONE``.

A dropped update still takes its statistics into tic_lms and issues its gain
divisions after the skew divisions, exactly as a used one, so ``DIV_OVF``
reports an overflow among them. tic_lms then ends it without a candidate
stream and without ``update_done_o``, so the store, last-good, the state and
``CNT_REJECT`` stay as they were. We keep the divisions because an overflow
marks a batch whose statistics were unfit (a zero reference power, for
example), which the host wants to see whether or not the update is used.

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
     - 85
     - divider latency of 28
   * - update done
     - 113
     - 28 clocks of candidate stream and store write in tic_lms
   * - build request
     - 114
     - one register in tic_core_ctrl
   * - swap
     - 178
     - a build takes at most 64 clocks

The swap therefore lands at least 79 clocks before the next batch's first
accumulated beat. The RTL asserts both the 178-clock bound and that no batch
starts to accumulate while the previous batch's update has not swapped.

Rollback
~~~~~~~~

tic_coef keeps two copies of the store next to the store itself.

* The batch copy is taken in the clock after the first accumulated beat of
  every batch leaves the framer. The store then equals the banks in use and
  does not change until the batch's last beat.
* When the update of that batch swaps without a rejected part, the batch copy
  becomes last-good in the clock after the swap. Last-good is therefore the
  store that corrected the latest accepted batch, not the store that its
  update produced.
* An update with a rejected part and a dropped update leave last-good as it
  was. A core reset sets both copies to neutral.

A rollback writes last-good into the store and then builds and swaps like a
commit.

* Only stages in automatic mode take their last-good values. Stages in freeze,
  override or bypass keep their present store values, so host values survive
  a rollback.
* Every store value passes the bound clamp with the bounds in force. The slew
  limit does not apply. A clamped value counts in ``CNT_CLAMP`` and raises
  ``CLAMP`` as on any other way into the store.
* The bank is built from the restored store for the mode in force, so a
  rollback after a mode change maps the lanes and halves the skew of the
  present mode.
* The rollback has one build and one swap, which steps the epoch once and
  counts once in ``CNT_SWAP``. That swap counts in ``CNT_ROLLBACK`` and raises
  ``ROLLBACK``.

A write of 1 to ``COMMIT.ROLLBACK`` requests a host rollback. It waits for
the same commit point as ``COMMIT.APPLY``.

* While calibrating, the commit point is the first beat of the next guard.
  The rollback drops the update of the batch that has just ended, and its
  build follows at once. We drop the update rather than apply it to the
  restored store because its gain and offset statistics were measured on
  samples corrected by the store that the rollback replaces, so its steps do
  not fit last-good. The dropped batch still counts in ``CNT_BATCH``, and the
  calibration state and the convergence run stay as they were.
* While calibration is off, the commit point and the bound on the swap are
  those of "Commits" in ``doc/interface.rst``.
* ``COMMIT.APPLY`` and ``COMMIT.ROLLBACK`` in one write act at one commit
  point, the rollback first and the load second, with one build and one swap.
  Both use the settings applied at that point, so a stage that the write puts
  in override takes its ``OVR_*`` values, a stage that it puts in automatic
  mode takes last-good, and every value is clamped to the new bounds. A write
  that also changes the mode drops the update, and the rollback waits with the
  load for the mode switch in the drain.
* A rollback alone neither sets ``STATUS.COMMIT_PENDING`` nor raises
  ``COMMIT_DONE``. A rollback written before the swap of the previous one gets
  a swap of its own.

When ``CTRL.ROLLBACK_AUTO`` is applied, the core rolls back automatically on
a rejected update and on an abort.

* A rollback replaces the update of a batch with a rejected part. It is
  issued in the clock after tic_lms reports the update done, together with
  the update's build, so it overwrites the candidates just written into the
  automatic stages and the batch still gives one swap. The update's outcome
  is taken as usual, so the state moves to hold and ``CNT_REJECT`` counts.
* An abort requests a rollback that waits for the next commit point like a
  host rollback, with a build and a swap of its own. Because the framer is
  held, that commit point comes as soon as no update is running (see
  "Commits while held" below). When the update that is running has a
  rejected part, its rollback serves the abort as well, so the two give one
  rollback and one swap.
* An automatic rollback does not raise ``COMMIT_DONE``. It counts in
  ``CNT_ROLLBACK`` and raises ``ROLLBACK`` like any other, and it restores
  only the stages in automatic mode, without the slew limit.

Without ``ROLLBACK_AUTO`` a rejected update keeps the candidates of its
accepted parameters, and an abort changes no coefficient.

Commits while held
~~~~~~~~~~~~~~~~~~

While qualification holds the framer off, no batch accumulates and no guard
starts, so a commit cannot wait for a guard. A pending commit, host rollback
or abort rollback then takes its commit point as soon as the hold is high and
no update is running or waiting for its swap, exactly as with calibration
disabled ("Commits" in ``doc/interface.rst`` gives the clock). No batch can
start before its swap, because a batch starts only after a guard of 256
clocks and a build takes at most 64.

* The swap keeps the bound of "Commits" in ``doc/interface.rst``.
* A commit point while held drops no update, because none is running. A
  commit that changes the mode drains as usual.
* Commits while held leave the calibration state as it is, apart from the
  changes of state that the commit itself makes (off on a disable, acquire on
  an enable or a mode change).

Duty cycle
----------

``BATCH.DUTY`` (D, 0 to 15) runs the estimators on one batch period in every
D + 1. The framer frames every period the same way, a guard followed by N
samples per channel, and marks each period active or idle. Only an active
period carries ``batch_first`` and ``batch_last``, so only an active batch
is accumulated, counts in ``CNT_BATCH`` and gives an update. An idle period
shows its guard beats and no other marker. tic_qual starts its sub-blocks at
every guard start and counts samples from there, so it checks every sample of
both kinds of period.

Which periods are active
~~~~~~~~~~~~~~~~~~~~~~~~

The framer counts the idle periods that reached their last sample since the
last active batch reached its last beat. The rules below decide at each guard
start, with the DUTY latched at that guard start.

* A period is active when the count is at least DUTY. With D = 0 every period
  is active, and a DUTY written during a run of idle periods applies from the
  next guard start.
* The first period after calibration is enabled, after a core reset and after
  a drain is active.
* An active period that ends before its last beat (by an abort, a hold or a
  stop) makes the next period active, however long the hold lasts.
* An update with a rejected part (``rejected_o`` of tic_lms not zero with
  ``update_done_o``) asks for a retry. The update ends in the guard of the
  next period, so a retry turns that period active when it is idle, before
  its first accumulated beat. A retry that arrives while the framer is
  stopped, or in the accumulation of an idle period, makes the next period
  active. A retry during an active period changes nothing.
* An idle period that ends early (abort, hold) is not counted, so the framer
  starts again with a guard and the count it had. This also means the first
  active batch after a disturbance that hit only idle periods can be up to D
  periods after the hold ends.

An active batch is therefore retried in the next batch period after an abort
or a rejection, and never D periods later. Qualification runs in idle periods
too, so interference, invalid input and the tone and power tests abort and
hold there and count in ``CNT_ABORT_*`` while no batch is accumulating. The
clip and impulse counts and slips run only over the accumulated beats of an
active batch, so clipping, impulses or a phase jump in an idle period abort
nothing. The sub-block counts still keep a hold from ending.

Settings, commits and states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every period latches the batch settings at its first guard beat, idle or
active. The depth sets the length of the period, so an idle period is
``256 + N`` clocks like an active one, and the ``QUAL_*`` thresholds serve
tic_qual in both. An active batch and its update use the settings latched at
its own guard start. A retry that turns an idle period active uses the
settings that period latched.

Every guard start is a commit point, idle or active. At the guard start after
an idle period no update is pending, so the build follows the load at once. A
host commit therefore waits at most one batch period whatever D is.

The state machine sees only updates. Two converged updates in a row reach
track even when they are D + 1 periods apart, and a hold ends with the update
of the retried batch in the next period. ``STATUS`` and the convergence run
keep their values through idle periods.

Clock gating
~~~~~~~~~~~~

tic_gain_est, tic_off_est, tic_skew_est, tic_div and tic_lms run on one
clock from a tic_clock_gate in tic_top. The framer's enable opens in the
clock in which the framer shows the first guard beat of an active period, or
in the clock after a retry turns an idle guard active. It stays open while
the period runs and for 255 clocks after it ends, whether by its last beat,
an abort or a stop. These start with the clock in which the framer shows the
period's last beat, or with the clock after the one in which an abort or a
stop abandons the period. That tail covers the update, which is done at most
113 clocks after the last beat, and lets every estimator see the
``batch_stop`` mark that closes the window of an abandoned batch, so no valid
pulse is left high while the clock stands. The divisions of a dropped update
end no later than those of a used one, so the tail covers them as well, also
after a disable or a mode change stops the framer. The gate also opens in any
clock with a reference clear from core control, and from one clock before a
core reset to its end.
``test_mode_i`` forces it open.

The gated units hold their state while the clock is stopped, and the gate
opens at least 140 clocks before the first accumulated beat of a batch, which
refills every pipeline and predecessor register from the guard. Gating
therefore changes no result, and the core behaves the same with
``test_mode_i`` high, low or changing in any clock while it runs. tic_qual,
tic_coef, core control, the framer and the correction path are never gated.
With D = 0 the gate stays open for as long as calibration runs.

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
(the rules of the differences and the reference are with tic_skew_est in
``doc/units.rst``).

Slip window
~~~~~~~~~~~

With a reference interval R held (per 16-way sample period, 16 bits), an
accumulation clock slips when any active channel's difference d (modulo
2^16, read as unsigned) lies outside ``R' - h <= d <= R' + h``, where R' is R
in 16-way mode and 2R in 8-way mode and ``h = floor(R' / 2)``, the unsigned
R' shifted right by one bit. Both edges pass. Without a reference the
``NOMINAL`` range applies instead, doubled in 8-way mode.

We chose a half width of half the interval rather than a quarter. A skew
difference of s Ts between neighbouring channels moves their difference by
s R, and the split pattern at +-0.15 Ts has s = 0.3, so a quarter interval
lets that corner slip, which rejects the skew part and holds the loop. The
wider window also takes more accumulated oscillator jitter without a slip.
A jump of the oscillator phase moves one difference by the size of the jump,
and a smaller jump that passes adds at most its own size to one interval
sum, which moves the estimate by less than 1/N of a sample period. The float
model's figures for both windows are in "Slip window" of
``doc/calibration_model.rst``.

The update path handles one channel and parameter per clock. After the
batch's last clock the skew estimator issues its C divisions first, then the
gain divisions follow on consecutive clocks, and the candidate set reaches
tic_coef in C clocks. The bound on the whole path is in "Worst-case update
time" above.
