#!/usr/bin/env python3
import argparse
import csv
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cascade_model as cascade  # noqa: E402
import spur_fft  # noqa: E402

BUILD = Path(__file__).resolve().parent.parent / "build" / "calmodel"

# BATCH FRAMING (register defaults)
# A batch period is 256 + N clocks in both modes, and each active channel gives one sample per
# clock in either mode, so clocks and samples per channel count alike.
CHANNELS = 16
DEPTH = 14
BATCH = 1 << DEPTH
GUARD = 256
PERIOD = GUARD + BATCH
PERIODS = 12
POINTS = cascade.POINTS  # interleaved samples in one FFT window
REQUIRED_END = 131072  # samples per channel from reset
REQUIREMENT_DBC = cascade.REQUIREMENT_DBC
MARGIN = 128  # samples either side of a window, covers the 66-sample cascade reach
MODES = {"16-way": 16, "8-way": 8}  # active channels

# STORE FORMATS AND LIMITS
GAIN_ONE = 1 << 16
OFFSET_FRAC = 4
SKEW_FRAC = 17
QUOTIENT_FRAC = 17
QUOTIENT_MAX = (1 << QUOTIENT_FRAC) - 1
QUOTIENT_MIN = -(1 << QUOTIENT_FRAC)
GAIN_BOUNDS = (57344, 73728)
OFFSET_BOUNDS = (-16384, 16384)
SKEW_BOUNDS = (-32768, 32768)
SLEW = {"gain": 4096, "offset": 16384, "skew": 32768}
CONV = 64

# CONVERTER
GAIN_SPREAD = 0.03
OFFSET_SPREAD = 0.01  # of the full-scale amplitude
SKEW_SPREAD = cascade.SKEW  # 16-way sample periods in both modes
TONES = [0.05, 0.15, 0.30, 0.45, 0.60, 0.75, 0.85]  # of Nyquist
DRAWS = ["alternating", "split", "period 4", "random 1", "random 2"]
IMAGE_CLEAR = 16  # bins between a tone and its images
SEED = 7680

# OSCILLATOR
RESOLUTION = 300.0  # phase LSB per 16-way sample period
RESOLUTION_SPREAD = 0.02  # part-to-part frequency error, uniform
PERIOD_JITTER = 1.5  # accumulated jitter per sample period, LSB rms
CAPTURE_JITTER = 1.0  # white jitter of each captured phase, LSB rms
DRIFT = 1e-4  # relative frequency random walk per batch period, rms
PHASE_BITS = 16
SKEW_BUDGET = 5e-4  # Ts rms per channel from one default batch
WINDOW_SHIFT = 1  # the slip window is the reference +- (reference >> WINDOW_SHIFT)

