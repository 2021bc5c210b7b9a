Timing at 480 MHz
=================

The core runs on one 480 MHz clock (2083 ps) on ASAP7. We synthesize the
whole of tic_top with the stock OpenROAD flow and time the netlist at the
slow (WC) corner in blocks, because a flat timing run of its two million
cells does not fit in memory. A budget check then joins the figures of the
two sides of every connection between blocks. The layout is unit by unit,
each unit with its own SDC and port budgets, and timed after routing at WC
and at the fast (BC) corner. The synthesis figures have an ideal clock, no
wire load and unbuffered resets, so their margins will shrink in layout.

Whole design
------------

``make synth`` runs the synthesis step of the OpenROAD flow on tic_top with
``syn/config.mk`` and ``syn/constraint.sdc``:

- The front end is ``read_slang``, ``SYNTH_ARGS`` is ``-noabc`` and the
  adder map is empty. RAMs enter through tic_ram_sp as the
  fakeram7_256x256 macro.
- The clock is 2083 ps on ``clk_i`` with 25 ps of uncertainty. Inputs and
  outputs have 625 ps (30 % of the period) for setup, and 104 ps and 0 ps
  for hold, with a BUFx2 driver on the inputs and 2 fF on the outputs. The
  reset pins and ``ext_interf_i`` enter through synchronizers and are false
  paths. ``test_mode_i`` is synchronous to ``clk_i`` and may change in any
  clock, so it is timed like the other inputs, at the SE pin of the
  estimator clock gate.
- The run is held to 9 GB of address space with ``prlimit``.

``read_slang`` elaborates one module per instance, and a flat synthesis of
the 16 lanes of the corrector runs past 10 GB in ABC mapping.
``syn/share_modules.tcl`` therefore merges the modules whose RTLIL is the
same apart from the name, so each filter and stage is mapped once (the E2
filters of steps 3 and 4 and the stages of steps 2 and 3 share a module).
The shared modules and every unit keep their hierarchy, and everything
inside a unit is flattened, which gives up optimization across unit ports
as a layout by units does.

Block timing
~~~~~~~~~~~~

``syn/time_blocks.sh`` times the netlist with OpenSTA in these blocks and
writes a summary, a path report and the port figures of each block to
``build/top/timing``:

- tic_top with tic_skewcorr as a shell. This holds every other unit and
  every path between them, including the divider requests, the bank and
  bound paths of tic_coef and the isolation paths of the reset
  synchronizers.
- tic_skewcorr with its filters and stages as shells, which holds the delay
  lines, the windows and the output.
- Every shared filter and stage on its own, with the constraints of a unit.
  ``filt_i``, ``sample_i`` and ``valid_i`` of a stage come straight from
  flops in the corrector, so they get 104 ps as their maximum input delay.

A shell keeps the ports of its module and drives every output bit from a
flop of its own. The real drivers are flops too (81 to 125 ps in their own
runs), so the paths that leave a shell are close to the real ones, and the
paths into a shell are left to the budget check. A summary holds the worst
setup path per group, the failing endpoints, the worst hold slack and, for
tic_top, the worst path per unit. Only flop data pins and outputs are timed.
The paths that start in tic_rst_sync form a group of their own
(``reset_sync``).

The last stage of tic_rst_sync is two flops. ``rst_q`` drives only the reset
pins of its domain, and ``iso_q`` is the isolation flag, which also holds
the estimator clock gate open through a core reset. The block timing follows
the net of each ``rst_q`` through buffers and inverters and fails on any
load that is not the reset or set pin of a flop, so no data path can start
at the root of a reset tree. The recovery and removal checks of the
asynchronous resets are left to layout, because the reset nets have no
buffers before placement.

``make synth-flat`` times the whole netlist flat in OpenROAD instead
(``syn/report.tcl``), which needs more memory than the machine has.

Inputs of tic_top
~~~~~~~~~~~~~~~~~

``make elab`` checks in about a minute, without ``make synth``, that no
synchronous input of tic_top escapes timing. ``syn/top_glue.tcl`` maps the
logic of tic_top itself to ASAP7 cells with Yosys, with every unit a black
box, and ``syn/top_inputs.tcl`` times it with OpenSTA and
``syn/constraint.sdc``. Each unit is replaced by a shell that captures every
input bit in a flop and drives every output bit from one. A unit input
counts as timed because the unit SDC times it, except ``clk_i``, ``rst_ni``
and ``ext_interf_i``, which the shell leaves open. The check fails when an
input bit of tic_top other than ``clk_i``, the reset pins and
``ext_interf_i`` starts no constrained setup or no hold path (a bit held
constant by case analysis starts none), or when ``test_mode_i`` does not
have both at the SE pin of the clock gate. Since such a path can still have
a loosened hold check, ``syn/budget_check.py --hold-top`` first fails on any
line of ``syn/constraint.sdc`` that can change a hold check other than those
of its clock, its uncertainty, its port delays and the false path of the
reset pins and ``ext_interf_i``, and on a negative minimum delay.

Budgets between blocks
----------------------

