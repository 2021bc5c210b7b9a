Verification plan
=================

The block is checked against one transaction-level reference model,
``dv/ref/tic_ref_pkg.sv`` with the calibration loop in
``dv/ref/tic_ref_cal_pkg.sv``, written from ``doc/interface.rst`` without
reading the RTL. The top-level testbench drives the converter model of
``dv/ref/tic_src_pkg.sv`` and checks every sample and TUSER bit of every
output beat against the model. The harder units have testbenches of their
own in ``dv/unit``, each with its own model of the specification. Expected
values never come from the design. Three invariants are also proved with
SymbiYosys, and deliberate faults (mutants) measure the tests.

Running
-------

``make test`` runs ``dv/run_units.sh`` beside ``dv/run_tests.sh`` and fails
when either has a failure:

- ``dv/run_units.sh`` runs the unit testbenches (capture, coef, div,
  gain_est, gocorr, ingest, lib, lms, off_est, qual, regs, skew_est,
  skewcorr), the self-tests of both reference models, the checks of the two
  generated filter packages and the register header, the spur sweep, the
  float loop model and the short form of the bandwidth loop model.
- ``dv/run_tests.sh`` builds the top-level testbench once and runs every
  test of its list on a fixed seed, each run within 600 s of CPU time.
  ``ONLY`` picks tests, ``LIST`` names a file of ``name seed`` lines, and
  ``TEST_STEPS=run`` runs again without a build.

A test listed in ``dv/tests/known_issues.txt`` (by name, or as ``name:seed``)
runs and is reported, but does not fail the run. Every testbench is built
with Verilator's ``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` on its seed, so flops without a reset and
uninitialized variables start from random values.

Testbench
---------

``dv/tb/tic_tb.sv`` holds tic_top and one environment (``tic_env``) and runs
the test named by ``+TEST`` on ``+SEED``. ``dv/tests/tic_tests_pkg.sv`` maps
each name to a task, most often ``test_<name>`` in
``dv/tests/test_<name>.svh``, and the variants of a test (its 8-way form,
for example) call a shared task with other arguments. The environment holds
the ADC driver (the converter model, random, marker or mid-scale codes, and
per-clock invalid, clip, interference and phase events), the APB agent with
an image of the host registers, the stream monitor, which feeds the
scoreboard and samples the covergroups, and the scoreboard with the
reference and calibration models.

The scoreboard splits the stream into segments between gaps (a core reset
or a mode drain), each long enough to empty the cascade, so each segment
starts from a fresh model. It matches every output beat to its input clock
at a distance of exactly ``LATENCY`` and checks it bit-exact against the
model's bank of the epoch in its TUSER, so every test checks the single
bank and the latency of every beat. A segment runs in the mode of the last
mode change whose drain ended before its first input clock. A bank that
corrects no beat, as in a drain followed at once by a drain back, is taken
with the first beat after the gap, and a core reset that meets the last
beats of the old mode loses no beat after the drain's commit point. The
calibration loop is modelled on the same beats. In the RTL run the scoreboard
also reads the swap, bank select, epoch, store and banks of u_coef and the
guard, hold, abort and last-beat events of u_ingest by hierarchical name, and
compares every swap with u_coef. The design's assertions are armed once both
reset pins have been low for four clocks, because flops start random. A run
fails on any scoreboard error, any design assertion and the cycle watchdog
(100,000 clocks, 300,000 for the convergence tests).

Counter and interrupt events are logged with the access clock of the first
read that shows them, two clocks after their event clock ("Event clocks" in
``doc/interface.rst``). ``CNT_IMPULSE``, ``CNT_BATCH``, ``CNT_SLIP`` and
the clamps of a commit point are exact. ``CNT_SWAP`` is placed in the swap clock t and the
other counts and bits of a swap in t + 1, with t taken from the output beat
of the new epoch, which leaves in t + 50. ``CNT_CLIP`` and ``CNT_SAT`` are
logged per output beat, in c + 3 and c + 53, only in the tests that set
``log_sample_counts``, to keep the event lists of long runs short.

tb_qual, tb_skew_est, tb_coef and tb_capture hand each clock to one process
that runs their model, because Verilator inlines a task at every call.

Qualification and rollback in the scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard's model forms the impulse flags, abort causes, clip and
impulse counts and tone and power tests from the gocorr output that it
predicts, and the batch-end rejects from its own statistics, with the offset
track limit in track and in a hold entered from track. The first slip
of an accumulated batch is a sample cause of the beat of that clock. It
predicts ``abort_i`` and ``hold_i`` of the framer in every clock, compares
them with the design, and frames the batches from its own prediction. The
timing follows "Aborts and holds" in ``doc/calibration.rst`` and the
latencies of tic_qual in ``doc/units.rst``, read as follows where the
specification leaves a clock open:

* A beat reaches tic_qual in the clock in which it leaves gocorr. Its sample
  causes act 5 clocks later, and a sub-block's tone and power result 11
  clocks after the sub-block's last beat.
* The abort comes in the clock of the first cause while the state is not off
  and no hold is in force, and it carries every cause of that clock.
* The hold falls in the clock of the result of a clean sub-block, unless a
  beat of the next sub-block has acted by then. A beat acts 5 clocks after
  it arrives, whether it carries a sample cause or brings a count of the
  sub-block to its limit.
* The framer abandons the period in progress from the first beat it shows
  after the abort, and starts a guard with the first beat it shows after
  the hold has fallen.
* A commit's change of the state to or from off acts on qualification from
  the clock after its commit point.

The first guard after a hold is checked against the bound of the
specification, at least one sub-block and at most ``GOCORR_LATENCY + 523``
clocks after the last disturbed beat.

Last-good, the batch copy, host and automatic rollbacks, commits while held
and the abort rule of the state machine are modelled exactly. Host requests
are modelled to the clock:

* The commit point of a guard is the clock in which its first beat leaves
  the framer (``INGEST_LATENCY`` after the beat's input clock, one more in
  8-way mode). It takes every ``APPLY`` and ``ROLLBACK`` written before it
  as one rollback and one load, with the register image of that clock. A
  mode change loads the store ``LATENCY`` clocks later, with the ``OVR_*``
  values of that clock. A commit point or load in a register file reset,
  from two clocks after ``presetn_i`` falls to two clocks after it rises,
  takes the image of the clock before that span, and the reset values count
  as written in r + 2.
* Without a guard, the commit point is the first clock after the write in
  which calibration is off or the hold is high, no swap is in flight and no
  drain runs ("Commits" in ``doc/interface.rst``), and every request written
  before it merges into it. The model takes the swap clocks from u_coef,
  because the specification bounds a build but does not fix it, and takes
  the request two clocks after its commit point, once every register write
  up to it has been logged.
* The clamps of a commit point P count in ``CNT_CLAMP`` in clock P + 3, and
  those of a mode change's load in C + 56. A core reset whose first clock
  is P + 4 or earlier drops them all, and a later one keeps them all. A
  request whose P comes before that cut but which the model has not yet
  taken is taken when the reset is modelled, and a guard commit that the
  reset hides from the output counts when the framer probe shows its guard
  start. The commit of a core release with calibration off, whose clock the
  specification does not give, and the rollbacks of rejected updates and of
  aborts outside a drain keep a window.
* A request that meets a guard start while a commit taken with calibration
  off or while held is in flight has its commit point in the clock after
  that swap. The model, ``LATENCY`` clocks behind the input, fails when it
  has not yet seen that swap at the guard start.
* In a gate-level run, which has no swap probe, a request behind a swap
  takes the clock after its write once the output has shown that swap.

An update's outcome is placed in the clock after the swap that u_coef shows.
An abort whose clock is not later than that swap comes first, so the hold
returns to the state before the update. An abort in the clock of a commit
point that disables calibration or changes the mode leaves the state to the
commit, and no abort may follow a disabling commit point. The rollback of an
abort under ``ROLLBACK_AUTO`` merges with a pending host rollback, while a
pending commit without one swaps first. An ``APPLY`` with ``ROLLBACK``
written up to the swap of the update that such a rollback waits for takes
that rollback into its own build and swap in the clock after the update's
swap, so the model withdraws the rollback's swap that it set up at the
abort.

The duty cycle follows "Duty cycle" in ``doc/calibration.rst``. The model
decides at every guard start whether the period is active and runs
qualification in both kinds. An abandoned active period and a rejected
update make the next period active, and a rejected update in the guard of
an idle period turns that period active at once.

Top-level tests
---------------

Every test below runs in ``make test`` on the seeds given, those of its
entries in ``dv/run_tests.sh``. A new test gets a row in the table of its
area. In the descriptions, P is a commit point, C the first clock of a mode
drain, t a swap clock and r the clock in which a reset pin rises.

Registers, host control and stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================  ==========  ===================================================================
Test                           Seed        What it checks
=============================  ==========  ===================================================================
``reg_map``                    11          reset values, RW fields, PSTRB merges, PSLVERR for unmapped, read-only,
                                           out-of-range and neutral-excluding bound writes, W1C, enables, counter clear
``host_banks``                 23          random overrides committed mid-traffic with calibration off: bit-exact
                                           output, one epoch step per commit, ``CNT_SWAP``, ``LIVE_*``
``test_mode``                  29          ``host_banks`` with ``test_mode_i`` high
``bounds``                     37          overrides beyond the bounds clamped, narrowed bounds re-clamp the store,
                                           ``CNT_CLAMP`` and ``IRQ_STATUS.CLAMP``
