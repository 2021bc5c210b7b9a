# Bracket-TIADC

Bracket-TIADC is the digital calibration and correction core of a 16-way
time-interleaved, time-based ADC at 7.68 GS/s. Every 480 MHz clock it takes
16 sub-ADC codes and 16 oscillator phase words, corrects gain, offset and
sampling skew, and sends one 256-bit AXI4-Stream beat of 16 corrected
samples. The stream has no TREADY. Control is APB4 with one interrupt line.
The design is SystemVerilog for a single 480 MHz clock on ASAP7.

```
 adc codes, ovr, valid ─► ingest ──beat──► gocorr ──beat──► skewcorr ──► AXI4-Stream
 osc phases ───────────►   │ (convert,       (gain and        (4-step       256 b data
 ext_interf_i ─────────►   │  gearbox,        offset, bank     polyphase     + 24 b TUSER
                           │  batch framer)   stamp)           cascade)
                           │                     │                 ▲
                 phases    ▼          corrected  ▼                 │
              skew_est ──► div ◄── lms ◄── gain_est, off_est     qual (flags, batch
                 (48-bit sums,      (update     (49-bit power      checks) ──► TUSER
                  sequencer)         engine)     and sample sums)   qualified bits
                                      │
                                      ▼
 APB4 ◄──► reg_file ◄──► core_ctrl ──► coef (store, last-good, clamp, slew, banks A/B, builder)
   irq_o ◄──┘   (presetn_i domain)     (rst_ni domain: commit path, states, rollback)
```

## Features

- 16 lanes of offset-binary to two's complement conversion, overrange and
  clip flags, an invalid-input flag and a synchronized interference flag.
- 16-way mode and 8-way mode (every other sub-ADC, two clocks per beat)
  through an 8-to-16 gearbox, with the same latency in both.
- Gain and offset correction, `sat16((x G + O 2^12 + 2^15) >>> 16)`, with
  every multiplier registered on both sides.
- Skew correction by a four-step differentiator-multiplier cascade (61-tap
  differentiator in the last step, short differentiators and second- and
  third-derivative branches elsewhere), constant multiplications as
  shift-and-add over signed digits, eight registered general multipliers per
  lane.
- Blind background calibration in both modes: skew from the ring-oscillator
  phases with wrap handling, slip detection and 48-bit accumulators, one
  pipelined divider shared by the skew and gain normalizations, gain and
  offset by batch LMS on the `(1 - z^-1)/2` highpass power and the sample
  mean, one update engine time-shared over channels with shift-coded mu,
  leakage and saturation. Every update lands in the next batch's guard.
- Calibration states off, acquire, track and hold, with host commits merged
  into the automatic update at the guard, so each batch ends in one swap.
- Batch qualification that flags every beat, holds the framer off and aborts
  the batch while the input is clipped, interfered, invalid, impulsive, tonal
  or quiet, or the oscillator phase slips, and rejects parts of finished
  batches whose statistics spread too far across channels. Commits still
  take effect while the framer is held.
- An estimator duty cycle of one active batch in every `DUTY + 1` batch
  periods, with the estimators, the divider and the update engine behind one
  clock gate (`test_mode_i` holds it open) and the qualification path never
  gated. A rejected active batch is retried in the next period.
- A per-channel coefficient store with bound clamp, slew limit, a last-good
  copy and rollback (host command, or automatic on a rejected or aborted
  batch), two lane banks with an atomic swap on a beat boundary, an 8-bit
  epoch in TUSER, and freeze, override or bit-exact bypass per stage.
- A batch framer with a 256-clock guard and depths of 2^12 to 2^18 samples
  per channel, with the settings of each batch carried to its update.
- APB4 register file with PSTRB, PSLVERR, sticky interrupts, saturating
  counters and a C header (`sw/tic_regs.h`) checked against the RTL map.
- Triggered capture of 256 raw and corrected beats (host, batch abort or
  slip trigger) and a ring of 64 coefficient history records, read over APB
  with wait states.
- Resets synchronized on assertion and release, with isolation of the domain
  that is entering reset.

