Timing at 480 MHz
=================

The core runs on one 480 MHz clock (2083 ps) on ASAP7. We synthesize the
whole of tic_top with the stock OpenROAD flow and time the netlist at the
slow (WC) corner. The netlist has 2.14 million cells, 82 % of them in the
skew corrector. No data path fails, apart from the paths that start at the
reset synchronizers, which wait for the reset tree. The tightest margin is
230 ps, in tic_qual.

These are post-synthesis, pre-placement figures. The clock is ideal, there
is no wire load from placement and the resets are not yet buffered, so the
margins will shrink after placement.

Whole design
------------

``make synth`` runs the synthesis step of the OpenROAD flow on tic_top with
``syn/config.mk`` and ``syn/constraint.sdc``:

- The front end is ``read_slang``, ``SYNTH_ARGS`` is ``-noabc`` and the
  adder map is empty. RAMs enter through tic_ram_sp as the
  fakeram7_256x256 macro.
- The clock is 2083 ps on ``clk_i`` with 25 ps uncertainty. Inputs and
  outputs have 625 ps (30 % of the period) for setup, and 104 ps and 0 ps
  for hold, a BUFx2 driver on the inputs and 2 fF on the outputs. The reset
  pins, ``ext_interf_i`` (synchronized inside) and ``test_mode_i`` (static)
  are false paths.
- The run is held to 9 GB of address space with ``prlimit``.

``read_slang`` elaborates one module per instance, so the 16 lanes of
tic_skewcorr arrive as 16 copies of each filter and stage. A flat synthesis
of tic_skewcorr alone was stopped at 10.5 GB after 72 minutes in ABC
mapping. ``syn/share_modules.tcl`` runs after the front end and merges the
modules whose RTLIL is the same apart from the name, children before
parents. The 16 copies of a filter become one module with 16 instances, and
the two E2 filters of steps 3 and 4 and the stages of steps 2 and 3 merge
too, because their parameters are equal. The shared filters and stages and
every unit under tic_top keep their hierarchy, and everything inside a unit
is flattened. Each filter is then mapped once. Keeping the unit hierarchy
gives up optimization across unit ports, which a layout by units gives up
as well.

After the netlist is written, ``syn/time_blocks.sh`` times it with OpenSTA
and writes one summary and one path report per block to ``build/top/timing``.
A summary holds the worst setup path per group, the failing endpoints, the
worst hold slack, the ten worst endpoints and, for tic_top, the worst path
of each unit (a path counts for the unit of its end flop). Only flop data
pins and outputs are timed, because the reset nets have no buffers before
placement. ``make synth-flat`` instead continues to the flow's own load of
the netlist, where ``syn/report.tcl`` times the whole design flat and adds
the cells and area of each unit. The cell and path procedures are shared
with the unit runs in ``syn/common.tcl``.

We ran ``make synth`` once, with ``JOBS=3`` on a machine shared with
simulation runs (load average 20 to 30 on 8 cores). The netlist is of
tic_top before tic_capture was instantiated in it.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Peak memory
   * - Front end and module sharing (748 of 824 modules merged)
     - 39 s
     - 0.63 GB
   * - Synthesis and ABC mapping, one module at a time
     - 63 min
     - 1.97 GB
   * - Block timing with OpenSTA, the largest block (tic_top without the
       skew corrector)
     - 157 s
     - 1.45 GB

We also loaded the whole netlist into OpenROAD, as ``make synth-flat``
does. The link of the 2.14 million cells took 113 s, and the process was
stopped by the kernel's out-of-memory handler at 5.8 GB while the timing
graph was built, because the other jobs held the rest of the memory. There
is therefore no flat timing run. ``syn/time_blocks.sh`` times the same
netlist in blocks instead:

- tic_top with tic_skewcorr as a black box. This holds every other unit
  and every path between them, including the divider requests of
  tic_skew_est and tic_lms, and the bank and bound paths of tic_coef.
- tic_skewcorr with its filters and stages as black boxes, which holds the
  delay lines, the windows and the output, with the constraints of a unit.
