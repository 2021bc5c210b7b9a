Timing at 480 MHz
=================

The core runs on one 480 MHz clock (2083 ps) on ASAP7. We synthesize the
whole of tic_top with the stock OpenROAD flow and time the netlist at the
slow (WC) corner, block by block. The netlist of commit e8af83f has 2.08
million cells, 84 % of them in the skew corrector. No path
fails, the paths from the reset synchronizers included, and the tightest
margin is 195 ps, in tic_qual. Every connection between two blocks is also
checked against one period with an allowance for the wire between them, and
every port of a block that is laid out on its own against its budget in
the unit SDC. Every connection and every port passes (see "Run on the
present RTL" under "Port budgets"). The detailed figures below are of the
earlier run on commit 7d3a496.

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

Block timing
~~~~~~~~~~~~

A flat timing run of the whole netlist does not fit the machine. We loaded
it once into OpenROAD, as ``make synth-flat`` does. The link of the 2.14
million cells of an earlier netlist took 113 s, and the kernel's
out-of-memory handler stopped the process at 5.8 GB while the timing graph
was built, because the other jobs held the rest of the 24 GB.
``syn/time_blocks.sh`` therefore times the netlist in blocks with OpenSTA,
the two large ones side by side, and writes a summary, a path report and
the port figures of each block to ``build/top/timing``:

- tic_top with tic_skewcorr as a shell. This holds every other unit and
  every path between them, including the divider requests of tic_skew_est
  and tic_lms, the bank and bound paths of tic_coef and the isolation paths
  of the reset synchronizers.
- tic_skewcorr with its filters and stages as shells, which holds the delay
  lines, the windows and the output, with the constraints of a unit.
- Every shared filter and stage on its own, with the constraints of a unit.
  ``filt_i``, ``sample_i`` and ``valid_i`` of a stage come straight from
  flops in the corrector, so they get 104 ps as their maximum input delay
  instead of 625 ps.

A shell keeps the ports of its module and drives every output bit from a
flop of its own, so the paths that leave it are timed from a clock edge, as
from a registered output. The filters, the stages and the corrector drive
their outputs from flops (output figures of 81 to 125 ps in their own
runs), so the shell flop stands close to the real driver. The paths into a
shell end unconstrained in that block and are left to the budget check
below, which adds the input figures of the module's own run: the units of
tic_top into the corrector, and the windows and coefficient select of the
corrector into its filters and stages.

A summary holds the worst setup path per group, the failing endpoints, the
worst hold slack, the ten worst endpoints and, for tic_top, the worst path
of each unit (a path counts for the unit of its end flop). Only flop data
pins and outputs are timed. The recovery and removal checks of the
asynchronous resets are left to layout, because the reset nets have no
buffers before placement. The paths that start in tic_rst_sync are also
reported as a group of their own (``reset_sync`` in the summary, and
``top_reset.rpt``). ``make synth-flat`` instead continues to the flow's own
load of the netlist, where ``syn/report.tcl`` times the whole design flat
and adds the cells and area of each unit. The cell and path procedures are
shared with the unit runs in ``syn/common.tcl``.

We ran ``make synth`` on commit 7d3a496 with ``JOBS=2`` on a machine
shared with simulation and layout runs (load average 11 to 30 on 8 cores).

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Peak memory
   * - Front end and module sharing (750 modules merged)
     - 38 s
     - 0.63 GB
   * - Synthesis and ABC mapping, one module at a time
     - 81 min
     - 1.70 GB
   * - Block timing with OpenSTA, all blocks and the budget check
       (``make synth-timing``)
     - 14 min
     - not measured

Results
-------

The netlist holds 2,088,530 cells with 293,444 um\ :sup:`2` of cell area.
tic_skewcorr takes 1,755,403 cells (240,971 um\ :sup:`2`), and the other
units 333,127. The counts are from the flow's ``synth_stat.txt``, whose
hierarchy total counts a shared module once for every instance.

.. list-table:: Cells per unit, ``make synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
   * - tic_qual
     - 128,202
     - 16,404
   * - tic_coef (with tic_coef_builder)
     - 52,652
     - 7,117
   * - tic_gocorr
     - 36,171
     - 4,815
   * - tic_div
     - 21,028
     - 2,913
   * - tic_skew_est (with tic_skew_est_seq)
     - 18,104
     - 2,656
   * - tic_reg_file
     - 18,100
     - 2,220
   * - tic_lms (with tic_lms_step)
     - 15,459
     - 2,120
   * - tic_gain_est
     - 14,988
     - 2,012
   * - tic_off_est
     - 13,272
     - 1,714
   * - tic_capture (three fakeram7_256x256 macros, 8,261 um\ :sup:`2`)
     - 7,583
     - 9,168
   * - tic_ingest (with tic_framer, tic_sync2)
     - 4,135
     - 798
   * - tic_core_cfg
     - 1,280
     - 197
   * - tic_core_ctrl
     - 1,237
     - 172
   * - tic_batch_align
     - 767
     - 147
   * - two tic_rst_sync
     - 10
     - 3.2
   * - tic_clock_gate
     - 1
     - 0.3
   * - tic_top itself
     - 138
     - 18
   * - tic_skewcorr, all 16 lanes
     - 1,755,403
     - 240,971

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
     - 10,503
     - 1,453
   * - E2 on s1
     - 16
     - 7,030
     - 973
   * - D3 on s2
     - 16
     - 13,579
     - 1,899
   * - E2 on s2 and s3
     - 32
     - 6,948
     - 964
   * - D on s3
     - 16
     - 24,032
     - 3,310
   * - E3 on s3
     - 16
     - 10,650
     - 1,475
   * - step 1 stage
     - 16
     - 2,529
     - 325
   * - step 2 and 3 stages
     - 32
     - 5,153
     - 646
   * - step 4 stage
     - 16
     - 7,611
     - 945
   * - delay lines, windows and output
     - 1
     - 47,499
     - 8,817

A lane takes 106,744 cells, of which 86,298 are in its eight filters. The
D filter on s3 alone is 22 % of the corrector.

.. list-table:: tic_top without the skew corrector, worst setup slack in ps by end unit, ``make synth``
   :header-rows: 1

   * - Unit
     - Slack
     - Worst path
   * - tic_qual
     - 195
     - ``u_qual/square_side_o[50]`` to ``u_qual/bb_snap_q[271]``
   * - tic_coef
     - 349
     - ``u_regs_rst_sync/iso_o`` to ``u_coef/store_o[753]``
   * - tic_gocorr
     - 399
     - ``u_gocorr/mul_sample_q[38]`` to ``u_gocorr/prod_q[100]``
   * - tic_gain_est
     - 401
     - ``u_qual/square_side_o[64]`` to ``u_gain_est/u_window.open_q``
   * - tic_div
     - 644
     - ``u_div/req_num_q[0]`` to ``u_div/num_mag_q[47]``
   * - tic_reg_file
     - 785
     - ``u_core_ctrl/cal_state_o[0]`` to ``u_reg_file/count_q[318]``
   * - tic_skew_est
     - 837
     - ``u_skew_est/acc_q[288]`` to ``u_skew_est/acc_q[335]``
   * - tic_ingest
     - 923
     - ``u_core_ctrl/cal_state_o[0]`` to ``u_ingest/u_framer.linger_q[5]``
   * - tic_lms
     - 965
     - ``u_lms/read_store_q[0]`` to ``u_lms/skew_error_q[18]``
   * - tic_core_ctrl
     - 983
     - ``u_core_ctrl/cal_state_o[0]`` to ``u_core_ctrl/applied_q[145]``
   * - tic_capture
     - 1,058
     - ``u_core_ctrl/cal_state_o[0]`` to ``u_capture/raw_count_q[7]``
   * - tic_core_cfg
     - 1,136
     - ``u_core_ctrl/cal_state_o[0]`` to ``u_core_cfg/qual_cfg_o[100]``
   * - tic_off_est
     - 1,146
     - ``u_gocorr/beat_o[306]`` to ``u_off_est/u_window.open_q``
   * - tic_batch_align
     - 1,253
     - ``u_core_ctrl/cal_state_o[0]`` to ``u_batch_align/stop_q``
   * - tic_rst_sync, both
     - 1,931
     - ``stage_q[1]`` to ``iso_o``

No path ends with negative slack. The worst output path has 1,233 ps and the
worst input path 830 ps. Hold slack is at least 22.7 ps.

The last stage of tic_rst_sync is two flops. ``rst_q`` drives only the
reset pins of its domain, and ``iso_q`` is the isolation flag, which also
holds the estimator clock gate open through a core reset. The block timing
follows the net of each ``rst_q`` through buffers and inverters and fails
on any load that is not the reset or set pin of a flop. In the netlist the
two ``rst_q`` flops reach 17,649 reset pins and no data pin, so no data path
starts at the root of a reset tree. The reset group holds the paths from
the other flops of the synchronizers, and none of them fails. The worst,
349 ps, runs from ``u_regs_rst_sync/iso_o`` through the isolation of core
control into the store of tic_coef. An earlier netlist, in which the last
synchronizer flop drove the reset net as well, failed by up to 17,875 ps at
2,267 endpoints on these paths.

.. list-table:: Skew corrector blocks, worst setup slack in ps, ``make synth``
   :header-rows: 1

   * - Block
     - Slack
     - Flop to flop
     - Worst path
   * - tic_skewcorr without filters and stages
     - 1,265
     - 1,757
     - ``beat_i[320]`` to ``u_x_line.taps_o[261]``
   * - D1 on x
     - 664
     - 1,106
     - ``taps_i`` to ``g_tap[2].g_used.pair_q``
   * - D2 on s1
     - 505
     - 806
     - ``taps_i`` to ``g_tap[1].g_used.pair_q``
   * - E2 on s1
     - 533
     - 990
     - ``taps_i`` to ``g_tap[5].g_used.pair_q``
   * - D3 on s2
     - 522
     - 666
     - ``taps_i`` to ``g_tap[15].g_used.pair_q``
   * - E2 on s2 and s3
     - 527
     - 989
     - ``taps_i`` to ``g_tap[5].g_used.pair_q``
   * - D on s3
     - 505
     - 716
     - ``taps_i`` to ``g_tap[19].g_used.pair_q``
   * - E3 on s3
     - 505
     - 750
     - ``taps_i`` to ``g_tap[12].g_used.pair_q``
   * - step 1 stage
     - 762
     - 764
     - ``filt_i`` to ``prod_q``
   * - step 2 and 3 stages
     - 741
     - 749
     - ``filt_i`` to ``prod_q``
   * - step 4 stage
     - 621
     - 621
     - ``coef_q`` to ``prod_q``

No path of the skew corrector fails. Hold slack is at least 25.7 ps in every
block. The worst input path of every filter is the pair sum from ``taps_i``
into ``pair_q``, which starts after the 625 ps input budget. The budget
check below replaces that budget by the real path from the window. Inside
the filters the adder tree levels leave at least 666 ps.

Budgets between blocks
----------------------

Every unit, and every filter and stage of the skew corrector, is laid out
with 625 ps on the far side of each port. A connection between two blocks
therefore allows 1,458 ps on each side, and two layouts that pass can still
miss 480 MHz together. ``make synth`` checks every connection between
blocks with figures taken from the block timing:

- The output figure of a port is the worst arrival at its driver, from the
  clock edge that launches it.
- The input figure of a port is the period less the worst required time at
  its loads inside the receiving block. This is the path to the capturing
  flop with its setup time and the 25 ps clock uncertainty.
- A connection fits when the two figures and a wire allowance of 300 ps add
  up to no more than the period (2083 ps). The allowance stands for the
  route and its repeaters between two blocks, which synthesis does not see.

``syn/port_figures.tcl`` writes the figures of every bit at the end of each
block run, into a ``.ports`` file beside the summary. The connections are
read from the netlist as OpenSTA links it: every pin of a unit or shell in
the top block and every pin of a filter or stage in the corrector block.
A shell takes the figures of its module's own run. An input of the
corrector that reaches a filter or stage without a flop gets the path to
it added to the input figure of that filter or stage, and an output that a
stage drives gets the stage's output figure in place of the shell flop.
``syn/budget_check.py`` adds the figures up and writes
``build/top/timing/budget.txt``, one line per connection, with the 16 lanes
merged. ``make synth`` fails when a connection does not fit or one of its
sides has no figure.

Some bits are counted but not checked: bits from a reset synchronizer into
reset pins (the release is timed in layout), constants, ports of tic_top
(they have the budget of the top), inputs that drive nothing, and the paths
inside the corrector that start at its own inputs, which are checked as
part of the connection in tic_top. When the output figure of a connection
starts in a block other than its driver, the path runs through the driver
without a flop, and the report names the block where it starts.

Results
~~~~~~~

``make synth`` checked 187 connections on the synthesis figures, and none
fails. The tightest are below, in ps, with the limit at 1,783 ps (2083 ps
less the 300 ps wire allowance).

.. list-table:: Tightest connections between blocks, ``make synth``
   :header-rows: 1

   * - Driver
     - Receiver
     - Output
     - Input
     - Sum
   * - ``u_core_ctrl/applied_o``, from the isolation flag
     - ``u_coef/applied_i``
     - 384
     - 1,371
     - 1,734
   * - ``u_regs_rst_sync/iso_o``
     - ``u_core_ctrl/regs_iso_i``
     - 106
     - 1,628
     - 1,734
   * - ``u_qual/square_side_o``
     - ``u_gain_est/side_i``
     - 843
     - 869
     - 1,682
   * - ``u_reg_file/req_o``
     - ``u_core_ctrl/req_i``
     - 131
     - 1,436
     - 1,544
   * - ``u_core_ctrl/rollback_o``
     - ``u_coef/rollback_i``
     - 132
     - 1,383
     - 1,515
   * - ``u_reg_file/ovr_o``
     - ``u_coef/ovr_i``
     - 416
     - 1,153
     - 1,503
   * - E3 filter on s3 (``filt_o``)
     - step 4 stage (``filt_i``)
     - 103
     - 1,357
     - 1,460

Twenty-two connections run through a unit without a flop. The divider
request of tic_skew_est passes through tic_lms into the merge of tic_top,
the hold, abort and cause of tic_qual start at the calibration state of
core control, and the batch settings of tic_core_cfg and the applied
settings, coefficient flag and status of core control start at the
isolation flag of the register file's reset synchronizer or in tic_coef.
Of the 89,929 bits seen, 587 come from ports of tic_top, 167 are
constants, 15 go to reset pins, 5,786 drive nothing and 2,304 start at
inputs of the corrector, and none of these is checked.

Port budgets
~~~~~~~~~~~~

A unit layout sees only the delay outside each of its ports, and it may
use the rest of the period on its own side. The unit SDC sets that delay
to 625 ps (30 % of the period) by default, to 104 ps at the inputs that
``syn/units/config.mk`` lists as driven straight from a flop (``flops_``),
and to a figure of its own at the ports named in a ``port_budget`` line.
The budget check reads the same SDC and config, and it checks every port
bit of the blocks that are laid out on their own:

- The figure of the port's own side must fit its share of the period: the
  input figure must not exceed the period less the delay outside, and the
  output figure plus the 25 ps clock uncertainty must not either.
- A connection with a budget of its own on either side must compose. The
  shares of both sides (the period less the delay outside each port) and
  the wire allowance must add up to no more than one period. A side that
  is not laid out (tic_top itself, the reset synchronizers and the clock
  gate) counts with its synthesis figure.
- A path that runs through a unit without a flop counts, at the output of
  that unit, the delay outside the input it enters by plus its path through
  the unit. Such an output must have a budget of its own, or the check
  fails.
- A budget line that matches no port fails.

With the default on both sides, a connection allows 1,458 ps on each side,
so two layouts that pass can still miss the period together. Those
connections rely on the synthesis figures of the check above. A path that
runs through a unit without a flop crosses two wires in one period, and
there the default leaves the three blocks no common bound, so its ports get
budgets of their own:

.. list-table:: Budgets of their own in ``syn/units/constraint.sdc``, ps outside the port
   :header-rows: 1

   * - Path
     - Start
     - Unit crossed
     - Receivers
   * - Divider request, which tic_lms passes on while it yields
     - tic_skew_est, ``div_*`` outputs 1,883
     - tic_lms, ``skew_req_i`` 520, ``div_*`` outputs 1,323
     - tic_div, ``req_*`` inputs 1,210
   * - Hold, abort and cause, gated by the calibration state
     - tic_core_ctrl, ``cal_state_o`` 1,853
     - tic_qual, ``cal_state_i`` 550, ``hold_o`` 900, ``abort_o`` 1,000,
       ``cause_o`` 1,050
     - ``hold_i`` of tic_ingest, tic_core_cfg, tic_batch_align and
       tic_core_ctrl 1,500, ``abort_i`` of tic_ingest and tic_core_ctrl
       and the abort trigger of tic_capture 1,400, the abort and cause
       bits of ``events_i`` of tic_reg_file 1,400 and 1,340
   * - Batch settings, passed on from the register file until its isolation
       flag rises
     - ``batch_cfg_o`` of tic_reg_file 1,903, the isolation flag from its
       synchronizer flop
     - tic_core_cfg, ``regs_iso_i`` and ``batch_cfg_i`` 500,
       ``batch_cfg_o`` 1,340
     - tic_ingest, ``batch_cfg_i`` 1,060
   * - Applied settings, passed on from the register file while core
       control boots, the coefficient flag and the status
     - ``req_o`` of tic_reg_file 1,903, ``bank_sel_o`` and ``epoch_o`` of
       tic_coef 1,783, the isolation flag
     - tic_core_ctrl, ``regs_iso_i`` 420, ``req_i`` 500, ``bank_sel_i``
       and ``epoch_i`` 620, ``run_cfg_o`` 1,283, ``coef_ok_o`` 1,340,
       ``status_o`` 1,203
     - ``applied_i`` of tic_coef 700, the enables, mode and stage
       settings of tic_ingest, tic_core_cfg, tic_batch_align and tic_lms
       1,120, ``coef_ok_i`` of
       tic_gocorr 1,060, ``status_i`` of tic_reg_file 1,200

The outputs that start such a path leave a flop, and their budgets leave
the unit 180 to 300 ps, so their other receivers keep the default. The
shares of a connection with budgets add up to 2,076 ps at most, and the
rest of the margin shows in the figure of each side against its share.

The check covered 243 ports of laid-out blocks and 61 connections with a
budget of its own. Every port fits its share, the tightest with 12 ps to
spare (``applied_i`` of tic_coef and ``coef_ok_o`` of core control). One
connection fails:

.. list-table:: Failing connection of the port budget check, ``make synth``
   :header-rows: 1

   * - Connection
     - Driver share
     - Wire
     - Receiver share
     - Sum
   * - ``u_core_ctrl/applied_o`` into ``u_coef/applied_i``
     - 800
     - 300
     - 1,383
     - 2,483

While core control boots, ``applied_o`` is the request of the register
file (``req_i``), selected by the isolation flag. The path therefore runs
from the flag's synchronizer flop (or from ``req_o`` of tic_reg_file) over
a wire into tic_core_ctrl, through its select (278 ps), and over a second
wire into the store logic of tic_coef, which needs 1,371 ps from
``applied_i`` to its flops. With the smallest shares that still hold both
sides (106 ps for the flag, 709 ps for core control) the chain needs
2,380 ps of the 2,083 ps period. It fits with one wire allowance (1,734 ps
above) but not with two, so ``make synth`` fails. A flop on the applied
settings at either end would end the path, at the cost of a clock of
latency on every change of the applied settings. The budgets in the SDC
give tic_coef the share its figure needs and core control 800 ps.

After commit 7d3a496, tic_coef takes its applied settings from
``coef_applied_o``, the flop of core control behind the select, in place of
``applied_o``, which ends this path. ``coef_applied_o`` has a budget of
1,700 ps, which leaves the flop 383 ps and composes with the share of
``applied_i``. ``make synth`` has not been run on that RTL, so neither the
end of the failure nor this budget has been checked on a netlist.

Run on the present RTL
~~~~~~~~~~~~~~~~~~~~~~

The last ``make synth`` ran on commit e8af83f, on a machine shared with
four layouts and test runs. It took 79 minutes of synthesis at a peak of
1.70 GB, then 17 minutes of block timing. The netlist has 2,079,508 cells
and 292,128 um\ :sup:`2` of cell area. No path fails at WC. The worst setup
slack is 195 ps in tic_qual (``square_side_o`` into ``bb_snap_q``) and
482 ps in the corrector (filter D3 of step 2, with D2 at 494 ps and D and
E3 at 505 ps). The worst path from a reset synchronizer has 1,269 ps, the
two reset tree roots drive 17,634 reset pins and no data pin, and the worst
hold slack is 22.7 ps. The budget check passes with 187 connections, 61 of
them with budgets of their own, and 244 ports. The worst connection is
``square_side_o`` of tic_qual into tic_gain_est, 1,682 ps with the wire
allowance, and the tightest budgeted one is ``cause_o`` of tic_qual into
``events_i`` of tic_reg_file, 2,076 ps. Main has since replaced
``applied_o`` of core control by the narrower ``run_cfg_o`` and named some
widths, and ``make synth`` has not been run on that RTL.

The run before it, on commit 06223ff, is described next.
The netlist has 2,085,316 cells and 293,028 um\ :sup:`2` of cell area. No
path fails at WC. The worst setup slack is 195 ps in tic_qual (from
``square_side_o`` into its broadband snapshot) and 505 ps in the filters
D2, D3 and E3 of the corrector. The worst path from a reset synchronizer
has 1,269 ps, the two reset tree roots drive 17,634 reset pins and no data
pin, and the worst hold slack is 22.7 ps. The path through core control
into tic_coef is gone, and ``coef_applied_o`` into tic_coef needs 1,451 ps
of its connection.

The budget check then failed on one port only: ``cause_o`` of tic_qual
needed 1,035 ps, 2 ps over the share that its budget of 1,050 ps left it.
Its budget is now 1,040 ps, and the budget of the seven ``events_i`` bits
of tic_reg_file that it drives is 1,350 ps instead of 1,340 ps, which
leaves tic_reg_file 30 ps over its need of 703 ps and the connection 7 ps
under one period. With these budgets the check passes on the same timing
figures: 187 connections, 61 of them with budgets of their own, and 244
ports, none failing. The worst connection is ``square_side_o`` of tic_qual
into tic_gain_est, 1,682 ps with the wire allowance.

The units that changed after commit 7d3a496 were synthesized on their own
with these budgets on commit 8b3cf37. Every path meets its constraint, and
the tightest are those at the ports with budgets of their own. The logic of
tic_top itself, which also changed, is not covered by a unit run.

.. list-table:: Unit runs with the port budgets, commit 8b3cf37
   :header-rows: 1

   * - Target
     - Cells
     - Worst slack (ps)
     - Worst path
   * - ``make synth-unit-tic_core_ctrl``
     - 1,424
     - 26.8
     - ``regs_iso_i`` to ``coef_ok_o``
   * - ``make synth-unit-tic_ingest``
     - 4,115
     - 72.0
     - ``hold_i`` to ``u_framer.count_q[17]``
   * - ``make synth-unit-tic_reg_file``
     - 18,045
     - 15.3
     - ``req_o[120]`` from its flop to the port

After these runs, core control's ``applied_o`` was narrowed to
``run_cfg_o``, which carries only the mode, calibration enable and stage
controls that the other units read, and keeps the budget of ``applied_o``.
Neither ``make synth`` nor a unit run has been repeated on that RTL.

Gate-level simulation
---------------------

Both gate-level runs take the netlist of ``make synth`` with the ASAP7 RVT
cell models of the platform (the five ``*_RVT_TT_*.v`` files and
``empty.v`` in ``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and a model of
fakeram7_256x256 in ``dv/gate/fakeram7_256x256.v``. The RAM model writes
whole words and returns the old word during a write, as tic_ram_sp does,
and gives X while ``ce_in`` is low or when the address or write enable is
unknown. The cell models have no delays in these runs, so they check the
function of the netlist, not its timing. Neither target runs in CI.

Neither simulator holds the whole netlist. Icarus reached 9.45 GB in
elaboration of an earlier netlist and was still growing, a flat Verilator
build stopped at 10 GB, and Verilator's own hierarchical mode, which first
elaborates the whole design, stopped with ``std::bad_alloc`` at the 6 GB
limit of ``make gatesim``. A flat Verilator build of the netlist of commit
06223ff with the skew filters and stages at word level, as in
``make gatesim-x`` (0.38 million cells), was stopped after 51 minutes (27
minutes of CPU on the shared machine), in which Verilator had held 4.3 GB and
written no C++ yet. Each target therefore runs a part of the netlist at
cell level, as listed below, and takes the rest from the same RTL.

``make gatesim``
~~~~~~~~~~~~~~~~

``dv/gate/split_modules.py`` writes every module of the netlist to a file
of its own, and ``dv/gate/gatesim.sh`` builds each of them into a library
with ``verilator --lib-create``, children before parents. A parent is built
against the wrappers of its children only, so a shared skew filter is built
once for its 16 lanes and no process holds more than one module. Each
process is held to 6 GB of address space. The cells turn into much C++
(the 52,652 cells of tic_coef gave 69 MB in 499 files), so the libraries
are compiled at ``-O0``. ``GATE_RTL`` names units that are taken from
``rtl/`` instead, each inside a wrapper with the ports of its netlist
module.

The testbench is ``dv/tb/tic_tb.sv`` with ``TIC_GATE_LEVEL`` defined,
linked to the library of tic_top, and it runs one top-level test
(``GATE_TEST``, ``bypass`` with seed 41 by default) against the reference
model of the RTL run. The RTL testbench reads the swap, bank select, epoch,
store and banks of u_coef and the guard, hold, abort and last-beat events
of u_ingest by hierarchical names, and binds cover modules into
tic_reg_file, tic_core_ctrl and tic_capture. The gate testbench is the same
top with the ports of tic_top only and no binds, and it clears the
scoreboard's ``design_probes``. Each swap is then checked on the output
stream alone (the epoch in TUSER and every beat against the model), without
the comparison with the store of u_coef. The calibration model follows the
guard starts of the framer, so only tests under host control run at gate
level. A run fails on a failing test and on any assertion of the design,
as in ``dv/run_tests.sh``.

The design's assertions are armed as in the RTL run, once both reset pins
have been low for four clocks. ``$assertoff`` in the testbench reaches the
assertions inside the libraries too, which a small case of one library
confirmed. Earlier gate-level runs armed the assertions from time 0, so the
RTL units checked the random state of their flops before any reset and
fired. This is what disturbed the build in which every unit came from RTL
(49 assertions). With the assertions armed from reset the same build fires
none and gives the stream of the RTL run. The order of evaluation across
the libraries was also tried on a small case, a library holding a flop
chain across two child libraries and a flop on the gated clock of a third,
and it gave the same values as a flat build.

``make gatesim-x``
~~~~~~~~~~~~~~~~~~

``make gatesim-x`` builds ``dv/gate/tic_gate_x_tb.v`` with Icarus, which
starts every net and flop at X. ``dv/gate/netlist.sh`` replaces the shared
modules named in ``GATE_WORD`` by word-level netlists of the same RTL that
Yosys writes from lane 0 of tic_skewcorr (``dv/gate/filters.tcl``). By
default these are the seven filter modules (66 % of the cells, no reset and
no control) and the three stage modules (16 %). The delay lines, windows
and output of the corrector and every other unit stay at cell level, about
0.38 million cells. The converter sends a known ramp from the start and
APB is idle between reads. The testbench applies four resets, each four
clocks long, the shortest pulse that "Resets" in ``doc/interface.rst``
allows:

.. list-table::
   :header-rows: 1

   * - Step
     - Pins low
     - Reads, the first with its setup phase in the first clock after the release
   * - Power-up
     - ``rst_ni`` and ``presetn_i``
     - ``CTRL``, then ``STATUS``
   * - Core reset
     - ``rst_ni``
     - ``LIVE_GAIN[0]``, then ``STATUS``
   * - Register file reset
     - ``presetn_i``
     - ``CTRL``, then ``STATUS``
   * - Both again
     - ``rst_ni`` and ``presetn_i``
     - ``LIVE_GAIN[0]``, then ``STATUS``

From the release of the pins until the next reset starts, 120 clocks after
the reads and so past the 53 clocks of latency, ``m_axis_tvalid_o``,
``m_axis_tuser_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are sampled
50 ps before every rising edge, and ``prdata_o`` in the clock in which a
read completes. The target fails on any unknown bit, on a read that is not
answered within 16 clocks, or when fewer than eight reads complete. It is
held to 10 GB of address space.

Results
~~~~~~~

``make gatesim-x`` ran on the netlists of commits 7d3a496 and 4256932.
``make gatesim`` ran on the netlists of commits 06223ff and e8af83f, with
the design's assertions armed from reset. The last run took the units named
in ``GATE_RTL`` from the RTL of e8af83f, the commit of the netlist, and the
testbench and scripts from main at 7db79d9. The build time of
``make gatesim`` is given for the libraries and then the testbench.

.. list-table:: Gate-level runs
   :header-rows: 1

   * - Target and part at cell level
     - Netlist
     - Outcome
     - Build
     - Run
   * - ``make gatesim-x``, all but the skew filters and stages
     - 4256932
     - PASS, 524 clocks, 8 reads, no unknown bit on a control output
     - 603 s
     - 724 s
   * - ``make gatesim-x``, all but the skew filters and stages
     - 7d3a496
     - PASS, the same reads and values
     - 391 s
     - 583 s
   * - ``make gatesim``, tic_top itself, the reset synchronizers and the
       clock gate only, every unit from RTL
     - 06223ff
     - PASS ``bypass``, no assertion, 2,304 beats and 6 swaps as in the RTL
       run
     - 573 s and 281 s
     - 5 s
   * - ``make gatesim``, every unit but tic_qual, tic_coef, tic_gocorr and
       tic_skewcorr, with tic_top itself, the reset synchronizers and the
       clock gate (115,994 cells)
     - e8af83f
     - FAIL ``bypass``, no assertion, one output beat wrong, see below
     - 1,350 s and 174 s
     - not timed
   * - The same, DFFASRHQNx1 from ``dv/gate/dffasr_model.v``
     - e8af83f
     - PASS ``bypass``, no assertion, 2,304 beats and 6 swaps in 2,475
       output cycles, as in the RTL run
     - 681 s and 199 s
     - 10 s

In ``make gatesim-x`` every read was answered, and ``CTRL`` read its reset
value of 1 after each register file reset. The read of ``LIVE_GAIN[0]`` in
the first clock after the release of ``rst_ni`` alone got PSLVERR, and
``STATUS`` two clocks later still showed ``CORE_RESET``, as the core leaves
reset three clocks after the pin. After the release of both pins the same
read waited for the register file and returned the neutral gain without
PSLVERR. The target checks only that these values are known, not the
values themselves.

``make gatesim`` with every unit but tic_qual, tic_coef, tic_gocorr and
tic_skewcorr at cell level fails ``bypass`` (seed 41). No assertion of the
RTL units fires. The scoreboard finds one output beat wrong (output cycle
170, lane 0, epoch 0) at 0 where the model expects -17,824, and it counts
2,305 beats where the RTL run and the all-RTL build count 2,304. The six
swaps and their epochs come at the same output cycles as in the RTL run.
Earlier runs with seven units at cell level (tic_reg_file, tic_core_ctrl,
tic_core_cfg, tic_ingest, tic_batch_align, tic_capture and tic_lms) on the
netlists of 7d3a496 and 4256932 gave the same beat, besides three
assertions of tic_coef at the first clock edge, before any reset, when the
assertions were still armed from time 0.

Flat Verilator builds, without libraries and with the rest from RTL, were
run outside the make targets to tell the netlist from the method. The
seven units at cell level (48,748 cells) and tic_ingest alone at cell level
(4,071 cells, with the logic of tic_top, the reset synchronizers and the
clock gate) give the same failure. Output cycle 169 or 170, lane 0, is 0
where the model expects -15,328 or -17,824 for that cycle, and the
scoreboard counts 2,305 beats. Which of the two cycles depends on the
start state, which moves the whole run by one clock. The tic_ingest build
fails in the same way with every flop starting at 0, at 1 or random, and
the RTL build passes with each of these starts. The libraries and the start
state are therefore not the cause.

A third flat build ran the RTL of tic_ingest beside its netlist on the same
inputs and compared their outputs on every falling edge after the reset.
The netlist seemed to leave the core reset one clock early. In the first
clock after the release (cycle 119 of that run) it gave the ``phase_o``
that the RTL gives a clock later, the ten printed after it led by a clock
as well, and bits 320 and 319 of ``beat_o`` were set where the RTL gives 0.
The 1,534 flops of tic_ingest are DFFASRHQNx1 cells, whose reset pin is
released by a flop of the reset synchronizer on the same clock edge. With a
delay of 1 ps on the reset pin of the netlist alone, the scoreboard counted
2,304 beats, but output cycle 170, lane 0, was still 0 and ``phase_o`` still
led the RTL by a clock.

No difference between the netlist of tic_ingest and its RTL was found,
and the wrong beat comes from the Verilator build of the platform's cell
model of DFFASRHQNx1, as the two sections below show. The release of the reset at the clock edge is
simulated correctly, so the gate-level run keeps it at the edge with no
delay on any reset pin. ``dv/gate/gatesim.sh`` now takes DFFASRHQNx1 from
``dv/gate/dffasr_model.v``, which gives the Liberty function of the cell
with nonblocking assignments. With it, ``make gatesim`` passes ``bypass``
with the same eleven units at cell level (table above).
A flat build of the kind above, with tic_ingest alone at cell level and
this model in place of the platform's, passes ``bypass`` (seed 41) with no
assertion and every beat matching the model. It counts 2,474 output cycles
and 2,303 beats, where the RTL build counts 2,475 and 2,304 and the failing
builds 2,474 and 2,305. The stream thus starts a clock later within the
same run time, and why it does has not been traced.

Equivalence of tic_ingest
~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-equiv`` runs ``dv/gate/ingest_eq.sh``, which takes the module
of tic_ingest from the netlist of ``make synth`` (tic_framer and tic_sync2
are inside it) and checks it against the RTL in the miter of
``dv/gate/tic_ingest_eq.sv``. Yosys reads the RTL with ``read_slang`` and
the cells from the Liberty functions of the five RVT TT libraries, so every
DFFASRHQNx1 becomes a flop with an asynchronous set and reset, and nothing
is a black box. ``async2sync`` then makes the asynchronous resets of both
sides a cycle-level input. A release at a clock edge thus takes effect
from that edge on both sides, which is what the recovery and removal
checks of STA guarantee in silicon. Both sides start from free flop
contents, the first clock holds ``rst_ni`` low, and every input,
``rst_ni`` included, is free after it. The six outputs are asserted equal
in every clock. ``RTL_DIR`` names the RTL that the netlist was synthesized
from.

.. list-table:: Equivalence of tic_ingest and its netlist
   :header-rows: 1

   * - Run
     - Netlist and RTL
     - Outcome
     - Time
   * - ``make gate-equiv`` with ``RTL_DIR`` at the RTL of e8af83f,
       ``smtbmc yices``, 40 clocks
     - e8af83f
     - PASS, no output differs in 40 clocks from reset
     - 1,100 s, 759 s of CPU
   * - The same miter with the reset pin of the ``in_live_q`` flop tied
       high in a copy of the netlist, 12 clocks
     - e8af83f
     - FAIL in clock 3 on ``beat_o``, so the miter sees a reset fault
     - 30 s
   * - The same miter with ``abc pdr``, unbounded, run by hand
     - e8af83f
     - ``clip_count_o`` and ``phase_o`` proved equal in every clock (by
       the witness map of the model), the other four outputs undecided
     - stopped at 1,800 s

The bounded check covers the pipeline of tic_ingest (an input reaches
``beat_o`` in three clocks) and the idle and guard states of the framer.
A batch reaches its accumulation state only after a guard of 256 beats, so
that state and the batch marks are not reached in 40 clocks, and the
equivalence is bounded, not proved. The simulations below run past it.

Cell model of DFFASRHQNx1
~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator 5.052 turns the edge rows of the table of ``altos_dff_sr_0``, the
primitive inside the platform's model of DFFASRHQNx1, into tests of the
level of CLK with blocking writes. The small cases below ran outside the
make targets with the same cell files, and compare each run with RTL
flops on the same inputs.

.. list-table:: Cell model cases
   :header-rows: 1

   * - Case
     - Verilator, platform model
     - Icarus, platform model
     - Verilator, ``dv/gate/dffasr_model.v``
   * - Three DFFASRHQNx1 in a chain, a one-clock pulse, inputs changed half
       a clock from the edges
     - pulse lost at the second cell
     - as the RTL
     - as the RTL
   * - Three DFFHQx4 in a chain, the same pulse
     - as the RTL
     - not run
     - not used
   * - One DFFASRHQNx1, reset released by a flop on the clock edge
     - as the RTL, the cell stays in reset at that edge
     - not run
     - not run
   * - Netlist of tic_ingest beside its RTL, 400 clocks of random inputs,
       reset and inputs each changed at the edge or half a clock from it
     - differs in 395 or 396 clocks in all four timings, from the first
       clock after the release, with ``phase_o`` a clock ahead and bits 320
       and 319 of ``beat_o`` set
     - no difference in any timing (351 clocks with a valid phase vector
       and a nonzero beat)
     - no difference in any timing

Not run: the skew filters
and stages at cell level in either simulator, tic_qual, tic_coef and
tic_gocorr at cell level in Verilator, and any test other than ``bypass``
on the netlist. The testbench sees the netlist through the ports of tic_top
only, so a calibration test, whose model follows the guard starts of the
framer, cannot run at gate level.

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
  RAM, with a 5 um halo.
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
625 ps and 0 ps, unless a ``port_budget`` line gives the port a maximum of
its own (see Port budgets), and ``ext_interf_i`` stays a false path. An input that a
flop of the parent drives directly gets 104 ps as its maximum delay too
(``flops_<unit>`` in the config), which holds for the registered inputs of
the skew stages and windows and for the squares that tic_gain_est takes
from tic_qual.

Results
~~~~~~~

Every figure below is from ``build/pnr/<block>/summary.txt`` of one run
of ``make pnr-unit-<block>``, on a machine shared with simulation and proof
runs (load average 8 to 35 on 8 cores, three or four layouts at a time).
Slack is in ps after routing, with extracted parasitics. Cells after layout
count the clock, hold, reset and I/O buffers and the tie cells, but not
fillers and taps. Utilization is of the core area. Wall time is the sum of
the flow steps, and peak memory is the largest of the steps. The commit is
the one of main that the run read. The row marked earlier is from a run
before these, whose figures were first given with bfdf232. The commit it
ran on was not recorded.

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
     - Commit
   * - tic_core_ctrl
     - 1,053
     - 1,659
     - 53 %
     - 23.3
     - 72.7
     - 128.7
     - 19.8
     - 0
     - 0
     - 12 min
     - 1.3 GB
     - PASS
     - 86c963c
   * - tic_ingest
     - 4,115
     - 8,103
     - 55 %
     - 80.3
     - 62.0
     - 336.7
     - 14.8
     - 0
     - 0
     - 75 min
     - 2.6 GB
     - PASS
     - 86c963c
   * - ``skew_filter_e2``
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
     - earlier
   * - ``skew_stage_1``
     - 2,512
     - 2,527
     - 41 %
     - 714.0
     - 73.5
     - 1282.4
     - 20.6
     - 0
     - 0
     - 21 min
     - 1.6 GB
     - PASS
     - 4b6425f
   * - ``skew_window_x``
     - 1,409
     - 2,647
     - 5 %
     - 959.4
     - 85.7
     - 1209.0
     - 67.9
     - 0
     - 0
     - 26 min
     - 3.1 GB
     - PASS
     - 88f771e
   * - ``skew_window_s``
     - 1,681
     - 3,138
     - 5 %
     - 933.8
     - 93.2
     - 1199.1
     - 65.3
     - 0
     - 0
     - 31 min
     - 3.6 GB
     - PASS
     - e8af83f
   * - ``skew_stage_2``
     - 5,187
     - 5,179
     - 41 %
     - 559.9
     - 64.1
     - 1261.1
     - 26.1
     - 0
     - 0
     - 28 min
     - 2.1 GB
     - PASS
     - 88f771e
   * - ``skew_stage_4``
     - 7,624
     - 7,567
     - 41 %
     - 578.7
     - 74.2
     - 1281.5
     - 23.0
     - 0
     - 0
     - 25 min
     - 2.7 GB
     - PASS
     - 86c963c
   * - tic_core_cfg
     - 1,280
     - 1,986
     - 51 %
     - 14.9
     - 69.0
     - 127.8
     - 18.2
     - 0
     - 0
     - 15 min
     - 1.4 GB
     - PASS
     - 86c963c
   * - tic_qual_flags
     - 181
     - 385
     - 61 %
     - 1109.1
     - 64.2
     - 1286.3
     - 18.2
     - 0
     - 0
     - 9 min
     - 1.0 GB
     - PASS
     - 4b6425f
   * - tic_batch_align
     - 767
     - 1,777
     - 61 %
     - 472.7
     - 71.7
     - 518.8
     - 21.5
     - 0
     - 0
     - 10 min
     - 1.3 GB
     - PASS
     - 86c963c
   * - tic_div
     - 21,015
     - 20,652
     - 41 %
     - 618.7
     - 66.3
     - 1238.7
     - 16.7
     - 0
     - 0
     - 170 min
     - 6.4 GB
     - PASS
     - ff966ae
   * - tic_gain_est
     - 15,591
     - 17,163
     - 44 %
     - 891.3
     - 68.5
     - 1149.6
     - 17.7
     - 0
     - 0
     - 161 min
     - 5.2 GB
     - PASS
     - e8af83f
   * - ``skew_filter_d1``
     - 6,608
     - 6,645
     - 42 %
     - 595.4
     - 65.4
     - 1041.8
     - 17.6
     - 0
     - 0
     - 28 min
     - 3.3 GB
     - PASS
     - 86c963c
   * - ``skew_filter_e2_s1``
     - 7,030
     - 7,089
     - 42 %
     - 467.4
     - 62.1
     - 983.5
     - 17.5
     - 0
     - 0
     - 36 min
     - 3.2 GB
     - PASS
     - 86c963c
   * - tic_lms
     - 15,806
     - 17,949
     - 45 %
     - -38.4
     - 58.8
     - 82.9
     - 17.7
     - 0
     - 0
     - 220 min
     - 5.9 GB
     - FAIL
     - e8af83f

No slew or capacitance violation is left in these blocks.

The RTL of every row but the one marked earlier is that of main at 86c963c,
apart from the names of widths in tic_pkg, which change no logic. The run of
tic_gain_est read e8af83f, whose RTL of that unit and its packages is the
same as at 86c963c but for one struct of tic_pkg that it does not use. Runs on a
later commit whose RTL, SDC and config are those of 86c963c, on main or on
this branch, are given as 86c963c. After these runs main (e3df711) took more
widths of the units from the packages, with the same values, and sized the
priming count of tic_lms_step by its bound. No layout has been run on that
RTL.

The row of tic_div was laid out before the SDC gave budgets of their own to
the ports on paths that cross a unit without a flop (see Port budgets). That
run charged 625 ps outside its request inputs, where the present SDC charges
1,210 ps, so the row does not show the present constraints, and tic_div is
queued for a run with the present SDC. The other rows are from runs with the
present SDC or have no port with a budget of its own. On 88f771e, before the
budgets, tic_core_ctrl had 329.8 ps of setup slack at WC and tic_ingest
835.4 ps, and on e8af83f, with the budgets but before its ``applied_o`` was
narrowed to ``run_cfg_o``, tic_core_ctrl had 13.3 ps. tic_core_cfg had 329.6
ps and tic_batch_align 651.4 ps on 4b6425f, before the budgets.

In tic_core_ctrl the worst setup path at WC runs from ``regs_iso_i`` through
the commit logic to ``coef_ok_o``, and at BC from ``req_i`` to the same
output. With 420 ps outside ``regs_iso_i`` and 1,340 ps outside
``coef_ok_o``, the path keeps 298 ps of the period after the clock
uncertainty, and it takes 275 ps of them at WC. ``req_i`` has 500 ps outside
it, which leaves 218 ps. The worst hold path runs between flops at both
corners.

tic_core_cfg has its worst setup path at both corners from ``regs_iso_i`` to
``batch_cfg_o``, the select of the held batch settings, which also drives
the load enables of the held settings. With 500 ps outside ``regs_iso_i``
and 1,340 ps outside ``batch_cfg_o`` the path keeps the same 218 ps, and it
takes 203 ps of them at WC. In the run before the budgets, with 625 ps on
either side, the same path took 478 ps, because the repair had no reason to
shorten it. In tic_batch_align the worst setup path at both corners runs
from ``hold_i``, with 1,500 ps outside it, into the stop flag ``stop_q``.
Before the budgets it was the input-to-output path from ``side_i`` to
``skew_accum_o``.

In tic_ingest the worst setup path at both corners runs from ``hold_i``,
with 1,500 ps outside it, into the framer's count ``count_q``. Before the
budgets it ran from ``abort_i`` into the framer's linger count. The worst
hold is from ``osc_phase_i`` into its input flop at WC and between two flops
of the beat path at BC. In an earlier run the 20 ps hold margin cost 1,338
hold buffers, most of them in clock tree synthesis, and the unit grew from
6,818 cells without margin to 8,135.

tic_div is the first layout with the request register. Its worst setup
path at WC runs from ``req_num_q`` through the negation into
``num_mag_q[46]``, with 618.7 ps. Before the register the same negation
started at ``req_num_i``, after the 625 ps input budget, and had 27.7 ps
after global routing. At BC the worst setup path is the input path from
``req_valid_i`` into the request register. Detailed routing took most of
its 2 h 50 min.

``skew_filter_e2`` is the E2 filter of steps 3 and 4, placed 32 times. Its
worst setup path at both corners is the pair sum from ``taps_i`` into
``pair_q``, after the 625 ps input budget. The worst hold is from a pair
register into the first level of the adder tree. The filter has no reset.

tic_lms, in its first attempt, misses setup at WC by 38.4 ps on the
divider request that it passes on while it yields, from ``skew_req_i`` to
``div_den_o``. With 520 ps outside the input and 1,323 ps outside the
output, the select of 49 bits of numerator and denominator keeps about
200 ps after the clock uncertainty. At BC the same path has 82.9 ps. The
request register of tic_div, which takes the request after the merge in
tic_top, has 873 ps of its own side, so the second attempt can move part of
the connection's budget from tic_div to tic_lms without changing the
connection. Its detailed routing took most of its 3 h 40 min, beside three
other layouts.

The filters D1 on x and E2 on s1 have the same worst paths as
``skew_filter_e2``. tic_gain_est has its worst setup path at both corners in
the recovery check of its highpass sums at ``rst_ni``, and its worst hold
path between two registers of its difference pipeline. It took 2 h 41 min,
most of it in detailed routing beside three other layouts.

``skew_stage_1`` has its worst setup path at WC from ``filt_i`` into the
product register, with the 104 ps budget of a registered input, and at BC
from ``valid_i`` to ``sat_o``. tic_qual_flags is a delay line with its
slot window, and its worst setup path runs from ``side_i`` into the line.
``skew_window_x`` is laid out on a die sized for its pins, so its
utilization is 5 %. Its worst paths run from the mode select flops and from
``line_i`` straight to ``window_o``. ``skew_window_s``, the window of s1
and s2, is laid out the same way, and its worst setup path at both corners
runs from a mode select flop to ``window_o``. Its worst hold at WC is the
removal check of a mode select flop. ``skew_stage_2``, the stage of steps 2
and 3, has its worst setup path at WC from ``filt_i`` into the product
register, like the step 1 stage, and so has ``skew_stage_4``, the stage of
step 4. At BC the worst setup path of both runs from ``valid_i`` to
``sat_o``.

The hold slack at BC lies between 14 and 27 ps in every block but the skew
windows, close to the 20 ps margin of the repair, because the repair adds
buffers only until the margin is met and BC has the shortest paths.

Runs that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~

Detailed routing takes most of the time of a run. These runs have no
summary, and their slack after global routing below is the flow's own
estimate at WC in ``5_global_route.rpt``, not a figure after extraction.

- tic_gain_est (15,591 cells, ff966ae) and ``skew_filter_d`` (23,380 cells,
  ff966ae) were stopped by the kernel's out-of-memory handler in the first
  iteration of detailed routing, at 4.2 GB after 57 minutes in that step
  and at 3.7 GB. Other jobs held the rest of the 24 GB at the time. After
  global routing tic_gain_est had 859.8 ps of setup slack, on the recovery
  check from ``rst_ni`` into ``highpass_sum_o``, and 21.0 ps of hold slack.
  ``skew_filter_d`` had 358.9 ps, from ``taps_i`` into ``pair_q``, and
  20.2 ps. No path failed in either. ``skew_filter_d`` was stopped for the
  time left in its first run, so it has used its two attempts.
- tic_capture (88f771e) stopped in the power grid step of the floorplan
  (``PDN-0179``, a channel of rows on M2 that the grid could not reach). The
  macro placer had put the three RAMs 4 um apart with the 2 um halo of the
  config, and the channel lay just above the first RAM, within 2.6 um of its
  edge. A floorplan of tic_capture alone (the flow's ``floorplan`` target)
  with the platform's default placement halo of 10 um then found no valid
  tiling for the three RAMs on the 40 % die (``MPL-0003``). With a 5 um halo
  the floorplan, its power grid included, completes, so the config now has
  5 um.
- The second run of tic_capture (e8af83f, 5 um halo) passed the floorplan,
  the power grid and placement, and stopped in clock tree synthesis. After
  the tree was built, 834 endpoints failed hold, the worst by 89.5 ps, and
  the repair stopped at its buffer limit (``RSZ-0060``) after 2,709 hold
  buffers, with 26.4 ps still missing at an address pin of a RAM. The macro
  placer had put two RAMs side by side at the bottom left and the third at
  the right edge, so the register tree runs around them. We built the tree
  again on the placed block with the flow's arguments. It has 209 ps of hold
  skew between two flops (``report_clock_skew``), and at BC the clock of a
  RAM arrives 51 ps after that of the flop that drives its address. A RAM
  input has 50 ps of hold time, so every RAM input needs hold buffers, which
  the repair cannot add within its limit. tic_capture has used its two
  attempts and is a listed miss. The fix is a macro placement of our own
  (``MACRO_PLACEMENT_TCL``, ``syn/units/capture_macros.tcl``), so that the
  cells lie in one region and the tree does not run around a RAM. The three
  RAMs stand in one column on the west edge of a die of 104.76 by 285.12 um,
  orientation MY so that their pins face the cells, at x = 2.16 um and
  y = 2.16, 97.2 and 192.24 um (11.04 um apart), and no pin is placed on the
  west edge. Synthesis, the floorplan, the macro placement, the tap cells and
  the power grid pass with it, and ``check_power_grid`` finds every fixed
  instance connected on VDD and VSS. Placement, clock tree synthesis and
  routing have not been run with it.
- An earlier second run of tic_gain_est, one of tic_capture with the 5 um
  halo and the first run of tic_lms were ended with the other jobs of the
  machine before they finished, and give no figures. The runs of
  tic_gain_est and tic_lms that were started again on e8af83f had not
  finished when these figures were taken. The RTL of both is the same on
  86c963c.
- tic_off_est was stopped in an earlier run, in the final report, when its
  processes were ended with the shell that started them. After global
  routing its worst setup slack was 672 ps.
- ``skew_window_s3`` ran twice with the 40 % floorplan, and both runs
  stopped at pin placement, because 4,259 pins need a die edge of 409 um and
  the die had 113 um. The die of every window is now sized for its pins,
  and ``skew_window_s3`` has used its two attempts.

The other blocks of ``PNR_UNITS`` have not been run: the filters D2, D3
and E3, tic_off_est, tic_gocorr, tic_qual_power, tic_qual_reject,
tic_skew_est, tic_coef_builder and tic_reg_file. When these figures were
taken, the D2 and E3 filters and tic_off_est were running, and tic_div was
still to be run again with the present SDC.
``make pnr`` has not been run as a whole, and it fails while any block has
no passing summary.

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

tic_gain_est used to form the highpass and the sample squares of every lane
itself, which tic_qual also forms. It now takes the highpass squares of
tic_qual, and its broadband sums and impulse mask are gone. We ran both units
before and after that change with the targets named in the table, each run
with ``JOBS=1``. The netlist of ``make synth`` above is of the RTL after the
change.

.. list-table:: Shared highpass squares, ``make synth-unit-tic_gain_est`` and ``make synth-unit-tic_qual``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Worst slack (ps)
   * - tic_gain_est, before
     - 83,933
     - 10,644
     - 410.5
   * - tic_gain_est, after
     - 15,591
     - 2,079
     - 685.6
   * - tic_qual, before
     - 127,693
     - 16,326
     - 170.8
   * - tic_qual, after
     - 127,824
     - 16,363
     - 219.7

The worst path of tic_gain_est now starts at ``side_i`` and ends in the
window flop ``u_window.open_q``, with the 625 ps input charge. In tic_top
that input leaves a flop of tic_qual. Its worst path between flops has
1,175.8 ps. tic_qual keeps its size within 0.3 %, and its worst path still
runs from the stage-3 beat into the sub-block sums (``side_3_q``, which the
netlist now names ``square_side_o``).