``bypass``                     41          each stage bypassed in turn is a bit-exact pass-through
``counter_strobe``             991         counters cleared by a write with one or two PSTRB bits, kept without strobes
``clamp_count``                997         slew limit and bound acting together, and overrides above ``GAIN_MAX``,
                                           each value counted once in ``CNT_CLAMP``
``clamp_clock``                1163        calibration off, an ``APPLY`` whose ``OVR_GAIN`` values clamp: a
                                           ``CNT_CLAMP`` or ``IRQ_STATUS`` read set up in P + 2 or P + 3 shows none
                                           of its clamps, one set up in P + 4 or P + 5 all of them
``irq``                        421         every interrupt source with its enable and ``irq_o``, W1C and counter writes
                                           in and after a slip, the interrupt state over both resets
``status_swap_read``           1117        ``STATUS`` reads set up in every clock around automatic swaps, merged host
                                           commits and commits with calibration off: epoch and ``COMMIT_PENDING``
                                           as in "Commits", with the swap clock t found from the first output beat
                                           of the new epoch in t + 50
``latency``                    61          53 clocks on marker beats in both modes and after a core and a register
                                           file reset
``valid_drop``                 97          invalid input and its qualified window of six beats
``flags``                      101         clip and interference flags and their qualified windows
``mode_8way``                  113         a commit to 8-way mode and back, the drain, bit-exact 8-way output
``mode_switch``                401         switches both ways while tracking: a gap of exactly 129 clocks ("Mode
                                           drain" in ``doc/interface.rst``), ``MODE_DONE``, no qualified beat before
                                           the bank that enters track, spurs below -60 dBc, latency on both sides
``mode_drain``                 971         ``m_axis_tvalid_o`` from 20 clocks before to 20 after each switch against
                                           the table of "Mode drain", ``irq_o`` rising in C + 131, ``MODE_DONE``
                                           reading 0 up to C + 129 and 1 from C + 130, all three rows hit
``drain_clip_8way``            983         clips from C - 4 to C + 140 around a switch to 16-way mode: ``CNT_CLIP``
                                           counts 6, nothing of the pair that the drain turns into a bubble
``reg_strobe``                 1171        ``COMMIT`` writes without byte 0 strobed request nothing, ``APPLY``,
                                           ``ROLLBACK`` and ``CAPTURE`` with byte 0 alone act, W1C by byte, PSTRB
                                           merges of ``IRQ_ENABLE``, ``CAP_CTRL`` and ``CAP_ADDR``, PSLVERR without
                                           wait states in every gap of the map and for read-only writes with and
                                           without strobes, ``CAP_DATA`` reads back to back with zero-wait ones,
                                           and ``STATUS``, ``LIVE_GAIN`` and ``CAP_STATUS`` set up from f + 1 to
                                           f + 6 of a core reset whose pin falls in f: served in f + 1, PSLVERR
                                           and ``STATUS`` reading ``CORE_RESET`` alone from f + 2, ``CNT_CLIP``
                                           and ``CNT_SAT`` counting events of f + 1 and not of f + 2, ones
                                           written to every bit without a field (read as 0 without PSLVERR, kept
                                           by ``QUAL_*``)
``irq_w1c_edge``               1187        W1C of every bit in e, e + 1 and e + 2 of a capture that ends in e, and
                                           of ``MODE_DONE`` in C + 129 and C + 130, ``IRQ_ENABLE`` set and cleared
                                           in e + 1 and e + 2, ``irq_o`` in every clock, C = W + 1 checked from the
                                           first beat of the new mode, and ``COMMIT_DONE`` read set up and W1C in
                                           x - 1, x and x + 1 of its event x = t + 1, with t from the output
``counter_read_edge``          1193        ``CNT_IMPULSE`` reads set up and clears written from c + 10 to c + 15 of
                                           an impulse in beats c and c + 1, 300 reads and clears back to back on a
                                           tone, and in 8-way mode reads set up from c + 10 to c + 17 of a code
                                           forced on either clock of a pair or on an odd channel, each read
                                           against the model's impulse events, and one read set up or clear in
                                           x - 1, x and x + 1 of ``CNT_CLIP``, ``CNT_SAT``, ``CNT_SWAP`` and
                                           ``CNT_BATCH`` events of clock x
``mode_batch_end``             1187        an 8-to-16 ``APPLY`` of an 8-way guard in P - 2, where the last accumulated
                                           beat leaves the framer, P - 1 and P: a drain from P that drops the update,
                                           or in P a commit left pending behind the update's own swap and a drain
                                           one period later, each against the table of "Mode drain" with ``MODE_DONE``.
                                           ``MU`` written in C + 60 of a drain acts in the first batch after it
``sb_selfcheck``               131         the scoreboard reports a deliberately wrong bank
=============================  ==========  ===================================================================

Calibration loop
~~~~~~~~~~~~~~~~

=============================  ==========  ===================================================================
Test                           Seed        What it checks
=============================  ==========  ===================================================================
``cal_commit``                 53          a commit swaps in the next guard, never in an accumulated beat, and
                                           merged commits give one swap
``cal_states``                 139         acquire, track, a slip abort, hold, a merged commit, a mode change and a
                                           disable, ``STATUS``, counters and interrupts after every batch
``cal_phase_wrap``             307         wraps between every pair of channels give no slip, four skew updates
``cal_phase_wrap_8way``        409         the same in 8-way mode, odd channels scrambled
``cal_valid_drop``             311         one invalid clock mid-batch, in the last guard clock and in the last
                                           accumulated clock aborts once, ``CNT_ABORT_INVALID`` and no slip
``cal_mu_midbatch``            313         ``MU`` written mid-batch acts from the next batch on
``cal_mu_midbatch_8way``       419         the same in 8-way mode
``cal_depth``                  317         full-scale square wave at 2^12 and 2^18, one channel stuck at 0, power
                                           sums past 2^48
``cal_depth_stuck``            941         a channel stuck at 0 in a 2^18 batch aborts in its first sub-block by the
                                           tone test (``FRACTION = 1``, ``SHIFT = 4``), store kept, hold ends on release
``cal_ref_power``              331         reference power just below and above 2^38, every gain step
                                           ``-rnd(E, 2 + MU.gain)`` of the quotient
``cal_ref_power_converge``     937         gain errors up to 3 % with the reference 5 % below and above 2^38: in six
                                           updates each residual shrinks by ``1 - 2^-MU.gain`` within 10 % and
                                           0.06 %, keeps its sign above 0.24 %, and ends below 0.2 %
``cal_slew``                   337         +3 % of gain with ``SLEW_GAIN = 300`` rises at the limit without overshoot
                                           and settles within 0.1 %
``cal_stage_ctrl``             347         bypass, override and freeze per stage while calibrating, no drift of a
                                           stage that is not automatic, ``COMMIT_DONE``
``cal_slip``                   349         a phase jump in track aborts and holds, store kept, one slip, no reject,
                                           ``SLIP``, ``HOLD``, ``ABORT``, back to track on the first clean batch
``cal_slip_run``               1163        batches aborted by a slip, by interference and by a slip keep the skew
                                           reference, so the next batch with glitches of 2000 LSB aborts at its first
                                           glitch and clears it: aborts, ``CNT_SLIP``, ``CNT_ABORT_*`` and the state
``cal_slip_run_clear``         1171        the same without the interference batch: the second slip clears the
                                           reference and the batch with glitches closes without a slip
``cal_slip_run_8way``          1181        ``cal_slip_run`` in 8-way mode, the glitches on channel 6
``nominal_edge``               901         no reference held, a glitch in clock a that one ``NOMINAL`` range passes
                                           and the other not, ``NOMINAL`` switched in a + 1 to a + 4, both ways
                                           and in both modes (either clock of an 8-way pair): a slips by the range
                                           written up to a + 2, ``CNT_SLIP`` and ``SLIP`` set up from x - 1 to
                                           x + 2 of x = a + 7
``cal_track_rule``             367         track only after two converged updates in a row, from reset, after a hold
                                           from acquire and after each mode switch
``cal_offset_track``           383         a tone at fs/16 of 0.5 % of full scale in track is rejected by
                                           ``QUAL_SPREAD.OFFSET_TRACK`` and the offsets kept
``cal_div_zero_interval``      953         a stopped oscillator with ``NOMINAL`` off: only the skew part rejected in
                                           both modes, ``DIV_OVF``, ``HOLD``, and track once the oscillator restarts
``cal_div_ovf_dropped``        967         overflowing gain divisions of an update dropped by a rollback, a mode
                                           commit and a disable: ``DIV_OVF`` without ``HOLD``, ``ABORT`` or reject
``duty``                       449         ``BATCH.DUTY = 3``: one batch in four periods, a clip in an idle period
                                           clearing exactly six beats either side, aborted and rejected batches
                                           retried in the next period, ``test_mode_i`` toggled every 2,900 to
                                           3,100 clocks, every output beat still bit-exact
``cal_host_writes``            1207        ``CAP_CTRL.SLIP`` set and cleared in t - 1 and t of a slip trigger, a
                                           capture exactly when ``SLIP`` is set in t, then ``BATCH.DUTY`` changed
                                           to 3, 1, 0, 2, 3 and 0 mid-period, also during runs of idle periods,
                                           and an enable and a switch to 8-way mode under ``DUTY = 3``, each with
                                           an active first period, all periods, markers, updates and counters
                                           against the model
=============================  ==========  ===================================================================

Qualification, aborts and holds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================  ==========  ===================================================================
Test                           Seed        What it checks
=============================  ==========  ===================================================================
``cal_hold``                   373         interference aborts in acquire, track and a guard, invalid input, one abort
                                           per pulse train, the restart within the hold bound, the state returned
``cal_hold_restart``           391         a second cause after a hold has fallen, ended by the guard's clean first
                                           sub-block in the clock computed by the test
``cal_hold_8way``              397         abort, hold end and next guard of an 8-way batch, computed by the test
``cal_qual_latch``             393         ``QUAL_FLOOR`` raised mid-batch acts from the next guard's first sub-block
``qual_write``                 1139        ``QUAL_IMPULSE`` threshold and limit written at random clocks while a tone
                                           gives impulses, with calibration off and in a hold: ``CNT_IMPULSE``
                                           exactly against the test's own count from the output (the value of
                                           clock c + 7, counted in c + 12), the qualified bit of every beat, the
                                           hold and the aborts per clock
