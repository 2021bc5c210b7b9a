#!/usr/bin/env python3
import argparse
import csv
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cascade_model as cascade  # noqa: E402

BUILD = Path(__file__).resolve().parent.parent / "build" / "calmodel"

# BATCH FRAMING (register defaults, 16-way)
CHANNELS = 16
DEPTH = 14
BATCH = 1 << DEPTH
GUARD = 256
PERIOD = GUARD + BATCH  # clocks, equal to samples per channel in 16-way mode
PERIODS = 12
POINTS = cascade.POINTS  # interleaved samples in one FFT window
WINDOW_CLOCKS = POINTS // CHANNELS
REQUIRED_END = 131072  # samples per channel from reset
REQUIREMENT_DBC = cascade.REQUIREMENT_DBC
MARGIN = 128  # samples either side of a window, covers the 66-sample cascade reach

# STORE FORMATS AND LIMITS
GAIN_ONE = 1 << 16
OFFSET_FRAC = 4
SKEW_FRAC = 17
QUOTIENT_FRAC = 17
GAIN_BOUNDS = (57344, 73728)
OFFSET_BOUNDS = (-16384, 16384)
SKEW_BOUNDS = (-32768, 32768)
SLEW = {"gain": 4096, "offset": 16384, "skew": 32768}
CONV = 64

# CONVERTER
GAIN_SPREAD = 0.03
OFFSET_SPREAD = 0.01  # of the full-scale amplitude
SKEW_SPREAD = cascade.SKEW
TONES = [0.05, 0.15, 0.30, 0.45, 0.60, 0.75, 0.85]  # of Nyquist
DRAWS = ["alternating", "split", "period 4", "random 1", "random 2"]
SEED = 7680

# OSCILLATOR
RESOLUTION = 300.0  # phase LSB per 16-way sample period
RESOLUTION_SPREAD = 0.02  # part-to-part frequency error, uniform
PERIOD_JITTER = 1.5  # accumulated jitter per sample period, LSB rms
CAPTURE_JITTER = 1.0  # white jitter of each captured phase, LSB rms
DRIFT = 1e-4  # relative frequency random walk per batch period, rms
PHASE_BITS = 16
SKEW_BUDGET = 5e-4  # Ts rms per channel from one default batch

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


def divide(numerator, denominator):
    quotient = np.abs(numerator) * 2.0**QUOTIENT_FRAC / denominator
    return (np.sign(numerator) * np.floor(quotient + 0.5)).astype(np.int64)


# MISMATCH DRAWS

def draws(rng):
    skews = cascade.patterns(CHANNELS, SKEW_SPREAD, rng)
    result = {}
    for name in DRAWS:
        gain = rng.uniform(-1, 1, CHANNELS)
        offset = rng.uniform(-1, 1, CHANNELS)
        result[name] = {
            "skew": skews[name],
            "gain": 1 + GAIN_SPREAD * gain / np.abs(gain).max(),
            "offset": OFFSET_SPREAD * offset / np.abs(offset).max(),
        }
    return result


# CONVERTER

def converter(mismatch, tone, clocks, rng):
    lane = np.tile(np.arange(CHANNELS), clocks)
    n = np.arange(clocks * CHANNELS)
    phase = rng.uniform(0, 2 * np.pi)
    t = n + mismatch["skew"][lane]
    analog = 2048 * (mismatch["gain"][lane] * cascade.AMPLITUDE * np.sin(2 * np.pi * tone * t / POINTS + phase)
                     + mismatch["offset"][lane])
    analog += rng.normal(0, cascade.NOISE_LSB, n.size)
    code = np.clip(np.round(analog) + 2048, 0, 4095)
    return ((code - 2048) * 16).reshape(clocks, CHANNELS)


def phase_words(skew, clocks, rng, period_jitter=PERIOD_JITTER, capture_jitter=CAPTURE_JITTER):
    samples = clocks * CHANNELS
    lane = np.tile(np.arange(CHANNELS), clocks)
    resolution = RESOLUTION * (1 + rng.uniform(-RESOLUTION_SPREAD, RESOLUTION_SPREAD))
    drift = np.cumsum(rng.normal(0, DRIFT / np.sqrt(PERIOD), clocks))
    step = resolution * (1 + np.repeat(drift, CHANNELS))
    nominal = np.cumsum(step + rng.normal(0, period_jitter, samples)) + rng.uniform(0, 2**PHASE_BITS)
    phase = nominal + step * skew[lane] + rng.normal(0, capture_jitter, samples)
    words = np.floor(phase).astype(np.int64) & (2**PHASE_BITS - 1)
    return words.reshape(clocks, CHANNELS)


# SKEW ESTIMATOR
# Integer sums as in tic_skew_est. Each channel's difference is taken from its
# predecessor, channel 0 from channel 15 of the previous clock.

