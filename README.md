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

- 16-way mode, and 8-way mode on every other sub-ADC through an 8-to-16
  gearbox, with the same latency in both. Conversion to two's complement and
  overrange, clip, invalid-input and interference flags per lane.
- Gain and offset correction, `sat16((x G + O 2^12 + 2^15) >>> 16)`, and
  skew correction by a four-step differentiator-multiplier cascade (61-tap
  differentiator in the last step), every multiplier registered on both
  sides.
- Blind background calibration in both modes: skew from the oscillator
  phases with wrap handling and slip detection, gain and offset by batch LMS
  on the `(1 - z^-1)/2` highpass power and the sample mean, with one shared
  divider and one shared update engine. Every update lands in the next
  batch's guard, merged with host commits into one swap.
- Calibration states off, acquire, track and hold, and batch qualification
  that holds the framer off and aborts the batch on clipped, interfered,
  invalid, impulsive, tonal or quiet input or an oscillator slip, and rejects
  finished batches whose statistics spread too far across channels.
- An estimator duty cycle of one active batch in every `DUTY + 1` periods,
  behind one clock gate.
- A coefficient store with bound clamp, slew limit, last-good copy and
  rollback (host or automatic), two lane banks with an atomic swap, an 8-bit
  epoch in TUSER, and freeze, override or bit-exact bypass per stage.
- Batch depths of 2^12 to 2^18 samples per channel with a 256-clock guard.
- APB4 register file with PSTRB, PSLVERR, sticky interrupts, saturating
  counters and a C header (`sw/tic_regs.h`) checked against the RTL map.
- Triggered capture of 256 raw and corrected beats and a ring of 64
  coefficient history records.
- Resets synchronized on assertion and release, with isolation of the domain
  that enters reset.