``cal_clip``                   463         five clips in one beat with ``QUAL_CLIP.LIMIT = 4`` abort by clip alone and
                                           capture, then two slips in a row
``clip_count_in_hold``         913         no beat accumulated in a hold, so the hold falls within 522 clocks of the
                                           disturbed beat leaving gocorr
``clip_after_hold``            917         a clip between the fall of a hold and the next guard aborts nothing
``held_mode_change_gated``     919         no estimator accumulates a beat before the batch after a gated hold
``mode_first_abort``           1181        under ``ROLLBACK_AUTO``, an interference abort in the first guard after a
                                           switch to 8-way mode and a clip abort in the first batch after the switch
                                           back: one rollback to the last-good store of the old mode, hold, acquire
                                           and track again. Interference and invalid input on the clocks of a
                                           drain, the last in C + 128, abort nothing, and interference on C + 129
                                           aborts in both directions
``interf_duty``                829         impulses over ``BATCH.DUTY = 3`` with ``QUAL_IMPULSE.THRESH = 6000``: the
                                           13 beats around each and the beat after it unqualified, no abort, and
                                           the spurs after them (see "Interference scenarios")
=============================  ==========  ===================================================================

Commits, rollbacks and collisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each write is placed on its clock from the framer timing, and ``STATUS``,
``COMMIT_PENDING``, the store and bank of every swap, the counters and the
interrupt bits are checked against the scoreboard's model.

=============================  ==========  ===================================================================
Test                           Seed        What it checks
=============================  ==========  ===================================================================
``cal_rollback``               353         host rollbacks after accepted batches, after a bound change and after a
                                           switch to 8-way mode, and with ``APPLY`` in one write
``cal_rollback_auto``          359         a slip abort under ``ROLLBACK_AUTO`` rolls back only the automatic stage
``cal_rollback_abort``         379         an abort rollback within the idle commit bound, host offsets kept
``abort_rollback_done``        911         an abort in the clock in which a rejected update is done: one rollback and
                                           one swap
``cal_commit_held``            389         a commit and a rollback while held for three periods swap within 128 clocks
``cal_commit_held_guard``      977         two ``APPLY`` while held, the second taking the guard after the hold within
                                           128 clocks, the bound it took shown by the re-clamp of a ramp of offsets
``cal_commit_enable_guard``    983         an ``APPLY`` two clocks after an enabling commit swaps in the first guard
``cal_commit_guard_window``    991         override and bound writes around the enabling swap: before the clock after
                                           it they act in the second commit, later in a third
``cal_commit_guard_rollback``  1063        a rollback up to the enabling swap acts in the second commit, a later one
                                           drops the first batch's update
``cal_collide``                499         the collisions of "Where requests meet" in ``doc/interface.rst``:
                                           ``APPLY``, ``ROLLBACK``, ``OVR_GAIN`` and ``STAGE`` from P - 2 to P + 2
``cal_collide_abort``          487         aborts around P of a rejected update, around the swap that enters track,
                                           and at a P that disables or changes the mode
``cal_collide_off``            463         an abort one clock before a P that disables calibration
``cal_collide_mode``           467         an abort one clock before a P that changes the mode
``cal_collide_merge``          479         an abort rollback with a host rollback pending: one rollback, one swap
``cal_collide_merge_point``    1153        an abort in exactly the clock of a guard's commit point, predicted from
                                           the framer timing, that takes a pending host rollback: one rollback and
                                           one swap, ``CNT_ROLLBACK``, ``CNT_SWAP``, the epoch, the interrupt bits
                                           and the store
``commit_mode_ovr``            977         ``OVR_GAIN`` writes from C - 2 to C + 140 of a mode commit: taken up to
                                           C + 52, not from C + 53
``commit_off_ovr``             1051        calibration off: ``OVR_*`` writes from P - 3 to P + 3 of an ``APPLY`` with
                                           nothing in flight (P one clock after the write) and in a drain (P = C + 129)
``commit_behind_ovr``          1061        ``OVR_*`` writes in P - 1, P and P + 1 of an ``APPLY`` behind another swap
``commit_held_ovr``            1063        both cases while held. A write before P must be taken, a later one not
``commit_chain_apply``         1213        calibration off, in both modes: ``APPLY`` in W and W + 2 and a third 1 to
                                           4 clocks after the first swap, each swap within 128 clocks of its write
                                           or of the swap that it waits for, whichever is later. The swap clock comes
                                           from the epoch in ``TUSER``, in 8-way mode one of two clocks, and the
                                           ``STATUS`` reads between beats pick the clock. A bound that the clocks
                                           left open could meet or break fails as not shown
``commit_chain_rollback``      1217        the same with the second and third request a ``ROLLBACK``
``commit_chain_auto``          1223        under ``ROLLBACK_AUTO`` an abort gives a waiting ``APPLY`` its P, the
                                           abort's rollback follows that swap and a host ``APPLY`` 1 to 4 clocks
                                           after it takes the next P, each within 128 clocks of its own start
``commit_chain_auto_8way``     1229        the same in 8-way mode
``held_update_rollback``       1031        a host rollback 20 clocks after a P while the update runs, and an abort 80,
                                           95 or 110 clocks after P or around the update's swap: the update swaps on
                                           its own and the rollback within 128 clocks ("Commits while held" in
                                           ``doc/calibration.rst``). Also the contrast with the request 100 clocks
                                           before P, and a batch with overflowing gain divisions
``held_update_mode``           1033        the same with a commit to 8-way mode, 128 clocks plus the drain
``held_update_disable``        1039        the same with a disabling commit
``held_update_apply``          1049        the same with a plain ``APPLY``
``held_rollback_apply``        1051        an ``APPLY`` mid-batch under ``ROLLBACK_AUTO`` and an abort 300 clocks
                                           later: exactly two swaps, the second within 128 clocks of the first
``held_rollback_mode``         1053        the same with a commit to 8-way mode, 128 clocks after the drain
``held_rollback_disable``      1061        the same with a disabling commit
``held_last_beat_disable``     901         an abort at a batch's last beat with a disabling commit pending: the
                                           commit's swap is the last, state off
``held_last_beat_mode``        903         the same with a mode change, state acquire
``held_mode_write``            1093        mode commits while held with no update: commit point at once, drain,
                                           ``COMMIT_PENDING`` clear within the idle bound and the drain
``mode_enable_switch``         1249        an ``APPLY`` with calibration off that enables it and changes the mode,
                                           both ways, and the same commit of the reset values after a register file
                                           reset over C + 129: the first batch from the first beat after the drain,
                                           a second ``APPLY`` in C + 1 taken at its guard, and the output rows of both
                                           drains with three 8-way beats between them
``drain_rollback_apply``       1131        an abort under ``ROLLBACK_AUTO`` gives a pending commit to 8-way mode its
                                           P, which disables calibration, and an ``APPLY`` written in the drain
                                           changes stages, bounds and ``OVR_GAIN``: one swap after the drain, the
                                           store rule of "Commits" (clamped override, kept value, last-good),
                                           counters, interrupts and ``STATUS`` against the model
``drain_rollback_cal``         1133        the same collision with calibration on and the hold high
``abort_rollback_apply``       1181        under ``ROLLBACK_AUTO`` an abort 40 clocks after P, while the update
                                           runs, and ``APPLY`` with ``ROLLBACK`` 12 clocks later, which freezes gain
                                           and puts skew in override with one value above ``SKEW_MAX``: the
                                           update's swap t and the commit's t', ``COMMIT_PENDING`` through t, no
                                           ``COMMIT_DONE`` or ``ROLLBACK`` between them, ``CNT_SWAP`` + 2,
                                           ``CNT_ROLLBACK`` + 1, last-good the batch copy, the store rule of
                                           "Commits" (frozen gain after t, offset last-good, skew clamped) and the
                                           bank of t kept in the other bank
``abort_rollback_reject``      1187        the same behind an update whose gain divisions overflow: its rollback
                                           serves the abort, ``ROLLBACK`` set between the swaps, ``CNT_ROLLBACK``
                                           up by 2 and ``CNT_REJECT`` by 1, last-good unchanged
``commit_chain``               1259        calibration off, every stage in override: three ``APPLY`` and then three
                                           ``ROLLBACK``, the second two clocks after the first and the third three
                                           clocks after the first swap. Each swap comes within 128 clocks of its
                                           write or of the swap before it, and the chain lasts longer than 128
                                           clocks from its first commit point
``held_rollback_chain``        1277        under ``ROLLBACK_AUTO`` an ``APPLY`` waiting for its guard takes its
                                           commit point at an abort, the abort's rollback follows at its swap, and
                                           an ``APPLY`` three clocks after that swap waits for the rollback's: each
                                           swap within 128 clocks of the abort or of the swap before it