The specification is `doc/interface.rst`. The unit structure is in
`doc/units.rst`, the filter design in `doc/filters.rst`, the calibration
rules in `doc/calibration.rst`, the float loop model in
`doc/calibration_model.rst`, the test plan in `doc/verification.rst`, timing
in `doc/timing.rst`, and the design review in `doc/design_review.rst`.

## Building and testing

The test command is `make lint elab test mutants formal coverage`. `.ci/run`
installs the Python packages and ccache and runs these six targets: lint,
elab, test, mutants and formal at the same time, then coverage. It prints
the wall-clock and CPU time of each and ends with one `N passed, N failed`
line over all of them. The tools are
Verilator 5.052, slang, Verible, Yosys with `read_slang`, Python 3.11 with
NumPy and SciPy. Every testbench is built so that flops without a reset and
uninitialized variables start from random values drawn from the test's seed.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design (waivers in `syn/verilator_waivers.vlt`), and the Verible layout of every RTL file (`syn/verible.flags`) |
| `make elab` | Yosys front end, fails on a latch, a logic loop, or an undriven or multiply driven net |
| `make test` | every unit testbench, the model self-tests, the generated-file checks, the spur sweep, the float loop model, the short run of the bandwidth loop model and the top-level tests |
| `make coverage` | merges and counts with `verilator_coverage` the line, branch and cover point data of the last `make test`, whose top-level tests are built with coverage counters in `rtl/` (`COVERAGE=0` turns them off), and checks 90 % of the RTL's lines and branches, the exclusions of `dv/coverage_exclusions.txt` and every test-plan cover point (see "Coverage" in `doc/verification.rst`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make spur` | the float and bit-accurate spur sweep of the skew cascade |
| `make calmodel` | the float model of the whole calibration loop from reset, both modes |
| `make bwmodel` | the float model of the bandwidth-mismatch loop: detector gain, the tone sweep from reset with the equalizer automatic and in bypass, and the band-limited noise runs (not run in CI, about 25 minutes on two cores) |
| `make converge` | the convergence sweep from reset, every tone and skew pattern in both modes (not run in CI, about 40 s a run) |
| `make formal` | the SymbiYosys proofs of `dv/formal`, bounded ones with their depth |
| `make synth-units` | synthesis and slow-corner timing of each unit on ASAP7 (not run in CI) |
| `make synth` | the OpenROAD flow's synthesis step on tic_top, then slow-corner timing of the netlist block by block with OpenSTA, the reset tree check and the budget check of every connection between blocks and of every port against the unit SDC (not run in CI, 75 to 95 minutes) |
| `make gatesim` | one top-level test (`bypass` by default) on the netlist of `make synth` with Verilator and the ASAP7 cell models, through the ports of tic_top only, units named in `GATE_RTL` from RTL (not run in CI) |
| `make gatesim-x` | the netlist of `make synth`, skew filters and stages at word level, from X in Icarus through power-up, core and register file resets, checking every control output (not run in CI, about 25 minutes) |
| `make pnr` | the OpenROAD flow from synthesis to routing on every unit of `PNR_UNITS`, one at a time, with timing at WC and BC (not run in CI, `make pnr-unit-<unit>` for one unit) |

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Worst interleaving spur from reset with default registers, window ending at sample 131,072 per channel, 16-way, 6 tone and pattern pairs | -73.0 dBc | below -60 dBc | `make test` (converge) |
| Same, 7 tones up to 0.85 of Nyquist by 5 skew patterns | -68.9 dBc (split pattern, 0.75 of Nyquist) | below -60 dBc | `make converge` |
| Same in 8-way mode, 7 tones by 5 patterns | -76.4 dBc (alternating pattern, 0.75 of Nyquist) | below -60 dBc | `make converge` |
| RTL SNDR against the float loop model on the same draw, largest difference | 0.24 dB | within 1.0 dB | `make test` (converge, converge_8way) |
| Same over the 70 spur runs of the sweep | 0.41 dB in 16-way mode, 0.18 dB in 8-way mode, the RTL below the model in both | within 1.0 dB | `make converge` |
| Skew estimate error of one default batch, worst channel | 8.6e-5 Ts rms, also the worst of the four patterns of the sweep | at most 5e-4 Ts rms | `make test` (skew_error), `make converge` |
| Worst spur at the +-0.15 Ts corner, 0.9 of Nyquist, RTL from reset | -53.6 dBc | stated only, float model -53.4 dBc | `make test` (skew_limit) |
| Interference scenarios in track (tone at fs/16 and 3 fs/16, 5 % clip bursts, impulse trains, input off, oscillator phase slip), largest rise of the worst spur of the mean spectrum over the converged state | 1.5 dB (input off) | at most 3 dB | `make test` (interf_*) |
| Same, clocks from the last disturbed clock to the next accepted update's swap at depth 2^12, worst scenario | 4,960 (phase slip) | at most `N + 962` = 5,058, one batch | `make test` (interf_*) |
| Tone at exactly fs/16 from reset, then a sky tone, worst spur after seven updates | -81.5 dBc, nothing learned from the fs/16 tone | below -60 dBc | `make test` (interf_fs16_reset) |
| 16-to-8 and 8-to-16 switches while tracking, worst spur after reconvergence in each mode, latency on both sides of both drains | -83.2 dBc (8-way), -90.9 dBc (16-way), 53 clocks | below -60 dBc, identical latency | `make test` (mode_switch) |
| Worst interleaving spur of the cascade alone, +-0.1 Ts, tones up to 0.85 of Nyquist, 16-way | -67.3 dBc | below -60 dBc | `make spur` |
| Same, 8-way | -88.2 dBc | below -60 dBc | `make spur` |
| Float loop model from reset, worst spur in the window ending at sample 131,072 per channel, 16-way and 8-way | -67.5 dBc, -78.2 dBc | below -60 dBc | `make calmodel` |
| Float bandwidth loop model from reset, +-1 % bandwidth mismatch in five patterns with +-0.1 Ts skew, gain and offset at their limits, common corner -20 %, 0 and +20 %, 8 tones up to 0.85 of Nyquist, worst spur in the window ending at sample 131,072 per channel, 16-way and 8-way, 288 cases | -67.9 dBc, -74.9 dBc, gain and offset estimated at the skewcorr output | below -60 dBc | `make bwmodel` |
| Same with gain and offset estimated at the gocorr output | -58.3 dBc (alternating +-1 % with period-4 skews), -65.3 dBc: FAIL in 16-way mode | below -60 dBc | `scripts/bweq_model.py --gain-tap gocorr` |
| Same with the bandwidth stage in bypass, nominal corner | -45.8 dBc, -50.4 dBc | stated only | `make bwmodel` |
| Band-limited noise from reset to 2^23 samples per channel, then tones with the bandwidth loop frozen, 12 runs | -61.2 dBc worst, estimate noise of one default batch 2.9 to 3.1 % rms (16-way) and 3.9 to 4.4 % rms (8-way), the equalizer alone below -60 dBc from 0.5 to 4.8 million samples per channel on in 11 runs, and only at the end in one 16-way run | below -60 dBc | `make bwmodel` |
| Update path, last accumulated beat to the swap, worst case stated and asserted | 178 clocks, asserted in every top-level run | before the next batch's first accumulated beat, 257 clocks | `make test` (assertion in tic_core_ctrl) |
| Latency, both modes and after either reset | 53 clocks | at most 64 clocks | `make test` (latency) |
| Cells and cell area of tic_top after synthesis, commit e8af83f | 2,079,508 cells, 292,128 um2 | past 40,000, laid out unit by unit | `make synth` |
| Worst setup slack after synthesis, slow corner, 2083 ps, block by block, paths from the reset synchronizers included, commit e8af83f | +195 ps (tic_qual), +482 ps in the skew corrector (filter D3 of step 2), +1,269 ps from a reset synchronizer, no data pin on a reset tree root, hold at least 22.7 ps | not negative | `make synth` |
| Connections between blocks, output and input figure of each side plus 300 ps of wire, worst, commit e8af83f | 1,682 ps (`u_qual/square_side_o` into tic_gain_est), 187 connections, none failing | at most one period, 2083 ps | `make synth` (budget check) |
| Port budgets of the unit SDC, own side of every port of a laid-out block and composition of every connection with a budget of its own, netlist of commit e8af83f | 244 ports within their share, 61 connections within one period, the tightest `cause_o` of tic_qual into tic_reg_file at 2,076 ps | every port within its share, every connection at most one period | `make synth` (budget check) |
| Gate-level `bypass` test, seed 41, every unit but tic_qual, tic_coef, tic_gocorr and tic_skewcorr at cell level (115,994 cells), the rest from RTL, netlist of commit e8af83f, DFFASRHQNx1 from the model of its Liberty function | PASS: no assertion, 2,304 beats and 6 swaps matching the model in 2,475 output cycles, as in the RTL run. With the platform's model of DFFASRHQNx1 the same build fails on one beat (see the known issues) | passes | `make gatesim GATE_RTL="tic_qual tic_coef tic_gocorr tic_skewcorr"` |
| Same build with every unit from RTL (the logic of tic_top, the reset synchronizers and the clock gate at cell level), netlist of commit 06223ff, the check of the method | PASS: no assertion, 2,304 beats and 6 swaps as in the RTL run | passes | `make gatesim GATE_RTL="..."` (all 15 units) |
| Control outputs from X through four resets, netlist with the skew filters and stages at word level | PASS on commit 7d3a496 and on 4256932: no unknown bit from the first clock after each release, 8 of 8 reads answered, 524 clocks | every bit known | `make gatesim-x` |
| Coverage of `rtl/` by the top-level tests of `make test`, nine exclusions | 2,489 of 2,491 lines, 814 of 814 branches, 84 of 84 cover points, commit e28ae13. The two lines left are the body of a constant function of tic_reg_file that only localparams call, so it runs at elaboration | 90 % of lines and of branches, every cover point | `make coverage` |
| CPU time of six long top-level runs with the coverage counters on, counters in every file | +17 % in total (from -1 % for irq to +36 % for mode_switch, loaded machine) | not stated | the same seeds built with and without `COVERAGE` |
| Layout of tic_core_ctrl at 2083 ps, commit 86c963c: open nets, router DRC, worst setup and hold slack after routing at WC and BC | 0, 0, +23.3 and +72.7 ps at WC, +129 and +19.8 ps at BC | 0, 0, not negative | `make pnr-unit-tic_core_ctrl` |
| Layout of tic_core_cfg at 2083 ps, commit 86c963c, same figures | 0, 0, +14.9 and +69.0 ps at WC, +128 and +18.2 ps at BC | 0, 0, not negative | `make pnr-unit-tic_core_cfg` |
| Layout of tic_ingest at 2083 ps, commit 86c963c, same figures | 0, 0, +80.3 and +62.0 ps at WC, +337 and +14.8 ps at BC | 0, 0, not negative | `make pnr-unit-tic_ingest` |
| Layout of tic_div at 2083 ps, commit ff966ae, before the port budgets of the SDC, same figures | 0, 0, +619 and +66.3 ps at WC, +1239 and +16.7 ps at BC | 0, 0, not negative | `make pnr-unit-tic_div` |
| Layout of tic_batch_align at 2083 ps, commit 86c963c, same figures | 0, 0, +473 and +71.7 ps at WC, +519 and +21.5 ps at BC | 0, 0, not negative | `make pnr-unit-tic_batch_align` |
| Layout of tic_qual_flags at 2083 ps, commit 4b6425f, same figures | 0, 0, +1109 and +64.2 ps at WC, +1286 and +18.2 ps at BC | 0, 0, not negative | `make pnr-unit-tic_qual_flags` |
| Layout of the step 1 stage of the skew corrector at 2083 ps, commit 4b6425f, same figures | 0, 0, +714 and +73.5 ps at WC, +1282 and +20.6 ps at BC | 0, 0, not negative | `make pnr-unit-skew_stage_1` |
| Layout of the skew window of x at 2083 ps, commit 88f771e, same figures | 0, 0, +959 and +85.7 ps at WC, +1209 and +67.9 ps at BC | 0, 0, not negative | `make pnr-unit-skew_window_x` |
| Layout of the skew window of s1 and s2 at 2083 ps, commit e8af83f, same figures | 0, 0, +934 and +93.2 ps at WC, +1199 and +65.3 ps at BC | 0, 0, not negative | `make pnr-unit-skew_window_s` |
| Layout of the stage of skew steps 2 and 3 at 2083 ps, commit 88f771e, same figures | 0, 0, +560 and +64.1 ps at WC, +1261 and +26.1 ps at BC | 0, 0, not negative | `make pnr-unit-skew_stage_2` |
| Layout of the step 4 stage of the skew corrector at 2083 ps, commit 86c963c, same figures | 0, 0, +579 and +74.2 ps at WC, +1282 and +23.0 ps at BC | 0, 0, not negative | `make pnr-unit-skew_stage_4` |
| Layout of the E2 filter of skew steps 3 and 4 at 2083 ps, commit not recorded, same figures | 0, 0, +446 and +62.8 ps at WC, +974 and +18.3 ps at BC | 0, 0, not negative | `make pnr-unit-skew_filter_e2` |
| Layout of tic_gain_est at 2083 ps, commit e8af83f, same figures | 0, 0, +891 and +68.5 ps at WC, +1150 and +17.7 ps at BC | 0, 0, not negative | `make pnr-unit-tic_gain_est` |
| Layout of the D1 filter of the skew corrector at 2083 ps, commit 86c963c, same figures | 0, 0, +595 and +65.4 ps at WC, +1042 and +17.6 ps at BC | 0, 0, not negative | `make pnr-unit-skew_filter_d1` |
| Layout of the E2 filter on s1 at 2083 ps, commit 86c963c, same figures | 0, 0, +467 and +62.1 ps at WC, +984 and +17.5 ps at BC | 0, 0, not negative | `make pnr-unit-skew_filter_e2_s1` |
| Layout of tic_lms at 2083 ps, commit e8af83f, same figures, first attempt | 0, 0, -38.4 and +58.8 ps at WC, +82.9 and +17.7 ps at BC: FAIL | 0, 0, not negative | `make pnr-unit-tic_lms` |
| `.ci/run` on a clean clone of e28ae13 with an empty HOME on 8 cores, which a pinned CI run, three or four layouts and a gate-level build also used (load average 7 to 54), 224 checks | lint 589 s, elab 823 s, test 1695 s, mutants 848 s and formal 2139 s side by side, then coverage 7 s, 2153 s in all, 5820 s CPU | about half an hour | `.ci/run` |
| `.ci/run` on a clean clone of e28ae13 with an empty HOME, pinned to cores 0 and 1, which the 8-core CI run and the other jobs above also used, 224 checks | 3071 s, 224 passed, 0 failed. Lint 753 s, elab 922 s, test 2968 s, mutants 980 s and formal 2620 s side by side, then coverage 3 s, 5636 s CPU (test 2854 s, formal 1359 s, mutants 1340 s) | under 60 minutes | `taskset -c 0-1 .ci/run` |

