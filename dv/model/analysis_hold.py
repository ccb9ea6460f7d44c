#!/usr/bin/env python3
# ============================================================================
# analysis_hold.py : loss statistic of the verify increments in TRACK
# ============================================================================

import argparse
import math
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from analysis_acq import (EBN0_1E3, LOOP_DELAY, PEAK_ON, REF_LEVEL, RES_ON, SIDE_GRID, TENT_DEPTH, Link,
                          Receiver, SearchTrellis)
from analysis_clock import INPUT_SPS, Y_ON_LSB, agc_level
from analysis_threshold import ERROR_LIMIT, GEAR_UPDATES, PLL_ACQ, PLL_TRK, TIM_ACQ, TIM_TRK
from pcpm_model import cpm

PART            = 32             # ticks per part of the span
PARTS           = 6              # parts in the span
SPAN            = PART * PARTS
ENTRY           = 256            # symbol of the entry to TRACK, acquisition gains before it
SETTLE          = 768            # gear steps done, signal spans kept from here
NOISE           = 2048           # noise alone after the signal, symbols
NOISE_SKIP      = 32             # increments after the dropout start not taken as noise
CLIP            = 4.0            # clip of peak + resolver, in units of P + Q
LEVEL_K         = 10             # level of the clipped mean, sixteenths of P + Q
LIMIT           = 256            # loss flagged within, symbols
DELAY           = 9              # top level: input to noise increments, and the relock count, symbols
GOOD_TIMING     = 1.0            # a good lock keeps the symbol instant within this, samples
GOOD_FREQ       = 0.0005         # and the NCO frequency within this, of the symbol rate
RATE            = 28.75e6        # symbols per second
GRID            = 256            # bins per unit of P + Q in the span law
LATE_GOAL       = 1e-3           # late flags per dropout
FALSE_GOAL      = 3.0 / 24.0     # false losses per hour
SEEDS           = (1, 2, 3)
NEVER           = 10 ** 6
TABLE           = os.path.join(os.path.dirname(os.path.abspath(__file__)), "hold_increments.txt")


def clean_level():
    """Mean |I| + |Q| of a unit-amplitude carrier of random phase."""
    return 4.0 / math.pi


def agc_scale(link):
    """Gain that brings signal and noise to the level of a clean carrier."""
    index = np.arange(4 * 1024)[None, :].repeat(link.trials, axis=0)
    y = link.samples(index)
    return clean_level() / np.mean(np.abs(y.real) + np.abs(y.imag))


# ----------------------------------------------------------------------------
# Loops at the register shifts
# ----------------------------------------------------------------------------
class TrackLoops:
    """Carrier PLL and timing loop at the register shifts of the top level.

    Acquisition shifts up to enter(), then the timing loop takes its tracking
    shifts at once and the PLL steps toward its own every 64 updates, kp by
    one and ki by two, as the controller does in TRACK.
    """

    def __init__(self, rx, ebn0_db):
        self.rx = rx
        self.side = SearchTrellis(rx.pair, rx.trials, SIDE_GRID, rx.n)
        self.level = Y_ON_LSB * agc_level(ebn0_db)
        self.farrow = (4.0 / INPUT_SPS) * 4.0 * 2.0 ** (14 - 30)
        self.gear = np.array(PLL_ACQ)
        self.timing = np.array(TIM_ACQ)
        self.tracking = False
        self.updates = 0
        self.integ = np.zeros(rx.trials)
        self.pending = []

    def enter(self):
        self.tracking = True
        self.timing = np.array(TIM_TRK)
        self.updates = 0

    def update(self, z, y, warm):
        rx = self.rx
        rows = np.arange(rx.trials)
        self.side.step(z)
        g = self.side.growth[rows, :, rx.hyp]
        other = self.side.growth[rows, 2, 1 - rx.hyp]
        peak = 2 * g[:, 2] - g[:, 0] - g[:, 4]
        resolver = g[:, 2] - other

        # errors in detector LSB, the PLL's pinned on the wrong half plane
        e_t = np.clip((y[2].real - y[1].real) / REF_LEVEL * self.level, -ERROR_LIMIT, ERROR_LIMIT)
        e_p = np.clip(y[0].imag / REF_LEVEL * self.level, -ERROR_LIMIT, ERROR_LIMIT)
        e_p = np.where(y[0].real < 0, np.where(y[0].imag >= 0, ERROR_LIMIT, -ERROR_LIMIT), e_p)
        if not warm:
            e_t = np.zeros_like(e_t)
            e_p = np.zeros_like(e_p)

        # gear steps of TRACK
        if self.tracking and warm:
            if self.updates == GEAR_UPDATES - 1:
                self.gear = self.gear + np.clip(np.array(PLL_TRK) - self.gear, [-1, -2], [1, 2])
            self.updates = (self.updates + 1) % GEAR_UPDATES

        kp, ki = self.gear
        dp = 2 * np.pi * e_p * 2.0 ** (14 - 32) * 2.0 ** -kp
        dw = 2 * np.pi * e_p * 2.0 ** (14 - 32) * 2.0 ** -ki
        self.integ += self.farrow * e_t * 2.0 ** -self.timing[1]
        dt = self.farrow * e_t * 2.0 ** -self.timing[0] + self.integ
        self.pending.append((dp, dw, dt))
        if len(self.pending) > LOOP_DELAY:
            dp, dw, dt = self.pending.pop(0)
            rx.theta += dp
            rx.omega += dw
            rx.tau += dt
        return peak, resolver