=============================  ==========  ===================================================================

Resets
~~~~~~

=============================  ==========  ===================================================================
Test                           Seed        What it checks
=============================  ==========  ===================================================================
``reset_core``                 71          a core reset mid-traffic with calibration off, a transfer right after it
``reset_apb``                  83          the same for a register file reset
``reset_track``                923         a core and then a register file reset while tracking at 2^12: acquire until
                                           two converged updates after the first, track kept over the second
``reset_track_8way``           929         the same in 8-way mode, where the register file reset drains to 16-way
                                           mode with ``MODE_DONE`` and restarts acquire
``reset_in_apb_reset``         943         a core released while ``presetn_i`` is low runs a batch on reset values
``reset_apb_commit``           947         a transfer that completes in the clock of the automatic commit is taken
                                           by that commit, one swap
``apb_reset_batch``            907         a register file reset across a guard start keeps the batch's depth
``drain_ovr_reset``            1187        register file resets around the load in C + 53 of a switch to 8-way mode
                                           with every stage in override, ``presetn_i`` falling in f: a load from
                                           f + 2 to r + 2 takes ``OVR_GAIN`` of clock f + 1, a later one the reset
                                           value, in ``LIVE_GAIN``, the store and the 8-way output, both edges of
                                           that span and an ``OVR_GAIN`` write in C + 2
``apb_reset_edge``             1069        reads set up in r + 1 to r + 6 of a register file reset: before r + 3
                                           complete in r + 4, later ones a clock after setup, a write in r + 3 taken
``core_release_clip``          1087        clips from r - 4 to r + 11 of a core release in both modes: counted and
                                           passed on exactly from r + 3
``reset_first_access``         1129        ``CAP_DATA`` set up in the last clock of a core reset gets PSLVERR without
                                           wait states and in the first clock after it five wait states, and
                                           ``LIVE_GAIN``, ``CAP_STATUS`` and ``CAP_DATA`` set up in the first clock
                                           after a register file reset read what the running core kept
``core_release_capture``       1151        a ``COMMIT.CAPTURE`` set up in the first clock after a core reset: raw
                                           word 0 is the beat of input clock r + 3, every word of both buffers and
                                           the end of ``BUSY`` to the clock
``clamp_reset``                1171        the commit of ``clamp_clock`` with a core reset whose first clock is
                                           P + 1 to P + 7 (``rst_ni`` falling in P - 2 to P + 4): ``CNT_CLAMP`` and
                                           ``IRQ_STATUS.CLAMP`` show none of its clamps up to P + 4 and all of them
                                           from P + 5, with a release commit that clamps nothing
``drain_core_reset``           1163        a core reset falling in C + 20, C + 90 and C + 126 of a drain while tracking,
                                           with the old mode written back in the reset, and four clocks low from
                                           C + 50 in both directions: ``STATUS`` set up in r + 3
                                           shows the requested mode, epoch 0 and ``COMMIT_PENDING``, the first beat
                                           is that of input clock r + 3, store, state and counters against the model,
                                           and track again. Then in 8-way mode with an ``APPLY`` of a gain override
                                           and narrower bounds pending, falling 300 clocks before its commit point P,
                                           in P - 1 and in P + 200: one release commit with the clamped
                                           ``OVR_GAIN`` and epoch 1
``drain_apb_reset``            1171        a register file reset in a 16-to-8 drain with calibration off: ``LIVE_GAIN``
                                           set up from r + 3 reads the store that the drain loaded, the commit
                                           of the reset values takes C + 129 and drains back with no 8-way beat,
                                           ``m_axis_tvalid_o`` low from C + 54 to C + 310, ``MODE_DONE`` of both
                                           drains, then calibration on the reset values. The same reset in a drain
                                           while tracking: the reset values take the first guard after the drain
                                           and drain back, the rows of both drains, track again
``drain_reset_mode_done``      1283        drains with calibration off in both directions and ``rst_ni``
                                           falling in C + 125 to C + 128: ``IRQ_STATUS.MODE_DONE``, read from
                                           r + 3, and ``irq_o``, from C to r + 40, show the event of C + 129
                                           only for the fall in C + 128, the old beats end on their row and the
                                           first beat is that of input clock r + 3. The first release from
                                           power-up leaves ``MODE_DONE`` clear
=============================  ==========  ===================================================================

Capture
~~~~~~~

=============================  ==========  ===================================================================
Test                           Seed        What it checks
=============================  ==========  ===================================================================
``capture``                    431         every word of both buffers against the input and output beats, ``BUSY``
                                           and ``DONE`` to the clock, ``SOURCE``, a missed trigger, reads in a fill
``capture_8way``               433         the same in 8-way mode, reads between 8-way words
``capture_history``            439         one record per swap over more than a lap of the ring, ``HIST_NEXT``,
                                           ``HIST_FULL``, reads near a swap waiting at most four clocks
``capture_reset``              443         a core reset under a waiting read, PSLVERR in reset, settings kept
``capture_slip``               457         a slip trigger whose word 0 is the fourth beat after the glitch
``capture_collide``            461         reads against history records clock by clock around t, completing in
                                           ``p + 6`` or ``t + 8``, ``HIST_*`` reads from t + 1 to t + 6
``capture_sources``            471         ``COMMIT.CAPTURE``, ``MISSED``, and host, abort and slip triggers in one
                                           clock and apart
``capture_reset_edge``         1097        a core reset just before a waiting raw read's data: PSLVERR in the next clock
``capture_apb_reset``          1091        a register file reset under a waiting read, the next read of its own slice
``capture_trigger_apb_reset``  1123        host, abort, slip and history triggers while the register file is in
                                           reset: no capture and no record, ``CAP_STATUS``, ``HIST_NEXT`` and both
                                           buffers unchanged, the waiting ``COMMIT.CAPTURE`` completing in r + 4
``capture_end_trigger``        1181        raw and corrected reads set up from four clocks before to one after
                                           the buffer's last word, completing in the fifth clock after it or in
                                           p + 6, ``CAP_STATUS`` and ``IRQ_STATUS`` set up in e to e + 2 of a
                                           capture that ends in e, a second host trigger in e - 1, e and e + 1:
                                           ``MISSED`` and the capture kept, or a new capture from e + 1 with
                                           ``DONE`` and ``MISSED`` clear and corrected word 255 still the output
                                           of clock e, a trigger in e with ``HOST`` cleared, which sets no
                                           ``MISSED``, triggers in e and e + 1 in 8-way mode, and reads set up in
                                           every clock of an 8-way fill, each completing four clocks after the
                                           first clock from p + 2 without a word of its buffer with the word of
                                           the new or the previous capture
``history_enable_edge``        1201        ``CAP_CTRL.HISTORY`` set and cleared from t - 2 to t + 1 of a commit's
                                           swap, with t found from the output: a record exactly when ``HISTORY``
                                           is set in t, ``HIST_NEXT`` and the record against the model
``capture_mode_switch``        1193        host captures from 100 clocks before a mode commit with calibration off,
                                           both ways and on both clocks of a pair: old words on the rule of their
                                           mode, bubbles zero, then the beats of the new mode in order from the
                                           first after the drain, the corrected word of every beat, and the history
                                           record of each mode commit
=============================  ==========  ===================================================================

Convergence and interference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================  ==========  ===================================================================
Test                           Seed        What it checks
=============================  ==========  ===================================================================
``converge``                   706, 707,   from reset with default registers, the float loop model's converter and
                               711, 719,   one coherent tone: the 16,384 samples ending at input clock 131,072 carry
                               724, 729    epoch 8, every interleaving spur is below -60 dBc (``scripts/spur_fft.py``,
                                           four-term Blackman-Harris, seven bins per tone), and the SNDR is within
                                           1.0 dB of the float loop model on the same converter
``converge_8way``              776, 783    the same in 8-way mode, committed right after reset, even channels at
                                           +-0.1 Ts, odd ones scrambled at +-0.4 Ts, the window at epoch 9
``converge_8way_reset``        972         the same with the mode written in reset, the window at epoch 8
``skew_error``                 747         ``LIVE_SKEW`` after each of seven updates within 5e-4 Ts rms per channel
``skew_limit``                 751         +-0.15 Ts at 0.9 of Nyquist: worst spur at most 1.5 dB above the float
                                           loop model's, SNDR within 1.0 dB
``skew_limit_8way``            757         the same over the even channels: spurs below -60 dBc, SNDR within 1.0 dB
``interf_tone1``               801         a tone at fs/16 in track, see "Interference scenarios"
``interf_tone3``               803         a tone at 3 fs/16 in track
``interf_clip``                809         clip bursts in track
``interf_impulse``             811         an impulse train in track
``interf_off``                 821         the input switched off in track
``interf_slip``                823         an oscillator phase slip in track
``interf_tone1_8way``          841         a tone at fs/8 in track in 8-way mode
``interf_tone3_8way``          845         a tone at 3 fs/8 in track in 8-way mode
``interf_clip_8way``           847         clip bursts in track in 8-way mode
``interf_impulse_8way``        853         an impulse train in track in 8-way mode
``interf_off_8way``            859         the input switched off in track in 8-way mode
``interf_slip_8way``           855         an oscillator phase slip in track in 8-way mode
``interf_fs16_reset``          827         a tone at exactly fs/16 from reset learns nothing and never tracks, then
                                           with a sky tone the first update's bank starts within the recovery
                                           bound, spurs are below -60 dBc after seven updates, and track follows
                                           within three