Every block is laid out with a delay outside each of its ports, so two
layouts that pass can still miss 480 MHz together. ``make synth`` checks
every connection between blocks with figures from the block timing:

- The output figure of a port is the worst arrival at its driver.
- The input figure of a port is the period less the worst required time at
  its loads, which includes the setup time and the clock uncertainty.
- A connection fits when the two figures and a wire allowance of 300 ps for
  the route and its repeaters add up to no more than 2083 ps.

This composition is for setup. Hold is composed from the port rules of the
unit SDC and the clock uncertainty of the core SDC, without figures of the
netlist (see "Corners, hold and resets").

``syn/port_figures.tcl`` writes the figures of every bit of a block into a
``.ports`` file, and a shell takes those of its module's own run.
``syn/budget_check.py`` reads the connections from the netlist, adds the
figures up and writes ``build/top/timing/budget.txt``, one line per
connection with the 16 lanes merged. ``make synth`` fails when a connection
does not fit or a side has no figure.

These bits are counted but not checked: bits from a reset synchronizer into
reset pins (the release is timed in layout), constants, ports of tic_top,
inputs that drive nothing, and the paths inside the corrector that start at
its own inputs, which are checked as part of the connection in tic_top.
A path that crosses the driver without a flop is named by the block where
it starts.

Port budgets
~~~~~~~~~~~~

The unit SDC (``syn/units/constraint.sdc``) sets the delay outside a port to
625 ps by default, to 104 ps at the inputs that ``syn/units/config.mk``
lists as driven straight from a flop (``flops_<unit>``), and to a figure of
its own at the ports named in a ``port_budget`` line. The budget check
reads the same SDC and config and checks every port bit of the blocks that
are laid out on their own:

- The input figure of a port, or the output figure plus the 25 ps clock
  uncertainty, must not exceed the period less the delay outside it.
- A connection with a budget on either side must compose. The shares of
  both sides (the period less the delay outside each port) and the wire
  allowance must add up to one period at most. A side that is not laid out
  (tic_top itself, the reset synchronizers and the clock gate) counts with
  its synthesis figure.
- A path that crosses a unit without a flop counts, at the output of that
  unit, the delay outside the input it enters by plus its path through the
  unit. Such an output must have a budget of its own.
- A budget line that matches no port fails.

With the default on both sides a connection allows 1,458 ps on each side,
and those connections rely on the synthesis figures. A path that crosses a
unit without a flop crosses two wires in one period, and the default gives
the three blocks no common bound, so these ports have budgets of their own:

.. csv-table:: Budgets of the unit SDC, ps outside the port
   :header: "Path", "Start", "Unit crossed", "Receivers"

   "Hold, abort and cause, gated by the calibrating flop of core control", "``calibrating_o`` of tic_core_ctrl 1,853", "tic_qual: ``calibrating_i`` 550, ``hold_o`` 900, ``abort_o`` 1,000, ``cause_o`` 1,040", "``hold_i`` of tic_ingest, tic_core_cfg, tic_batch_align and tic_core_ctrl 1,500, ``abort_i`` of tic_ingest and tic_core_ctrl and the abort trigger of tic_capture 1,400, the abort bit of ``events_i`` of tic_reg_file 1,400 and its seven cause bits 1,350"
   "Batch settings, passed on until the isolation flag of the register file rises", "``batch_cfg_o`` of tic_reg_file 1,873, the isolation flag", "tic_core_cfg: ``regs_iso_i`` 500, ``batch_cfg_i`` 530, ``batch_cfg_o`` 1,340", "``batch_cfg_i`` of tic_ingest 1,060"
   "Applied settings, passed on while core control boots, the coefficient flag and the status", "``req_o`` of tic_reg_file 1,873, ``bank_sel_o`` and ``epoch_o`` of tic_coef 1,783, the isolation flag", "tic_core_ctrl: ``regs_iso_i`` 420, ``req_i`` 530, ``bank_sel_i`` and ``epoch_i`` 620, ``run_cfg_o`` 1,283, ``coef_ok_o`` 1,340, ``status_o`` 1,203", "the enables, mode and stage settings of tic_ingest, tic_core_cfg, tic_batch_align and tic_lms 1,120, ``coef_ok_i`` of tic_gocorr 1,060, ``status_i`` of tic_reg_file 1,200"

The outputs that start such a path leave a flop, and their budgets leave
the unit 210 to 300 ps, so their other receivers keep the default.
tic_coef takes its applied settings from ``coef_applied_o``, the flop of
core control behind the boot select, so that path ends in core control.
``coef_applied_o`` has 1,800 ps outside it, which leaves the flop 283 ps,
and ``applied_i`` of tic_coef has 600 ps.

Results
-------

``make synth`` ran on d24f3da. Synthesis took 19 minutes at a peak of
1.71 GB and the block timing 3 minutes.