# MU SCHEDULES
# Shifts (gain, offset, skew) by update index, the last entry repeating.
SCHEDULES = {
    "default": [(1, 1, 0)],
    "mu 1/2 everywhere": [(1, 1, 1)],
    "skew mu 1 first": [(1, 1, 0), (1, 1, 1)],
    "gain, skew mu 1 first": [(0, 1, 0), (1, 1, 1)],
}
CHECKED = "default"


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def active_channels(channels):
    return np.arange(0, CHANNELS, CHANNELS // channels)


def divide(numerator, denominator):
    # The shared divider in exact integers, ties away from zero. Returns the saturated quotients
    # and whether any of them overflowed.
    denominator = int(denominator)
    quotients, overflow = [], False
    for value in (int(v) for v in numerator):
        if denominator == 0:
            quotient = QUOTIENT_MIN if value < 0 else QUOTIENT_MAX
            overflow = True
        else:
            magnitude = (2 * abs(value) * 2**QUOTIENT_FRAC + denominator) // (2 * denominator)
            quotient = -magnitude if value < 0 else magnitude
            if not QUOTIENT_MIN <= quotient <= QUOTIENT_MAX:
                quotient = min(max(quotient, QUOTIENT_MIN), QUOTIENT_MAX)
                overflow = True
        quotients.append(quotient)
    return np.array(quotients, dtype=np.int64), overflow


def window_bin(fraction, channels):
    # odd bin nearest the fraction of Nyquist whose images stay clear of it
    step = POINTS // channels
    target = int(round(fraction * POINTS / 2))
    clear = [b for b in range(target - 40, target + 41)
             if b % 2 == 1 and IMAGE_CLEAR < b % step < step - IMAGE_CLEAR]
    return min(clear, key=lambda b: abs(b - target))


# MISMATCH DRAWS
# In 8-way mode the patterns run over the eight active channels, and the odd channels keep
# neutral values because nothing reads them.

def draws(rng, channels):
    skews = cascade.patterns(channels, SKEW_SPREAD, rng)
    active = active_channels(channels)
    result = {}
    for name in DRAWS:
        gain = rng.uniform(-1, 1, channels)
        offset = rng.uniform(-1, 1, channels)
        mismatch = {"skew": np.zeros(CHANNELS), "gain": np.ones(CHANNELS), "offset": np.zeros(CHANNELS)}
        mismatch["skew"][active] = skews[name]
        mismatch["gain"][active] = 1 + GAIN_SPREAD * gain / np.abs(gain).max()
        mismatch["offset"][active] = OFFSET_SPREAD * offset / np.abs(offset).max()
        result[name] = mismatch
    return result


# CONVERTER
# Every channel is converted, with the tone frequency in cycles per 16-way sample period. A
# mode takes only its active columns.

def converter(mismatch, freq, clocks, rng, amplitude=cascade.AMPLITUDE, noise=cascade.NOISE_LSB,
              phase=None):
    lane = np.tile(np.arange(CHANNELS), clocks)
    n = np.arange(clocks * CHANNELS)
    if phase is None:
        phase = rng.uniform(0, 2 * np.pi)
    t = n + mismatch["skew"][lane]
    analog = 2048 * (mismatch["gain"][lane] * amplitude * np.sin(2 * np.pi * freq * t + phase)
                     + mismatch["offset"][lane])
    analog += rng.normal(0, noise, n.size)
    code = np.clip(np.round(analog) + 2048, 0, 4095)
    return ((code - 2048) * 16).reshape(clocks, CHANNELS)


def phase_words(skew, clocks, rng, period_jitter=PERIOD_JITTER, capture_jitter=CAPTURE_JITTER,
                resolution=None, drift_step=DRIFT / np.sqrt(PERIOD)):
    samples = clocks * CHANNELS
    lane = np.tile(np.arange(CHANNELS), clocks)
    if resolution is None:
        resolution = RESOLUTION * (1 + rng.uniform(-RESOLUTION_SPREAD, RESOLUTION_SPREAD))
    drift = np.cumsum(rng.normal(0, drift_step, clocks))
    step = resolution * (1 + np.repeat(drift, CHANNELS))
    nominal = np.cumsum(step + rng.normal(0, period_jitter, samples)) + rng.uniform(0, 2**PHASE_BITS)
    phase = nominal + step * skew[lane] + rng.normal(0, capture_jitter, samples)
    words = np.floor(phase).astype(np.int64) & (2**PHASE_BITS - 1)
    return words.reshape(clocks, CHANNELS)


# SKEW ESTIMATOR
# Integer sums and reference rules of tic_skew_est on the active columns of the phase words.
# Each channel's difference is taken from its predecessor, channel 0 from the last active
# channel of the previous clock. Every clock of the model is valid and in one mode, so no clock
# is skipped.

class SkewEstimator:

    def __init__(self, channels, window_shift=WINDOW_SHIFT, batch=BATCH):
        self.channels = channels
        self.spacing = CHANNELS // channels  # 16-way periods between active channels
        self.window_shift = window_shift
        self.batch_length = batch
        self.reference = 0  # per 16-way sample, 0 for none
        self.slipped_before = False

    def accumulate(self, words, first):
        # interval sums of the accepted clocks, slipped clocks and accepted differences
        block = words[first - 1:first + self.batch_length]
        predecessor = np.concatenate([block[:-1, -1:], block[1:, :-1]], axis=1)
        difference = (block[1:] - predecessor) & (2**PHASE_BITS - 1)
        slipped = np.zeros(self.batch_length, dtype=bool)
        if self.reference:
            centre = self.reference * self.spacing
            reach = centre >> self.window_shift
            slipped = ((difference < centre - reach) | (difference > centre + reach)).any(axis=1)
        return difference[~slipped].sum(axis=0), int(slipped.sum()), int((~slipped).sum()) * self.channels

    def batch(self, words, first):
        # Returns the target (None when the skew part is rejected) and the slipped clocks.
        sums, slips, count = self.accumulate(words, first)

        # reference from complete batches only
        if slips == 0 and count & (count - 1) == 0:
            mean = int(sums.sum()) // count // self.spacing
            if mean:
                self.reference = mean
        if slips and self.slipped_before:
            self.reference = 0
        self.slipped_before = slips > 0

        if slips or count == 0:
            return None, slips
        return self.target(sums), slips

    def target(self, sums):
        positions = np.cumsum(sums)
        total = int(positions[-1])
        index = np.arange(self.channels)
        spread = 2 * (self.channels * positions - index * total)
        numerator = spread - spread.sum() // self.channels
        quotient, overflow = divide(numerator, 2 * total if self.channels == CHANNELS else total)
        return None if overflow else quotient


def skew_targets(words, channels, window_shift=WINDOW_SHIFT):
    estimator = SkewEstimator(channels, window_shift)
    targets, slips = [], []
    for period in range(PERIODS):
        target, slip_count = estimator.batch(words, period * PERIOD + GUARD)
        targets.append(target)
        slips.append(slip_count)
    return targets, slips


# LOOP
# Gain and offset statistics come from the gain and offset corrected samples. The skew target
# comes from the phases alone, so it does not depend on the correction and is computed once per
# case. The store holds the active channels only. In 8-way mode the odd channels keep their
# reset values, so the stored mean of the active ones is the mean the update refers to.

def new_store(channels):
    return {"gain": np.full(channels, GAIN_ONE, dtype=np.int64),
            "offset": np.zeros(channels, dtype=np.int64),
            "skew": np.zeros(channels, dtype=np.int64)}


def statistics(x, first, gain, offset):
    corrected = x[first - 1:first + BATCH] * gain + offset
    highpass = np.floor((np.diff(corrected, axis=0) ** 2).sum(axis=0) / 4).astype(np.int64)
    sums = np.floor(corrected[1:].sum(axis=0)).astype(np.int64)
    return highpass, sums


def apply(store, name, candidate, bounds):
    present = store[name]
    limited = np.clip(candidate, present - SLEW[name], present + SLEW[name])
    store[name] = np.clip(limited, *bounds)


def update(store, highpass, sums, target, shifts):
    gain_shift, offset_shift, skew_shift = shifts
    channels = highpass.size
    steps = []

    power_ref = int(highpass.sum()) // channels
    error, overflow = divide(highpass - power_ref, power_ref)
    if not overflow:
        gain_step = -rnd(error, 2 + gain_shift)
        apply(store, "gain", store["gain"] + gain_step, GAIN_BOUNDS)
        steps.append(gain_step)

    sum_ref = int(sums.sum()) // channels
    offset_step = -rnd(sums - sum_ref, DEPTH + offset_shift - OFFSET_FRAC)
    apply(store, "offset", store["offset"] + offset_step, OFFSET_BOUNDS)
    steps.append(offset_step)

    if target is not None:
        if channels != CHANNELS:
            target = target + int(store["skew"].sum()) // channels
        skew_step = rnd(target - store["skew"], skew_shift)
        apply(store, "skew", store["skew"] + skew_step, SKEW_BOUNDS)
        steps.append(skew_step)
    return int(np.abs(np.concatenate(steps)).max())


def window_output(x, end_clock, store, filters):
    channels = x.shape[1]
    first = end_clock - (POINTS + MARGIN) // channels
    last = end_clock + MARGIN // channels
    gain = store["gain"] / GAIN_ONE
    offset = store["offset"] / 2**OFFSET_FRAC
    # bank skew in periods of the mode, as tic_coef builds it
    skew = store["skew"] if channels == CHANNELS else (store["skew"] + 1) >> 1
    corrected = (x[first:last] * gain + offset).ravel()
    lane = np.arange(corrected.size) % channels
    output = cascade.cascade_float(corrected, skew[lane] / 2**SKEW_FRAC, filters)
    return output[MARGIN:MARGIN + POINTS]


def window_spur(x, end_clock, store, tone, filters):
    return cascade.worst_spur(window_output(x, end_clock, store, filters), tone, x.shape[1])


def run_loop(x, targets, schedule, tone, filters, kept=None):
    store = new_store(x.shape[1])
    spurs, track, quiet = [], None, 0
    required = None
    for period in range(PERIODS):
        spurs.append(window_spur(x, (period + 1) * PERIOD, store, tone, filters))
        if period == REQUIRED_END // PERIOD:
            required = window_spur(x, REQUIRED_END, store, tone, filters)
            if kept is not None:
                kept["window"] = window_output(x, REQUIRED_END, store, filters)

        first = period * PERIOD + GUARD
        highpass, sums = statistics(x, first, store["gain"] / GAIN_ONE, store["offset"] / 2**OFFSET_FRAC)
        shifts = schedule[min(period, len(schedule) - 1)]
        largest = update(store, highpass, sums, targets[period], shifts)
        quiet = quiet + 1 if largest <= CONV else 0
        if track is None and quiet == 2:
            track = period + 1
    return spurs, required, track


def updates_needed(spurs):
    for count in range(len(spurs)):
        if all(spur < REQUIREMENT_DBC for spur in spurs[count:]):
            return count
    return None


# SKEW ESTIMATE ERROR

def estimate_error(errors):
    errors = np.asarray(errors)
    return float(np.sqrt((errors**2).mean())), float(np.sqrt((errors**2).mean(axis=0)).max())


def target_errors(targets, skew):
    truth = skew - skew.mean()
    return [target / 2**SKEW_FRAC - truth for target in targets if target is not None]


def jitter_sweep(rng, trials=24):
    skew = cascade.patterns(CHANNELS, SKEW_SPREAD, rng)["alternating"]
    print(f"skew estimate error (Ts rms) against accumulated jitter, capture jitter {CAPTURE_JITTER} LSB, "
          f"alternating +-{SKEW_SPREAD} Ts, {trials} batches")
    print(f"{'jitter LSB':>10s} {'no window':>10s} {'windowed':>10s} {'worst ch':>9s} {'slips':>7s}")
    for period_jitter in (0.5, 1.5, 3.0, 6.0, 12.0):
        free, windowed, slip_total = [], [], 0
        for _ in range(trials):
            words = phase_words(skew, 2 * PERIOD, rng, period_jitter, CAPTURE_JITTER)
            # The windowed estimate is formed from the accepted clocks even when some slipped,
            # which tic_skew_est would reject, to show the bias that their removal leaves.
            estimator = SkewEstimator(CHANNELS)
            estimator.batch(words, GUARD)
            sums, slip_count, _ = estimator.accumulate(words, PERIOD + GUARD)
            windowed.extend(target_errors([estimator.target(sums)], skew))
            free.extend(target_errors([SkewEstimator(CHANNELS).batch(words, PERIOD + GUARD)[0]], skew))
            slip_total += slip_count
        total, worst = estimate_error(windowed)
        print(f"{period_jitter:10.1f} {estimate_error(free)[0]:10.2e} {total:10.2e} {worst:9.2e} "
              f"{slip_total:7d}")


# SLIP WINDOW STUDY
# Compares the half window of R/4 with that of R/2 on the split corner, on the default sweep and
# against a jump of the oscillator phase. A jump moves every phase word from one channel of one
# clock on, so exactly one difference carries it.

WINDOW_SHIFTS = {"R/4": 2, "R/2": 1}
CORNER = {"pattern": "split", "skew": cascade.CORNER_SKEW, "tone": cascade.CORNER_TONE}
CORNER_DRAWS = 6
JUMPS = [0.1, 0.2, 0.3, 0.4, 0.5, 0.6, 0.7, 0.8, 1.0, 1.5, 3.0, 10.0]  # of the interval
JUMP_TRIALS = 60
JUMP_DEPTHS = [12, 14]


def corner_case(rng, filters, channels, shifts):
    active = active_channels(channels)
    clocks = PERIODS * PERIOD + MARGIN // channels
    tone = window_bin(CORNER["tone"], channels)
    freq = tone / (POINTS * (CHANNELS // channels))
    mismatch = draws(rng, channels)[CORNER["pattern"]]
    mismatch["skew"][active] = cascade.patterns(channels, CORNER["skew"], rng)[CORNER["pattern"]]
    x = converter(mismatch, freq, clocks, rng)[:, active]
    words = phase_words(mismatch["skew"], clocks, rng)[:, active]
    result = {}
    for name, shift in shifts.items():
        targets, slips = skew_targets(words, channels, shift)
        _, required, _ = run_loop(x, targets, SCHEDULES[CHECKED], tone, filters)
        result[name] = {"slipped": sum(count > 0 for count in slips), "required": required,
                        "errors": target_errors(targets, mismatch["skew"][active])}
    return result


def jump_case(rng, skew, fraction, depth, shift):
    # Returns whether the batch with the jump slipped, and its target error on the worst channel.
    batch = 1 << depth
    clocks = 2 * (GUARD + batch) + 1
    resolution = RESOLUTION * (1 + rng.uniform(-RESOLUTION_SPREAD, RESOLUTION_SPREAD))
    words = phase_words(skew, clocks, rng, resolution=resolution)
    clock = GUARD + batch + GUARD + int(rng.integers(1, batch))
    channel = int(rng.integers(0, CHANNELS))
    size = int(round(fraction * resolution)) * (1 if rng.integers(0, 2) else -1)
    words[clock, channel:] += size
    words[clock + 1:] += size
    words &= 2**PHASE_BITS - 1
    estimator = SkewEstimator(CHANNELS, shift, batch)
    estimator.batch(words, GUARD)
    sums, slips, _ = estimator.accumulate(words, 2 * GUARD + batch)
    error = target_errors([estimator.target(sums)], skew)[0]
    return slips > 0, float(np.abs(error).max())


def window_study(rng, filters):
    print("slip window: half width R/4 against R/2")

    print(f"\n{CORNER['pattern']} skews of +-{CORNER['skew']} Ts, tone at {CORNER['tone']} of "
          f"Nyquist, {CORNER_DRAWS} draws of {PERIODS} batches per mode")
    print(f"{'mode':7s} {'window':6s} {'slipped':>8s} {'worst 131072':>13s} {'skew error':>11s}")
    for mode, channels in MODES.items():
        cases = [corner_case(rng, filters, channels, WINDOW_SHIFTS) for _ in range(CORNER_DRAWS)]
        for name in WINDOW_SHIFTS:
            slipped = sum(case[name]["slipped"] for case in cases)
            worst = max(case[name]["required"] for case in cases)
            errors = [e for case in cases for e in case[name]["errors"]]
            error = estimate_error(errors)[1] if errors else float("nan")
            print(f"{mode:7s} {name:6s} {slipped:4d}/{PERIODS * CORNER_DRAWS:<3d} {worst:13.1f} "
                  f"{error:11.2e}")

    print("\ndefault sweep, reset values")
    print(f"{'mode':7s} {'window':6s} {'slipped clocks':>15s} {'worst 131072':>13s} {'skew error':>11s}")
    for mode, channels in MODES.items():
        for name, shift in WINDOW_SHIFTS.items():
            rows, errors, slip_total = sweep(np.random.default_rng(SEED), filters, mode, [CHECKED],
                                             shift)
            print(f"{mode:7s} {name:6s} {slip_total:15d} {max(row['required'] for row in rows):13.1f} "
                  f"{estimate_error(errors)[1]:11.2e}")

    print(f"\nphase jump of a fraction of the interval in the second batch, 16-way, {JUMP_TRIALS} "
          f"trials per size over the default skew draws: batches detected, and the worst target "
          f"error (Ts) of an undetected jump")
    skews = list(cascade.patterns(CHANNELS, SKEW_SPREAD, rng).values())[:len(DRAWS)]
    header = " ".join(f"{name + ' 2^' + str(depth):>22s}" for depth in JUMP_DEPTHS
                      for name in WINDOW_SHIFTS)
    print(f"{'jump':>6s} {header}")
    for fraction in JUMPS:
        cells = []
        for depth in JUMP_DEPTHS:
            for shift in WINDOW_SHIFTS.values():
                caught, missed = 0, [0.0]
                for trial in range(JUMP_TRIALS):
                    slipped, error = jump_case(rng, skews[trial % len(skews)], fraction, depth, shift)
                    caught += slipped
                    if not slipped:
                        missed.append(error)
                cells.append(f"{caught:3d}/{JUMP_TRIALS:<3d} {max(missed):9.1e}")
        print(f"{fraction:6.1f} " + " ".join(f"{cell:>22s}" for cell in cells))


# CONVERTER PARAMETER FILE
# One case from a file of "key values" lines that a top-level test writes with the converter
# model's own draw, so that the RTL output can be held to this model. The optional key
# "channels" gives the active channels of the mode (16, or 8 for 8-way mode).

def read_params(path):
    values = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            values[fields[0]] = np.array([float(v) for v in fields[1:]])
    for key in ("gain_error", "offset", "skew"):
        if values.get(key, np.zeros(0)).size != CHANNELS:
            raise ValueError(f"'{key}' needs {CHANNELS} values")
    values.setdefault("channels", np.array([float(CHANNELS)]))
    for key in ("noise_rms", "amplitude", "freq", "phase", "osc_resolution", "osc_walk_rms",
                "osc_capture_rms", "osc_rate_step_rms", "channels"):
        if values.get(key, np.zeros(0)).size != 1:
            raise ValueError(f"'{key}' needs one value")
    if values["channels"][0] not in MODES.values():
        raise ValueError(f"'channels' must be one of {sorted(MODES.values())}")
    return {key: value if value.size > 1 else float(value[0]) for key, value in values.items()}


def params_case(path, report):
    params = read_params(path)
    channels = int(params["channels"])
    active = active_channels(channels)
    tone = params["freq"] * POINTS * (CHANNELS // channels)
    if abs(tone - round(tone)) > 1e-6:
        raise ValueError(f"tone of {tone:.6f} bins is not coherent in {POINTS} points")
    tone = int(round(tone))
    rng = np.random.default_rng(SEED)
    filters = cascade.load_package()
    mismatch = {"gain": 1 + params["gain_error"], "offset": params["offset"], "skew": params["skew"]}
    clocks = PERIODS * PERIOD + MARGIN // channels
    x = converter(mismatch, params["freq"], clocks, rng, params["amplitude"], params["noise_rms"],
                  params["phase"])
    words = phase_words(mismatch["skew"], clocks, rng, params["osc_walk_rms"], params["osc_capture_rms"],
                        params["osc_resolution"], params["osc_rate_step_rms"] / params["osc_resolution"])
    targets, slips = skew_targets(words[:, active], channels)
    kept = {}
    _, required, _ = run_loop(x[:, active], targets, SCHEDULES[CHECKED], tone, filters, kept)
    figures = spur_fft.measure(kept["window"], channels, tone)
    accepted = target_errors(targets, mismatch["skew"][active])
    skew_error = estimate_error(accepted)[1] if accepted else float("nan")
    rejected = sum(target is None for target in targets)

    print(f"{path}: {channels} channels, tone bin {tone}, float loop at sample {REQUIRED_END} per "
          f"channel: worst spur {figures['worst_dbc']:.1f} dBc ({figures['worst_name']}), SNDR "
          f"{figures['sndr_db']:.2f} dB, {sum(count > 0 for count in slips)} of {PERIODS} batches with "
          f"slips, {rejected} skew parts rejected, skew estimate error {skew_error:.2e} Ts rms worst "
          f"channel")
    if report:
        with open(report, "w") as handle:
            handle.write(f"sndr_db {figures['sndr_db']}\n")
            handle.write(f"worst_dbc {figures['worst_dbc']}\n")
            handle.write(f"sweep_worst_dbc {required}\n")
            handle.write(f"slipped_batches {sum(count > 0 for count in slips)}\n")
            handle.write(f"rejected_skew {rejected}\n")
            handle.write(f"skew_error {skew_error}\n")
    return 0


# SWEEP

def sweep(rng, filters, mode, schedules, window_shift=WINDOW_SHIFT):
    channels = MODES[mode]
    active = active_channels(channels)
    clocks = PERIODS * PERIOD + MARGIN // channels
    rows, errors, slip_total = [], [], 0
    for draw, mismatch in draws(rng, channels).items():
        for fraction in TONES:
            tone = window_bin(fraction, channels)
            freq = tone / (POINTS * (CHANNELS // channels))
            x = converter(mismatch, freq, clocks, rng)[:, active]
            words = phase_words(mismatch["skew"], clocks, rng)[:, active]
            targets, slips = skew_targets(words, channels, window_shift)
            errors.extend(target_errors(targets, mismatch["skew"][active]))
            slip_total += sum(slips)
            for name in schedules:
                spurs, required, track = run_loop(x, targets, SCHEDULES[name], tone, filters)
                rows.append({"mode": mode, "schedule": name, "draw": draw, "tone": fraction,
                             "spurs": spurs, "required": required, "needed": updates_needed(spurs),
                             "track": track})
    return rows, errors, slip_total


# REPORT

def spur_text(value):
    return f"{value:6.1f}"


def count_text(value):
    return f"{value:d}" if value is not None else f">{PERIODS - 1}"


def print_cases(rows, mode):
    shown = min(8, PERIODS)
    print(f"\nworst interleaving spur (dBc) at the end of each batch period, {mode}, {CHECKED} mu, "
          f"after n updates")
    print(f"{'draw':12s} {'tone':>5s} " + " ".join(f"{n:>6d}" for n in range(shown))
          + f" {'131072':>7s} {'needed':>6s} {'track':>5s}")
    for row in rows:
        if row["mode"] == mode and row["schedule"] == CHECKED:
            print(f"{row['draw']:12s} {row['tone']:5.3f} " + " ".join(spur_text(s) for s in row["spurs"][:shown])
                  + f" {spur_text(row['required']):>7s} {count_text(row['needed']):>6s} "
                  f"{count_text(row['track']):>5s}")


def print_schedules(rows):
    print(f"\n{'mode':7s} {'schedule':24s} {'after 6':>8s} {'131072':>8s} {'needed':>7s} {'track':>6s}")
    for mode in MODES:
        for name in SCHEDULES:
            members = [row for row in rows if row["mode"] == mode and row["schedule"] == name]
            if not members:
                continue
            needed = [row["needed"] for row in members]
            tracks = [row["track"] for row in members]
            worst_needed = None if None in needed else max(needed)
            latest_track = None if None in tracks else max(tracks)
            print(f"{mode:7s} {name:24s} {max(row['spurs'][6] for row in members):8.1f} "
                  f"{max(row['required'] for row in members):8.1f} {count_text(worst_needed):>7s} "
                  f"{count_text(latest_track):>6s}")


def main():
    parser = argparse.ArgumentParser(description="Float model of the calibration loop from reset.")
    parser.add_argument("--jitter-sweep", action="store_true",
                        help="skew estimate error against oscillator jitter, then stop")
    parser.add_argument("--window-study", action="store_true",
                        help="slip window of R/4 against R/2, then stop")
    parser.add_argument("--params", type=Path,
                        help="run only the case of a converter parameter file, then stop")
    parser.add_argument("--report", type=Path, help="with --params, write the figures to this file")
    args = parser.parse_args()

    if args.params:
        try:
            return params_case(args.params, args.report)
        except (OSError, ValueError) as error:
            print(f"FAIL {args.params}: {error}")
            return 1
    rng = np.random.default_rng(SEED)
    if args.jitter_sweep:
        jitter_sweep(rng)
        return 0
    if args.window_study:
        window_study(rng, cascade.load_package())
        return 0

    # The required window must see only accumulated beats of one bank, in either mode.
    for channels in MODES.values():
        assert REQUIRED_END - POINTS // channels >= (REQUIRED_END // PERIOD) * PERIOD + GUARD

    started = time.time()
    filters = cascade.load_package()
    rows, failed = [], False
    print(f"oscillator {RESOLUTION:.0f} LSB/Ts, jitter {PERIOD_JITTER} LSB per Ts accumulated and "
          f"{CAPTURE_JITTER} LSB per capture")
    # 8-way mode runs the reset values only, after 16-way mode so that its draws stay the same
    for mode, schedules in (("16-way", list(SCHEDULES)), ("8-way", [CHECKED])):
        mode_rows, errors, slip_total = sweep(rng, filters, mode, schedules)
        rows.extend(mode_rows)
        total, worst = estimate_error(errors)
        print(f"{mode} skew estimate error, one batch of 2^{DEPTH}: {total:.2e} Ts rms, worst channel "
              f"{worst:.2e}, budget {SKEW_BUDGET:.0e}, slipped clocks {slip_total}")
        if worst > SKEW_BUDGET:
            print(f"FAIL: {mode} skew estimate error {worst:.2e} Ts rms exceeds {SKEW_BUDGET:.0e}")
            failed = True

    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["mode", "schedule", "draw", "tone", *(f"after {n}" for n in range(PERIODS)),
                         "at 131072", "needed", "track"])
        for row in rows:
            writer.writerow([row["mode"], row["schedule"], row["draw"], row["tone"],
                             *(f"{s:.3f}" for s in row["spurs"]), f"{row['required']:.3f}",
                             row["needed"], row["track"]])

    for mode in MODES:
        print_cases(rows, mode)
    print_schedules(rows)

    for row in rows:
        if row["schedule"] == CHECKED and row["required"] >= REQUIREMENT_DBC:
            print(f"FAIL: {row['mode']}, {row['draw']}, tone {row['tone']} of Nyquist: "
                  f"{row['required']:.1f} dBc in the window ending at sample {REQUIRED_END} per channel")
            failed = True
    print(f"run time {time.time() - started:.0f} s, results in {BUILD / 'results.csv'}")
    if failed:
        return 1
    print(f"PASS: every case below {REQUIREMENT_DBC:.0f} dBc by sample {REQUIRED_END} per channel "
          f"in both modes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