- Every shared filter and stage on its own, with the constraints of a unit.
  ``filt_i``, ``sample_i`` and ``valid_i`` of a stage come straight from
  flops in the corrector, so they get 104 ps as their maximum input delay
  instead of 625 ps.

The paths that cross the boundary of tic_skewcorr or of a filter are timed
against the 625 ps budget of the side that is not loaded. The paths that
start at a reset synchronizer are reported as their own group. Their
output drives every reset pin of its domain as one unbuffered net, so such
a path carries the delay of a net with tens of thousands of loads, and it
must be timed again once the reset tree is built.

Results
-------

The netlist holds 2,139,055 cells with 291,494 um\ :sup:`2` of cell area.
tic_skewcorr takes 1,749,246 cells (240,188 um\ :sup:`2`), and the other
units 389,809. The counts are from the flow's ``synth_stat.txt``, whose
hierarchy total counts a shared module once for every instance.

.. list-table:: Cells per unit, ``make synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
   * - tic_qual
     - 128,626
     - 16,412
   * - tic_gain_est
     - 83,072
     - 10,545
   * - tic_coef (with tic_coef_builder)
     - 51,783
     - 7,011
   * - tic_gocorr
     - 36,467
     - 4,838
   * - tic_div
     - 20,357
     - 2,823
   * - tic_skew_est (with tic_skew_est_seq)
     - 18,894
     - 2,736
   * - tic_lms (with tic_lms_step)
     - 15,800
     - 2,152
   * - tic_reg_file
     - 15,059
     - 1,922
   * - tic_off_est
     - 13,493
     - 1,728
   * - tic_ingest (with tic_framer, tic_sync2)
     - 4,024
     - 784
   * - tic_core_ctrl
     - 1,206
     - 170
   * - two tic_rst_sync
     - 8
     - 2
   * - tic_top itself
     - 1,020
     - 182
   * - tic_skewcorr, all 16 lanes
     - 1,749,246
     - 240,188

.. list-table:: Cells of tic_skewcorr per instance, ``make synth``
   :header-rows: 1

   * - Part
     - Instances
     - Cells each
     - Area each (um\ :sup:`2`)
   * - D1 on x
     - 16
     - 6,608
     - 907
   * - D2 on s1
     - 16
     - 10,054
     - 1,406
   * - E2 on s1
     - 16
     - 7,030
     - 973
   * - D3 on s2
     - 16
     - 14,022
     - 1,934
   * - E2 on s2 and s3
     - 32
     - 6,948
     - 964
   * - D on s3
     - 16
     - 23,788
     - 3,293
   * - E3 on s3
     - 16
     - 10,650
     - 1,475
   * - step 1 stage
     - 16
     - 2,547
     - 326
   * - step 2 and 3 stages
     - 32
     - 5,153
     - 646
   * - step 4 stage
     - 16
     - 7,474
     - 927
   * - delay lines, windows and output
     - 1
     - 47,246
     - 8,772

A lane takes 106,375 cells, of which 86,048 are in its eight filters. The
D filter on s3 alone is 22 % of the corrector.

.. list-table:: tic_top without the skew corrector, worst setup slack in ps by end unit, ``make synth``
   :header-rows: 1

   * - Unit
     - Slack
     - Worst path
   * - tic_qual
     - 230
     - ``u_qual/side_3_q[49]`` to ``u_qual/hp_acc_q[403]``
   * - tic_gocorr
     - 306
     - ``u_gocorr/mul_sample_q[70]`` to ``u_gocorr/prod_q[169]``
   * - tic_gain_est
     - 357
     - ``u_gain_est/power_low_q[68]`` to ``u_gain_est/power_low_q[99]``
   * - tic_coef
     - 389
     - ``u_core_ctrl/boot_q`` to ``u_coef/store_o[427]``
   * - tic_div
     - 508
     - ``u_skew_est/u_seq.div_req_valid_o`` to ``u_div/num_mag_q[46]``
   * - tic_reg_file
     - 780
     - ``paddr_i[3]`` to ``u_reg_file/prdata_o[3]``
   * - tic_skew_est
     - 893
     - ``u_skew_est/acc_q[432]`` to ``u_skew_est/acc_q[479]``
   * - tic_lms
     - 1,068
     - ``u_lms/index_q[1]`` to ``u_lms/num_q[46]``
   * - tic_off_est
     - 1,265
     - ``u_off_est/acc_q[205]`` to ``u_off_est/acc_q[235]``
   * - tic_ingest
     - 1,376
     - ``u_core_ctrl/boot_q`` to ``u_ingest/u_framer.count_q[16]``
   * - tic_core_ctrl
     - 1,610
     - ``u_core_ctrl/boot_q`` to ``u_core_ctrl/applied_q[165]``
   * - tic_top itself
     - 1,763
     - ``u_core_ctrl/boot_q`` to ``frame_stop_q``

