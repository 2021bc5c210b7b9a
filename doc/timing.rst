Timing at 480 MHz
=================

The core runs on one 480 MHz clock (2083 ps) on ASAP7. The full design is too
large for a quick synthesis run, so we synthesize every unit as its own top
and time its netlist at the slow (WC) corner. Every unit meets 480 MHz after
synthesis. The tightest margin is 190 ps, in tic_coef and tic_div, and the
tightest path inside a unit, from flop to flop, has 418 ps.

These are post-synthesis, pre-placement figures. The clock is ideal, there
is no wire load from placement and the resets are not yet buffered, so the
margins will shrink after placement.

Method
------

``make synth-units`` runs the OpenROAD flow's synthesis step for each unit,
three at a time, then times the netlist with OpenSTA through the flow's own
loader. The setup is in ``syn/units/``:

- ``config.mk`` takes the unit name from ``UNIT`` and selects its top,
  files and parameters. The front end is ``read_slang``, ``SYNTH_ARGS`` is
  ``-noabc`` and the adder map is empty, as in ``syn/config.mk``. The flow
  uses ``JOBS`` cores when it is set, and all of them otherwise.
- ``constraint.sdc`` follows ``syn/constraint.sdc``: a 2083 ps clock on
  ``clk_i`` with 25 ps uncertainty, input and output delays of 625 ps
  (30 % of the period) for setup and 104 ps and 0 ps for hold, a BUFx2
  driver on the inputs and 2 fF on the outputs. ``rst_ni`` and
  ``ext_interf_i`` are false paths.
- ``report.tcl`` writes ``build/synth/<unit>/summary.txt`` with the cell
  count, the area and the worst setup path overall and per group (input to
  flop, flop to flop, flop to output). Full path reports are in
  ``build/synth/<unit>/reports/asap7/<unit>/base/unit_timing.rpt``.

tic_skewcorr is not synthesized whole. Its 16 D filters alone come to about
374,000 cells, so we take two slices as tops with the parameters that
tic_skewcorr passes:

- ``skew_filter_d`` is tic_skew_filter with ``KIND = FILTER_D``,
  ``IN_W = 19``, ``IN_FRAC = 2`` and ``LEVELS = 4``, the 61-tap D filter on
  s3 (129 terms, 38-bit sums).
- ``skew_stage_4`` is tic_skew_stage with ``PRODUCTS = 3``, ``OUT_W = 16``
  and ``OUT_SHIFT = 19``, the step 4 multiply-and-sum.

In the corrector, ``filt_i``, ``sample_i`` and ``valid_i`` of a stage come
straight from flops. For ``skew_stage_4`` they get 104 ps as their maximum
input delay instead of 625 ps, because the 30 % budget would put part of the
multiplier's path in the parent.

Results
-------

Slack is the worst setup slack at WC in ps. Area is the sum of cell areas in
um\ :sup:`2`. Hold slack is positive in every unit (at least 5.8 ps with ideal
clocks).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Slack
     - Flop to flop
     - Worst path
   * - tic_gocorr
     - 36,595
     - 4,854
     - 418
     - 418
     - ``mul_gain_q[128]`` to ``prod_q[270]``
   * - tic_coef (with tic_coef_builder)
     - 43,733
     - 5,811
     - 190
     - 708
     - ``applied_i[169]`` to ``store_o[221]``
   * - tic_ingest (with tic_framer, tic_sync2)
     - 4,038
     - 785
     - 1,005
     - 1,500
     - ``cal_en_i`` to ``u_framer.count_q[6]``
   * - tic_reg_file
     - 11,952
     - 1,545
     - 844
     - 1,353
     - ``events_i[16]`` to ``count_q[510]``
   * - tic_core_ctrl
     - 1,276
     - 160
     - 536
     - 1,646
     - ``regs_iso_i`` to ``status_o[10]``
   * - tic_qual
     - 184
     - 32
     - 1,169
     - 1,729
     - ``side_i[45]`` to ``line_q[32]``
   * - tic_div
     - 20,246
     - 2,813
     - 195
     - 987
     - ``req_num_i[0]`` to ``num_mag_q[47]``
   * - tic_gain_est
     - 83,419
     - 10,586
     - 418
     - 418
     - ``diff_add_q[272]`` to ``diff_low_q[304]``
   * - tic_off_est
     - 13,491
     - 1,737
     - 825
     - 1,320
     - ``beat_i[305]`` to ``open_q``
   * - tic_skew_est (with tic_skew_est_seq)
     - 18,658
     - 2,709
     - 826
     - 826
     - ``chk_diff_q[160]`` to ``acc_q[527]``
   * - tic_lms (with tic_lms_step)
     - 15,709
     - 2,133
     - 628
     - 1,107
     - ``skew_req_i`` to ``div_chan_o[0]``
   * - skew_filter_d
     - 23,380
     - 3,248
     - 505
     - 676
     - ``taps_i[779]`` to ``g_tap[11].g_used.pair_q[18]``
   * - skew_stage_4
     - 7,624
     - 947
     - 733
     - 740
     - ``filt_i[42]`` to ``prod_q[110]``

