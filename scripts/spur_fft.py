#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

POINTS = 16384
CHANNELS = 16
LIMIT_DBC = -60.0
HALF_BAND = 3  # bins either side of a tone, a coherent tone spreads over seven bins
FULL_SCALE = 32768.0


# WINDOW
# Four-term Blackman-Harris (92 dB sidelobes), periodic, as in the spur sweep of the cascade.

def blackman_harris(points):
    x = 2 * np.pi * np.arange(points) / points
    return 0.35875 - 0.48829 * np.cos(x) + 0.14128 * np.cos(2 * x) - 0.01168 * np.cos(3 * x)


# INPUT
# Lines "# key value" carry the header (points, channels and the tone bin are needed), and
# every other line holds one output sample.

def read_window(path):
    header, values = {}, []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        if line.startswith("#"):
            fields = line[1:].split()
            if len(fields) == 2:
                header[fields[0]] = fields[1]
            continue
        try:
            values.append(int(line))
        except ValueError:
            raise ValueError(f"line {number} is not an integer sample: {line[:40]!r}")
    for key in ("points", "channels", "bin"):
        if key not in header:
            raise ValueError(f"header has no '{key}'")
    points, channels, tone = int(header["points"]), int(header["channels"]), int(header["bin"])
    if len(values) != points:
        raise ValueError(f"{len(values)} samples, header gives {points}")
    if points % channels or not 0 < tone < points // 2:
        raise ValueError(f"inconsistent header: points {points}, channels {channels}, bin {tone}")
    return np.array(values, dtype=float), channels, tone, header


# MEASUREMENT

def spectrum(samples):
    window = blackman_harris(samples.size)
    return np.abs(np.fft.rfft((samples - samples.mean()) * window)) ** 2


def band(power, center):
    return power[max(center - HALF_BAND, 0):center + HALF_BAND + 1].sum()


def total_power(power, center):
    # A lobe at fs/2 folds onto itself in the one-sided spectrum, so its lower bins stand for
    # both of its sides. Elsewhere the negative-frequency lobe doubles the band.
    last = power.size - 1
    if center == last:
        return power[last] + 2 * power[last - HALF_BAND:last].sum()
    return 2 * band(power, center)


def fold(location, points):
    location %= points
    return min(location, points - location)


def interleaving_spurs(points, channels, tone):
    # offset spurs at k fs/C and images at k fs/C +- f_in, folded, none on the tone itself
    step = points // channels
    spurs = {}
    for k in range(1, channels):
        for location, name in ((k * step, f"offset {k}"), (k * step + tone, f"image {k}+"),
                               (k * step - tone, f"image {k}-")):
            folded = fold(location, points)
            if abs(folded - tone) > 2 * HALF_BAND:
                spurs.setdefault(folded, name)
    return sorted(spurs.items())


def measure(samples, channels, tone):
    return measure_power(spectrum(samples), samples.size, channels, tone)


def measure_power(power, points, channels, tone):
    carrier = total_power(power, tone)
    full_scale = FULL_SCALE * np.sin(2 * np.pi * tone * np.arange(points) / points)
    reference = total_power(spectrum(full_scale), tone)

    spurs = [(10 * np.log10(total_power(power, location) / carrier), location, name)
             for location, name in interleaving_spurs(points, channels, tone)]
    worst = max(spurs)

    # SNDR counts every bin outside DC and the carrier band, the bin at fs/2 once
    rest = power.copy()
    rest[:HALF_BAND + 1] = 0
    rest[max(tone - HALF_BAND, 0):tone + HALF_BAND + 1] = 0
    rest_total = 2 * rest[:-1].sum() + rest[-1]
    return {
        "carrier_dbfs": 10 * np.log10(carrier / reference),
        "worst_dbc": worst[0],
        "worst_bin": worst[1],
        "worst_name": worst[2],
        "spurs": len(spurs),
        "sndr_db": 10 * np.log10(carrier / rest_total),
    }


def write_report(path, figures):
    with open(path, "w") as handle:
        for key in ("carrier_dbfs", "worst_dbc", "worst_bin", "sndr_db", "spurs"):
            handle.write(f"{key} {figures[key]}\n")


def main():
    parser = argparse.ArgumentParser(
        description="Interleaving spurs of output sample windows, failing at or above a limit.")
    parser.add_argument("files", nargs="+", type=Path)
    parser.add_argument("--limit", type=float, default=LIMIT_DBC,
                        help=f"fail when a spur is at or above this many dBc (default {LIMIT_DBC})")
    parser.add_argument("--report", type=Path,
                        help="write the figures of the single input file, or of the average, "
                        "to this file")
    parser.add_argument("--average", action="store_true",
                        help="measure the mean power spectrum of all input files, which must "
                        "share points, channels and tone bin")
    args = parser.parse_args()
    if args.average:
        return main_average(args)
    if args.report and len(args.files) != 1:
        parser.error("--report takes exactly one input file")

    failed = 0
    for path in args.files:
        try:
            samples, channels, tone, _ = read_window(path)
        except (OSError, ValueError) as error:
            print(f"FAIL {path}: unreadable, {error}")
            failed += 1
            continue
        figures = measure(samples, channels, tone)
        verdict = "PASS" if figures["worst_dbc"] < args.limit else "FAIL"
        failed += verdict == "FAIL"
        print(f"{verdict} {path}: tone bin {tone} at {figures['carrier_dbfs']:.2f} dBFS, worst of "
              f"{figures['spurs']} spurs {figures['worst_dbc']:.1f} dBc ({figures['worst_name']}, "
              f"bin {figures['worst_bin']}), SNDR {figures['sndr_db']:.2f} dB, limit {args.limit:.1f} dBc")
        if args.report:
            write_report(args.report, figures)
    return 1 if failed else 0


# AVERAGE
# The spur level of a state that changes its coefficients from batch to batch is taken from
# the mean power spectrum of one window per bank.

def main_average(args):
    powers, shape = [], None
    for path in args.files:
        try:
            samples, channels, tone, _ = read_window(path)
        except (OSError, ValueError) as error:
            print(f"FAIL {path}: unreadable, {error}")
            return 1
        if shape is None:
            shape = (samples.size, channels, tone)
        elif shape != (samples.size, channels, tone):
            print(f"FAIL {path}: header differs from the first file")
            return 1
        powers.append(spectrum(samples))
    points, channels, tone = shape
    figures = measure_power(np.mean(powers, axis=0), points, channels, tone)
    verdict = "PASS" if figures["worst_dbc"] < args.limit else "FAIL"
    print(f"{verdict} mean of {len(powers)} windows: tone bin {tone} at "
          f"{figures['carrier_dbfs']:.2f} dBFS, worst of {figures['spurs']} spurs "
          f"{figures['worst_dbc']:.1f} dBc ({figures['worst_name']}, bin {figures['worst_bin']}), "
          f"SNDR {figures['sndr_db']:.2f} dB, limit {args.limit:.1f} dBc")
    if args.report:
        write_report(args.report, figures)
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