def skew_estimate(words, first, reference):
    block = words[first - 1:first + BATCH]
    predecessor = np.concatenate([block[:-1, -1:], block[1:, :-1]], axis=1)
    difference = (block[1:] - predecessor) & (2**PHASE_BITS - 1)

    slips = np.zeros(BATCH, dtype=bool)
    if reference:
        low, high = reference - (reference >> 2), reference + (reference >> 2)
        slips = ((difference < low) | (difference > high)).any(axis=1)
    sums = difference[~slips].sum(axis=0)

    positions = np.cumsum(sums)
    total = int(positions[-1])
    index = np.arange(CHANNELS)
    numerator = 2 * (CHANNELS * positions - positions.sum()) - (2 * index - CHANNELS + 1) * total
    target = divide(numerator, 2 * total)

    count = int((~slips).sum()) * CHANNELS
    if count & (count - 1) == 0:
        reference = total >> (count.bit_length() - 1)
    return target, int(slips.sum()), reference


def skew_targets(words):
    reference = 0
    targets, slips = [], []
    for period in range(PERIODS):
        target, slip_count, reference = skew_estimate(words, period * PERIOD + GUARD, reference)
        targets.append(target)
        slips.append(slip_count)
    return targets, slips


# LOOP
# Gain and offset statistics come from the gain and offset corrected samples.
# The skew target comes from the phases alone, so it does not depend on the
# correction and is computed once per case.

def statistics(x, first, gain, offset):
    corrected = x[first - 1:first + BATCH] * gain + offset
    highpass = np.floor((np.diff(corrected, axis=0) ** 2).sum(axis=0) / 4).astype(np.int64)
    sums = np.floor(corrected[1:].sum(axis=0)).astype(np.int64)
    return highpass, sums


def apply(store, name, candidate, bounds):
    present = store[name]
    limited = np.clip(candidate, present - SLEW[name], present + SLEW[name])
    store[name] = np.clip(limited, *bounds)


def update(store, highpass, sums, target, shifts, skew_ok):
    gain_shift, offset_shift, skew_shift = shifts

    power_ref = int(highpass.mean())
    gain_step = -rnd(divide(highpass - power_ref, power_ref), 2 + gain_shift)
    sum_ref = sums.sum() // CHANNELS
    offset_step = -rnd(sums - sum_ref, DEPTH + offset_shift - OFFSET_FRAC)
    skew_step = rnd(target - store["skew"], skew_shift) if skew_ok else np.zeros(CHANNELS, dtype=np.int64)

    apply(store, "gain", store["gain"] + gain_step, GAIN_BOUNDS)
    apply(store, "offset", store["offset"] + offset_step, OFFSET_BOUNDS)
    apply(store, "skew", store["skew"] + skew_step, SKEW_BOUNDS)
    steps = np.concatenate([gain_step, offset_step, skew_step])
    return int(np.abs(steps).max())


def window_spur(x, end_clock, store, tone, filters):
    first = end_clock - WINDOW_CLOCKS - MARGIN // CHANNELS
    last = end_clock + MARGIN // CHANNELS
    gain = store["gain"] / GAIN_ONE
    offset = store["offset"] / 2**OFFSET_FRAC
    skew = store["skew"] / 2**SKEW_FRAC
    corrected = (x[first:last] * gain + offset).ravel()
    lane = np.arange(corrected.size) % CHANNELS
    output = cascade.cascade_float(corrected, skew[lane], filters)
    return cascade.worst_spur(output[MARGIN:MARGIN + POINTS], tone, CHANNELS)


def run_loop(x, targets, slips, schedule, tone, filters):
    store = {"gain": np.full(CHANNELS, GAIN_ONE, dtype=np.int64),
             "offset": np.zeros(CHANNELS, dtype=np.int64),
             "skew": np.zeros(CHANNELS, dtype=np.int64)}
    spurs, track, quiet = [], None, 0
    required = None
    for period in range(PERIODS):
        spurs.append(window_spur(x, (period + 1) * PERIOD, store, tone, filters))
        if period == REQUIRED_END // PERIOD:
            required = window_spur(x, REQUIRED_END, store, tone, filters)

        first = period * PERIOD + GUARD
        highpass, sums = statistics(x, first, store["gain"] / GAIN_ONE, store["offset"] / 2**OFFSET_FRAC)
        shifts = schedule[min(period, len(schedule) - 1)]
        largest = update(store, highpass, sums, targets[period], shifts, slips[period] == 0)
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


def jitter_sweep(rng, trials=24):
    skew = cascade.patterns(CHANNELS, SKEW_SPREAD, rng)["alternating"]
    truth = skew - skew.mean()
    print(f"skew estimate error (Ts rms) against accumulated jitter, capture jitter {CAPTURE_JITTER} LSB, "
          f"alternating +-{SKEW_SPREAD} Ts, {trials} batches")
    print(f"{'jitter LSB':>10s} {'no window':>10s} {'windowed':>10s} {'worst ch':>9s} {'slips':>7s}")
    for period_jitter in (0.5, 1.5, 3.0, 6.0, 12.0):
        free, windowed, slip_total = [], [], 0
        for _ in range(trials):
            words = phase_words(skew, 2 * PERIOD, rng, period_jitter, CAPTURE_JITTER)
            _, _, reference = skew_estimate(words, GUARD, 0)
            target, slip_count, _ = skew_estimate(words, PERIOD + GUARD, reference)
            windowed.append(target / 2**SKEW_FRAC - truth)
            free.append(skew_estimate(words, PERIOD + GUARD, 0)[0] / 2**SKEW_FRAC - truth)
            slip_total += slip_count
        total, worst = estimate_error(windowed)
        print(f"{period_jitter:10.1f} {estimate_error(free)[0]:10.2e} {total:10.2e} {worst:9.2e} "
              f"{slip_total:7d}")


