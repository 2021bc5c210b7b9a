#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np
from scipy.signal import windows

import design_filters

PACKAGE = Path(__file__).resolve().parent.parent / "rtl" / "tic_filter_pkg.sv"

POINTS = 16384
AMPLITUDE = 0.89  # of full scale, about -1 dBFS
NOISE_LSB = 0.5  # thermal noise, rms in 12-bit LSB
REQUIREMENT_DBC = -60.0
SEED = 2022

SKEW = 0.10
CORNER_SKEW = 0.15
TONES = [0.05, 0.15, 0.30, 0.45, 0.60, 0.65, 0.70, 0.75, 0.775, 0.80, 0.825, 0.85]  # of Nyquist
CORNER_TONE = 0.90
RANDOM_DRAWS = 8


# COEFFICIENTS

def load_package(path=PACKAGE):
    scalars, arrays = design_filters.package_constants(path)
    e2 = np.concatenate([[scalars["E2_CENTER"]], arrays["E2_COEF"]])
    filters = {name: arrays[f"{name.upper()}_COEF"] for name in ("d1", "d2", "d3", "d", "e3")}
    return {**filters, "e2": e2, "frac": scalars["COEF_FRAC"]}


# FILTERS
# The record holds a whole number of tone periods and skew patterns, so the
# filters run circularly and the record behaves as one period of a steady state.

def circular(u, kernel):
    half = len(kernel) // 2
    padded = np.concatenate([u[-half:], u, u[:half]])
    return np.convolve(padded, kernel, mode="valid")


def odd_filter(u, h):
    kernel = np.concatenate([h[::-1], [0], -h])
    return circular(u, kernel)


def even_filter(u, h):
    kernel = np.concatenate([h[:0:-1], h])
    return circular(u, kernel)


# CASCADE

def cascade_lines(x, r, filters):
    # the output, the pre-stage output s1, its product line r D1(x) and the last step's D(s3)
    scale = 2.0 ** -filters["frac"]
    d1, d2, d3, d, e2, e3 = (filters[name] * scale for name in ("d1", "d2", "d3", "d", "e2", "e3"))
    q = 2 * r**2
    c = 16 * r**3 / 3
    product = r * odd_filter(x, d1)
    s1 = x - product
    s2 = x - r * odd_filter(s1, d2) - q * even_filter(s1, e2)
    s3 = x - r * odd_filter(s2, d3) - q * even_filter(s2, e2)
    derivative = odd_filter(s3, d)
    y = x - r * derivative - q * even_filter(s3, e2) - c * odd_filter(s3, e3)
    return y, s1, product, derivative


def cascade_float(x, r, filters):
    return cascade_lines(x, r, filters)[0]


def saturate(value, width):
    limit = 1 << (width - 1)
    return np.clip(value, -limit, limit - 1)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def bank(skew, eight_way):
    rs = np.round(skew * 2**17).astype(np.int64)
    r = (rs + 1) >> 1 if eight_way else rs
    q = saturate(round_shift(r * r, 16), 18)
    c = saturate(round_shift(r * q * 87381, 32), 18)
    return r, q, c


def cascade_fixed(x, r, q, c, filters):
    def filt(u, h, odd, shift):
        total = odd_filter(u, h) if odd else even_filter(u, h)
        return saturate(round_shift(total, shift), 20)

    d1, d2, d3, d, e2, e3 = (filters[name] for name in ("d1", "d2", "d3", "d", "e2", "e3"))
    base = x << 19
    a1 = base - r * filt(x, d1, True, 14)
    s1 = saturate(round_shift(a1, 17), 19)
    a2 = base - r * filt(s1, d2, True, 16) - q * filt(s1, e2, False, 16)
    s2 = saturate(round_shift(a2, 17), 19)
    a3 = base - r * filt(s2, d3, True, 16) - q * filt(s2, e2, False, 16)
    s3 = saturate(round_shift(a3, 17), 19)
    a4 = base - r * filt(s3, d, True, 16) - q * filt(s3, e2, False, 16) - c * filt(s3, e3, True, 16)
    return saturate(round_shift(a4, 19), 16)


# CONVERTER

def tone_bin(fraction):
    target = int(round(fraction * POINTS / 2))
    candidates = [b for b in range(target - 40, target + 41) if b % 2 == 1]
    # Keep images of the tone at least 16 bins away from the tone itself.
    clear = [b for b in candidates if min(b % 512, 512 - b % 512) > 16]
    return min(clear, key=lambda b: abs(b - target))


def convert(fraction, skew, rng):
    channels = len(skew)
    b = tone_bin(fraction)
    n = np.arange(POINTS)
    phase = rng.uniform(0, 2 * np.pi)
    t = n + skew[n % channels]
    analog = AMPLITUDE * 2048 * np.sin(2 * np.pi * b * t / POINTS + phase)
    analog += rng.normal(0, NOISE_LSB, POINTS)
    code = np.clip(np.round(analog) + 2048, 0, 4095).astype(np.int64)
    return (code - 2048) * 16, b


# SPUR MEASUREMENT
# The four-term Blackman-Harris window puts a coherent tone into exactly seven
# bins, so each tone and spur is measured as the sum over seven bins.

WINDOW = windows.blackmanharris(POINTS, sym=False)