.. csv-table:: ``make synth``, netlist of d24f3da
   :header: "Figure", "Value"

   Cells and cell area, "2,075,235 cells, 292,388 um2"
   "Worst setup slack at WC, outside the corrector", "318 ps in tic_qual, ``square_side_o`` into ``hp_acc_q``"
   Worst setup slack at WC in the corrector, "491 ps in filter D of step 4, D3 at 501 ps, D2 and E3 at 505 ps"
   Worst path from a reset synchronizer, "1,298 ps of slack"
   Loads of the two reset tree roots, "18,534 reset pins, no data pin"
   "Worst hold slack at WC, tic_top with the core SDC", 22.7 ps
   "Worst hold slack at WC, the corrector and its filters and stages with the unit SDC", "-39.7 ps at inputs that reach a flop directly, with the 0 ps minimum input delay and an ideal clock, before the hold repair of layout"
   Connections between blocks, "188, none failing, worst ``ovr_o`` of tic_reg_file into tic_coef at 1,596 ps with the wire allowance"
   Ports of laid-out blocks, "247, every one within its budget, tightest ``rollback_i`` of tic_coef with 18 ps to spare"
   Connections with budgets of their own, "29, none failing, tightest ``cause_o`` of tic_qual into ``events_i`` of tic_reg_file at 2,076 ps"

Synthesis buffers a net that fans out across a unit as a chain of buffers
of ten loads each (21 on the stage-3 valid of tic_qual), which puts several
hundred ps on a port path that taps the net near its end. The gate of the
hold, abort and cause of tic_qual and the valid of the beat of its squares
therefore leave flops that drive nothing else. The commit messages of
2834bc5 and d24f3da give the failing figures.

The breakdown by unit below is that of the same netlist. The counts are
from the flow's ``synth_stat.txt``, whose hierarchy total counts a shared
module once for every instance.

.. csv-table:: Cells and worst setup slack per unit, netlist of d24f3da
   :header: "Unit", "Cells", "Area (um2)", "Slack (ps)", "Worst path"

   tic_qual, "128,830", "16,477", 318, ``square_side_o[50]`` to ``hp_acc_q[286]``
   tic_coef (with tic_coef_builder), "56,337", "7,683", 495, ``u_reg_file/ovr_chan_q[0]`` to ``store_o[204]``
   tic_gocorr, "36,171", "4,815", 399, ``mul_sample_q[38]`` to ``prod_q[100]``
   tic_div, "20,964", "2,907", 800, ``req_num_q[0]`` to ``num_mag_q[47]``
   tic_skew_est (with tic_skew_est_seq), "18,188", "2,674", 682, ``acc_q[672]`` to ``acc_q[719]``
   tic_reg_file, "18,122", "2,221", 819, ``paddr_i[8]`` to ``prdata_o[30]``
   tic_lms (with tic_lms_step), "15,786", "2,153", 984, ``index_q[1]`` to ``div_num_o[47]``
   tic_gain_est, "14,988", "2,012", "1,016", ``u_qual/square_side_o[50]`` to ``u_window.open_q``
   tic_off_est, "13,272", "1,714", "1,146", ``u_gocorr/beat_o[306]`` to ``u_window.open_q``
   tic_capture (three RAM macros of 8,261 um2), "7,583", "9,168", "1,514", ``u_core_ctrl/calibrating_o`` to ``raw_count_q[7]``
   tic_ingest (with tic_framer and tic_sync2), "4,071", 788, "1,298", ``u_regs_rst_sync/iso_o`` to ``u_framer.count_q[17]``
   tic_core_cfg, "1,280", 197, "1,612", ``u_regs_rst_sync/iso_o`` to ``qual_cfg_o[100]``
   tic_core_ctrl, "1,057", 152, "1,525", ``u_qual/hold_q`` to ``coef_applied_o[161]``
   tic_batch_align, 767, 147, "1,730", ``u_regs_rst_sync/iso_o`` to ``stop_q``
   two tic_rst_sync, 10, 3.2, "1,931", ``stage_q[1]`` to ``iso_o``
   tic_clock_gate, 1, 0.3, ,
   tic_top itself, 138, 18, ,
   "tic_skewcorr, 16 lanes", "1,737,670", "239,259", , see below

.. csv-table:: Cells of tic_skewcorr per instance, netlist of d24f3da
   :header: "Part", "Instances", "Cells each", "Area each (um2)"

   D1 on x, 16, "6,608", 907
   D2 on s1, 16, "10,092", "1,413"
   E2 on s1, 16, "7,030", 973
   D3 on s2, 16, "14,015", "1,940"
   E2 on s2 and s3, 32, "6,948", 964
   D on s3, 16, "23,139", "3,224"
   E3 on s3, 16, "10,650", "1,475"
   step 1 stage, 16, "2,529", 325
   step 2 and 3 stages, 32, "5,153", 646
   step 4 stage, 16, "7,369", 923
   "delay lines, windows and output", 1, "47,526", "8,820"

A lane takes 105,634 cells, 85,430 of them in its eight filters, and the D
filter on s3 alone is 21 % of the corrector. The worst input path of every
filter is the pair sum from ``taps_i`` into ``pair_q``, which the budget
check times from the real window path. Inside the filters the paths between
flops leave at least 548 ps.

Unit runs
---------