## Release 1.0

Release 1.0 holds every feature listed above: the correction path in
16-way and 8-way mode, blind calibration of gain, offset and skew, batch
qualification with aborts, holds and rejects, the last-good store with host
and automatic rollback, oscillator slip handling, the estimator duty cycle,
capture, the interrupts and counters, and freeze, override and bypass per
stage. What it has passed, and where:

| Check | Outcome | Run by |
|---|---|---|
| Lint, elaboration, unit and top-level tests, mutants, proofs and coverage on a clean clone | 224 passed, 0 failed on commit e28ae13 with an empty HOME, in 2153 s on 8 cores shared with a pinned CI run, layouts and a gate-level build, 5820 s CPU. Two `soak_cal` seeds ran as listed known issues. The commits after it change the README, the timing notes, the assertion of tic_sync2 (lint, the ingest unit test and six reset and bypass tests rerun) and the gate-level scripts and targets, which CI does not run | `.ci/run` |
| Same, pinned to 2 cores | met: 3071 s, 224 passed, 0 failed on commit e28ae13, on cores 0 and 1 that the 8-core run also used, 5636 s CPU | `taskset -c 0-1 .ci/run` |
| Spur target from reset in both modes, interference scenarios, corner cases, latency | met, figures in "Measured results" | `make test` |
| Coverage of `rtl/` | 2,489 of 2,491 lines, 814 of 814 branches, 84 of 84 cover points, nine exclusions, commit e28ae13 | `make coverage` |
| Mutants | 76 rows: killed or proved equivalent (eqy or sby miter), none waived | `make mutants` |
| Whole-design synthesis at 2083 ps, block by block, and the budget of every connection between blocks | no failing path, no connection over one period and every port within its budget, netlist of commit e8af83f (main has since narrowed one output of core control and named some widths) | `make synth` |
| Control outputs known from X through each reset | PASS, skew filters and stages at word level | `make gatesim-x` |
| One top-level test on the netlist | PASS: `bypass` with eleven units at cell level, tic_qual, tic_coef, tic_gocorr and the skew corrector from RTL, netlist of commit e8af83f | `make gatesim` |
| tic_ingest against its netlist | no output differs in 40 clocks from reset, netlist and RTL of commit e8af83f (bounded, not proved) | `make gate-equiv` |
| Layout of every unit at 480 MHz | 15 of 29 blocks have passed, tic_div before the port budgets of the SDC. Three blocks are listed misses, tic_lms failed its first attempt by 38.4 ps, and ten have no finished run | `make pnr` |
| Convergence sweep over every tone and skew pattern in both modes | 74 of 74 runs pass on commit 88f771e, figures in "Measured results" | `make converge` |

