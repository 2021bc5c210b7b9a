#!/usr/bin/env python3
import argparse
import csv
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import calibration_model as cal  # noqa: E402
import cascade_model as cascade  # noqa: E402
import design_bweq as design  # noqa: E402

BUILD = Path(__file__).resolve().parent.parent / "build" / "bwmodel"

CHANNELS = cal.CHANNELS
POINTS = cal.POINTS
BATCH = cal.BATCH
PERIOD = cal.PERIOD
GUARD = cal.GUARD
MODES = cal.MODES
REQUIREMENT_DBC = cal.REQUIREMENT_DBC
REQUIRED_UPDATES = cal.REQUIRED_END // PERIOD  # the window ending at 131,072 follows 7 updates
PERIODS = 10

# CONVERTER
BW_SPREAD = 0.01  # relative bandwidth mismatch, positive is slower
CORNER_SPREAD = 0.20  # common corner deviation from nominal
CORNERS = [-CORNER_SPREAD, 0.0, CORNER_SPREAD]
TONES = [0.05, 0.15, 0.30, 0.45, 0.50, 0.60, 0.75, 0.85]  # of Nyquist
DRAWS = [  # bandwidth pattern, skew pattern of calibration_model
    ("single", "alternating"),
    ("gradient", "split"),
    ("alternating", "alternating"),
    ("alternating", "period 4"),
    ("split", "split"),
    ("random", "random 1"),
]
NOISE_RMS = 0.2  # of full scale
NOISE_BAND = (0.02, 0.85)  # of the mode's Nyquist
NOISE_SAMPLES = 1 << 23  # per channel
CHECK_TONES = [0.15, 0.30, 0.45, 0.60, 0.75, 0.85]
CHECK_EVERY = 32  # batches between frozen-loop checks of a noise run
SEED = 4990

# BANDWIDTH STAGE
# The store holds beta in 17 fraction bits, and the target from the divider has the same LSB.
BETA_FRAC = 17
BETA_BOUND = 2621  # +-2 %
QUOTIENT_LIMIT = 1 << BETA_FRAC
LEAK = 12  # leakage shift, 0 for none
# Step shift by update index, the last entry repeating. Each shift is held about as many
# updates as its step divides, which averages the estimate noise like a running mean.
MU_SCHEDULE = [0, 0, 1, 1, 1, 1, 2, 2] + [3] * 4 + [4] * 8 + [5] * 16 + [6] * 32 + [7]
# Gain and offset statistics at the skewcorr output. At the gocorr output they include the skew
# images that F makes of the skewed stream, which only the cross terms in skewcorr remove, and
# the gain loop then settles on a gain error against them.
GAIN_TAPS = ("output", "gocorr")


def schedule(final_shift):
    # A final shift past the schedule's own is reached after as many updates at each shift on
    # the way as that shift's step divides.
    steps = MU_SCHEDULE[:-1]
    for shift in range(MU_SCHEDULE[-1], final_shift):
        steps = steps + [shift] * (1 << (shift - 1))
    return steps + [final_shift]


def rnd(value, shift):
    return cal.rnd(value, shift)


# MISMATCH DRAWS
# Gains, offsets and skews come from calibration_model at their limits. The bandwidth
# patterns run over the active channels and the odd channels stay nominal in 8-way mode.