def worst_spur(y, b, channels):
    power = np.abs(np.fft.rfft((y - np.mean(y)) * WINDOW)) ** 2

    def band(center):
        return power[max(center - 3, 0):center + 4].sum()

    spurs = set()
    step = POINTS // channels
    for k in range(1, channels):
        for location in (k * step, k * step + b, k * step - b):
            folded = location % POINTS
            folded = min(folded, POINTS - folded)
            if abs(folded - b) > 6:
                spurs.add(folded)
    return 10 * np.log10(max(band(s) for s in spurs) / band(b))


# SWEEP

def patterns(channels, amplitude, rng):
    lane = np.arange(channels)
    result = {
        "alternating": np.where(lane % 2 == 0, 1.0, -1.0),
        "split": np.where(lane < channels // 2, 1.0, -1.0),
        "period 4": np.where(lane % 4 < 2, 1.0, -1.0),
    }
    # In 8-way mode the period-8 pattern is the split pattern.
    if channels > 8:
        result["period 8"] = np.where(lane % 8 < 4, 1.0, -1.0)
    for draw in range(RANDOM_DRAWS):
        values = rng.uniform(-1, 1, channels)
        result[f"random {draw + 1}"] = values / np.abs(values).max()
    return {name: amplitude * values for name, values in result.items()}


def measure(filters, fraction, store_skew, eight_way, rng, fixed=True):
    # The store holds skew in 16-way periods. In 8-way mode lane l uses
    # channel 2l, and one 8-way period is two 16-way periods.
    skew = store_skew / 2 if eight_way else store_skew
    channels = len(store_skew)
    x, b = convert(fraction, skew, rng)
    r, q, c = bank(store_skew, eight_way)
    lane = np.arange(POINTS) % channels
    figures = {
        "none": worst_spur(x, b, channels),
        "float": worst_spur(cascade_float(x.astype(float), skew[lane], filters), b, channels),
    }
    if fixed:
        figures["fixed"] = worst_spur(cascade_fixed(x, r[lane], q[lane], c[lane], filters), b, channels)
    return figures


def sweep(filters, tones=TONES, amplitude=SKEW, modes=(False, True), seed=SEED, fixed=True):
    rng = np.random.default_rng(seed)
    rows = []
    for eight_way in modes:
        channels = 8 if eight_way else 16
        for name, store_skew in patterns(channels, amplitude, rng).items():
            for fraction in tones:
                figures = measure(filters, fraction, store_skew, eight_way, rng, fixed)
                rows.append({"mode": "8-way" if eight_way else "16-way",
                             "pattern": "random" if name.startswith("random") else name,
                             "draw": name,
                             "tone": fraction, **figures})
    return rows


def worst(rows, kind):
    return max(row[kind] for row in rows)


def table(rows, skew, band_of):
    groups = {}
    for row in rows:
        groups.setdefault((row["mode"], row["pattern"], band_of(row["tone"])), []).append(row)
    return [(mode, pattern, skew, band, members) for (mode, pattern, band), members in groups.items()]


def main():
    parser = argparse.ArgumentParser(description="Spur sweep of the skew-correction cascade.")
    parser.add_argument("--package", type=Path, default=PACKAGE)
    parser.add_argument("--detail", action="store_true", help="print every tone and draw")
    args = parser.parse_args()

    filters = load_package(args.package)
    main_rows = sweep(filters)
    corner_rows = sweep(filters, tones=[CORNER_TONE], amplitude=CORNER_SKEW)

    print(f"worst interleaving spur (dBc), {POINTS}-point FFT, 12-bit codes, "
          f"{NOISE_LSB} LSB rms noise, skew in 16-way Ts")
    print(f"{'mode':7s} {'pattern':12s} {'skew':>5s} {'Nyquist':>9s} "
          f"{'none':>7s} {'float':>7s} {'fixed':>7s}")
    groups = table(main_rows, SKEW, lambda tone: "0-0.5" if tone <= 0.5 else "0.5-0.85")
    groups += table(corner_rows, CORNER_SKEW, lambda tone: f"{tone:.2f}")
    for mode, pattern, skew, band, rows in groups:
        print(f"{mode:7s} {pattern:12s} {skew:5.2f} {band:>9s} "
              f"{worst(rows, 'none'):7.1f} {worst(rows, 'float'):7.1f} {worst(rows, 'fixed'):7.1f}")
        if args.detail:
            for row in rows:
                print(f"{'':7s} {row['draw']:12s} {'':5s} {row['tone']:9.2f} "
                      f"{row['none']:7.1f} {row['float']:7.1f} {row['fixed']:7.1f}")

    figure = max(worst(main_rows, "float"), worst(main_rows, "fixed"))
    corner = max(worst(corner_rows, "float"), worst(corner_rows, "fixed"))
    print(f"worst at +-{SKEW} Ts up to 0.85 Nyquist: {figure:.1f} dBc, "
          f"at +-{CORNER_SKEW} Ts and {CORNER_TONE} Nyquist: {corner:.1f} dBc")
    if figure >= REQUIREMENT_DBC:
        print(f"FAIL: spur at +-{SKEW} Ts up to 0.85 Nyquist is {figure:.1f} dBc, "
              f"not below {REQUIREMENT_DBC:.0f} dBc")
        return 1
    print(f"PASS: below {REQUIREMENT_DBC:.0f} dBc at +-{SKEW} Ts up to 0.85 Nyquist")
    return 0


if __name__ == "__main__":
    sys.exit(main())