The release is therefore not signed off. Layout has passed 15 of its 29
blocks only. This and the other known issues are listed below. No known
issue is a data corruption or a hang that a test shows.

## Known issues

- The +-0.15 Ts corner near 0.9 of Nyquist reaches -53.6 dBc in the RTL
  and -53.4 dBc in the float model, not -60 dBc (`skew_limit`, seed 751,
  which `make converge` does not run). With the slip window at half an
  interval the split pattern at +-0.15 Ts no longer slips, and the spur did
  not change (-53.3 dBc in the float model with either window), so the limit
  is the cascade's.
- tic_top is synthesized whole but timed in blocks (`make synth`, see
  `doc/timing.rst`), because a flat timing run of its 2.1 million cells ran
  out of memory on a shared machine. The skew corrector and its filters and
  stages are shells in the blocks above them, and the budget check joins the
  figures of both sides of every connection. At this size the layout is unit
  by unit from one config and SDC, and tic_qual, tic_coef and tic_skewcorr
  are taken by parts whose own glue logic is not laid out (`doc/timing.rst`,
  Layout). Of the 29 blocks of `PNR_UNITS`, 15 have passed (`make
  pnr-unit-<block>`): tic_core_ctrl, tic_core_cfg, tic_ingest, tic_div,
  tic_batch_align, tic_qual_flags, tic_gain_est, the stages of steps 1 to
  4, the skew windows of x and of s1 and s2, the D1 filter, and the E2
  filters of s1 and of skew steps 3 and 4.
  tic_div was laid out before the SDC had budgets of their own for the ports
  on paths that cross a unit without a flop, so it is queued again.
  tic_core_ctrl, tic_core_cfg, tic_batch_align and tic_ingest passed on the
  present RTL with the budgets, tic_core_ctrl and tic_core_cfg with 23.3 ps
  and 14.9 ps of setup slack at WC on paths that enter at `regs_iso_i` and
  leave the unit without a flop. `make pnr` fails while any block misses,
  and three blocks are listed misses after two attempts. `skew_filter_d` has
  no summary: it was stopped for time in the first, and the kernel's
  out-of-memory handler stopped the second in detailed routing while other
  jobs held the machine. Its best figures are from global routing, +359 ps
  of setup and +20.2 ps of hold slack at WC, with no failing path.
  `skew_window_s3` failed pin placement in both attempts on a die too small
  for its pins, and has no timing figures. tic_capture stopped in the power
  grid of its floorplan in the first attempt, and with a 5 um macro halo in
  clock tree synthesis in the second, where the hold repair reached its
  buffer limit with 26.4 ps missing at a RAM address pin. Its register clock
  tree runs around the RAMs as the macro placer put them, and a placement of
  our own with the RAMs in a row along one edge has not been run.
  tic_gain_est passed in its second run, after the out-of-memory handler
  had stopped the first. tic_lms failed its first attempt by 38.4 ps of
  setup slack at WC on the divider request that it passes from `skew_req_i`
  to `div_den_o` while it yields, and has not had a second. Ten blocks
  have no finished run: the filters D2, D3 and E3, tic_off_est, tic_gocorr,
  tic_qual_power, tic_qual_reject, tic_skew_est, tic_coef_builder and
  tic_reg_file.