def bw_pattern(name, channels, rng):
    lane = np.arange(channels)
    if name == "single":
        values = (lane == channels // 2 - 1).astype(float)
    elif name == "gradient":
        values = np.linspace(-1.0, 1.0, channels)
    elif name == "alternating":
        values = np.where(lane % 2 == 0, 1.0, -1.0)
    elif name == "split":
        values = np.where(lane < channels // 2, 1.0, -1.0)
    else:
        values = rng.uniform(-1, 1, channels)
        values /= np.abs(values).max()
    return BW_SPREAD * values


def make_case(rng, channels, draw, corner):
    bw_name, skew_name = draw
    mismatch = cal.draws(rng, channels)[skew_name]
    mismatch["bw"] = np.zeros(CHANNELS)
    mismatch["bw"][cal.active_channels(channels)] = bw_pattern(bw_name, channels, rng)
    mismatch["corner"] = corner
    mismatch["draw"] = "/".join(draw)
    return mismatch


# CONVERTER
# Each channel has its own first-order front end. A batch is one circular record of N clocks.
# A tone on an odd window bin has a whole number of periods in it, and the noise is built
# periodic, so every filter runs circularly and the record stands for a steady state.

def front_end(mismatch, freq):
    time_constant = design.tau("16-way") * (1 + mismatch["corner"]) * (1 + mismatch["bw"])
    return 1.0 / (1.0 + 2j * np.pi * np.multiply.outer(freq, time_constant))


def sample_times(mismatch, clocks, channels):
    active = cal.active_channels(channels)
    return CHANNELS * np.arange(clocks)[:, None] + active + mismatch["skew"][active]


def tone_analog(mismatch, freq, clocks, channels, phase, amplitude=cascade.AMPLITUDE):
    # in 12-bit LSB, the tone held at its amplitude after the common front end
    active = cal.active_channels(channels)
    response = front_end(mismatch, freq)[active]
    common = abs(1.0 / (1.0 + 2j * np.pi * freq * design.tau("16-way") * (1 + mismatch["corner"])))
    t = sample_times(mismatch, clocks, channels)
    tone = np.abs(response) / common * np.sin(2 * np.pi * freq * t + phase + np.angle(response))
    return 2048 * (mismatch["gain"][active] * amplitude * tone + mismatch["offset"][active])


def noise_shaping(mismatch, clocks, channels):
    # Each channel's front end and sampling instant as a factor on every bin of the 16-way grid
    # of the record up to the band edge. The bins are laid out in rows of one clock period, so
    # a sum over rows folds the spectrum onto the channel's own rate.
    active = cal.active_channels(channels)
    nyquist = 0.5 * channels / CHANNELS
    rows = int(np.ceil(NOISE_BAND[1] * nyquist * CHANNELS)) + 1
    freq = np.arange(rows * clocks) / (clocks * CHANNELS)
    band = (freq >= NOISE_BAND[0] * nyquist) & (freq <= NOISE_BAND[1] * nyquist)
    delay = active + mismatch["skew"][active]
    factors = front_end(mismatch, freq)[:, active] * np.exp(2j * np.pi * np.outer(freq, delay))
    return {"factors": factors * band[:, None], "bins": int(band.sum()), "clocks": clocks,
            "active": active}


def noise_analog(mismatch, shaping, rng, rms=NOISE_RMS):
    # flat in the band, rms before the front end
    factors, clocks, active = shaping["factors"], shaping["clocks"], shaping["active"]
    spectrum = rng.normal(size=factors.shape[0]) + 1j * rng.normal(size=factors.shape[0])
    spectrum *= rms / (2 * np.sqrt(shaping["bins"]))
    folded = (spectrum[:, None] * factors).reshape(-1, clocks, active.size).sum(axis=0)
    analog = 2 * clocks * np.fft.ifft(folded, axis=0).real
    return 2048 * (mismatch["gain"][active] * analog + mismatch["offset"][active])


def quantize(analog, rng):
    analog = analog + rng.normal(0, cascade.NOISE_LSB, analog.shape)
    code = np.clip(np.round(analog) + 2048, 0, 4095)
    return (code - 2048) * 16.0


# CORRECTION
# gocorr adds beta' F(x) with beta' = G beta on its own input, and the last step of skewcorr
# adds beta r FD(s1) - beta FL(r D1(g)), the two cross terms. FD reads the pre-stage output
# s1 rather than g, which drops the cross term's own skew error of order b r^2. A bank is per
# active channel in float, with r in periods of the mode.

def fir(u, taps, frac):
    even, odd = (np.asarray(values, dtype=float) / 2**frac for values in taps)
    return cascade.even_filter(u, even) + cascade.odd_filter(u, odd)


def ideal(u, kind, mode):
    w = 2 * np.pi * np.fft.rfftfreq(u.size)
    return np.fft.irfft(np.fft.rfft(u) * design.TARGETS[kind](w, mode), u.size)


def apply_filter(u, kind, mode, filters):
    # a filter left out of the set runs with its exact response
    if filters is None or kind not in filters[mode]:
        return ideal(u, kind, mode)
    return fir(u, filters[mode][kind], filters["frac"])


def correct(x, bank, mode, skew_filters, bw_filters):
    channels = x.shape[1]
    lane = np.arange(x.size) % channels
    gain, offset, r, beta = (bank[name][lane] for name in ("gain", "offset", "r", "beta"))
    stream = x.ravel()
    g = stream * gain + offset
    if bank["beta"].any():
        g = g + gain * beta * apply_filter(stream, "f", mode, bw_filters)
    y, s1, product, derivative = cascade.cascade_lines(g, r, skew_filters)
    if bank["beta"].any() and bank.get("cross", True):
        source = s1 if bank.get("fd_source", "s1") == "s1" else g
        y = y + beta * r * apply_filter(source, "fd", mode, bw_filters) \
            - beta * apply_filter(product, "fl", mode, bw_filters)
    # The slope filter is D(s3) scaled by tau0, the delay that F gives at low frequency.
    return g.reshape(x.shape), y, derivative * design.tau(mode)


# ESTIMATOR
# Per active channel: the product with the previous sample of the stream (channel 0 takes the
# last active channel of the previous clock), the power, and the slope, the product of the
# previous sample with the slope filter's output at the channel's sample.

def bw_statistics(y, derivative, channels):
    previous = np.roll(y, 1)
    shape = (-1, channels)
    return {"corr": (y * previous).reshape(shape).sum(axis=0),
            "power": (y * y).reshape(shape).sum(axis=0),
            "slope": (derivative * previous).reshape(shape).sum(axis=0)}


def bw_target(stats):
    # Normalized correlations are intervals, the positions their cumulative sum less its mean
    # line, and the slope turns positions into beta error. Returns beta - b less its mean over
    # the active channels, in BETA_FRAC LSBs, or None on a divider overflow.
    power = stats["power"]
    channels = power.size
    interval = stats["corr"] / ((power + np.roll(power, 1)) / 2)
    positions = np.cumsum(interval)
    positions -= np.arange(1, channels + 1) * positions[-1] / channels
    positions -= positions.mean()
    slope = stats["slope"].sum() / power.sum()
    if slope == 0:
        return None
    quotient = np.round(positions / slope * 2**BETA_FRAC).astype(np.int64)
    if np.abs(quotient).max() >= QUOTIENT_LIMIT:
        return None
    return quotient


def bw_update(beta, error, shift, eight_way, leak=LEAK):
    # In 8-way mode leakage pulls toward the stored mean of the active channels, so their mean
    # never moves and the odd channels stay consistent with them.
    neutral = int(beta.sum()) // beta.size if eight_way else 0
    value = beta - rnd(error, shift)
    if leak:
        value = value - rnd(value - neutral, leak)
    return np.clip(value, -BETA_BOUND, BETA_BOUND)


# BANKS

def bank_of(store, beta, channels, bypass=False):
    skew = store["skew"] if channels == CHANNELS else (store["skew"] + 1) >> 1
    return {"gain": store["gain"] / cal.GAIN_ONE, "offset": store["offset"] / 2**cal.OFFSET_FRAC,
            "r": skew / 2**cal.SKEW_FRAC,
            "beta": np.zeros(channels) if bypass else beta / 2**BETA_FRAC}


def exact_bank(mismatch, channels, beta):
    # gain, offset and skew exactly inverted, for checks of the bandwidth stage alone
    active = cal.active_channels(channels)
    gain = mismatch["gain"][active]
    skew = mismatch["skew"][active] * channels / CHANNELS
    return {"gain": 1 / gain, "offset": -32768 * mismatch["offset"][active] / gain, "r": skew,
            "beta": beta / 2**BETA_FRAC}


def gain_statistics(g):
    highpass = np.floor(((g - np.roll(g, 1, axis=0)) ** 2).sum(axis=0) / 4).astype(np.int64)
    return highpass, np.floor(g.sum(axis=0)).astype(np.int64)


# LOOP

class Loop:
    # gain, offset and skew as calibration_model updates them, and beta

    def __init__(self, mismatch, channels, skew_filters, bw_filters, rng, bypass=False, skew_auto=True):
        self.mismatch, self.channels, self.rng = mismatch, channels, rng
        self.mode = "16-way" if channels == CHANNELS else "8-way"
        self.skew_filters, self.bw_filters = skew_filters, bw_filters
        self.bypass, self.skew_auto = bypass, skew_auto
        self.gain_tap = GAIN_TAPS[0]
        self.schedule = MU_SCHEDULE
        self.store = cal.new_store(channels)
        self.beta = np.zeros(channels, dtype=np.int64)
        self.skew_taken = False
        self.updates = 0
        self.estimator = cal.SkewEstimator(channels)
        self.resolution = cal.RESOLUTION * (1 + rng.uniform(-cal.RESOLUTION_SPREAD, cal.RESOLUTION_SPREAD))
        self.errors = []

    def bank(self):
        return bank_of(self.store, self.beta, self.channels, self.bypass)

    def batch(self, x, frozen=False):
        active = cal.active_channels(self.channels)
        g, y, derivative = correct(x, self.bank(), self.mode, self.skew_filters, self.bw_filters)
        tap = g if self.gain_tap == "gocorr" else y.reshape(g.shape)
        highpass, sums = gain_statistics(tap)
        words = cal.phase_words(self.mismatch["skew"], PERIOD, self.rng, resolution=self.resolution)
        target, _ = self.estimator.batch(words[:, active], GUARD)
        error = bw_target(bw_statistics(y, derivative, self.channels))
        if error is not None:
            self.errors.append(error)

        # beta moves only on data corrected by an accepted skew update
        move = not (frozen or self.bypass) and self.skew_auto and self.skew_taken and error is not None
        if not self.skew_auto:
            target = None
        cal.update(self.store, highpass, sums, target, (1, 1, 0))
        if move:
            shift = self.schedule[min(self.updates, len(self.schedule) - 1)]
            self.beta = bw_update(self.beta, error, shift, self.channels != CHANNELS)
            self.updates += 1
        self.skew_taken |= target is not None

    def beta_error(self):
        # beta less the true mismatch, both less their mean over the active channels, in percent
        truth = self.mismatch["bw"][cal.active_channels(self.channels)]
        error = self.beta / 2**BETA_FRAC - truth
        return 100 * (error - error.mean())


def window_output(mismatch, fraction, channels, bank, skew_filters, bw_filters, rng, phase=None):
    mode = "16-way" if channels == CHANNELS else "8-way"
    tone = cal.window_bin(fraction, channels)
    freq = tone / (POINTS * (CHANNELS // channels))
    phase = rng.uniform(0, 2 * np.pi) if phase is None else phase
    x = quantize(tone_analog(mismatch, freq, POINTS // channels, channels, phase), rng)
    return correct(x, bank, mode, skew_filters, bw_filters)[1], tone


def window_spur(mismatch, fraction, channels, bank, skew_filters, bw_filters, rng, phase=None):
    y, tone = window_output(mismatch, fraction, channels, bank, skew_filters, bw_filters, rng, phase)
    return cascade.worst_spur(y, tone, channels)


# TONE RUN
# From reset, one batch per period, the spur measured in a window with the bank in force
# after n updates.

def tone_run(spec):
    mode, draw, fraction, corner, bypass, seed, gain_tap = spec
    rng = np.random.default_rng(seed)
    channels = MODES[mode]
    filters = cascade.load_package()
    bw_filters = design.load_package()
    mismatch = make_case(rng, channels, draw, corner)
    tone = cal.window_bin(fraction, channels)
    freq = tone / (POINTS * (CHANNELS // channels))
    analog = tone_analog(mismatch, freq, BATCH, channels, rng.uniform(0, 2 * np.pi))
    loop = Loop(mismatch, channels, filters, bw_filters, rng, bypass)
    loop.gain_tap = gain_tap
    spurs = []
    for _ in range(PERIODS):
        spurs.append(window_spur(mismatch, fraction, channels, loop.bank(), filters, bw_filters, rng))
        loop.batch(quantize(analog, rng))
    return {"mode": mode, "draw": "/".join(draw), "tone": fraction, "corner": corner,
            "bypass": bypass, "spurs": spurs, "required": spurs[REQUIRED_UPDATES],
            "beta_error": float(np.abs(loop.beta_error()).max())}


# NOISE RUN
# Band-limited noise from reset to 2^23 samples per channel. Every CHECK_EVERY batches the
# spur of the check tones is measured with the beta in force and gain, offset and skew exactly
# inverted. At the end beta is frozen and the tones run from the noise run's store for seven
# more updates of gain, offset and skew.

def noise_run(spec):
    mode, draw, corner, seed, batches, final_shift = spec
    rng = np.random.default_rng(seed)
    channels = MODES[mode]
    filters = cascade.load_package()
    bw_filters = design.load_package()
    mismatch = make_case(rng, channels, draw, corner)
    loop = Loop(mismatch, channels, filters, bw_filters, rng)
    loop.schedule = schedule(final_shift)
    checks, beta_rms = [], []
    shaping = noise_shaping(mismatch, BATCH, channels)
    for index in range(batches):
        loop.batch(quantize(noise_analog(mismatch, shaping, rng), rng))
        beta_rms.append(float(np.sqrt((loop.beta_error() ** 2).mean())))
        if (index + 1) % CHECK_EVERY == 0 or index + 1 == batches:
            bank = exact_bank(mismatch, channels, loop.beta)
            worst = max(window_spur(mismatch, tone, channels, bank, filters, bw_filters, rng)
                        for tone in CHECK_TONES)
            checks.append((index + 1, worst))

    # estimate noise per batch: spread of the targets over the last quarter, beta nearly still
    tail = np.array(loop.errors[-max(batches // 4, 2):]) / 2**BETA_FRAC * 100
    estimate_noise = float(np.sqrt(((tail - tail.mean(axis=0)) ** 2).mean()))

    frozen = []
    for fraction in CHECK_TONES:
        tone = cal.window_bin(fraction, channels)
        freq = tone / (POINTS * (CHANNELS // channels))
        analog = tone_analog(mismatch, freq, BATCH, channels, rng.uniform(0, 2 * np.pi))
        tone_loop = Loop(mismatch, channels, filters, bw_filters, rng)
        tone_loop.store = {name: value.copy() for name, value in loop.store.items()}
        tone_loop.beta = loop.beta.copy()
        for _ in range(REQUIRED_UPDATES):
            tone_loop.batch(quantize(analog, rng), frozen=True)
        frozen.append(window_spur(mismatch, fraction, channels, tone_loop.bank(), filters, bw_filters, rng))

    settled = next((count for count, _ in checks
                    if all(spur < REQUIREMENT_DBC for c, spur in checks if c >= count)), None)
    return {"mode": mode, "draw": "/".join(draw), "corner": corner, "checks": checks,
            "final": checks[-1][1], "frozen": max(frozen), "estimate_noise": estimate_noise,
            "beta_rms": beta_rms, "settled": settled, "batches": batches}


# DETECTOR CHECK
# Gain, offset and skew exactly inverted, the same record corrected twice: with beta at the true
# mismatch b, where the target is the detector's bias, and with beta at b + d for the draw's own
# pattern d at half its size. The target's change against d is the loop gain per unit mu, and
# its sign the detector's sign. Noise sums DETECTOR_BATCHES batches first.

DETECTOR_BATCHES = 16
GAIN_RANGE = 0.5


def detector_gain(spec):
    mode, draw, fraction, corner, seed = spec
    rng = np.random.default_rng(seed)
    channels = MODES[mode]
    filters = cascade.load_package()
    bw_filters = design.load_package()
    mismatch = make_case(rng, channels, draw, corner)
    truth = np.round(mismatch["bw"][cal.active_channels(channels)] * 2**BETA_FRAC)
    step = np.round(truth / 2)
    step -= np.round(step.mean())
    if fraction is None:
        shaping = noise_shaping(mismatch, BATCH, channels)
        records = [quantize(noise_analog(mismatch, shaping, rng), rng) for _ in range(DETECTOR_BATCHES)]
    else:
        tone = cal.window_bin(fraction, channels)
        freq = tone / (POINTS * (CHANNELS // channels))
        records = [quantize(tone_analog(mismatch, freq, BATCH, channels, rng.uniform(0, 2 * np.pi)), rng)]
    targets = []
    for beta in (truth, truth + step):
        bank = exact_bank(mismatch, channels, beta)
        stats = [bw_statistics(*correct(x, bank, mode, filters, bw_filters)[1:], channels) for x in records]
        targets.append(bw_target({key: sum(s[key] for s in stats) for key in stats[0]}))
    gain = float(np.dot(targets[1] - targets[0], step) / np.dot(step, step))
    bias = float(np.sqrt((targets[0].astype(float) ** 2).mean()) / 2**BETA_FRAC * 100)
    return {"mode": mode, "draw": "/".join(draw), "tone": fraction, "corner": corner, "gain": gain,
            "bias": bias}


# OPEN-LOOP SPURS FOR THE FILTER DESIGN
# beta equal to the true mismatch, gain and offset neutral, exact float skew, nominal corner,
# every draw and tone in both modes.

def open_loop_cases(corner=0.0):
    rng = np.random.default_rng(SEED)
    for mode, channels in MODES.items():
        for draw in DRAWS:
            mismatch = make_case(rng, channels, draw, corner)
            mismatch["gain"][:] = 1.0
            mismatch["offset"][:] = 0.0
            beta = np.round(mismatch["bw"][cal.active_channels(channels)] * 2**BETA_FRAC)
            bank = exact_bank(mismatch, channels, beta)
            for index, fraction in enumerate(TONES):
                yield mismatch, fraction, channels, bank, np.random.default_rng(SEED + index)


def open_loop_figures(bw_filters, corner=0.0):
    skew_filters = cascade.load_package()
    return np.array([window_spur(*case[:4], skew_filters, bw_filters, case[4], phase=0.5)
                     for case in open_loop_cases(corner)])


def open_loop_table():
    # worst spur over the tones per draw: beta 0, beta = b without the cross terms, with them
    # and FD on x, and with them as built
    skew_filters = cascade.load_package()
    bw_filters = design.load_package()
    rows = {}
    for corner in CORNERS:
        for mismatch, fraction, channels, bank, rng in open_loop_cases(corner):
            mode = "16-way" if channels == CHANNELS else "8-way"
            key = (mode, mismatch["draw"], corner)
            variants = ({**bank, "beta": 0 * bank["beta"]}, {**bank, "cross": False},
                        {**bank, "fd_source": "x"}, bank)
            state = rng.bit_generator.state
            figures = []
            for variant in variants:
                rng.bit_generator.state = state
                figures.append(window_spur(mismatch, fraction, channels, variant, skew_filters, bw_filters,
                                           rng, phase=0.5))
            rows[key] = np.maximum(rows.get(key, np.full(len(variants), -999.0)), figures)
    print("open loop, worst over the tones (dBc): beta 0, beta = b without cross terms, with them "
          "and FD on x, with them and FD on s1")
    for (mode, draw, corner), figures in rows.items():
        print(f"  {mode:7s} {draw:28s} {corner:+5.2f} " + " ".join(f"{v:7.1f}" for v in figures))


# REPORT

def run_all(function, specs, jobs):
    if jobs > 1:
        with Pool(jobs) as pool:
            return pool.map(function, specs)
    return [function(spec) for spec in specs]


def tone_specs(modes, draws, tones, corners, bypass, gain_tap=GAIN_TAPS[0]):
    specs, seed = [], SEED
    for mode in modes:
        for draw in draws:
            for corner in corners:
                for fraction in tones:
                    seed += 1
                    specs.append((mode, draw, fraction, corner, bypass, seed, gain_tap))
    return specs


def print_tone_rows(rows, title):
    print(f"\n{title}")
    print(f"{'mode':7s} {'draw':28s} {'corner':>6s} {'tone':>5s} "
          + " ".join(f"{n:>6d}" for n in range(PERIODS)) + f" {'beta err %':>10s}")
    for row in rows:
        print(f"{row['mode']:7s} {row['draw']:28s} {row['corner']:6.2f} {row['tone']:5.2f} "
              + " ".join(f"{s:6.1f}" for s in row["spurs"]) + f" {row['beta_error']:10.3f}")


def worst_by(rows, key):
    table = {}
    for row in rows:
        index = row[key]
        if index not in table or row["required"] > table[index]["required"]:
            table[index] = row
    return table


def summarize_tones(rows, label):
    print(f"\n{label}: worst spur after {REQUIRED_UPDATES} updates (window ending at sample "
          f"{cal.REQUIRED_END} per channel)")
    for mode in MODES:
        members = [row for row in rows if row["mode"] == mode]
        if not members:
            continue
        worst = max(members, key=lambda row: row["required"])
        below = sum(row["tone"] < 0.5 for row in members)
        print(f"  {mode}: {worst['required']:.1f} dBc ({worst['draw']}, corner {worst['corner']:+.2f}, "
              f"tone {worst['tone']:.2f}), {len(members)} cases, {below} below half Nyquist")
        for draw, row in sorted(worst_by(members, "draw").items()):
            print(f"    {draw:28s} {row['required']:6.1f} dBc at tone {row['tone']:.2f}, corner "
                  f"{row['corner']:+.2f}")


def write_csv(path, rows, fields):
    with open(path, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(fields)
        for row in rows:
            writer.writerow([row[field] for field in fields])


def main():
    parser = argparse.ArgumentParser(description="Float model of the bandwidth-mismatch loop.")
    parser.add_argument("--short", action="store_true", help="the short run of make test")
    parser.add_argument("--open-loop", action="store_true",
                        help="spurs with beta at the true mismatch, with and without the cross terms")
    parser.add_argument("--noise", action="store_true", help="also run the noise sweep")
    parser.add_argument("--noise-only", action="store_true", help="only the noise sweep")
    parser.add_argument("--batches", type=int, default=NOISE_SAMPLES // PERIOD,
                        help="batches of a noise run")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--final-shift", type=int, default=MU_SCHEDULE[-1],
                        help="last step shift of the beta schedule in the noise runs")
    parser.add_argument("--gain-tap", choices=GAIN_TAPS, default=GAIN_TAPS[0],
                        help="run only the tone sweep with gain and offset estimated at this tap")
    args = parser.parse_args()

    started = time.time()
    failed = False
    BUILD.mkdir(parents=True, exist_ok=True)
    if args.open_loop:
        open_loop_table()
        return 0

    if args.short:
        modes, draws, tones, corners = list(MODES), [DRAWS[0], DRAWS[3], DRAWS[5]], [0.15, 0.50, 0.85], [0.2]
    else:
        modes, draws, tones, corners = list(MODES), DRAWS, TONES, CORNERS

    if args.gain_tap != GAIN_TAPS[0]:
        rows = run_all(tone_run, tone_specs(modes, draws, tones, corners, False, args.gain_tap), args.jobs)
        summarize_tones(rows, f"equalizer automatic, gain and offset estimated at the {args.gain_tap} tap")
        write_csv(BUILD / f"tones_{args.gain_tap}.csv", rows,
                  ["mode", "draw", "tone", "corner", "required", "beta_error"])
        for mode in modes:
            members = [row for row in rows if row["mode"] == mode]
            largest = max(row["beta_error"] for row in members)
            print(f"  {mode}: largest beta error after {PERIODS} updates {largest:.2f} %")
        missed = [row for row in rows if row["required"] >= REQUIREMENT_DBC]
        for row in missed:
            print(f"FAIL: {row['mode']}, {row['draw']}, corner {row['corner']:+.2f}, tone {row['tone']}: "
                  f"{row['required']:.1f} dBc after {REQUIRED_UPDATES} updates")
        print(f"run time {time.time() - started:.0f} s")
        return 1 if missed else 0

    if not args.noise_only:
        # detector sign and loop gain per unit mu
        noise_draws = draws[:1] if args.short else draws[:2]
        detector_cases = [(mode, draw, fraction) for mode in modes for draw in draws[:2]
                          for fraction in tones]
        detector_cases += [(mode, draw, None) for mode in modes for draw in noise_draws]
        detector_specs = [(mode, draw, fraction, 0.0, SEED + index)
                          for index, (mode, draw, fraction) in enumerate(detector_cases)]
        detector = run_all(detector_gain, detector_specs, args.jobs)
        print(f"detector at the true mismatch: loop gain per unit mu and bias (% rms), one batch for "
              f"tones, {DETECTOR_BATCHES} for noise, nominal corner")
        for row in detector:
            tone = "noise" if row["tone"] is None else f"{row['tone']:.2f}"
            print(f"  {row['mode']:7s} {row['draw']:28s} {tone:>6s} {row['gain']:7.3f} {row['bias']:7.3f}")
        # A step of mu = 1 must at least halve the error, whatever the tone.
        gains = [row["gain"] for row in detector]
        if min(gains) < 1 - GAIN_RANGE or max(gains) > 1 + GAIN_RANGE:
            print(f"FAIL: loop gain per unit mu from {min(gains):.3f} to {max(gains):.3f}, "
                  f"outside {1 - GAIN_RANGE} to {1 + GAIN_RANGE}")
            failed = True
        print(f"loop gain per unit mu from {min(gains):.3f} to {max(gains):.3f}")

        rows = run_all(tone_run, tone_specs(modes, draws, tones, corners, False), args.jobs)
        bypass_rows = [] if args.short else run_all(tone_run, tone_specs(modes, draws, tones, [0.0], True),
                                                    args.jobs)
        if not args.short:
            print_tone_rows(rows, "spur (dBc) after n updates, equalizer automatic")
        summarize_tones(rows, "equalizer automatic")
        if bypass_rows:
            summarize_tones(bypass_rows, "equalizer in bypass")
        fields = ["mode", "draw", "tone", "corner", "bypass", "required", "beta_error"]
        write_csv(BUILD / ("short.csv" if args.short else "tones.csv"), rows + bypass_rows, fields)
        for row in rows:
            if row["required"] >= REQUIREMENT_DBC:
                print(f"FAIL: {row['mode']}, {row['draw']}, corner {row['corner']:+.2f}, tone "
                      f"{row['tone']}: {row['required']:.1f} dBc after {REQUIRED_UPDATES} updates")
                failed = True

        # beta stays at 0 while the skew stage is not automatic
        rng = np.random.default_rng(SEED)
        mismatch = make_case(rng, CHANNELS, DRAWS[2], 0.0)
        freq = cal.window_bin(0.6, CHANNELS) / POINTS
        analog = tone_analog(mismatch, freq, BATCH, CHANNELS, 0.0)
        loop = Loop(mismatch, CHANNELS, cascade.load_package(), design.load_package(), rng, skew_auto=False)
        for _ in range(4):
            loop.batch(quantize(analog, rng))
        if loop.beta.any() or loop.updates:
            print(f"FAIL: beta moved with the skew stage not automatic: {loop.beta}")
            failed = True
        else:
            print("skew stage not automatic: beta stays 0 over 4 batches")

    if args.noise or args.noise_only:
        noise_specs = [(mode, draw, CORNERS[index % len(CORNERS)], SEED + 100 + index, args.batches,
                        args.final_shift) for mode in MODES for index, draw in enumerate(DRAWS)]
        noise_rows = run_all(noise_run, noise_specs, args.jobs)
        print(f"\nband-limited noise, {NOISE_RMS} of full scale rms, {NOISE_BAND[0]} to {NOISE_BAND[1]} "
              f"of Nyquist, {args.batches} batches ({args.batches * PERIOD} samples per channel), "
              f"final step shift {args.final_shift}")
        print(f"{'mode':7s} {'draw':28s} {'corner':>6s} {'est noise %':>11s} {'beta rms %':>10s} "
              f"{'exact others':>12s} {'frozen, tones':>13s} {'settled':>8s}")
        for row in noise_rows:
            settled = "no" if row["settled"] is None else str(row["settled"] * PERIOD)
            print(f"{row['mode']:7s} {row['draw']:28s} {row['corner']:6.2f} {row['estimate_noise']:11.2f} "
                  f"{row['beta_rms'][-1]:10.3f} {row['final']:12.1f} {row['frozen']:13.1f} {settled:>8s}")
            if row["frozen"] >= REQUIREMENT_DBC:
                print(f"FAIL: noise run {row['mode']}, {row['draw']}: {row['frozen']:.1f} dBc with tones "
                      f"after the loop is frozen")
                failed = True
        with open(BUILD / f"noise_{args.final_shift}.csv", "w", newline="") as handle:
            writer = csv.writer(handle)
            writer.writerow(["mode", "draw", "corner", "batch", "beta_rms", "check_dbc"])
            for row in noise_rows:
                checks = dict(row["checks"])
                for index, value in enumerate(row["beta_rms"]):
                    writer.writerow([row["mode"], row["draw"], row["corner"], index + 1, f"{value:.4f}",
                                     f"{checks[index + 1]:.2f}" if index + 1 in checks else ""])

    print(f"run time {time.time() - started:.0f} s")
    if failed:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
