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
                           ▼                     │                 ▲
                       qual (flag stretch) ──────┴───────────────► TUSER qualified bits
                                                 ▲
 APB4 ◄──► reg_file ◄──► core_ctrl ──► coef (store, clamp, slew, banks A/B, builder)
   irq_o ◄──┘   (presetn_i domain)     (rst_ni domain, commit path)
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
- A per-channel coefficient store with bound clamp and slew limit, two lane
  banks with an atomic swap on a beat boundary, an 8-bit epoch in TUSER, and
  freeze, override or bit-exact bypass per stage.
- A batch framer with a 256-clock guard and depths of 2^12 to 2^18 samples
  per channel, settings latched per batch, and abort and hold inputs.
- APB4 register file with PSTRB, PSLVERR, sticky interrupts, saturating
  counters and a C header (`sw/tic_regs.h`) checked against the RTL map.
- Resets synchronized on assertion and release, with isolation of the domain
  that is entering reset.

The specification is `doc/interface.rst`. The unit structure is in
`doc/units.rst`, the filter design in `doc/filters.rst`, the calibration
rules in `doc/calibration.rst`, and the design review in
`doc/design_review.rst`.

## Building and testing

The test command is `make lint elab test mutants`. `.ci/run` installs the
Python packages, runs these four targets one by one and ends with one
`N passed, N failed` line over all of them. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, Python 3.11 with NumPy and SciPy.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `syn/verilator_waivers.vlt` |
| `make elab` | Yosys front end, fails on a latch, a logic loop, or an undriven or multiply driven net |
| `make test` | every unit testbench, the generated-file checks, the spur sweep and the top-level tests |
| `make spur` | the float and bit-accurate spur sweep of the skew cascade |
| `make calmodel` | the float model of the whole calibration loop from reset |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make synth-units` | synthesis and slow-corner timing of each unit on ASAP7 (not run in CI) |
| `make synth` | the OpenROAD flow's synthesis step for the whole design (not run in CI) |

## Measured results

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Worst interleaving spur, +-0.1 Ts, tones up to 0.85 of Nyquist, 16-way | -67.3 dBc | below -60 dBc | `make spur` |
| Same, 8-way | -88.2 dBc | below -60 dBc | `make spur` |
| Worst spur at the +-0.15 Ts corner, 0.9 of Nyquist | -53.5 dBc | stated only | `make spur` |
| Float loop model from reset, worst spur in the window ending at sample 131,072 per channel | -67.5 dBc | below -60 dBc | `make calmodel` |
| Float loop model, skew estimate error of one default batch | 5.6e-5 Ts rms | at most 5e-4 Ts rms | `make calmodel` |
| Latency, both modes and after either reset | 53 clocks | at most 64 clocks | `make test` (test_latency) |
| Worst setup slack per unit after synthesis, slow corner, 2083 ps | +190 ps (tic_coef) | not negative | `make synth-units` |

## Known issues

- The calibration loop is not closed. tic_skew_est, tic_div, tic_gain_est and
  tic_off_est are built and pass their own testbenches but are not connected
  in tic_top. tic_lms, batch qualification, rollback and the track and hold
  states are missing, so the state stays in acquire while calibration is
  enabled, no coefficient is updated automatically, and output is qualified
  only with host-owned coefficients.
- Capture is not built. The `CAP_*` registers are plain storage and
  `CAP_DATA` reads 0.
- `test_mode_i` has no clock gate to drive yet.
- `NOMINAL`, `QUAL_*`, `MU`, `CONV`, `BATCH.DUTY` and `CTRL.ROLLBACK_AUTO`
  are stored and passed to the core but have no effect yet.
- The +-0.15 Ts corner near 0.9 of Nyquist reaches -53.5 dBc, not -60 dBc.
- The reference model of the calibration loop (`dv/ref/tic_ref_cal_pkg.sv`)
  passes its own self-test but is not yet used by a top-level test.
- `.ci/run` takes about 35 minutes on 8 cores, against an aim of ten. The
  tic_coef unit testbench and the mutant builds take most of it.
- Timing is shown per unit after synthesis only (`make synth-units`, see
  `doc/timing.rst`). The whole design has not been synthesized, placed or
  routed, and the skew corrector was timed through its largest filter and
  stage, not as a whole.