``make synth-units`` synthesizes single units as their own tops with
``syn/units/config.mk`` and ``syn/units/constraint.sdc``, three at a time,
and writes ``build/synth/<unit>/summary.txt``. It is a quick check while a
unit is being changed. A unit run charges 625 ps to every input that has no
budget of its own, which the whole design replaces with the real path. The
filters, stages and windows of tic_skewcorr are units of their own with the
parameters of their place, for example ``skew_filter_d`` (tic_skew_filter
with ``KIND = FILTER_D``, ``IN_W = 19``, ``IN_FRAC = 2``, ``LEVELS = 4``)
and ``skew_stage_4`` (tic_skew_stage with ``PRODUCTS = 3``, ``OUT_W = 16``,
``OUT_SHIFT = 19``).

.. csv-table:: Unit runs
   :header: "Target", "Cells", "Worst slack (ps)", "Worst path", "Commit"

   ``make synth-unit-tic_core_ctrl``, "1,424", 26.8, ``regs_iso_i`` to ``coef_ok_o``, 8b3cf37
   ``make synth-unit-tic_ingest``, "4,115", 72.0, ``hold_i`` to ``u_framer.count_q[17]``, 8b3cf37
   ``make synth-unit-tic_reg_file``, "18,045", 15.3, ``req_o[120]`` from its flop to the port, 8b3cf37
   ``make synth-unit-tic_gain_est``, "15,591", 685.6, ``side_i`` to ``u_window.open_q``, not recorded
   ``make synth-unit-tic_qual``, "127,824", 219.7, the stage-3 beat into ``side_3_q``, not recorded

tic_gain_est takes the highpass squares of tic_qual instead of forming its
own, which keeps it at 15,591 cells and lets it be laid out whole. Its
worst path between flops has 1,175.8 ps.

Gate-level simulation
---------------------

The gate-level targets take the netlist of ``make synth`` with the ASAP7 RVT
cell models of the platform (the five ``*_RVT_TT_*.v`` files and ``empty.v``)
and ``dv/gate/fakeram7_256x256.v``, which writes whole words, returns the
old word during a write, and gives X while ``ce_in`` is low or the address
or write enable is unknown. The cells have no delays, so the runs check
function, not timing. Neither target runs in CI.

Neither simulator holds the whole netlist. Icarus passed 9 GB in
elaboration, a flat Verilator build stopped at 10 GB and its hierarchical
mode at the 6 GB limit, and a flat build with the skew filters and stages at
word level wrote no C++ in 51 minutes. Each target therefore runs a part of
the netlist at cell level and the rest from the same RTL.

``make gatesim``
~~~~~~~~~~~~~~~~

``dv/gate/split_modules.py`` writes every module of the netlist to a file of
its own, and ``dv/gate/gatesim.sh`` builds each into a library with
``verilator --lib-create``, children before parents, each process held to
6 GB. A shared skew filter is built once for its 16 lanes. The libraries are
compiled at ``-O0``, because the cells turn into much C++. ``GATE_RTL`` names
units taken from ``rtl/`` instead, each in a wrapper with the ports of its
netlist module.

The testbench is ``dv/tb/tic_tb.sv`` with ``TIC_GATE_LEVEL`` defined. It sees
the ports of tic_top only, with no binds and no probes, so each swap is
checked on the output stream alone (the epoch in TUSER and every beat
against the model). The calibration model follows the guard starts of the
framer, so only tests under host control can run at gate level. The
design's assertions are armed as in the RTL run, once both reset pins have
been low for four clocks. A run fails on a failing test and on any
assertion of the design.

Verilator 5.052 turns the edge rows of the ``altos_dff_sr_0`` table in the
platform's model of DFFASRHQNx1, the only flop with a reset in the netlist,
into tests of the level of CLK. A chain of three of these cells then loses
a one-clock pulse, where Icarus with the same model does not and DFFHQx4 is
not affected. ``make gatesim`` therefore takes DFFASRHQNx1 from
``dv/gate/dffasr_model.v``, its Liberty function with nonblocking
assignments. No delay is put on any reset pin.

``make gatesim-x``
~~~~~~~~~~~~~~~~~~

``make gatesim-x`` builds ``dv/gate/tic_gate_x_tb.v`` with Icarus, which
starts every net and flop at X, held to 10 GB. ``dv/gate/netlist.sh``
replaces the shared modules named in ``GATE_WORD`` by word-level netlists of
lane 0 that Yosys writes from the same RTL (``dv/gate/filters.tcl``). By
default these are the seven filter modules (66 % of the cells, no reset and
no control) and the three stage modules (16 %), which leaves about 0.38
million cells. The converter sends a known ramp and APB is idle between
reads. The testbench applies four resets of four clocks, the shortest pulse
of "Resets" in ``doc/interface.rst``:

.. csv-table::
   :header: "Step", "Pins low", "Reads, the first set up in the first clock after the release"

   Power-up, ``rst_ni`` and ``presetn_i``, "``CTRL``, then ``STATUS``"
   Core reset, ``rst_ni``, "``LIVE_GAIN[0]``, then ``STATUS``"
   Register file reset, ``presetn_i``, "``CTRL``, then ``STATUS``"
   Both again, ``rst_ni`` and ``presetn_i``, "``LIVE_GAIN[0]``, then ``STATUS``"