``interf_spread``              835         a tone of 1 to 2 % of full scale at k fs/16 after ``OFFSET_TRACK`` 48 is
                                           written in track, rejected in every batch, also in the hold that its
                                           first reject causes, see "Track limit written in track"
``interf_spread_auto``         831         the same with ``ROLLBACK_AUTO``
``interf_spread_8way``         857         the same in 8-way mode, k from 1 to 3
``interf_spread_8way_auto``    861         the same in 8-way mode with ``ROLLBACK_AUTO``
``soak``                       127, 227    a random mix of host commits, bounds, stage controls, mode switches,
                                           invalid, clip and interference events, core resets and input changes
``soak_cal``                   8, 53, 61,  the loop under a seeded random mix, see "Calibration soak"
                               84, 1101,
                               1109,
                               1130,
                               1138,
                               1203,
                               1213,
                               1222,
                               1228,
                               1233,
                               1312,
                               1319
=============================  ==========  ===================================================================

Corner cases and invariants
---------------------------

Each corner case, invariant and target has a top-level test. Where a point
is also proved or checked in a unit testbench, the last column names it.

.. csv-table::
   :header: "Case", "Top-level tests", "Elsewhere"
   :widths: 30 45 25

   "a tone at exactly fs/16 or a multiple of it", "``interf_fs16_reset``, ``interf_tone1``, ``interf_tone3``, ``interf_spread``, ``interf_spread_8way``, ``cal_offset_track``", ``dv/unit/qual``
   "a phase wrap between two channels in one clock", "``cal_phase_wrap``, ``cal_phase_wrap_8way``", ``dv/unit/skew_est``
   "a 16-to-8 mode switch while tracking", "``mode_switch``, ``cal_track_rule``, ``cal_rollback``, ``mode_first_abort``, ``drain_core_reset``",
   "skew at its limit near 0.9 of Nyquist", "``skew_limit`` (-60 dBc not met), ``skew_limit_8way``", ``make spur``
   "a change to ``MU`` in the middle of a batch", "``cal_mu_midbatch``, ``cal_mu_midbatch_8way``", ``dv/unit/ingest``
   "active coefficients always from one complete bank", "every test, through the scoreboard", "proofs ``coef_bank``, ``coef_whole``, ``coef_build``"
   "no coefficient leaves its programmed bounds", "``bounds``, ``cal_rollback``, ``soak``, ``soak_cal``, and ``store_within_bounds`` of tic_coef in every test", "proofs ``coef_store``, ``builder_bounds``, ``dv/unit/coef``"
   "the gearbox loses and duplicates no sample", "every 8-way test, and the gearbox assertions of tic_ingest", "proof ``ingest_gearbox``, ``dv/unit/ingest``"
   "latency of 53 clocks in both modes and across resets", "``latency``, ``mode_switch``, ``reset_track``, ``reset_track_8way``, and the scoreboard in every test",
   "the interference scenarios, 3 dB and one batch", "``interf_*``", ``dv/unit/qual``
   "the spur target in both modes within 128K samples per channel", "``converge``, ``converge_8way``, ``converge_8way_reset``", ``make converge``
   "each reset alone in mid-traffic, an access in the first clock after it", "``reset_core``, ``reset_apb``, ``reset_track``, ``reset_track_8way``, ``irq``, ``capture_reset``, ``capture_apb_reset``, ``reset_apb_commit``, ``apb_reset_edge``, ``core_release_clip``, ``drain_core_reset``, ``drain_apb_reset``, ``drain_reset_mode_done``, ``soak_cal``", "``dv/unit/lib`` (synchronizers)"

Convergence sweep
-----------------

``make converge`` runs ``converge`` and ``converge_8way`` on the 35 seeds of
each in ``dv/tests/sweep.txt`` (seven tones by five skew patterns, the seeds
of CI among them) and ``skew_error`` on its four patterns. It is not part of
CI, and its figures are in the results table of the README. The +-0.15 Ts
corner is not part of the sweep.

Interference scenarios
----------------------

Each scenario starts from reset with the converter model of ``converge`` and
a sky tone of 0.5 of full scale on an odd window bin near 0.39 of Nyquist.
The ``QUAL_*`` fields are written before the core leaves reset:

.. csv-table::
   :header: "Field", "Value", "Meaning"

   "``QUAL_CLIP.LIMIT``", 16, "clipped samples per batch"
   "``QUAL_IMPULSE.THRESH``, ``LIMIT``", "9830, 8", "``|h|`` above 0.3 of full scale (the sky reaches 0.23), eight impulses per batch"
   "``QUAL_TONE.FRACTION``, ``SHIFT``", "1, 4", "highpass power below 1/16 of the broadband power (the sky's is 0.21)"
   "``QUAL_FLOOR.FLOOR``", 65536, "mean ``x^2`` below 256 LSB rms (the sky is at 11,585 LSB rms)"
   "``QUAL_SPREAD`` ``GAIN``, ``OFFSET``, ``SKEW``, ``OFFSET_TRACK``", "64, 64, 128, 128", "25 % of the mean highpass power, 1,024 LSB and 50 % of the mean interval, above the spreads of the uncorrected converter, and 8 LSB under the track limit, below the 164 LSB of a tone at fs/16 of 0.5 % of full scale"

Every scenario runs at the default depth. A spur window is 16,384 output
samples of one epoch, taken from the 16th input clock after a swap unless
given otherwise, and every window must be below -60 dBc. The loop converges
from reset until an update leaves the state in track. The window of that bank
and those of the banks of the next seven updates, all in track, give the
converged state, which is the worst interleaving spur of these eight windows.
A single bank in track still moves by several dB from one update to the next,
so one window would not serve as the reference. The worst spur of the mean
power spectrum of the eight windows (``spur_fft.py --average``) is printed as
well. The disturbance starts 1,200 clocks after the swap of the next update.

.. csv-table::
   :header: "Test", "Disturbance", "Cause counted"

   "``interf_tone1``, ``interf_tone3``", "a tone at exactly fs/16 or 3 fs/16 of 0.5 of full scale for one batch period", ``CNT_ABORT_TONE``
   ``interf_clip``, "five bursts of 256 clocks, 3,360 clocks apart, at 1.5 of full scale, so 5 % of the samples from the first to the last burst clip", ``CNT_ABORT_CLIP``
   ``interf_impulse``, "pulses of +-0.45 of full scale every 997 samples for one batch period", "``CNT_ABORT_IMPULSE``, ``CNT_IMPULSE``"
   ``interf_off``, "the sky off for one batch period, noise and offsets remain", ``CNT_ABORT_POWER``
   ``interf_slip``, "every phase steps by three quarters of an interval, one slip", ``CNT_ABORT_SLIP``

The last disturbed clock is the input clock after the last disturbed sample,
whose highpass still reads it, or the slip clock itself. The recovered bank is
the bank of the update that returns the state to track. Each scenario checks
that:

* nothing is learned while the disturbance lasts (``LIVE_*`` is unchanged),
* the state goes to hold and back to track, ``HOLD`` and ``ABORT`` are set
  (and ``SLIP`` after a slip), and the abort counter of the cause counts,
* tracking resumes within one batch, so the first beat of the recovered bank
  has its input clock at most ``N + 962`` clocks (17,346 at the default
  depth) after the last disturbed clock,
* the bank that the disturbance left in force, in the window from 64 clocks
  after the last disturbed clock, and the recovered bank each have a worst
  spur at most 3 dB above the converged state.

The recovery bound is the ``956 + N`` of "Aborts and holds" in the
calibration document, which runs from the clock in which the last disturbed
beat leaves gocorr to the swap, plus the gocorr latency and the clock from the
swap to the first beat.

The ``_8way`` tests run the same steps against the same recovery bound in
8-way mode, written before the core leaves reset, with these differences:

* the even channels take the mismatch of ``converge_8way``, and the odd ones
  are scrambled,
* the sky keeps its frequency (0.79 of the 8-way Nyquist), so every channel
  sees it at 0.15 of its own rate as in 16-way mode. At 0.39 of the 8-way
  Nyquist its highpass would exceed the impulse threshold,
* the tone is at fs/8 or 3 fs/8 of the 8-way rate, the frequencies of the
  16-way tests,
* impulses come every 997 samples of the 8-way stream, the slip steps by
  three quarters of the 8-way interval, and clips are counted over the even
  channels,
* a window spans 2,048 input clocks, and the last disturbed clock is the
  second clock of its pair.

``interf_duty`` takes its converged state in the same way, with a sky tone of
0.3 of full scale and a small mismatch draw. It then sets ``BATCH.DUTY = 3``
and places 128 impulses of +-0.68 of full scale at random clocks over four
batch periods, which hold one whole active batch. ``QUAL_IMPULSE.THRESH`` is
6000 and ``LIMIT`` is 0, so the impulses abort nothing. The bank in force when
the impulses end is the one learned from that batch, and the recovered bank is
that of the next update. Both are held to 3 dB above the converged state.

Track limit written in track
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``interf_spread`` tests add a tone at k fs/16 of 0.01 to 0.02 of full
scale to the sky for eight batch periods, after the host has turned the
track limit on in track. k is 1 + seed mod 7, or 1 + seed mod 3 in 8-way
mode. The tone passes the tone test, so only ``OFFSET_TRACK`` can see it, and
the limit must also reject it in the hold that its own first reject causes
("Batch-end rejects" in the calibration document).