No path ends with negative slack. The worst output path has 1,233 ps and the
worst input path 780 ps. Hold slack is at least 42 ps.

The paths that cross units have room. The divider request from the
sequencer of tic_skew_est through the request merge and the negation in
tic_div has 508 ps, and the path from core control into the store of
tic_coef has 389 ps.

The paths from the two reset synchronizers failed by up to 17,875 ps, at
2,267 endpoints. The worst started at ``u_core_rst_sync/stage_q[2]``, whose
output net has 15,761 loads in this block, and ended at the event counters
of tic_reg_file (``count_q[482]``). Of its 19,894 ps, 17,981 ps were the
unbuffered net, and the logic after the synchronizer took 1,913 ps. The
same held for ``u_regs_rst_sync`` into ``store_o`` of tic_coef. In that
netlist the last synchronizer flop drove both the reset net and the
isolation gate that the logic reads.

Since that run, the last stage of tic_rst_sync is three flops loaded from
the same stage. ``rst_q`` drives only the reset pins of its domain,
``rst_data_q`` gives the reset to the logic that reads it (the enable of
the estimator clock gate), and ``iso_q`` is the isolation flag. The three
carry the ``keep`` attribute, because Yosys merges flops that have the same
input. No data path starts at the root of a reset tree any more. The block
timing still reports every path that starts in tic_rst_sync as the reset
group, which now holds the paths from ``rst_data_q`` and ``iso_q``. These
figures have not been taken again with ``make synth``.

.. list-table:: Skew corrector blocks, worst setup slack in ps, ``make synth``
   :header-rows: 1

   * - Block
     - Slack
     - Flop to flop
     - Worst path
   * - tic_skewcorr without filters and stages
     - 1,265
     - 1,708
     - ``beat_i[319]`` to ``u_x_line`` tap 1
   * - D1 on x
     - 664
     - 1,106
     - ``taps_i`` to ``g_tap[8].g_used.pair_q``
   * - D2 on s1
     - 505
     - 660
     - ``taps_i`` to ``g_tap[12].g_used.pair_q``
   * - E2 on s1
     - 533
     - 990
     - ``taps_i`` to ``g_tap[5].g_used.pair_q``
   * - D3 on s2
     - 502
     - 752
     - ``taps_i`` to ``g_tap[4].g_used.pair_q``
   * - E2 on s2 and s3
     - 527
     - 989
     - ``taps_i`` to ``g_tap[5].g_used.pair_q``
   * - D on s3
     - 505
     - 666
     - ``taps_i`` to ``g_tap[25].g_used.pair_q``
   * - E3 on s3
     - 505
     - 750
     - ``taps_i`` to ``g_tap[6].g_used.pair_q``
   * - step 1 stage
     - 762
     - 764
     - ``filt_i`` to ``prod_q``
   * - step 2 and 3 stages
     - 741
     - 749
     - ``filt_i`` to ``prod_q``
   * - step 4 stage
     - 596
     - 616
     - ``filt_i`` to ``prod_q``

No path of the skew corrector fails. Hold slack is at least 42 ps in every
block. The worst path of every filter is the pair sum from ``taps_i`` into
``pair_q``, which starts after the 625 ps input budget. In the corrector
the taps come from delay line flops through the window's mode select, whose
select flop drives every sample of the window, so the real margin of these
paths is known only after placement. Inside the filters the adder tree
levels leave at least 660 ps.


Layout
------

