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

``make test`` runs ``dv/run_units.sh`` (unit testbenches, the model's
self-test, the filter package and register header checks, and the spur
sweep) and then ``dv/run_tests.sh`` (the top-level tests on fixed seeds). A
test listed in ``dv/tests/known_issues.txt`` still runs and is reported, but
does not fail the run. ``make mutants`` runs the deliberate test bugs of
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
       slip on a frozen and on an automatic skew stage, a merged commit, a
       mode change and a disable. ``STATUS``, the counters and the interrupt
       bits are compared with the scoreboard's model after every batch.
   * - ``cal_phase_wrap``
     - an oscillator that wraps between every pair of channels in each batch
       gives no slip, and four skew updates match the model
   * - ``cal_valid_drop``
     - ``adc_valid`` low for one clock in mid-batch, in the last guard clock
       and in the last accumulated clock skips differences without a slip,
       and the loop stays in track
   * - ``cal_mu_midbatch``
     - ``MU`` written in the middle of a batch is used from the next batch on,
       and the update of the batch in progress keeps the old value
   * - ``cal_depth``
     - a full-scale square wave at depth 2^12 and then 2^18, with one channel
       stuck at code 0, so that the power sums pass 2^48
   * - ``cal_ref_power``
     - a reference power just below and just above 2^38, with every gain step
       equal to ``-rnd(E, 2 + MU.gain)`` of the divider's quotient
   * - ``cal_slew``
     - one channel that needs +3 % gain with ``SLEW_GAIN = 300`` rises at the
       limit without overshoot and settles within 0.1 % of the needed ratio
   * - ``cal_stage_ctrl``
     - bypass, override and freeze per stage while calibrating, no drift of a
       stage that is not automatic, ``COMMIT_DONE``, and a bit-exact
       pass-through with every stage bypassed
   * - ``cal_slip``
     - a phase jump in track leaves the skew store alone, counts one slip and
       one rejected batch, sets ``SLIP`` and ``HOLD``, and the next clean
       batch returns to track
   * - ``cal_rollback``
     - host rollbacks while calibrating after accepted batches, after a bound
       change (last-good outside the new bounds, clamped and counted) and after
       a switch to 8-way mode (bank rebuilt for the mode), and a rollback with
       ``APPLY`` in one write. Each drops the update in flight, leaves
       ``COMMIT_PENDING`` clear, and the next accepted update starts from the
       restored store.
   * - ``cal_rollback_auto``
     - with ``ROLLBACK_AUTO``, gain frozen and offset in override, a slip
       rejects a batch, and only the skew stage takes last-good. ``ROLLBACK``,
       ``HOLD``, ``CNT_ROLLBACK`` and ``CNT_REJECT``, then recovery.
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
   * - ``cal_offset_track``
     - a tone at fs/16 of 0.5 % of full scale in track passes the tone test
       and is rejected by ``QUAL_SPREAD.OFFSET_TRACK``, the offsets keep their
       values, and the loop returns to track once the tone is gone
   * - ``cal_commit_held``
     - a commit and a rollback while an interference train holds the framer
       off for three batch periods each swap within 128 clocks, and the loop
       resumes after the train
   * - ``latency``
     - latency of 53 clocks in both modes and after each reset
   * - ``reset_core``, ``reset_apb``
     - each reset alone in mid-traffic, with an APB transfer in the first
       clock after it ends
   * - ``valid_drop``, ``flags``
     - zero samples and invalid flags, clip and interference flags, and the
       qualified window of six beats around each
   * - ``mode_8way``
     - a commit to 8-way mode and back, the drain, and bit-exact output in
       8-way mode
   * - ``soak``
     - a random mix of the above on two seeds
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
   * - ``skew_error``
     - ``LIVE_SKEW`` after each of seven updates from reset against the
       converter's skews less their mean, at most 5e-4 Ts rms per channel,
       one epoch step per batch, no slip and no rejected batch.
       ``make converge`` repeats it on every skew pattern.
   * - ``skew_limit``
     - split skews of +-0.15 Ts and a tone at 0.9 of Nyquist from reset. The
       worst spur of the window may be at most 1.5 dB above the float loop
       model's for the same draw, and the SNDR must be within 1.0 dB of it.

Planned tests
-------------

These tests belong to parts that are not built yet. Their rules are in
``doc/calibration.rst``.

* Skew estimate error at the default depth.
* An impulse in an idle period with a duty cycle of 3 must clear the
  qualified bits around it.
* The interference scenarios (tone at k fs/16, clipping bursts, impulse
  trains, input off, phase slip) with spur degradation and recovery time.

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
* ``coef_build`` compares two lanes, 0 and 15, one per task, and leaves out
  ``q`` and ``c``. The comparison of all 16 lanes did not pass the first
  possible swap of its base case in ten minutes. ``coef_whole`` covers every
  lane, and the concurrent form in ``tic_coef_checks`` compares all 16 lanes
  in simulation.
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
four at a time and 60 minutes each, and prints PASS or FAIL per proof and one
``N passed, N failed`` line. ``JOBS``, ``FORMAL_TIMEOUT`` (seconds) and
``FORMAL_BUILD`` (the log folder, ``build/formal`` by default) override
these. A proof fails when any of its tasks errors, times out or ends
undecided. The target is not part of CI, because ``coef_build`` alone takes
more than 20 minutes of solver time for lane 0.