# REPORT

def spur_text(value):
    return f"{value:6.1f}"


def count_text(value):
    return f"{value:d}" if value is not None else f">{PERIODS - 1}"


def main():
    parser = argparse.ArgumentParser(description="Float model of the calibration loop from reset.")
    parser.add_argument("--jitter-sweep", action="store_true",
                        help="skew estimate error against oscillator jitter, then stop")
    args = parser.parse_args()

    rng = np.random.default_rng(SEED)
    if args.jitter_sweep:
        jitter_sweep(rng)
        return 0

    # The required window must see only accumulated beats of one bank.
    assert REQUIRED_END - WINDOW_CLOCKS >= (REQUIRED_END // PERIOD) * PERIOD + GUARD

    started = time.time()
    filters = cascade.load_package()
    clocks = PERIODS * PERIOD + MARGIN // CHANNELS
    rows, errors, slip_total = [], [], 0
    for draw, mismatch in draws(rng).items():
        truth = mismatch["skew"] - mismatch["skew"].mean()
        for fraction in TONES:
            tone = cascade.tone_bin(fraction)
            x = converter(mismatch, tone, clocks, rng)
            targets, slips = skew_targets(phase_words(mismatch["skew"], clocks, rng))
            errors.extend(target / 2**SKEW_FRAC - truth for target in targets)
            slip_total += sum(slips)
            for name, schedule in SCHEDULES.items():
                spurs, required, track = run_loop(x, targets, slips, schedule, tone, filters)
                rows.append({"schedule": name, "draw": draw, "tone": fraction, "spurs": spurs,
                             "required": required, "needed": updates_needed(spurs), "track": track})

    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["schedule", "draw", "tone", *(f"after {n}" for n in range(PERIODS)),
                         "at 131072", "needed", "track"])
        for row in rows:
            writer.writerow([row["schedule"], row["draw"], row["tone"], *(f"{s:.3f}" for s in row["spurs"]),
                             f"{row['required']:.3f}", row["needed"], row["track"]])

    total, worst = estimate_error(errors)
    print(f"oscillator {RESOLUTION:.0f} LSB/Ts, jitter {PERIOD_JITTER} LSB per Ts accumulated and "
          f"{CAPTURE_JITTER} LSB per capture")
    print(f"skew estimate error, one batch of 2^{DEPTH}: {total:.2e} Ts rms, worst channel {worst:.2e}, "
          f"budget {SKEW_BUDGET:.0e}, slipped clocks {slip_total}")

    shown = min(8, PERIODS)
    print(f"\nworst interleaving spur (dBc) at the end of each batch period, {CHECKED} mu, "
          f"after n updates")
    print(f"{'draw':12s} {'tone':>5s} " + " ".join(f"{n:>6d}" for n in range(shown))
          + f" {'131072':>7s} {'needed':>6s} {'track':>5s}")
    for row in rows:
        if row["schedule"] == CHECKED:
            print(f"{row['draw']:12s} {row['tone']:5.3f} " + " ".join(spur_text(s) for s in row["spurs"][:shown])
                  + f" {spur_text(row['required']):>7s} {count_text(row['needed']):>6s} "
                  f"{count_text(row['track']):>5s}")

    print(f"\n{'schedule':24s} {'after 6':>8s} {'131072':>8s} {'needed':>7s} {'track':>6s}")
    for name in SCHEDULES:
        members = [row for row in rows if row["schedule"] == name]
        needed = [row["needed"] for row in members]
        tracks = [row["track"] for row in members]
        worst_needed = None if None in needed else max(needed)
        latest_track = None if None in tracks else max(tracks)
        print(f"{name:24s} {max(row['spurs'][6] for row in members):8.1f} "
              f"{max(row['required'] for row in members):8.1f} {count_text(worst_needed):>7s} "
              f"{count_text(latest_track):>6s}")

    failed = False
    if worst > SKEW_BUDGET:
        print(f"FAIL: skew estimate error {worst:.2e} Ts rms exceeds {SKEW_BUDGET:.0e}")
        failed = True
    for row in rows:
        if row["schedule"] == CHECKED and row["required"] >= REQUIREMENT_DBC:
            print(f"FAIL: {row['draw']}, tone {row['tone']} of Nyquist: {row['required']:.1f} dBc "
                  f"in the window ending at sample {REQUIRED_END} per channel")
            failed = True
    print(f"run time {time.time() - started:.0f} s, results in {BUILD / 'results.csv'}")
    if failed:
        return 1
    print(f"PASS: every case below {REQUIREMENT_DBC:.0f} dBc by sample {REQUIRED_END} per channel")
    return 0


if __name__ == "__main__":
    sys.exit(main())