From each release until 120 clocks after the reads, past the 53 clocks of
latency, ``m_axis_tvalid_o``, ``m_axis_tuser_o``, ``pready_o``,
``pslverr_o`` and ``irq_o`` are sampled 50 ps before every rising edge, and
``prdata_o`` in the clock in which a read completes. The target fails on any
unknown bit, on a read not answered within 16 clocks, or when fewer than
eight reads complete. It checks that the values are known, not the values.

Equivalence of tic_ingest
~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-equiv`` checks the netlist module of tic_ingest (with tic_framer
and tic_sync2) against the RTL named by ``RTL_DIR`` in the miter of
``dv/gate/tic_ingest_eq.sv``. The cells come from the Liberty functions of
the five RVT TT libraries, so nothing is a black box, and ``async2sync``
makes the resets of both sides a cycle-level input, as the recovery and
removal checks guarantee in silicon. Both sides start from free flop
contents with ``rst_ni`` low in the first clock and every input free after
it, and the six outputs are asserted equal in every clock with
``smtbmc yices`` to 40 clocks. That covers the pipeline (three clocks) and
the idle and guard states of the framer, but not the accumulation state,
which follows a guard of 256 beats.

Results
~~~~~~~

.. csv-table:: Gate-level runs
   :header: "Run", "Netlist", "Outcome"

   "``make gatesim-x``, all but the skew filters and stages at cell level", d24f3da, "PASS, 524 clocks, 8 reads, no unknown bit on a control output"
   "``make gatesim``, every unit from RTL, tic_top itself, the reset synchronizers and the clock gate at cell level", 06223ff, "PASS ``bypass``, no assertion, 2,304 beats and 6 swaps as in the RTL run"
   "``make gatesim``, every unit but tic_qual, tic_coef, tic_gocorr and tic_skewcorr at cell level (116,227 cells with tic_top itself, the reset synchronizers and the clock gate)", d24f3da, "PASS ``bypass`` (seed 41), no assertion, 2,304 beats and 6 swaps in 2,475 output cycles, as in the RTL run"
   "The same with the platform's model of DFFASRHQNx1", e8af83f, "FAIL, output cycle 170 lane 0 is 0 where the model expects -17,824"
   "``make gate-equiv``, 40 clocks", d24f3da, "PASS, no output differs, 429 s"
   "The same miter on a copy of the netlist with the reset pin of ``in_live_q`` tied high, 12 clocks", e8af83f, "FAIL in clock 3 on ``beat_o``, as it must"
   "The same miter with ``abc pdr``, unbounded, stopped at 1,800 s", e8af83f, "``clip_count_o`` and ``phase_o`` proved equal in every clock, the other four outputs undecided"

A flat Verilator build outside the make targets, with tic_ingest alone at
cell level and ``dffasr_model.v``, passes ``bypass`` but counts 2,303 beats
in 2,474 output cycles against 2,304 in 2,475 for the RTL, so its stream
starts a clock later. Why has not been traced.

Not run: the skew filters and stages at cell level in either simulator,
tic_qual, tic_coef and tic_gocorr at cell level in Verilator, and any test
other than ``bypass`` on the netlist.

Layout
------

The core is far past the 40,000 cells up to which a block is laid out whole,
so the layout is unit by unit. Every block reads ``syn/units/config.mk`` and
``syn/units/constraint.sdc``, with the same port budgets and corners as a
unit synthesis and the parameters that tic_top gives the unit
(``CORR_DELAY`` of tic_capture is 50).

The units past 40,000 cells and the skew corrector are taken by their parts,
each with the parameters the unit gives it, and their logic outside the
parts is not laid out. No unit is laid out at a reduced size, because the
lane and channel counts come from tic_pkg and no unit parameter reduces
them with the same kinds of path.

.. csv-table:: Units and their blocks in ``PNR_UNITS``
   :header: "Unit", "Blocks", "Not laid out"

   "tic_skewcorr, by parts", "``skew_filter_d1``, ``skew_filter_d2``, ``skew_filter_e2_s1``, ``skew_filter_d3``, ``skew_filter_e2`` (s2 and s3), ``skew_filter_d``, ``skew_filter_e3``, ``skew_stage_1``, ``skew_stage_2`` (steps 2 and 3), ``skew_stage_4``, ``skew_window_x``, ``skew_window_s`` (s1 and s2), ``skew_window_s3``", "the five delay lines and the saturation count of the output"
   "tic_qual, by parts", "tic_qual_flags, tic_qual_power (with its two tic_lane_fold), tic_qual_reject (with its three tic_qual_spread)", "the input stage, highpass, lane squares, sub-block control, counts, events, batch verdict and tic_batch_window"
   "tic_coef, by parts", tic_coef_builder, "the limits, store, last-good copy, build control and banks"
   "every other unit, whole", "tic_core_ctrl, tic_ingest (with tic_framer and tic_sync2), tic_gocorr, tic_core_cfg, tic_batch_align, tic_gain_est (with tic_batch_window and tic_lane_fold), tic_off_est, tic_skew_est (with tic_skew_est_seq), tic_div, tic_lms (with tic_lms_step), tic_capture (with its three RAM macros), tic_reg_file",