def run(pair, trials, seed, symbols):
    """Peak + resolver increments in units of P + Q, and whether the loops held, per symbol."""
    rng = np.random.default_rng([seed, pair, trials, 11])
    total = SETTLE + symbols + NOISE
    link = Link(pair, trials, total + 64, rng, EBN0_1E3[pair], freq=0.0, delay=0.0, max_ramp=0.0)
    scale = agc_scale(link)
    rx = Receiver(link)
    loops = TrackLoops(rx, EBN0_1E3[pair])
    both = np.zeros((trials, total))
    timing = np.zeros((trials, total))
    freq = np.zeros((trials, total))
    for j in range(total):
        if j == ENTRY:
            loops.enter()
        if j == SETTLE + symbols:
            # AGC-levelled noise: noise alone at the mean |I| + |Q| of a clean carrier
            link.signal_off()
            link.sigma = clean_level() * math.sqrt(math.pi) / 2.0
            scale = 1.0
        z = rx.step()
        y, _ = rx.decided()
        p, r = loops.update(z, y, j >= TENT_DEPTH + 2)
        both[:, j] = (p + r) * scale
        timing[:, j] = (rx.tau + 2.0) % 4.0 - 2.0
        freq[:, j] = rx.frequency()
    held = (np.abs(timing) <= GOOD_TIMING) & (np.abs(freq) <= GOOD_FREQ)
    return pair, seed, both / (PEAK_ON[pair] + RES_ON[pair]), held


# ----------------------------------------------------------------------------
# Span law
# ----------------------------------------------------------------------------
def span_means(values):
    """Span means ending on every symbol from the first full span, [trials, symbols - SPAN + 1]."""
    total = np.cumsum(values, axis=1)
    out = total[:, SPAN - 1:].copy()
    out[:, 1:] -= total[:, :-SPAN]
    return out / SPAN


def span_tail(draws, count, below):
    """Chance that the sum of count independent draws from the measured values is below zero (below) or at
    or above it, and the Chernoff bound of the same law.

    Each value is rounded to the grid toward the event, so both figures
    bound those of the unrounded draws. The law is tilted to a mean of zero
    before the FFT and the tilt is taken off afterwards, which keeps the
    relative precision of a far tail.
    """
    q = np.floor(draws * GRID) if below else np.ceil(draws * GRID)
    low = int(q.min())
    p = np.bincount((q - low).astype(np.int64)).astype(float) / q.size
    x = (low + np.arange(p.size)) / GRID

    # saddle point, on the side of the event
    lo, hi = (-40.0, 0.0) if below else (0.0, 40.0)
    if (np.dot(p, x) <= 0.0) == below:
        theta = 0.0
    else:
        for _ in range(100):
            theta = 0.5 * (lo + hi)
            slope = np.dot(p * x, np.exp(theta * x - np.max(theta * x)))
            lo, hi = (theta, hi) if slope < 0.0 else (lo, theta)
    scale = np.max(theta * x)
    tilted = p * np.exp(theta * x - scale)
    moment = tilted.sum()
    tilted /= moment
    log_bound = count * (math.log(moment) + scale)

    size = 1 << int(math.ceil(math.log2(count * (p.size - 1) + 1)))
    law = np.fft.irfft(np.fft.rfft(tilted, size) ** count, size)[:count * (p.size - 1) + 1]
    law = np.maximum(law, 0.0)
    sums = (low * count + np.arange(law.size)) / GRID
    event = sums < 0.0 if below else sums >= 0.0
    exact = np.sum(law[event] * np.exp(log_bound - theta * sums[event]))
    return float(exact), float(math.exp(log_bound))


