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
``dv/mutants/mutants.tsv``.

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

Planned tests
-------------

These tests belong to parts that are not built yet. Their rules are in
``doc/calibration.rst``.

* Convergence from reset with default registers, FFT window ending by sample
  131,072 per channel, several tones and mismatch draws, in both modes.
* Phase wrap between two channels in one clock, valid drop of one clock
  without a slip, skew estimate error at the default depth.
* mu changed in mid-batch, depths 2^12 and 2^18 with one channel stuck at full
  scale, reference power just below and above a power of two, a
  slew-limited channel that needs +3 % gain.
* Bypass, override and freeze per stage while calibrating, with the store
  checked against the model.
* An abort in acquire followed by an accepted batch must not reach track, and
  neither may an 8-to-16 switch without two converged batches.
* A tone at fs/16 of 0.5 % of full scale in track must be rejected by the
  offset spread limit.
* A committed override followed by an aborted batch with automatic rollback
  must keep the host values.
* A commit while the framer is held off by a disturbance must land within
  128 clocks.
* An impulse in an idle period with a duty cycle of 3 must clear the
  qualified bits around it.
* The interference scenarios (tone at k fs/16, clipping bursts, impulse
  trains, input off, phase slip) with spur degradation and recovery time.