At 2.14 million cells the core is far past the 40,000 cells up to which a
block is laid out whole, so the release layout is unit by unit. Every unit
is laid out with the config and SDC of the unit runs below
(``syn/units/config.mk`` and ``syn/units/constraint.sdc``), so a layout
reads the same sources and gets the same port budgets and corners as a unit
synthesis. A unit that tic_top instantiates with parameters gets the same
values, which matters only for tic_capture (``CORR_DELAY`` is 50, the
gocorr and skewcorr latencies).

The three units past 40,000 cells and the skew corrector are taken by their
parts. None of them has a parameter that would give a reduced size with
the same kinds of path, because their lane and channel counts come from
tic_pkg. A part is a module of the unit laid out with the parameters the
unit gives it, and the logic of the unit outside its parts is not laid out.

.. list-table:: Units and the blocks that lay them out, ``PNR_UNITS``
   :header-rows: 1

   * - Unit
     - Laid out
     - Blocks
     - Not laid out
   * - tic_ingest
     - whole
     - tic_ingest (with tic_framer and tic_sync2)
     -
   * - tic_gocorr
     - whole
     - tic_gocorr
     -
   * - tic_skewcorr
     - by parts
     - ``skew_filter_d1``, ``skew_filter_d2``, ``skew_filter_e2_s1``,
       ``skew_filter_d3``, ``skew_filter_e2`` (s2 and s3),
       ``skew_filter_d``, ``skew_filter_e3``, ``skew_stage_1``,
       ``skew_stage_2`` (steps 2 and 3), ``skew_stage_4``,
       ``skew_window_x``, ``skew_window_s`` (s1 and s2), ``skew_window_s3``
     - the five delay lines and the saturation count of the output
   * - tic_core_cfg
     - whole
     - tic_core_cfg
     -
   * - tic_qual
     - by parts
     - tic_qual_flags, tic_qual_power (with its two tic_lane_fold),
       tic_qual_reject (with its three tic_qual_spread)
     - the input stage, highpass, lane squares, sub-block control, counts,
       events and batch verdict of tic_qual itself, and its
       tic_batch_window
   * - tic_batch_align
     - whole
     - tic_batch_align
     -
   * - tic_gain_est
     - whole
     - tic_gain_est (with tic_batch_window and tic_lane_fold)
     -
   * - tic_off_est
     - whole
     - tic_off_est
     -
   * - tic_skew_est
     - whole
     - tic_skew_est (with tic_skew_est_seq)
     -
   * - tic_div
     - whole
     - tic_div
     -
   * - tic_lms
     - whole
     - tic_lms (with tic_lms_step)
     -
   * - tic_coef
     - by parts
     - tic_coef_builder
     - the limits, store, last-good copy, build control and banks of
       tic_coef itself
   * - tic_capture
     - whole
     - tic_capture with its fakeram7_256x256 macros
     -
   * - tic_reg_file
     - whole
     - tic_reg_file
     -
   * - tic_core_ctrl
     - whole
     - tic_core_ctrl
     -

The two reset synchronizers, the estimator clock gate and the flops of
tic_top itself are not laid out. The skew corrector's filters, stages and
windows get the parameters of their place in tic_skewcorr (see
``syn/units/config.mk``). The delay lines cannot be taken alone, because
their sample type is a type parameter, which the flow cannot set on a top.
They are flop chains whose only logic is the bubble gate on x. The window
blocks are the windows after the change that gave every lane its own copy
of the mode select.

Since its highpass squares moved into tic_qual, tic_gain_est has 15,591
cells (``make synth-unit-tic_gain_est``), so it is laid out whole.

Flow
~~~~

``make pnr-unit-<unit>`` runs the stock OpenROAD flow on one unit from
synthesis to the final step, in ``build/pnr/<unit>``:

- The floorplan is sized for 40 % utilization, placement density is 0.55
  and the flow places the pins. A skew window has two to four thousand pins
  on a few hundred um\ :sup:`2` of muxes, so its die is sized for its pins
  instead (2 % for the s3 window, 3 % for the others). The only macro is the
  RAM, with a 2 um halo.