No path fails. The paths with the least margin are:

- tic_coef, 190 ps. The bound ``applied_i`` fans out through a buffer tree to
  the bound compare of the load clamp of all 16 channels, then the clamp mux
  into ``store_q``. The input budget covers the register file and core
  control in front of it, so this path must be checked again at the top.
- tic_div, 195 ps. The 48-bit negation of ``req_num_i`` into ``num_mag_q``
  is mapped as a long chain of OR gates and starts after the 625 ps input
  delay. Inside the divider the worst step is ``rem_q`` to ``rem_q`` at
  987 ps.
- tic_gocorr, 418 ps. The registered gain multiply, ``mul_gain_q`` to
  ``prod_q``, is about 36 cells deep, mostly majority cells of the adder
  array.
- tic_gain_est, 418 ps. The low half of the split accumulator,
  ``diff_add_q`` plus ``diff_low_q``.

In tic_top the divider's request comes from the merge of the requests of
tic_skew_est and tic_lms. The longest such path starts at the request valid
flop of tic_skew_est, passes the output gating of tic_lms (about 180 ps, its
``skew_req_i`` to ``div_chan_o`` path), the AND-OR merge and the negation in
tic_div (about 1,240 ps from ``req_num_i`` to ``num_mag_q``). That leaves
roughly 500 ps at the top, so the merge needs no register of its own.

Whole design
------------

``make synth`` runs the synthesis step of the OpenROAD flow on tic_top, with
``syn/config.mk`` and ``syn/constraint.sdc``. ``make synth
SYNTH_TOP=tic_skewcorr`` runs the same step on the skew corrector alone, read
from its own files. The settings are those of the unit runs: the netlist is
flattened, ``SYNTH_ARGS`` is ``-noabc``, RAMs enter through tic_ram_sp as the
fakeram7_256x256 macro, and the clock is 2083 ps at WC. The constraints are
those of the units, and the false paths cover only the ports that the top
has.

When the flow loads the netlist at the end of the step, ``syn/report.tcl``
writes two files to ``reports/asap7/<top>/base`` in the build folder.
``synth_summary.txt`` holds the cell, flop and area totals, the worst setup
path per group, the 20 worst endpoints, the number of failing endpoints and
the worst hold slack. ``synth_timing.rpt`` holds the full paths. Only flop
data pins and outputs are timed, because the reset nets have no buffers
before placement.

We ran tic_skewcorr whole (16 lanes, all four steps) once with ``JOBS=4``,
on a machine shared with simulation and synthesis runs. The run did not
produce a netlist:

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Memory
   * - Front end (``read_slang``)
     - 20 s
     - 0.6 GB
   * - Coarse and fine synthesis of the flattened design, flop mapping
     - 32 min
     - 8.2 GB in Yosys
   * - ABC mapping of 2.59 million simple gates
     - stopped after 40 min
     - 2.2 GB in ABC, 10.5 GB for the run

We stopped the run when the available memory of the machine fell below
6 GB. There are therefore no cell, area or path figures for tic_skewcorr as
a whole. tic_top was not attempted, because it contains tic_skewcorr and
adds the calibration units, so it needs more than the 10.5 GB and 72 minutes
above.

Not measured
------------

- tic_skewcorr as a whole, with its delay lines, windows and the other seven
  filters of each lane. Its run needs more than 10.5 GB and more than
  72 minutes. The two slices above cover its longest filter and its widest
  stage.
- tic_top, and so the paths between units. The 30 % input and output budget
  stands in for them.