- Neither Icarus nor Verilator loads the whole netlist. `make gatesim-x`
  runs it with the skew filters and stages (82 % of the cells) at word
  level, and `make gatesim` builds each module as a library of its own and
  takes the larger units from RTL (`GATE_RTL`). A flat Verilator build with
  the filters and stages at word level (0.38 million cells) was stopped
  after 51 minutes without output. The skew filters and stages are not
  simulated at cell level, and tic_qual, tic_coef and tic_gocorr only in
  `make gatesim-x`. The gate-level testbench sees the ports of tic_top only,
  so no calibration test runs on the netlist.
- The Verilator build of the platform's cell model of DFFASRHQNx1, the only
  flop with a reset in the netlist, loses a one-clock pulse sent through
  three of these cells, because Verilator 5.052 turns the edge rows of its
  table into tests of the level of CLK. With that model `make gatesim`
  failed `bypass` on one output beat (cycle 170 lane 0 at 0 instead of
  -17,824). Icarus runs the same model as a flop. `make gatesim` therefore
  takes the cell from a model of its Liberty function
  (`dv/gate/dffasr_model.v`), and then passes. `make gate-equiv` finds no
  difference between tic_ingest and its netlist in 40 clocks from reset
  (bounded, and short of a batch's accumulation state), with `phase_o` and
  `clip_count_o` proved equal in every clock by `abc pdr`
  (`doc/timing.rst`, Gate-level simulation).
- The bank-equals-store proof of `make formal` is bounded at 60 clocks on
  lanes 0 and 15 only. Simulation checks all lanes. A free lane index, which
  would cover every lane in one proof, was stopped at 1,500 s of CPU time in
  step 53 of 60, against 774 s for the present proof ("Reductions" in
  `doc/verification.rst`).
- Two seeds of `soak_cal` fail and are listed in `dv/tests/known_issues.txt`,
  so they run in `make test` without failing it. Seed 1130: an abort's
  automatic rollback waits for a mode drain while a `COMMIT.APPLY` written
  during the drain, with calibration off, is pending. The design takes both
  in the clock after the drain with one build and one swap, and the
  scoreboard takes only the rollback there, so it reports the store, bank
  and stream against a wrong expectation. `doc/interface.rst` does not
  state the order of the two. Seed 1138: with calibration off and several
  changes of `QUAL_IMPULSE.THRESH`, `CNT_IMPULSE` rises by 14,233 where the
  model gives 14,221 to 14,224. A `QUAL_*` change may act within four
  clocks and the scoreboard applies it in one fixed clock, which may
  explain the difference, but that is not shown. Seed 1111 stops because
  its random mix leaves fewer than the three quiet points the test needs,
  and is not in the suite.
- Untested: a `STATUS` read set up exactly in a swap clock (polled only),
  a capture trigger or history record while the register file is in reset,
  and counter saturation at the top level (the unit testbench of the
  register file covers it).
- `.ci/run` met 60 minutes on 2 cores with 529 s to spare on commit e28ae13
  (3071 s, 5636 s of CPU time, `taskset -c 0-1`), while the 8-core CI run
  of the same commit also used those cores. The run before it, on 7c31ef0,
  met it by 40 s on a machine loaded with other jobs. CI needs about 5,600
  s of CPU time, so two idle cores need at least 47 minutes, and the
  top-level runs, the top-level builds of `make test` and `make mutants`
  and the `coef_build` proof remain the largest steps.