- Clock tree synthesis and global routing each repair setup and hold, and
  the hold repair keeps 20 ps of margin (``HOLD_SLACK_MARGIN``). Without
  it, tic_ingest failed hold by 1.6 ps at BC after routing, from
  ``in_phase_q[114]`` to ``mid_phase_q[114]``, because the repair works on
  global route parasitics, which differ from the extracted wires by a few
  ps.
- The final step extracts the routed wires with OpenRCX.
  ``syn/pnr/corners.tcl`` then loads the final database with these
  parasitics and a propagated clock, and reports the worst setup and hold
  path at WC and at BC, the signal nets that have two or more pins and no
  wire, and the slew and capacitance violations.
- ``syn/pnr/summary.py`` writes ``build/pnr/<unit>/summary.txt`` from that
  report, the detailed route log (violations after the last iteration), the
  final report (utilization) and the elapsed time that ends every step log.

The target fails when a figure is missing, a net is open, the router leaves
a violation, or a setup or hold slack is negative at either corner.
``make pnr`` runs every unit of ``PNR_UNITS`` one after the other and fails
when any of them fails. Each run uses two threads and is held to 8 GB of
address space with ``prlimit``.

The target sets ``UNIT_LAYOUT``, which changes two things in the SDC:

- The port delays are taken from the clock pin of one flop of the unit
  (``-reference_pin``) instead of the ideal clock edge. A port then starts
  and ends at a parent flop with the same insertion delay as the unit's own
  flops, at each corner. With the ideal edge, the tree's insertion delay
  exceeds the 104 ps minimum input delay. The first tic_ingest run stopped
  in clock tree synthesis, where the resizer had put 1,443 hold buffers on
  registered inputs, reached its buffer limit, and still failed hold by
  16 ps.
- ``rst_ni`` is timed as a data input, which adds recovery and removal
  checks at every flop with an asynchronous reset. A unit's reset comes
  from a reset synchronizer flop in tic_top, and the flow builds the reset
  tree. Synthesis runs still leave the reset untimed.

Every other input has 625 ps maximum and 104 ps minimum delay, every output
625 ps and 0 ps, and ``ext_interf_i`` stays a false path. An input that a
flop of the parent drives directly gets 104 ps as its maximum delay too
(``flops_<unit>`` in the config), which holds for the registered inputs of
the skew stages and windows and for the squares that tic_gain_est takes
from tic_qual.

Results
~~~~~~~

Every figure below is from ``build/pnr/<block>/summary.txt`` of one run
of ``make pnr-unit-<block>``, on a machine shared with simulation runs
(load average 10 to 23 on 8 cores, three layouts at a time). Slack is in ps
after routing, with extracted parasitics. Cells after layout count the
clock, hold, reset and I/O buffers and the tie cells, but not fillers and
taps. Utilization is of the core area. Wall time is the sum of the flow
steps, and peak memory is the largest of the steps. tic_ingest is from an
earlier run, and its sources and SDC have not changed since. Every other
row is of the RTL that gives every reset domain its own reset flop and
every skew window its own mode select per lane.

.. list-table:: Block layouts, ``make pnr-unit-<block>``
   :header-rows: 1

   * - Block
     - Cells, synthesis
     - Cells, layout
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Open nets
     - DRC
     - Wall time
     - Peak memory
     - Result
   * - tic_core_ctrl
     - 1,225
     - 1,801
     - 50 %
     - 413.0
     - 71.2
     - 629.9
     - 18.1
     - 0
     - 0
     - 26 min
     - 1.3 GB
     - PASS
   * - tic_ingest
     - 4,024
     - 8,156
     - 55 %
     - 823.1
     - 62.4
     - 1100.7
     - 16.0
     - 0
     - 0
     - 36 min
     - 2.6 GB
     - PASS
   * - tic_core_cfg
     - 1,280
     - 1,993
     - 51 %
     - 373.9
     - 68.2
     - 598.8
     - 17.2
     - 0
     - 0
     - 21 min
     - 1.5 GB
     - PASS
   * - skew_filter_e2
     - 6,948
     - 7,022
     - 42 %
     - 446.1
     - 62.8
     - 973.6
     - 18.3
     - 0
     - 0
     - 49 min
     - 2.7 GB
     - PASS

No slew or capacitance violation is left in these blocks.