The reset synchronizers, the clock gate and the flops of tic_top itself are
not laid out either. The delay lines of the corrector are flop chains with
the bubble gate on x as their only logic, and their sample type is a type
parameter, which the flow cannot set on a top.

Flow
~~~~

``make pnr-unit-<block>`` runs the stock OpenROAD flow on one block from
synthesis to the final step in ``build/pnr/<block>``, with three threads and
14 GB of address space:

- The floorplan is sized for 40 % utilization and the placement density is
  0.55. A skew window has two to four thousand pins on a few hundred
  um\ :sup:`2` of muxes, so its die is sized for its pins instead (2 % for
  the s3 window, 3 % for the others). The die of tic_capture is set by the
  column of its three RAMs, which ``syn/units/capture_macros.tcl`` places
  on the west edge. The RAM is the only macro and has a 5 um halo, because
  with 2 um the power grid could not reach a channel of rows beside a RAM, and
  with 10 um the three RAMs found no valid tiling.
- Clock tree synthesis and global routing each repair setup and hold, with
  20 ps of hold margin (``HOLD_SLACK_MARGIN``), because the repair works on
  global route parasitics, which differ from the extracted wires by a few ps.
  Without it tic_ingest failed hold by 1.6 ps at BC after routing.
- The final step extracts the routed wires with OpenRCX.
  ``syn/pnr/corners.tcl`` loads the final database with these parasitics and
  a propagated clock, and reports the worst setup and hold path at WC and at
  BC, the nets other than power and ground with two or more pins and no
  wire (clock nets included), and the slew and capacitance violations.
  ``syn/pnr/summary.py`` writes ``build/pnr/<block>/summary.txt``, also
  when the flow stops.

A block fails when a figure is missing, a line of the report is not
understood, a step of the flow or the corner report stopped, a net is open,
the router leaves a violation, a setup or hold slack is negative at either
corner, or a net exceeds its maximum slew or capacitance.
``make pnr`` runs every block of ``PNR_UNITS`` one after the other and fails
when any of them fails.

The target sets ``UNIT_LAYOUT``, which changes two things in the SDC:

- The port delays are taken from the clock pin of one flop of the block
  (``-reference_pin``), so a port stands for a parent flop with the same
  insertion delay at each corner. From the ideal edge every registered
  input would see its data change an insertion delay before its clock, and
  the hold repair would fill them all with buffers.
- ``rst_ni`` is timed as a data input, which adds the recovery and removal
  checks at every flop with an asynchronous reset.

In a layout as in a unit synthesis, every port has 625 ps maximum delay
unless a ``port_budget`` line or ``flops_<unit>`` gives it a maximum of its
own, and the minimum delays are those of "Corners, hold and resets" below.
``flops_<unit>`` covers the registered inputs of the skew stages and windows
and the squares that tic_gain_est takes from tic_qual. ``ext_interf_i``
stays a false path.

Corners, hold and resets
~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis is timed at WC only. A layout is timed after extraction at WC and
at BC, setup and hold at both. The hold slack at BC lies between 12 and 22
ps in every block but the skew windows and tic_gocorr, close to the 20 ps
margin, because the repair adds buffers only until the margin is met and BC
has the shortest paths. tic_gocorr keeps 0.2 ps, from ``beat_i[194]`` into
``sample_q[194]``, where the extracted wires took almost the whole margin.

The two ends of a connection between blocks are laid out apart, so their
hold checks must compose. The port rules of the unit SDC are:

- An output has 0 ps minimum delay. With the 25 ps clock uncertainty its
  check keeps the data from changing until 25 ps after the clock of the
  driving block.
- An input has 0 ps minimum delay. With the uncertainty its check holds
  for a change as early as 25 ps before the clock of the receiving block.

Both are taken from the clock pin that the block's port delays refer to.
The two checks together leave 50 ps between the clocks of the driver and
the receiver, but the assembled core is timed with its own 25 ps of
uncertainty (``syn/constraint.sdc``), which its hold check charges once
more at the receiving flop. A connection therefore keeps hold in the core's
timing while the receiver's clock lags the driver's by no more than 25 ps at
BC. This is the skew allowance between the clocks of two blocks
(``SKEW_ALLOWANCE``), and the assembly of the core must keep within it.

Two kinds of connection into a unit have a driver that is not laid out:

- A flop of tic_top (the isolation flops that drive ``regs_iso_i`` and
  ``core_iso_i``) changes its output no earlier than its own clock-to-output
  delay, at least 32 ps for DFFHQNx1 at BC in the ASAP7 Liberty, which
  covers the 25 ps allowance.
- An input of tic_top changes 104 ps after the ideal clock edge, and a unit
  input is checked against a change at its own flop's clock. These compose
  only while the insertion delay to that flop is at most 104 ps at BC.
  Beyond that the assembly must add hold delay at these ports.

