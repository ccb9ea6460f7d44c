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

from analysis_acq import EBN0_1E3, PEAK_ON, RES_ON, TENT_DEPTH, Link, Loops, Receiver
from pcpm_model import cpm

LSB_PER_UNIT    = 6400           # branch-metric LSB of a unit amplitude at the AGC reference
PART            = 32             # ticks per part of the span
PARTS           = 6              # parts in the span
SPAN            = PART * PARTS
SETTLE          = 768            # loops settle before the signal spans are kept
NOISE           = 2048           # noise alone after the signal, symbols
CLIP            = 4.0            # clip of peak + resolver, in units of P + Q
LEVEL_K         = 11             # level of the clipped mean, sixteenths of P + Q
LIMIT           = 256            # loss flagged within, symbols
GOOD_TIMING     = 1.0            # a good lock keeps the symbol instant within this, samples
GOOD_FREQ       = 0.0005         # and the NCO frequency within this, of the symbol rate
RATE            = 28.75e6        # symbols per second
SEEDS           = (1, 2, 3)
NEVER           = 10 ** 6


def clean_level():
    """Mean |I| + |Q| of a unit-amplitude carrier of random phase."""
    return 4.0 / math.pi


def agc_scale(link):
    """Gain that brings signal and noise to the level of a clean carrier."""
    index = np.arange(4 * 1024)[None, :].repeat(link.trials, axis=0)
    y = link.samples(index)
    return clean_level() / np.mean(np.abs(y.real) + np.abs(y.imag))


def run(pair, trials, seed, symbols):
    """Peak + resolver increments in units of P + Q, and whether the loops held, per symbol."""
    rng = np.random.default_rng([seed, pair, trials, 11])
    total = SETTLE + symbols + NOISE
    link = Link(pair, trials, total + 64, rng, EBN0_1E3[pair], freq=0.0, delay=0.0, max_ramp=0.0)
    scale = agc_scale(link)
    rx = Receiver(link)
    loops = Loops(rx, fll=False)
    both = np.zeros((trials, total))
    timing = np.zeros((trials, total))
    freq = np.zeros((trials, total))
    for j in range(total):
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


def span_means(values):
    """Span means ending on every symbol from the first full span, [trials, symbols - SPAN + 1]."""
    total = np.cumsum(values, axis=1)
    out = total[:, SPAN - 1:].copy()
    out[:, 1:] -= total[:, :-SPAN]
    return out / SPAN


def tail(z):
    return 0.5 * math.erfc(z / math.sqrt(2.0))


def statistics(both, held, symbols, clip):
    """Signal spans of good locks and noise spans, each ending on a part boundary."""
    values = (both > 0).astype(float) if clip is None else np.clip(both, -clip, clip)
    means = span_means(values)
    ends = np.arange(SPAN - 1, both.shape[1])
    drop = SETTLE + symbols
    sig_at = (ends >= SETTLE + SPAN - 1) & (ends < drop) & ((ends - SETTLE) % PART == PART - 1)
    noise_at = (ends >= drop + SPAN - 1) & ((ends - drop) % PART == PART - 1)

    # a span is of a good lock when the instant and the frequency held through it
    run_held = span_means(held.astype(float)) == 1.0
    sig = means[:, sig_at]
    good = run_held[:, sig_at]
    return sig[good], sig[~good], means[:, noise_at].ravel(), values, drop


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


def main():
    parser = argparse.ArgumentParser(description="Loss statistic on the verify increments in TRACK")
    parser.add_argument("--trials", type=int, default=48, help="trials per seed and pair")
    parser.add_argument("--symbols", type=int, default=8192, help="signal symbols per trial")
    parser.add_argument("--smoke", action="store_true")
    args = parser.parse_args()
    trials = 4 if args.smoke else args.trials
    symbols = 1024 if args.smoke else args.symbols
    pairs = list(cpm.INDEX_PAIRS)
    level = LEVEL_K / 16.0
    per_hour = RATE * 3600.0 / PART

    jobs = [(pair, trials, seed, symbols) for pair in pairs for seed in SEEDS]
    with ProcessPoolExecutor(max_workers=min(3, os.cpu_count() or 1)) as pool:
        runs = list(pool.map(run, *zip(*jobs)))

    print(f"Span of {SPAN} symbols ending every {PART}, statistic in units of P + Q. Signal in TRACK at the "
          f"1e-3 Eb/N0 (good lock: instant within {GOOD_TIMING} sample and frequency within {100 * GOOD_FREQ:.2f}% of Rs through the span; the others are walked), then noise "
          f"levelled by the AGC. {trials} trials of {symbols} symbols per seed")
    print(f"  {'pair':<13} {'seed':>4} {'statistic':<12} {'sig mean':>8} {'sig std':>7} {'sig min':>7} "
          f"{'spans':>7} {'walked':>6} {'noi mean':>8} {'noi std':>7} {'noi max':>7}")
    rates = []
    for pair, seed, both, held in runs:
        for name, clip in (("mean", np.inf), ("count", None), ("clipped", CLIP)):
            sig, walked, noise, values, drop = statistics(both, held, symbols, clip)
            print(f"  {cpm.PAIR_NAMES[pair]:<13} {seed:4d} {name:<12} {sig.mean():8.3f} {sig.std():7.3f} "
                  f"{sig.min():7.3f} {sig.size:7d} {walked.size:6d} {noise.mean():8.3f} {noise.std():7.3f} "
                  f"{noise.max():7.3f}")
            if name == "clipped":
                times = late_flags(values, drop, level)
                z_sig = (sig.mean() - level) / sig.std()
                z_noise = (level - noise.mean()) / noise.std()
                rates.append((pair, seed, tail(z_noise), np.mean(times > LIMIT), np.median(times),
                              times.max(), tail(z_sig), np.sum(sig < level), sig.size,
                              np.sum(walked < level), walked.size))

    print(f"Rates of the clipped mean at level {LEVEL_K}/16, from the normal law with the measured mean and "
          f"spread. Late: a span wholly in the noise stays above the level, which every flag later than "
          f"{LIMIT} symbols needs. False: a good-lock span below the level, {per_hour:.3e} spans per hour at "
          f"{RATE / 1e6:.2f} Msym/s. Measured: dropouts at every alignment, and good-lock spans below the level")
    print(f"  {'pair':<13} {'seed':>4} {'late':>9} {'late meas':>9} {'median':>6} {'worst':>6} "
          f"{'false/span':>10} {'false/hour':>10} {'below':>11} {'walked below':>12}")
    for pair, seed, late, late_meas, median, worst, false, below, count, wbelow, wcount in rates:
        worst = "-" if worst == NEVER else f"{worst:.0f}"
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {seed:4d} {late:9.2e} {late_meas:9.4f} {median:6.0f} {worst:>6} "
              f"{false:10.2e} {false * per_hour:10.2e} {below:5d}/{count:<5d} {wbelow:5d}/{wcount:<5d}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