The core leaves reset with calibration off. The host writes ``CONV`` 400 and
``QUAL_TONE`` 0x0401, sets ``CAL_EN`` together with the mode and
``ROLLBACK_AUTO`` of the test, and writes ``COMMIT.APPLY``. The converged
state is taken as in the scenarios above. ``QUAL_SPREAD`` is then written to
0x30000000 (``OFFSET_TRACK`` 48, 3 LSB, the other limits off), and the tone
starts 1,200 clocks after the swap of the third update after the write. It
starts and ends inside a batch, so nine batches hold part of it.

Each test checks that:

* the model's batch two updates after the write has taken ``OFFSET_TRACK``
  48 and the track limit, ``STATUS`` shows track, and the model rejects no
  batch from there to the tone,
* the model rejects the offset part of each of the nine batches with the
  tone under the track limit, and accepts the first batch after it with the
  state in track,
* ``STATUS`` reads hold every 512 clocks from the end of the guard after the
  first batch with the tone until 64 clocks before the end of the first
  batch without it,
* no ``LIVE_OFFSET`` moves from its value at the start of the tone by more
  than ``rnd(OFFSET_TRACK 2^k / 16, k + MU.offset - 4)``, which is 24 (1.5
  LSB) with the default ``MU``. Without ``ROLLBACK_AUTO`` no offset may move.
  With it each reject restores last-good, which takes back the last update
  before the tone, and that update passed the track limit,
* the store read while the batch of the update before the tone accumulates
  is the model's last-good after that update, and the model keeps it
  through the nine rejects. Under ``ROLLBACK_AUTO`` every ``LIVE_*`` value
  read after each reject's swap equals it, and the model rolls back every
  reject, without it none,
* from the update before the tone to the swap of the last batch with it,
  ``CNT_BATCH``, ``CNT_REJECT`` and ``CNT_SWAP`` rise by nine,
  ``CNT_ROLLBACK`` by nine under ``ROLLBACK_AUTO`` and not at all without
  it, and no ``CNT_ABORT_*`` counts,
* the stores of all swaps, the live store at the end of the tone, the
  counters and the interrupts match the model,
* the first beat of the bank that returns the state to track comes at most
  ``2N + 440`` clocks (33,208 at the default depth) after the last disturbed
  clock. The batch that holds it is rejected at its end, so the bound covers
  that batch, the next batch period, the 178 clocks to the swap, the gocorr
  latency and the clock to the first beat,
* the bank left in force and the recovered bank each have a worst spur at
  most 3 dB above the converged state. Every batch with the tone swaps an
  update, or a rollback under ``ROLLBACK_AUTO``, so the bank left in force
  is the one on the output at the last disturbed clock.

Calibration soak
----------------

``soak_cal`` runs 100,000 clocks after the reset commit (``+SOAK_CLOCKS=n``
sets another length, ``+SOAK_NO_ROLLBACK_AUTO`` leaves
``CTRL.ROLLBACK_AUTO`` clear). Its mix holds commits of every calibration
setting, ``BATCH.DUTY`` 0 to 3 and ``ROLLBACK_AUTO``, merged commits, host
rollbacks, mode switches, disables, every disturbance of the scenarios above,
phase glitches, ``adc_valid`` drops, ``test_mode_i`` toggles, each reset with
a transfer in the first clock after it, and host captures, placed at random
offsets from guard starts, batch ends and swaps. Every beat is checked, and
``LIVE_*``, ``STATUS``, the counters and the interrupt bits are compared with
the model at quiet points, of which a run needs three.

The tone of half full scale reaches 0.3 of full scale and 37 % of its power
in the highpass, so the random ``QUAL_IMPULSE`` and ``QUAL_TONE`` values
stay above it, but for a threshold below it without a limit. The mix leaves
out what the model does not place to the clock:

* ``COMMIT`` and batch setting writes within 12 clocks of a guard start
  (the model fails a write within 8 clocks of one),
* batch settings while held or before the first guard after an enable, a
  reset or a drain,