``make elab`` runs ``syn/budget_check.py --hold`` on the unit SDC, which
reads the minimum delays and the uncertainty of the unit SDC and the
uncertainty of the core SDC, prints the skew that a connection between
units tolerates and fails when that is less than the allowance. Every unit
port has the same minimum delays, so one line covers every connection
between units and no netlist is needed. A line of the SDC that can change a
hold check and is not one of those the check reads makes it fail. This
includes a port delay given without ``-max``, which sets the minimum too, a
false path, a disabled arc, a constant, a timing derate, an unset or
sourced file, and minimum delays on other ports or from another reference
pin. The one false path it accepts is that of ``ext_interf_i`` and, in
synthesis only, ``rst_ni``. Neither is a connection between units.

A unit's reset comes from a reset synchronizer flop in tic_top, whose
``rst_q`` reaches only reset pins (see Block timing). The layout builds the
reset tree and times its release with the recovery and removal checks.
tic_gain_est has its worst setup path in such a check, at its highpass sums.

Results
~~~~~~~

Every figure is from ``build/pnr/<block>/summary.txt`` of one run of
``make pnr-unit-<block>`` at 2083 ps. Slack is in ps after routing, with
extracted parasitics. Cells after layout count the clock, hold, reset and
I/O buffers and the tie cells, but not fillers and taps. Utilization is of
the core area, peak memory the largest of the flow steps, and the commit the
one the run read. No block has an open net, a router violation or a slew or
capacitance violation. The runs of commits before 111e656 were summarized
by the ``syn/pnr/summary.py`` of their commit, which counted open nets among
the signal nets only and reported slew and capacitance violations without
failing on them. None of those runs had any.

.. csv-table:: Layout of the blocks of ``PNR_UNITS``
   :header: "Block", "Cells, synthesis", "Cells, layout", "Util.", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Peak memory", "Result", "Commit"

   tic_core_ctrl, "1,062", "2,221", 64 %, 5.0, 70.6, 103.1, 17.9, 1.6 GB, PASS, 2834bc5
   tic_ingest, "4,115", "10,643", 65 %, 41.1, 67.1, 324.6, 15.1, 3.0 GB, PASS, 34410cb
   tic_gocorr, "36,471", "42,790", 45 %, 411.0, 26.5, 905.3, 0.2, 11.2 GB, PASS, 111e656
   ``skew_filter_d1``, "6,608", "7,080", 43 %, 546.2, 63.8, 1017.6, 15.7, 3.5 GB, PASS, 34410cb
   ``skew_filter_d2``, "10,663", "11,678", 44 %, 384.7, 63.8, 946.9, 18.7, 4.0 GB, PASS, 3cfa13d
   ``skew_filter_e2_s1``, "7,030", "7,591", 43 %, 415.0, 62.1, 960.4, 16.6, 3.5 GB, PASS, 34410cb
   ``skew_filter_d3``, "14,310", "15,547", 43 %, 365.6, 62.6, 935.2, 16.6, 5.0 GB, PASS, cd4ba0c
   ``skew_filter_e2``, "6,948", "7,616", 44 %, 367.4, 62.7, 938.8, 18.3, 3.0 GB, PASS, 34410cb
   ``skew_filter_d``, "23,380", "26,672", 44 %, 332.1, 64.9, 924.2, 16.1, 7.8 GB, PASS, 111e656
   ``skew_filter_e3``, "10,462", "11,500", 44 %, 317.1, 60.6, 908.7, 14.8, 4.0 GB, PASS, 3cfa13d
   ``skew_stage_1``, "2,512", "2,629", 42 %, 699.9, 71.3, 1259.5, 19.3, 1.8 GB, PASS, 34410cb
   ``skew_stage_2``, "5,187", "5,364", 42 %, 561.7, 61.2, 1249.1, 18.4, 2.4 GB, PASS, 34410cb
   ``skew_stage_4``, "7,624", "7,811", 42 %, 571.5, 72.6, 1269.4, 19.4, 2.9 GB, PASS, 34410cb
   ``skew_window_x``, "1,409", "3,567", 7 %, 961.1, 43.5, 1216.6, 6.6, 3.1 GB, PASS, 34410cb
   ``skew_window_s``, "1,681", "4,131", 7 %, 929.8, 55.7, 1198.3, 13.3, 3.8 GB, PASS, 34410cb
   ``skew_window_s3``, "3,025", "6,467", 4 %, 811.3, 43.9, 1090.3, 8.8, 8.2 GB, PASS, 3cfa13d
   tic_core_cfg, "1,280", "2,580", 60 %, 5.0, 72.8, 107.8, 15.6, 1.6 GB, PASS, 34410cb
   tic_qual_flags, 181, 409, 63 %, 1083.7, 64.2, 1274.4, 18.0, 1.1 GB, PASS, 34410cb
   tic_qual_power, "32,031", "35,843", 44 %, 34.0, 60.2, 749.6, 12.5, 10.4 GB, PASS, 111e656
   tic_qual_reject, "15,057", "16,667", 44 %, 314.3, 70.1, 926.1, 17.8, 5.1 GB, PASS, d7f81da
   tic_batch_align, 767, "3,100", 87 %, 337.9, 68.5, 457.9, 16.4, 3.2 GB, PASS, 34410cb
   tic_gain_est, "15,591", "18,141", 45 %, 853.5, 58.4, 1134.8, 13.1, 5.6 GB, PASS, 111e656
   tic_off_est, "13,178", "14,877", 44 %, 597.0, 69.3, 1049.7, 17.6, 4.7 GB, PASS, 111e656
   tic_skew_est, "18,190", "23,755", 47 %, 593.2, 69.0, 1114.3, 15.5, 7.1 GB, PASS, a31aecd
   tic_div, "21,015", "20,987", 42 %, 616.6, 66.2, 1213.6, 17.0, 6.7 GB, PASS, 34410cb
   tic_lms, "15,433", "17,732", 45 %, 415.1, 65.0, 803.7, 16.0, 5.8 GB, PASS, 111e656
   tic_coef_builder, "10,733", "13,145", 46 %, 84.5, 63.8, 813.5, 14.7, 4.6 GB, PASS, d7f81da
   tic_capture, "7,584", "20,166", 37 %, 54.2, 77.5, 365.1, 21.4, 11.2 GB, PASS, 111e656
   tic_reg_file, "18,045", "21,872", 46 %, 8.3, 69.5, 106.6, 17.0, 6.4 GB, PASS, cd4ba0c