def lag_one(values):
    """Correlation of neighbouring increments along each row."""
    centred = values - values.mean()
    return float(np.mean(centred[:, 1:] * centred[:, :-1]) / values.var())


def stretch(values, ratio):
    """Deviations from the mean widened so that independent draws spread as the measured parts do."""
    return values.mean() + (values - values.mean()) * math.sqrt(max(ratio, 1.0))


def noise_spans():
    """Spans wholly in the noise that end within the limit, for each alignment of the parts."""
    counts = []
    for a in range(PART):
        ends = np.arange(PART - a, LIMIT + 1, PART)
        counts.append(int(np.sum((ends >= SPAN) & (ends <= LIMIT - DELAY))))
    return np.array(counts)


def late_rate(noise_parts):
    """Chance that no span wholly in the noise and ending within the limit falls below zero.

    Parts are independent draws from the measured noise parts. Two such spans
    share five parts S, so the chance that both stay at or above zero is the
    sum over S of P(S) P(part >= -S)^2. Spans holding signal ticks are left
    out, which only raises the figure.
    """
    q = np.ceil(noise_parts * GRID).astype(np.int64)
    low = int(q.min())
    p = np.bincount(q - low).astype(float) / q.size
    size = 1 << int(math.ceil(math.log2(PARTS * (p.size - 1) + 1)))
    spectrum = np.fft.rfft(p, size)
    one = np.maximum(np.fft.irfft(spectrum ** PARTS, size)[:PARTS * (p.size - 1) + 1], 0.0)
    one = float(one[low * PARTS + np.arange(one.size) >= 0].sum())
    shared = np.maximum(np.fft.irfft(spectrum ** (PARTS - 1), size)[:(PARTS - 1) * (p.size - 1) + 1], 0.0)
    survive = np.append(np.cumsum(p[::-1])[::-1], 0.0)
    need = -(low * (PARTS - 1) + np.arange(shared.size)) - low
    above = np.where(need <= 0, 1.0, survive[np.clip(need, 0, p.size)])
    two = float(np.sum(shared * above ** 2))
    counts = noise_spans()
    if np.any(counts == 0):
        return 1.0, one
    return float(np.mean(np.where(counts == 1, one, two))), one


def rates(good, good_ratio, noise_parts):
    """False losses per part end with its Chernoff bound, and the late rate per dropout with the
    chance for one noise span alone.

    A good lock's increments are taken as independent draws, widened when
    whole parts spread more. Noise increments are strongly anti-correlated,
    so the noise spans are built from independent whole parts instead.
    """
    false_span, false_chernoff = span_tail(stretch(good, good_ratio), SPAN, below=True)
    late, one_span = late_rate(noise_parts)
    return false_span, false_chernoff, late, one_span


def late_flags(values, drop, level):
    """Flag time of a dropout starting at every alignment of the parts, symbols from its start."""
    means = span_means(values)
    times = []
    for a in range(PART):
        ends = np.arange(drop + a, values.shape[1], PART)
        ends = ends[ends >= SPAN - 1]
        low = means[:, ends - (SPAN - 1)] < level
        first = np.where(low.any(axis=1), ends[np.argmax(low, axis=1)] - drop + 1, NEVER)
        times.append(first)
    return np.concatenate(times)


def signal_share(ebn0_db, ratio):
    """Amplitude share of the signal in the AGC level at ratio input samples per symbol."""
    esn0 = 2.0 * 10.0 ** (ebn0_db / 10.0)
    return math.sqrt(1.0 / (1.0 + ratio / esn0))


def at_ratio(both, pair, symbols, ratio, fixed):
    """Increments of another input ratio, in units of the thresholds in use.

    The model's increments are those of the default link, INPUT_SPS input
    samples per symbol. At ratio r the AGC gives the signal the share
    g(r) of its level, so a good lock's increments scale by g(r)/g(INPUT_SPS),
    and it lifts noise alone over r samples of band, so the noise at the
    matched filter scales by sqrt(INPUT_SPS / r). Fixed thresholds see both
    as they come. Thresholds scaled to the amplitude learnt in TRACK (loops
    chapter, section 4.9) divide both by the same g(r)/g(INPUT_SPS), so the
    good lock reads as at the default link and the noise by the ratio of the
    two factors.
    """
    share = signal_share(EBN0_1E3[pair], ratio) / signal_share(EBN0_1E3[pair], INPUT_SPS)
    noise = math.sqrt(INPUT_SPS / ratio)
    drop = SETTLE + symbols
    out = both.copy()
    out[:, :drop] *= share if fixed else 1.0
    out[:, drop:] *= noise if fixed else noise / share
    return out