The documents are in `doc/`: the specification ("Bracket-TIADC interface
specification", `interface.rst`), the units, filters, calibration loop and
its float model (`units.rst`, `filters.rst`, `calibration.rst`,
`calibration_model.rst`), the verification plan (`verification.rst`),
timing and layout ("Timing at 480 MHz", `timing.rst`) and the design review
(`design_review.rst`).

## Building and testing

The test command is `.ci/run`. It installs the Python packages and ccache,
runs lint, elab, test, mutants and formal side by side and then coverage,
prints the wall-clock and CPU time of each and ends with one
`N passed, N failed` line. The tools are Verilator 5.052, slang, Verible,
Yosys with `read_slang`, SymbiYosys, OpenSTA, and Python 3.11 with NumPy and
SciPy.
Flops without a reset and uninitialized variables start from random values
drawn from the seed of each test.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design (waivers in `syn/verilator_waivers.vlt`), and the Verible layout of every RTL file (`syn/verible.flags`) |
| `make elab` | Yosys front end, fails on a latch, a logic loop, or an undriven or multiply driven net. It then fails on a synchronous input of tic_top (`test_mode_i` included) without a setup or a hold check, and on unit hold checks that do not compose with 25 ps of skew between unit clocks |
| `make test` | every unit testbench, the model self-tests, the generated-file checks, the spur sweep, the float loop model, a short run of the bandwidth loop model and the top-level tests |
| `make coverage` | line, branch and cover point counts of the top-level tests of the last `make test` (see "Coverage" in `doc/verification.rst`) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make spur` | the float and bit-accurate spur sweep of the skew cascade |
| `make calmodel` | the float model of the whole calibration loop from reset, both modes |
| `make bwmodel` | the float model of the bandwidth-mismatch loop of the equalizer that comes after release 1.0: the tone sweep from reset, the equalizer in bypass and the band-limited noise runs (not in CI, about 25 minutes on two cores) |
| `make converge` | the convergence sweep, every tone and skew pattern in both modes (not in CI, about 40 s a run) |
| `make synth-units` | synthesis and slow-corner timing of single units (not in CI) |
| `make synth` | synthesis of tic_top, block timing at WC, the reset tree check and the budget check of every connection and port (not in CI, about 25 minutes) |
| `make gatesim` | one top-level test (`bypass` by default) on the netlist, units named in `GATE_RTL` from RTL (not in CI) |
| `make gatesim-x` | the netlist from X in Icarus through four resets, checking every control output (not in CI, about 10 minutes) |
| `make gate-equiv` | a bounded miter of tic_ingest against its netlist (not in CI) |
| `make pnr` | layout of every block of `PNR_UNITS`, one at a time, timed at WC and BC (not in CI, `make pnr-unit-<block>` for one block) |

## Results

The rows without a commit were recorded on an earlier commit that was not
noted. Their checks run in every `make test`, which ran on 410c5ff.

| Figure | Value | Target | Run by | Commit |
|---|---|---|---|---|
| Worst interleaving spur from reset, default registers, window ending at sample 131,072 per channel, 6 tone and pattern pairs, 16-way | -73.0 dBc | below -60 dBc | `make test` (converge) | |
| Same, 7 tones up to 0.85 of Nyquist by 5 skew patterns | -68.9 dBc (16-way), -76.4 dBc (8-way) | below -60 dBc | `make converge` | d24f3da |
| SNDR of the RTL against the float loop model on the same draw | 0.24 dB in `make test`, over the sweep 0.41 dB (16-way) and 0.18 dB (8-way), RTL below the model | within 1.0 dB | `make test`, `make converge` | d24f3da (sweep) |
| Skew estimate error of one default batch, worst channel | 8.6e-5 Ts rms | at most 5e-4 Ts rms | `make test` (skew_error), `make converge` | d24f3da (sweep) |
| Worst spur at +-0.15 Ts, 0.9 of Nyquist, from reset, over 12 draws of tone phase, noise and mismatch in each mode | -53.8 to -53.3 dBc (16-way), -78.1 to -73.7 dBc (8-way), float model on the same draws -53.4 to -53.2 dBc and -78.3 to -73.4 dBc | none, printed only | `make test-top` (skew_limit, skew_limit_8way, 12 seeds each in `LIST`) | a31aecd |
| Interference in track at the default depth, the six scenarios in both modes and impulses under `BATCH.DUTY = 3`: worst spur of one window in the bank left in force and one in the recovered bank, each against the converged state (the worst of eight windows in track), and input clocks from the last disturbed clock to the first beat of the recovered bank | +1.7 dB at most in the twelve runs (clip bursts, 16-way, bank left in force), +6.9 dB under the duty cycle with the impulse limit off (a known issue), 17,248 clocks at most (phase slip) | at most 3 dB, at most `N + 962` = 17,346 | `make test` (interf_tone1 to interf_slip_8way, interf_duty) | 34410cb |
| Weak tone of 1 to 2 % of full scale at k fs/16 for eight batch periods in track, `OFFSET_TRACK` 48, both modes, with and without `ROLLBACK_AUTO` | largest `LIVE_OFFSET` change 0 without `ROLLBACK_AUTO` and 2 with it (1/16 LSB), hold through the tone, last-good restored after every reject with `ROLLBACK_AUTO`, both banks after it 1.8 dB or more below the converged state, 32,080 clocks to the recovered bank | no `LIVE_OFFSET` change without `ROLLBACK_AUTO` and none over 24 with it, at most 3 dB, at most `2N + 440` = 33,208 | `make test` (interf_spread*) | c0b336d |
| Tone at exactly fs/16 from reset, then a sky tone, worst spur after seven updates | -81.5 dBc, nothing learned from the fs/16 tone | below -60 dBc | `make test` (interf_fs16_reset) | |
| Mode switches while tracking, worst spur after reconvergence | -83.2 dBc (8-way), -90.9 dBc (16-way) | below -60 dBc | `make test` (mode_switch) | |
| Latency, both modes, after either reset and across mode drains | 53 clocks | at most 64, the same in both modes | `make test` (latency, mode_switch) | |
| Update path, last accumulated beat to the swap | 178 clocks, asserted in every top-level run | before the next batch's first accumulated beat, 257 clocks | `make test` | |
| Skew cascade alone, +-0.1 Ts, tones up to 0.85 of Nyquist | -67.3 dBc (16-way), -88.2 dBc (8-way) | below -60 dBc | `make spur` | |
| Float loop model from reset, worst spur at sample 131,072 per channel | -67.5 dBc (16-way), -78.2 dBc (8-way) | below -60 dBc | `make calmodel` | |
| Float model of the bandwidth loop (equalizer not yet in the RTL), +-1 % mismatch with the skew, gain and offset limits, 288 tone cases from reset, worst spur at sample 131,072 per channel | -67.9 dBc (16-way), -74.9 dBc (8-way), with gain and offset estimated at the output ("Bandwidth-mismatch loop" in `doc/calibration_model.rst`) | below -60 dBc | `make bwmodel` | |
| Cells and cell area of tic_top after synthesis | 2,075,235 cells, 292,388 um2 | none | `make synth` | d24f3da |
| Worst slack after synthesis at WC, block by block | setup +318 ps (tic_qual), hold +22.7 ps in tic_top, -39.7 ps at the inputs of the corrector's blocks before hold repair (see the synthesis "Results" in `doc/timing.rst`) | setup not negative, hold not negative after layout | `make synth` | d24f3da |
| Budget check | 188 connections within one period (worst 1,596 ps with the wire allowance), 247 ports within their budget, 29 budgeted connections (tightest 2,076 ps) | every connection at most 2083 ps, every port within its budget | `make synth` | d24f3da |
| Gate-level `bypass`, eleven units at cell level (116,227 cells with the logic of tic_top) | PASS, 2,304 beats and 6 swaps as in the RTL run | passes | `make gatesim` | d24f3da |
| Bounded equivalence of tic_ingest and its netlist, 40 clocks | PASS, no output differs | passes | `make gate-equiv` | d24f3da |
| Control outputs from X through four resets | PASS, no unknown bit, 8 of 8 reads answered | every bit known | `make gatesim-x` | d24f3da |
| Coverage of `rtl/` by the top-level tests | 2,536 of 2,538 lines, 817 of 818 branches, 84 of 84 cover points | 90 % of lines and of branches, every cover point | `make coverage` | ce51188 |
| Layout at 2083 ps, blocks of `PNR_UNITS` passing at WC and BC | 29 of 29 with the present unit SDC, no open net, router, slew or capacitance violation, worst hold 0.2 ps at BC (tic_gocorr) (see "Layout" in `doc/timing.rst`) | 29 of 29 | `make pnr-unit-<block>` for each block | per block |
| CI pinned to 2 cores, 281 checks | 281 passed, 0 failed, 1817 s, 3588 s CPU | under 60 minutes | `taskset -c 0-1 .ci/run` | ce51188 |

## Release 1.0

Release 1.0 holds every feature listed above, in 16-way and 8-way mode. It
has passed lint, elaboration with the constraint checks, the unit and
top-level tests, 76 mutants killed or proved equivalent with none waived,
the proofs and coverage on 410c5ff (see the CI row above), `make synth` with
its budget check, the gate-level runs and the bounded equivalence of
tic_ingest and the convergence sweep (74 of 74 runs) on d24f3da, whose RTL
is that of 410c5ff. Every block of `PNR_UNITS` passes its layout at WC and
BC. No known issue is a data corruption or a hang that a test shows.

## Known issues

- The layout is unit by unit. The glue logic of tic_qual, tic_coef and
  tic_skewcorr outside their parts, the reset synchronizers, the clock gate
  and the flops of tic_top are not laid out, so the 25 ps skew allowance
  between the clocks of two blocks, and the 104 ps limit on the insertion
  delay to a unit flop that an input of tic_top reaches, are rules for an
  assembly that has not been built ("Corners, hold and resets" in
  `doc/timing.rst`).
- tic_top is timed in blocks, not flat, because a flat timing run does not
  fit in memory. `make elab` times `test_mode_i` in the logic of tic_top
  with its units as shells only.
- With `QUAL_IMPULSE.LIMIT` at 0 the impulse count aborts nothing, so a batch
  that takes impulses is learned. Under `BATCH.DUTY = 3` with 128 impulses of
  +-0.68 of full scale, the bank left in force has its worst spur 6.9 dB
  above the converged state (`interf_duty`, in `dv/tests/known_issues.txt`).
  With the limit set, the impulse scenarios stay within 3 dB
  (`interf_impulse`, `interf_impulse_8way`).
- A step in the converter's own offsets beyond `OFFSET_TRACK` in track keeps
  the state in hold until the host raises or clears the limit or restarts
  calibration ("Batch-end rejects" in `doc/calibration.rst`).
- The path from `side_i` to `skew_accum_o` crosses tic_batch_align without a
  flop, and the unit SDC gives that output no budget of its own. The budget
  check of `make synth` misses it, because it takes the start of the worst
  path into an output only.
- Neither simulator loads the whole netlist. The skew filters and stages are
  never simulated at cell level, tic_qual, tic_coef and tic_gocorr only in
  `make gatesim-x`, and no calibration test runs on the netlist.
  `make gatesim` takes DFFASRHQNx1 from a model of its Liberty function,
  because the Verilator build of the platform model loses a one-clock pulse
  ("Gate-level simulation" in `doc/timing.rst`).
- `make gate-equiv` is bounded at 40 clocks, short of the accumulation state
  of a batch.
- The +-0.15 Ts corner near 0.9 of Nyquist stays above -60 dBc in the RTL
  and in the float model alike, so the limit is the cascade's. The -60 dBc
  requirement holds up to +-0.1 Ts and 0.85 of Nyquist.
- The proof `coef_build` is bounded at 60 clocks on lanes 0 and 15
  ("Reductions" in `doc/verification.rst`). Simulation checks every lane.
- Counter saturation is tested only in the register file's unit testbench,
  because a 32-bit counter needs at least 2^28 clocks to saturate. The swap
  clock is found from the output stream in `status_swap_read`, not predicted
  by the model.