Every block passes with the port rules of "Corners, hold and resets" and
the port budgets that apply to it in the present unit SDC. ``make pnr`` has
not been run as a whole, only each block by ``make pnr-unit-<block>``.

With the present SDC a registered input needs about two hold buffers at BC,
which raised the cell count of the small control blocks by half or more
(tic_batch_align to 87 % utilization). The first attempts of tic_core_ctrl
and tic_core_cfg stopped in clock tree synthesis at the repair's buffer
limit (``RSZ-0060``, 20 % of the cells), so the repair may now add as many
buffers as the block has cells (``syn/units/repair_limit.tcl``). Both passed
on their second attempt.

tic_reg_file failed its first attempt by 10.7 ps at WC, on ``req_o[33]``.
Its port flops have an asynchronous set or reset, which takes 94 ps from
clock to output at WC, and with the inverter and output buffer the path took
162 ps of the 155 ps that a 1,903 ps budget outside left it. The register
file now keeps 210 ps of the connections from ``req_o`` and ``batch_cfg_o``,
and tic_core_ctrl and tic_core_cfg have 30 ps less (``req_i`` and
``batch_cfg_i`` 530 ps outside). The second attempt passed with 8.3 ps.

The worst setup paths run through ports with small shares. In tic_core_ctrl
the path from ``req_i`` (530 ps outside) to ``coef_ok_o`` (1,340 ps
outside) keeps 3.7 ps at WC, and in tic_core_cfg the select of the held
batch settings, from ``regs_iso_i`` to ``batch_cfg_o``, keeps 5.0 ps. The
register file runs from its port flops to ``req_o``, tic_ingest and
tic_batch_align from ``hold_i`` (1,500 ps outside), tic_coef_builder from
``bounds_i`` into the bank register, tic_qual_reject from ``depth_i``, and
the filters from ``taps_i`` into ``pair_q`` after the 625 ps input budget.
Among the large blocks, tic_qual_power has the smallest margin, 34 ps at
WC, from ``tone_fraction_i`` into its product register.

Attempts of tic_capture
~~~~~~~~~~~~~~~~~~~~~~~

- tic_capture stopped in clock tree synthesis in its second attempt. The
  macro placer put two RAMs at the bottom left and the third at the right
  edge, and the register tree runs around them with 209 ps of hold skew. At
  BC the clock of a RAM arrives 51 ps after that of the flop that drives its
  address, against 50 ps of RAM hold time, so the repair reached its buffer
  limit (``RSZ-0060``) after 2,709 hold buffers with 26.4 ps still missing
  at an address pin. The third attempt uses a macro placement of our own
  (``syn/units/capture_macros.tcl``): the three RAMs stand in one column on
  the west edge of a die of 104.76 by 285.12 um, turned (MY) so that their
  pins face the cells, and no port pin is placed on that edge. It routed
  with no violation and met setup, but missed hold at BC by 9.7 ps, from
  ``g_ram[2].wdata_q[42]`` into the data pin of its RAM, whose routed clock
  arrives 17 ps after the flop's. The repair had met its 20 ps margin on the
  global route estimate. The fourth attempt keeps 50 ps of hold margin in
  this block and met hold, with 19.1 ps at BC at the same kind of pin, but
  left 20 maximum slew violations. All were on the routed tree of
  ``bank_sel_i`` (77 loads), up to 9 ps over the 320 ps limit, which global
  routing had estimated it within.
- The fifth attempt also aims the slew repair 20 % under the limit
  (``SLEW_MARGIN`` in ``syn/units/config.mk``) and passes with no slew or
  capacitance violation and 21.4 ps of hold at BC.