def figures(both, held, symbols, level_k=LEVEL_K, clip=CLIP):
    """Increment moments, span laws and measured counts of one pair and seed."""
    level = level_k / 16.0
    clipped = np.clip(both, -clip, clip)
    loss = clipped - level
    drop = SETTLE + symbols
    out = {}

    # good lock: trials whose instant and frequency held through the whole signal
    kept = held[:, SETTLE:drop].all(axis=1)
    signal = loss[kept, SETTLE:SETTLE + symbols // PART * PART]
    good = signal.ravel()
    noise = loss[:, drop + NOISE_SKIP:]
    out["good"] = good
    out["noise"] = noise.ravel()
    out["good_lag"] = lag_one(signal)
    out["noise_lag"] = lag_one(noise)
    out["good_clip"] = float(np.mean(np.abs(both[kept, SETTLE:drop]) >= clip))
    out["noise_clip"] = float(np.mean(np.abs(both[:, drop + NOISE_SKIP:]) >= clip))

    # spread of whole parts against independent draws
    part_sums = signal.reshape(-1, PART).sum(axis=1)
    out["good_ratio"] = float(part_sums.var() / (PART * good.var()))
    noise_parts = noise[:, :noise.shape[1] // PART * PART].reshape(-1, PART).sum(axis=1)
    out["noise_ratio"] = float(noise_parts.var() / (PART * noise.var()))

    out["noise_part_lag"] = lag_one(noise_parts.reshape(noise.shape[0], -1))
    out["false_span"], out["false_chernoff"], out["late_bound"], out["late_one"] = rates(
        good, out["good_ratio"], noise_parts)

    # measured: spans on part boundaries and dropouts at every alignment
    means = span_means(clipped)
    ends = np.arange(SPAN - 1, both.shape[1])
    at = (ends >= SETTLE + SPAN - 1) & (ends < drop) & ((ends - SETTLE) % PART == PART - 1)
    sig = means[kept][:, at]
    out["good_below"] = int(np.sum(sig < level))
    out["good_spans"] = int(sig.size)
    out["left_out"] = int(np.sum(~kept))
    times = late_flags(clipped, drop, level)
    out["late_count"] = int(np.sum(times > LIMIT))
    out["dropouts"] = int(times.size)
    out["worst"] = int(times.max())
    return out


def write_table(rows, trials, symbols):
    with open(TABLE, "w") as handle:
        handle.write("# Loss increments of the reference model, written by analysis_hold.py\n")
        handle.write(f"# clipped to {CLIP:g}(P + Q), less the level {LEVEL_K}/16, units of P + Q; {trials} trials of "
                     f"{symbols} symbols per seed\n")
        handle.write("# pair seed good_mean good_std noise_mean noise_std false_span late_bound\n")
        for pair, seed, f in rows:
            handle.write(f"{pair} {seed} {f['good'].mean():.4f} {f['good'].std():.4f} {f['noise'].mean():.4f} "
                         f"{f['noise'].std():.4f} {f['false_span']:.3e} {f['late_bound']:.3e}\n")


def main():
    parser = argparse.ArgumentParser(description="Loss statistic on the verify increments in TRACK")
    parser.add_argument("--trials", type=int, default=48, help="trials per seed and pair")
    parser.add_argument("--symbols", type=int, default=8192, help="signal symbols per trial")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--smoke", action="store_true", help="a short run that leaves the table alone")
    parser.add_argument("--save", help="folder for the increments of every run")
    parser.add_argument("--load", help="folder of kept increments, read instead of running the model")
    parser.add_argument("--level", type=int, default=LEVEL_K, help="level k, sixteenths of P + Q")
    parser.add_argument("--clip", type=float, default=CLIP, help="clip, times P + Q")
    parser.add_argument("--ratio", type=float, default=INPUT_SPS,
                        help="input samples per symbol ahead of the AGC, the default link's by default")
    parser.add_argument("--fixed", action="store_true",
                        help="thresholds fixed in branch-metric LSBs instead of scaled to the learnt amplitude")
    args = parser.parse_args()
    trials = 4 if args.smoke else args.trials
    symbols = 1024 if args.smoke else args.symbols
    per_hour = RATE * 3600.0 / PART

    jobs = [(pair, trials, seed, symbols) for pair in cpm.INDEX_PAIRS for seed in SEEDS]
    if args.load:
        runs = []
        for pair, _, seed, _ in jobs:
            kept = np.load(os.path.join(args.load, f"hold_pair{pair}_seed{seed}.npz"))
            runs.append((pair, seed, kept["both"], kept["held"]))
            symbols = kept["both"].shape[1] - SETTLE - NOISE
            trials = kept["both"].shape[0]
    else:
        with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            runs = list(pool.map(run, *zip(*jobs)))
    if args.save:
        for pair, seed, both, held in runs:
            np.savez(os.path.join(args.save, f"hold_pair{pair}_seed{seed}.npz"), both=both, held=held)
    level_k, clip = args.level, args.clip
    if args.ratio != INPUT_SPS or args.fixed:
        runs = [(pair, seed, at_ratio(both, pair, symbols, args.ratio, args.fixed), held)
                for pair, seed, both, held in runs]
    rows = [(pair, seed, figures(both, held, symbols, level_k, clip)) for pair, seed, both, held in runs]
    print(f"Input ratio {args.ratio:g} samples per symbol, thresholds "
          f"{'fixed' if args.fixed else 'scaled to the learnt amplitude'}")

    print(f"Loss increments (peak + resolver clipped to {clip:g}(P + Q), less the level {level_k}/16), units of "
          f"P + Q. Good lock at the float 1e-3 Eb/N0 in TRACK with the gear steps, trials whose instant stayed within "
          f"{GOOD_TIMING} sample and frequency within {100 * GOOD_FREQ:.2f}% of Rs through the signal; noise levelled "
          f"by the AGC. {trials} trials of {symbols} symbols per seed")
    print(f"  {'pair':<13} {'seed':>4} {'good':>7} {'mean':>7} {'std':>6} {'lag1':>6} {'ratio':>5} {'clip':>6} "
          f"{'noise':>7} {'mean':>7} {'std':>6} {'lag1':>6} {'ratio':>5} {'clip':>6} {'parts':>5}")
    for pair, seed, f in rows:
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {seed:4d} {f['good'].size:7d} {f['good'].mean():7.3f} "
              f"{f['good'].std():6.3f} {f['good_lag']:6.3f} {f['good_ratio']:5.2f} {f['good_clip']:6.4f} "
              f"{f['noise'].size:7d} {f['noise'].mean():7.3f} {f['noise'].std():6.3f} {f['noise_lag']:6.3f} "
              f"{f['noise_ratio']:5.2f} {f['noise_clip']:6.4f} {f['noise_part_lag']:5.2f}")

    print(f"Rates at level {level_k}/16. False: a good-lock span below zero at a part end, from the {SPAN}-fold "
          f"law of the measured increments, {per_hour:.3e} part ends per hour at {RATE / 1e6:.2f} Msym/s. Late: "
          f"every span wholly in the noise that ends within {LIMIT - DELAY} ticks stays at or above zero, from "
          f"independent noise parts, mean over the {PART} alignments. Measured: dropouts at every alignment, "
          f"and spans below the level")
    print(f"  {'pair':<13} {'seed':>4} {'late':>9} {'one span':>9} {'late meas':>11} {'worst':>5} "
          f"{'false/span':>10} {'false/hour':>10} {'Chernoff':>9} {'good below':>13} {'left out':>8}")
    failed = 0
    for pair, seed, f in rows:
        hourly = f["false_span"] * per_hour
        miss = f["late_bound"] >= LATE_GOAL or hourly > FALSE_GOAL
        failed += miss
        worst = "-" if f["worst"] == NEVER else f"{f['worst']}"
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {seed:4d} {f['late_bound']:9.2e} {f['late_one']:9.2e} "
              f"{f['late_count']:5d}/{f['dropouts']:<5d} {worst:>5} {f['false_span']:10.2e} {hourly:10.2e} "
              f"{f['false_chernoff'] * per_hour:9.2e} "
              f"{f['good_below']:5d}/{f['good_spans']:<7d} {f['left_out']:8d}"
              f"{'  MISS' if miss else ''}")
    print(f"Goals: late below {LATE_GOAL:.0e} per dropout, false at most {FALSE_GOAL:.3f} per hour; "
          f"{len(rows) - failed} of {len(rows)} rows meet both")
    if not args.smoke and (level_k, clip) == (LEVEL_K, CLIP) and args.ratio == INPUT_SPS and not args.fixed:
        write_table(rows, trials, symbols)
    return 0


if __name__ == "__main__":
    sys.exit(main())
