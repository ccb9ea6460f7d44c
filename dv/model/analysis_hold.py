#!/usr/bin/env python3
# ============================================================================
# analysis_hold.py : verify-increment loss test in TRACK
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
PART            = 32             # ticks per part of the hold span
PARTS           = 6              # parts in the span
SPAN            = PART * PARTS
SETTLE          = 512            # loops settle before the span is kept
DROPOUT         = 320            # noise alone after the signal, symbols
NEVER           = 10 ** 6
FRACTIONS       = (5, 6, 7, 8, 9, 10)
LIMIT           = 256            # loss flagged within, symbols


def clean_level():
    """Mean |I| + |Q| of a unit-amplitude carrier of random phase."""
    return 4.0 / math.pi


def agc_scale(link):
    """Gain that brings signal and noise to the level of a clean carrier."""
    index = np.arange(4 * 1024)[None, :].repeat(link.trials, axis=0)
    y = link.samples(index)
    return clean_level() / np.mean(np.abs(y.real) + np.abs(y.imag))


def run(pair, trials, seed, symbols):
    rng = np.random.default_rng([seed, pair, trials, 7])
    total = SETTLE + symbols + DROPOUT + 64
    link = Link(pair, trials, total, rng, EBN0_1E3[pair], freq=0.0, delay=0.0, max_ramp=0.0)
    scale = agc_scale(link)
    rx = Receiver(link)
    loops = Loops(rx, fll=False)
    peak = np.zeros((trials, SETTLE + symbols + DROPOUT))
    res = np.zeros_like(peak)
    for j in range(peak.shape[1]):
        if j == SETTLE + symbols:
            # AGC-levelled noise: noise alone at the mean |I| + |Q| of a clean carrier
            link.signal_off()
            link.sigma = clean_level() * math.sqrt(math.pi) / 2.0
            scale = 1.0
        z = rx.step()
        y, _ = rx.decided()
        p, r = loops.update(z, y, j >= TENT_DEPTH + 2)
        peak[:, j] = p * scale * LSB_PER_UNIT
        res[:, j] = r * scale * LSB_PER_UNIT
    return peak, res


def span_sums(values):
    """Span sums of the hold test ending on every symbol, [trials, symbols]."""
    total = np.cumsum(values, axis=1)
    out = np.full(values.shape, np.nan)
    out[:, SPAN - 1] = total[:, SPAN - 1]
    out[:, SPAN:] = total[:, SPAN:] - total[:, :-SPAN]
    return out


def main():
    parser = argparse.ArgumentParser(description="Loss test on the verify increments in TRACK")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=32)
    parser.add_argument("--symbols", type=int, default=4096, help="signal symbols kept per trial")
    parser.add_argument("--smoke", action="store_true")
    args = parser.parse_args()
    trials = 4 if args.smoke else args.trials
    symbols = 512 if args.smoke else args.symbols
    chunks = 1 if args.smoke else 4
    pairs = list(cpm.INDEX_PAIRS)

    jobs = [(pair, trials // chunks, args.seed + c, symbols) for pair in pairs for c in range(chunks)]
    with ProcessPoolExecutor(max_workers=min(2, os.cpu_count() or 1)) as pool:
        parts = list(pool.map(run, *zip(*jobs)))

    print(f"hold statistic r = mean(peak + resolver) / (P + Q) over a span of {SPAN} symbols, P and Q the "
          f"verify thresholds of the pair. Signal in TRACK at the 1e-3 Eb/N0, then noise levelled by the AGC")
    print(f"  {'pair':<13} {'sig mean':>8} {'sig std':>7} {'sig min':>7} {'spans':>7} {'noise mean':>10} "
          f"{'noise std':>9} {'noise max':>9}")
    detect = {}
    for i, pair in enumerate(pairs):
        got = parts[i * chunks:(i + 1) * chunks]
        level = (PEAK_ON[pair] + RES_ON[pair]) * LSB_PER_UNIT * SPAN
        stat = np.concatenate([span_sums(g[0] + g[1]) for g in got]) / level
        drop = SETTLE + symbols
        sig = stat[:, SETTLE + SPAN:drop].ravel()
        noise = stat[:, drop + SPAN - 1:].ravel()
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {sig.mean():8.2f} {sig.std():7.2f} {sig.min():7.2f} {sig.size:7d} "
              f"{noise.mean():10.2f} {noise.std():9.2f} {noise.max():9.2f}")

        # every alignment of the parts to the dropout start
        for k in FRACTIONS:
            times = []
            for a in range(PART):
                ends = np.arange(drop + a, stat.shape[1], PART)
                late = stat[:, ends] < k / 16.0
                first = np.where(late.any(axis=1), ends[np.argmax(late, axis=1)] - drop + 1, NEVER)
                times.append(first)
            times = np.concatenate(times)
            kept = stat[:, SETTLE + SPAN:drop:PART]
            detect[(pair, k)] = (int(np.sum(kept < k / 16.0)), kept.size, np.median(times), times.max(),
                                 np.mean(times > LIMIT))

    print(f"span ends every {PART} ticks, a span below k/16 is a loss, and the dropout starts at every alignment. "
          f"Worst is '-' when a dropout of {DROPOUT} symbols was not flagged")
    print(f"  {'pair':<13} {'k':>3} {'signal fails':>14} {'median':>7} {'worst':>6} {'late %':>7}")
    for pair in pairs:
        for k in FRACTIONS:
            fails, count, median, worst, late = detect[(pair, k)]
            worst = "-" if worst == NEVER else f"{worst:.0f}"
            print(f"  {cpm.PAIR_NAMES[pair]:<13} {k:3d} {fails:6d}/{count:<7d} {median:7.0f} {worst:>6} "
                  f"{100 * late:7.2f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