* a commit written while another is pending, except while batches run, at
  least 400 clocks before the next guard start, not within 600 clocks of a
  disturbance and not within 300 clocks after an abort (every write goes to
  the scoreboard's image log, so the model takes the settings of each
  commit point's own clock),
* a register file reset with calibration off, with a commit pending or
  within 72 clocks of a guard start,
* capture words with a commit pending or ``adc_valid`` low in the span,
* ``LIVE_*`` with a commit, rollback or update in flight, within 600 clocks
  of a disturbance or near a guard start.

The random tests are also run outside CI with a ``LIST`` file on further
seeds: ``soak_cal`` on 1101 to 1140, 1201 to 1240 and 1301 to 1320, ``soak``
on 2101 to 2120 and 1301 to 1320, ``host_banks`` on 3001 to 3020 and 1301 to
1320, and ``bounds`` on 3101 to 3120 and 1301 to 1320. On ebcb0cb we also
ran ``soak_cal`` on 1401 to 1424, ``soak``, ``host_banks`` and ``bounds`` on
1401 to 1408 and the five ``commit_chain`` tests on 1401 to 1406. The seeds
among them that found a fault are in the suite. Every seed passes but two of
``soak_cal``, which find fewer than three quiet points. In 1111 the
disturbances hold the framer for most of the run, and in 1421 seven host
rollbacks each keep a commit pending for about a batch period. Nothing
disagrees with the model in either, and neither seed is in the suite.

Formal proofs
-------------

We prove three invariants of the core with SymbiYosys on the units at the
sizes of tic_pkg (16 lanes, 18-bit coefficients):

* The active coefficients always come from one complete bank. The bank that
  gocorr and skewcorr read through a beat's stamp is never written while a
  beat stamped with it is in flight, and a swap flips the whole bank at once.
* No coefficient leaves its programmed bounds, in the store or in a built
  bank.
* The ingest gearbox loses and duplicates no sample.

Each proof in ``dv/formal`` has a harness that states the input rules as
assumptions and the invariant as immediate assertions over registers that
the harness keeps itself, because the Yosys front end takes neither
implications nor sequences. The four tic_coef harnesses share
``tic_formal_coef_unit`` with one free input bundle (``coef_inputs_t``), and
the harnesses and their concurrent twins share one copy of every reference
model (``tic_formal_coef_pkg`` and small modules of ``dv/formal``).

.. csv-table::
   :header: "Proof", "Unit", "What it proves", "Engine", "Depth"
   :widths: 15 12 49 12 12

   ``ingest_gearbox``, tic_ingest, "every output beat equals the beat of a model of the pairing rule, three clocks after the clock that completes it", abc pdr, unbounded
   ``coef_bank``, tic_coef, "neither bank changes while a beat stamped with it is in flight, a bank changes only at a swap that makes it active, and the select flips at each swap and at no other time", abc pdr, unbounded
   ``coef_whole``, tic_coef, "at a swap every field of every lane of the new bank was written by the build that the swap ends, after its last restart", abc pdr, unbounded
   ``coef_build``, tic_coef, "at a swap lanes 0 and 15 of the new bank hold the gain, offset and ``r`` built from the store and settings of the clock before, within the bounds of that clock", smtbmc bitwuzla, "bounded, 60 clocks"
   ``coef_store``, tic_coef, "every store value lies within the bounds in force after any mix of loads, rollbacks and candidates", smtbmc bitwuzla, "k-induction, k = 3"
   ``builder_bounds``, tic_coef_builder, "a finished build lies within the bounds for any store content", smtbmc bitwuzla, "k-induction, k = 48"

The in-flight span of a beat is ``GOCORR_LATENCY + SKEWCORR_LATENCY`` clocks
from its stamp, and the harness stamps a beat in every clock with
``bank_sel_o``, as gocorr does. tic_coef re-clamps the store on every change
of the bounds, so the bounds are in force from the clock after they change.
The wide data of tic_coef defeats abc pdr on the builder's 32-step sequence
when values are compared, so those proofs use k-induction. The depth of
``builder_bounds`` is longer than one build, after which no state that the
induction starts from can still hide a stale lane.

Input rules
~~~~~~~~~~~

The harnesses assume only what the specification and the units' own
assertions require of the inputs:

* a reset in the first clock, and any reset after it,
* bounds that contain the neutral values, and slew limits that are not
  negative,
* applied settings that hold while a build runs, and no candidate registered
  while a build runs or in the clock of a rollback,
* a mode that changes only in the second or a later clock of a drain.

Reductions
~~~~~~~~~~

Every proof runs on the full-size unit. Where a proof did not close in
about five minutes, parts were replaced by free values (cut points), which
only adds behaviour, or the comparison was narrowed:

* ``coef_bank`` cuts the builder's bank and done outputs, so a build may end
  at any time with any value, and compares bit 0 of every field of every
  lane.
* ``coef_whole`` and ``coef_build`` cut the last-good store and the
  builder's multiplier product. ``coef_whole`` watches the builder's write
  strobes through hierarchical references.
* ``coef_build`` compares lanes 0 and 15 in one model and leaves out ``q``
  and ``c``. All 16 lanes do not pass the first possible swap of the base
  case in ten minutes, and a free lane index was stopped at 1,500 s of CPU
  time in step 53 of 60, where the two lanes take 774 s. ``coef_whole``
  covers every lane, and the concurrent twins compare all 16 lanes in
  simulation.
* ``builder_bounds`` cuts the multiplier product, and the store input is free
  in every clock.

``coef_build`` stays bounded at 60 clocks, which cover a reset, loads,
rollbacks, restarts, one complete build and its swap, but not a second swap,
which comes at least one read-only window later. The induction fails at 60
clocks from states that no reset reaches. With those excluded it can still
start from a finished build whose bank holds values that the store never
had, so closing it would need an invariant for every builder stage in
flight against the store, which the harness does not state.

Concurrent twins
~~~~~~~~~~~~~~~~

Every proved assertion also runs as a concurrent assertion in Verilator.
The tic_coef twins are in ``tic_coef_checks``, which
``dv/formal/tic_coef_bind.sv`` binds into every tic_coef of a build that
compiles both files. The coef unit testbench does, and the top-level build
does not. The bind connects the build state, swap and builder write strobes
by name, so the twins watch the same signals as the proofs.

.. csv-table::
   :header: "Proof", "Assertion", "Concurrent twin"

   ``ingest_gearbox``, ``gearbox_beat_expected``, "``gearbox_beat_per_clock``, ``gearbox_16way_lanes``, ``gearbox_8way_lanes``, ``valid_in_slot`` and ``bubble_zero`` in tic_ingest"
   ``coef_bank``, "``bank_a_stable_in_flight``, ``bank_b_stable_in_flight``, ``bank_a_written_by_swap``, ``bank_b_written_by_swap``, ``select_flips_on_swap``", "the same names on every bit of the banks"
   ``coef_whole``, ``swap_bank_whole``, ``swap_bank_whole``
   ``coef_build``, "``build_state_mirrored``, ``swap_lane_built``, ``swap_lane_within_bounds``", "``build_state_mirrored``, ``swap_bank_complete``, ``swap_bank_within_bounds``, all 16 lanes"
   ``coef_store``, ``store_within_bounds``, "``store_within_bounds``, also in tic_coef itself"
   ``builder_bounds``, ``built_bank_within_bounds``, "``built_bank_within_bounds``, on the builder as tic_coef drives it"

The tic_ingest twins check each beat against the unit's own converted
samples, so the conversion from codes and the mode field of a beat are
proved but not checked again in simulation.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs ``dv/formal/run.sh``, which runs every proof, up to four
at a time and ``coef_build`` first, and prints PASS or FAIL per proof and one
``N passed, N failed`` line. A proof fails when any of its tasks errors,
times out or ends undecided. Every process of a proof may use 60 minutes of
CPU time and a proof three hours of wall-clock time. The limit is on CPU
time because on two cores in CI the longest solver shares its core with the
other targets. ``JOBS``, ``FORMAL_TIMEOUT`` (CPU seconds),
``FORMAL_WALL_TIMEOUT`` (seconds) and ``FORMAL_BUILD`` (the log folder,
``build/formal``) override these.

Coverage
--------

``make test`` builds the top-level testbench with Verilator's line, branch
and user coverage (``COVERAGE=0`` turns it off), and every run writes its own
data file to ``build/tb/coverage``. ``dv/coverage.vlt`` places the line and
branch counters in ``rtl/`` only and keeps the covergroups and cover
properties of ``dv/tb``. A run that ends on ``$fatal``, a known issue
included, still writes its data through an exit callback
(``dv/tb/tic_coverage_exit.sv``). A run killed at its time limit or by a
crash leaves none, and ``make coverage`` then fails and names it.

``make coverage`` runs ``scripts/coverage.py``, which leaves the merging and
counting to ``verilator_coverage``. A line or branch point counts once per
source position over every instance and parameter set, and a source line is
hit when a point on it or on a statement that spans it was hit. Points on
excluded lines are dropped. It passes when:

* at least 90 % of the lines and 90 % of the branches of ``rtl/`` are hit,
* every exclusion matches at least one line or branch,
* every cover point of the test plan and of the RTL is hit.

Only the top-level tests count, so a line that only a unit testbench reaches
is either unreachable in the block and excluded with its reason, or a hole.
Verilator places a line point on each block of procedural statements and a
branch point on each side of an ``if``, a ``case`` item and a conditional
operator. Continuous assignments carry none, and expression and toggle
coverage are not collected. The counters cost about 17 % of CPU time in six
long top-level runs with counters in every file, and 7 % less with the line
and branch counters in ``rtl/`` only.

The figures of the last run are in the results table of the README. The
body of ``ones`` in tic_reg_file is never hit, because only localparams call
that constant function, so it runs at elaboration. The missed branch is the
implicit else of the idle commit count (``idle_wait_q``) of tic_core_ctrl,
which feeds the assertion ``idle_commit_bound`` only.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` holds one exclusion per line as
``file | source text | reason``. Every line of the file that contains the
source text is left out, as a line and as a branch, and an exclusion that
matches nothing fails the run. It holds these kinds:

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
monitor in every clock, from the APB and stream ports and the scoreboard's
model. Verilator returns 0 from ``get_coverage()`` and ignores ``binsof``,
so each bin stands alone for one plan item and the hit counts are read from
the data file. The collision cases depend on commit points and buffer ports
that the pins do not show, so they are cover properties of small modules
that ``dv/tb/tic_cover_regs.sv``, ``tic_cover_ctrl.sv`` and
``tic_cover_capture.sv`` bind into the register file, core control and
capture unit by signal name. A rename there must be followed in the bind.

.. csv-table::
   :header: "Group", "Bins", "Sampled from"
   :widths: 18 57 25

   ``irq_cg``, "each of the ten ``IRQ_STATUS`` bits", "a read of ``IRQ_STATUS`` that returns the bit set"
   ``abort_cg``, "clip, impulse, interference, invalid, slip, tone, power", "the model logging a ``CNT_ABORT_*`` event"
   ``capture_cg``, "host, abort, slip, several sources in one capture, ``MISSED``", "a read of ``CAP_STATUS`` with ``DONE`` set"
   ``mode_cg``, "16-to-8 and 8-to-16", "a segment that the scoreboard opens after a mode change"
   ``stage_cg``, "auto, freeze, override and bypass for each of gain, offset and skew", "``STAGE`` as a ``COMMIT.APPLY`` write takes it"
   ``state_cg``, "off to acquire, acquire to track, acquire to hold, track to hold, hold to acquire, hold to track, track to acquire, and acquire, track and hold to off", "the scoreboard's state log"
   ``buffer_cg``, "raw, corrected and history reads served at once and after a wait, and reads of ``CAP_ADDR.RAM = 3``", "``CAP_DATA`` reads, a wait being a completion later than six clocks after the setup"
   ``tic_cover_regs``, "a counter write and an event of that counter in one clock, a W1C and an event of a cleared bit in one clock, a setup in the first clock after each reset, a core access in core reset, a core reset under a waiting ``CAP_DATA`` read", tic_reg_file
   ``tic_cover_ctrl``, "``APPLY`` merged with a pending commit and written at the commit point, settings written while a commit is pending, ``ROLLBACK`` merged and written at the commit point, ``APPLY`` with ``ROLLBACK``, ``CAPTURE`` with either, a host rollback that drops the update in flight, an abort rollback merged with a host rollback and with the rollback of a rejected update, an abort at a commit that disables calibration, at a mode change and at an update's outcome", tic_core_ctrl
   ``tic_cover_capture``, "a trigger while busy, several sources in one clock, a read served at once, a read that waits for a 16-way fill, a corrected read before the first corrected word, a read between 8-way words, a history read that waits for a record, a trigger and a history swap while a read waits, a read of no buffer", tic_capture

Mutants
-------

A mutant is a deliberate one-line fault that shows whether a test notices a
change to its line. Every mutant is applied to a copy of the RTL under
``build/mutants``, never to ``rtl/``. ``dv/mutants/mutants.tsv`` holds one
row per mutant with the unit, the class, the file and line, the old and new
text, the test that must catch it, and for a survivor its equivalence
proof. It has 77 rows, 44 in control logic and 33 in the datapath:

.. csv-table::
   :header: "Unit", "Files", "Test", "Control", "Datapath"

   framer, tic_framer, ``dv/unit/ingest/run.sh``, 15, 0
   ingest, "tic_ingest, tic_sync2", ``dv/unit/ingest/run.sh``, 0, 6
   regs, "tic_reg_file, tic_core_ctrl", "``dv/unit/regs/run.sh``, top-level ``drain_reset_mode_done`` (row 81)", 17, 0
   coef, "tic_coef, tic_coef_builder", ``dv/unit/coef/run.sh``, 2, 8
   qual, "tic_qual, tic_qual_flags, tic_qual_reject, tic_qual_power, tic_qual_spread", ``dv/unit/qual/run.sh``, 2, 4
   skewcorr, "tic_skewcorr and its filter, stage, tree, window and line", ``dv/unit/skewcorr/run.sh``, 0, 8
   skew_est, "tic_skew_est_seq, tic_skew_est", ``dv/unit/skew_est/run.sh``, 2, 1
   gocorr, tic_gocorr, ``dv/unit/gocorr/run.sh``, 0, 3
   capture, tic_capture, ``dv/unit/capture/run.sh``, 2, 0
   lms, "tic_lms, tic_lms_step", ``dv/unit/lms/run.sh``, 1, 1
   gain_est, "tic_batch_window, tic_gain_est", ``dv/unit/gain_est/run.sh``, 0, 1
   off_est, "tic_off_est, tic_lane_fold", ``dv/unit/off_est/run.sh``, 0, 1
   div, tic_div, ``dv/unit/div/run.sh``, 0, 0
   lib, "tic_rst_sync, tic_clock_gate, tic_ram_sp", ``dv/unit/lib/run.sh``, 0, 0
   core_cfg, tic_core_cfg, top-level ``reset_in_apb_reset``, 1, 0
   batch_align, tic_batch_align, "top-level ``abort_rollback_done``, ``reset_core``", 2, 0
   top, tic_top, "top-level, chosen by the line", 0, 0

tic_top, tic_core_cfg and tic_batch_align have no testbench of their own, so
each of their rows names the short top-level test that exercises the line.
Row 81 was added by hand, not drawn. It drops the reset value of
``mode_done_q`` in tic_core_ctrl, which only a core reset entered in the
clock of the ``MODE_DONE`` event can show, and names the top-level test that
places that reset.
The class follows the file, as listed in ``scripts/mutants.py``.

Drawing rows
~~~~~~~~~~~~

``scripts/mutants.py draw`` takes units and, with ``--files``, a subset of
their files. It lists every line of design logic that holds an operator of
the list below, leaving out declarations, assertions and blocks compiled
only in simulation, and picks ``--count`` lines per class with ``shuf`` on a
random source made from ``--seed``. The fault of a line with several
operators is picked the same way. The operators are:

* ``==`` and ``!=``, ``&&`` and ``||``, ``&`` and ``|``, ``+`` and ``-``,
  ``1'b0`` and ``1'b1``, each turned into the other,
* ``>>>`` into ``>>``, ``<`` into ``<=``, ``>`` into ``>=`` and ``>=`` into
  ``>``,
* ``'0`` into ``'1``, and a ``!`` or ``~`` dropped.

The binary operators other than the logical ones count only between spaces.
The table is committed before any of its new rows is run, with the draw
command and seed in the commit message. Rows are only added, and a row
leaves the table only when it does not build or its line is gone. The last
draw (seed 20261221, 12 rows per class) covered the files that had no row.

Running the mutants
~~~~~~~~~~~~~~~~~~~

``make mutants`` runs ``scripts/mutants.py run`` on ``MUTANT_UNITS``. The
rows of one unit script, and all top-level rows, are built into one copy in
which each mutated line (or its whole statement) is switched at run time by
``+tic_mutant=N``, and the copy must pass its tests with no mutant selected.
A generate condition, a constant and a line that does not build in the
shared copy run on a copy of their own.

A row is killed when its test fails, a failed design assertion and the
cycle watchdog included. A build error, a wall-clock time-out and the CPU
limit of a top-level run are no kill. A survivor is run again on a copy of
its own, and it passes only with an equivalence proof, which every run
repeats, or as one of at most two waived rows. Every build, run and proof of
a row has a wall-clock limit (``--timeout``, 3600 s), and a proof that
reaches it fails its row. The proofs are of three kinds:

* ``eqy FILE``, for a fault that any state washes out within a few clocks.
  The eqy partitions do not see reset values: row 62, a reset value that the
  regs unit test kills, passes eqy.
* ``sby FILE``, a SymbiYosys miter of the unmodified and the mutated module
  from one state, the reset in any clock. ``abc scorr`` merges the registers
  that it proves equal from the initial state and ``abc pdr`` proves the
  outputs equal. A fault that shows only at the ports of its module is
  proved with the units that read the changed signal, wired as in tic_top.
* ``sby FILE`` by convergence or induction, for a reset value. A bounded
  check from reset asserts the outputs equal in every clock and every
  register equal by the clock in which the effect is gone (``expose -dff``),
  after which both copies run the same logic. A register that can stay apart
  for any number of clocks is proved by induction on every other register
  being equal and on the register being equal wherever it is read.

No row is waived. These nine survive their tests and are proved
equivalent, each with its reason in the last column of the TSV. The last
column below names the differing copies on which the proof was run and
failed, as a check that it can fail:

.. csv-table::
   :header: "Row", "Unit", "Proof", "Fails on"

   2, regs, "3-induction, ``word_q`` equal whenever ``write_q`` is set", "``write_q`` resetting to 1 in both copies, a read setting ``write_q`` in one copy"
   3, framer, "miter of tic_framer", "row 47, reset values of 1 for ``est_en_q``, ``linger_q`` and ``beat_q``"
   26, ingest, "miter", "row 28"
   29, coef, "miter", "row 27"
   35, skew_est, "eqy", "none recorded"
   57, batch_align, "miter with tic_batch_align, tic_lms and tic_core_ctrl", "the rejects set to all ones at the last beat, row 57 with ``live_i`` of tic_lms tied high"
   61, regs, "miter", "row 62"
   68, batch_align, "convergence at 7 clocks with tic_ingest, tic_batch_align and tic_skew_est", "the registers compared a clock earlier, ``accepted_q`` or ``stop_q`` reset changed in both copies, ``counted`` with ``||`` for ``&&`` in one"
   74, gocorr, "miter", "row 73"

Rows 64, 66 and 69 are killed by design assertions (``idle_commit_bound``
and ``drain_ends_after_swap`` of tic_core_ctrl, ``high_not_below_low`` of
tic_qual_spread) before the testbench's own checks see them.

Continuous integration
----------------------

``.ci/run`` installs NumPy, SciPy and ccache when they are missing and runs
the six targets of CI. ``make lint``, ``make elab``, ``make test``,
``make mutants`` and ``make formal`` do not depend on each other and run at
the same time, and ``make coverage`` follows, because it reads the data of
``make test``. Each target prints its wall-clock and CPU time, and the run
ends with one ``N passed, N failed`` line over the summary lines of every
target. A target that prints no summary line counts as failed, and so does
one that exits with an error that its summary does not show. Lint and
elaboration count by their exit status.

The run must finish within 60 minutes on two cores. To that end the longest
checks start first in ``dv/run_units.sh``, ``dv/run_tests.sh`` and
``dv/formal/run.sh``, the equivalence proofs of ``make mutants`` start as
soon as their rows survive, and ccache serves the Verilator run-time library
to every build after the first. The largest steps are the top-level runs,
the top-level builds of ``make test`` and ``make mutants`` (whose RTL
differs, so no model file comes from the cache) and the ``coef_build``
proof. The figures of the last runs are in the results table of the README.

Not covered
-----------

- Counter saturation at the top level. Every counter has 32 bits, and the
  fastest counts at most 16 a clock, so it saturates after 2^28 clocks, about
  ten hours of simulation. The regs unit testbench covers it, and the
  coverage excludes it.
- The swap clock is not predicted by the model. ``status_swap_read`` finds
  it from the first output beat of the new epoch, 50 clocks later, and the
  active bank bit of ``STATUS`` is not checked. The scoreboard places the
  counts and interrupt bits of a swap on that clock only when the output
  beat before the new epoch's first beat is present, and one of two clocks
  in 8-way mode. After a reset, a drain or a gap in ``adc_valid`` they keep
  the window from the write or guard start to the first beat.
- Reads, counter clears and W1C writes in the clock of ``CNT_REJECT``,
  ``CNT_ROLLBACK``, ``CNT_SLIP``, ``CNT_ABORT_*``, ``CONVERGED``, ``HOLD``,
  ``DIV_OVF`` and update clamp events. The scoreboard logs the aborts in a
  window of about ten clocks. The clamps of an update
  (t - 60 + m) and of the automatic rollback of a rejected update (t - 43)
  and the division overflows keep a window over the guard after their
  batch, because the model takes an update at its guard start, before the
  output shows its swap, and gives the overflow of a batch as one flag.
- ``coef_build`` beyond 60 clocks and on lanes other than 0 and 15. The
  twins of ``tic_coef_checks``, which compare all lanes, run only in the coef
  unit testbench.
- The conversion of codes in tic_ingest is proved, not checked again by the
  twins in simulation.
- The +-0.15 Ts corner, which ``make converge`` does not run and whose
  spurs do not reach -60 dBc.
- The cases that the soak leaves out (see "Calibration soak").
- The clock of the clamps of a core release's commit with calibration off,
  which the specification does not give, and of the automatic rollbacks of
  aborts outside a drain. The scoreboard gives these a window, and
  ``CNT_CLAMP`` is exact for every other commit point.
- Two rules that the tests hold to a window only. ``drain_core_reset``
  accepts the state off in ``STATUS`` up to r + 8 after a core release, and
  ``capture_mode_switch`` holds the bubble words of a capture across a drain
  between 64 and 129.
- Points of the scoreboard found in review and not mended. Each can only
  report a false failure or let a clock pass that another test checks
  exactly, and no test meets the first three:

  * the guard-start merge of pending commits takes a register snapshot only
    from an ``APPLY``, where the merge without a guard takes it from every
    request, so an ``OVR_*`` write between an ``APPLY`` and a ``ROLLBACK``
    would be modelled stale,
  * a commit taken while held whose commit point comes two clocks or more
    before a core reset is modelled about 53 clocks late and dropped with the
    reset, so its ``CNT_CLAMP`` would be missed,
  * the reset values of the register file take effect in the model from
    r + 4 and those of ``NOMINAL`` from r + 1, three clocks and one clock
    later than the rule of "Resets" in ``doc/interface.rst``,
  * ``MODE_DONE`` is accepted from C + 121 to C + 190, and either set or
    clear after a core reset that cuts a drain, and the first guard of an
    enable without a mode change from P - 4 to P + 135, where the
    specification gives one clock. ``mode_enable_switch`` checks the exact
    clock of ``MODE_DONE``, and ``drain_reset_mode_done`` the reset clocks
    around it.
- Whether a second ``APPLY`` behind an enabling mode commit keeps the guard
  that the drain abandons or takes the first guard after the drain. "Commits"
  in ``doc/interface.rst`` does not decide it, the scoreboard and the tests
  take the guard after the drain, and the swap does not tell the two apart.
- Expression and toggle coverage.
- Any test other than ``bypass`` on the netlist, and every calibration test,
  whose model follows the framer's guard starts that the netlist does not
  show.