In tic_core_ctrl and tic_core_cfg the worst setup path at both corners
runs from ``regs_iso_i`` to an output (``coef_ok_o`` and ``batch_cfg_o``),
an input-to-output path that spends 1,250 ps of the period in the two port
budgets. The worst hold is flop to flop at both corners, from
``apply_active_q`` to the flop of ``commit_done_o`` and from
``qual_prev_q`` to ``qual_cfg_o``.

In tic_ingest the worst setup path at both corners is the recovery check of
an input flop from ``rst_ni``. The worst hold is from ``osc_phase_i`` into
its input flop at WC and the flop-to-flop step from ``mid_q`` into the
framer's output beat at BC. In an earlier run the 20 ps hold margin cost
1,338 hold buffers, most of them in clock tree synthesis, and the unit grew
from 6,818 cells without margin to 8,135.

``skew_filter_e2`` is the E2 filter of steps 3 and 4, placed 32 times. Its
worst setup path at both corners is the pair sum from ``taps_i`` into
``pair_q``, after the 625 ps input budget. The worst hold is from a pair
register into the first level of the adder tree. The filter has no reset.

Runs that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~

Detailed routing took most of the time of every run. A block of 13,000 to
23,000 cells spent 35 to 55 minutes in global routing and more than an
hour in detailed routing on the loaded machine. These runs have no
summary, and their slack after global routing below is the flow's own
estimate in ``5_global_route.rpt``, not a figure after extraction.

- ``skew_filter_d`` (23,380 cells) was stopped in the first iteration of
  detailed routing, 2 h 7 min after its start, because it could not end in
  the time left. After global routing its worst setup slack was 359 ps,
  from ``taps_i`` into ``pair_q``, and no path failed.
- tic_div (20,246 cells) was stopped in the pin access of detailed routing
  for the same reason. After global routing its worst setup slack was
  27.7 ps, from ``req_num_i`` through the negation into ``num_mag_q[47]``.
  This path may fail after extraction. It spends the 625 ps input budget
  before a 48-bit negation, and a registered request in tic_div would give
  it the whole period.
- tic_off_est (13,178 cells), ``skew_window_s`` and tic_batch_align were
  stopped in the final report, in detailed routing and in pin placement,
  when their processes were ended with the shell that started them. After
  global routing the worst setup slack was 672 ps in tic_off_est and
  905 ps in ``skew_window_s``.
- ``skew_window_s3`` ran twice with the 40 % floorplan, and both runs
  stopped at pin placement, because 4,259 pins need a die edge of 409 um and
  the die had 113 um. The die of every window is now sized for its pins,
  and ``skew_window_s3`` has used its two attempts.

Every other block of ``PNR_UNITS`` has not been run: the filters D1, D2, E2
on s1, D3 and E3, the three stages, ``skew_window_x``, tic_gocorr, the
three parts of tic_qual, tic_gain_est, tic_skew_est, tic_lms,
tic_coef_builder, tic_capture and tic_reg_file. ``make pnr`` has not been
run as a whole, and it fails while any block has no passing summary.

Unit runs
---------

``make synth-units`` synthesizes single units as their own tops from the
same file list, with ``syn/units/config.mk`` and ``syn/units/constraint.sdc``
(the constraints of the top), three at a time, and writes
``build/synth/<unit>/summary.txt``. It is a quick check while a unit is
being changed. The filters, stages and windows of tic_skewcorr are units of
their own, for example:

- ``skew_filter_d`` is tic_skew_filter with ``KIND = FILTER_D``,
  ``IN_W = 19``, ``IN_FRAC = 2`` and ``LEVELS = 4``, the 61-tap D filter on
  s3.
- ``skew_stage_4`` is tic_skew_stage with ``PRODUCTS = 3``, ``OUT_W = 16``
  and ``OUT_SHIFT = 19``, the step 4 multiply-and-sum. Its ``filt_i``,
  ``sample_i`` and ``valid_i`` come straight from flops in the corrector, so
  they get 104 ps as their maximum input delay instead of 625 ps.

A unit run charges 625 ps to every input, which the whole design replaces
with the real path. The figures above are from ``make synth``.
