#!/usr/bin/env python3
# ============================================================================
# analysis_search.py : noncoherent symbol-phase search separation
# ============================================================================

import argparse
import sys

import numpy as np

from pcpm_model import channel, cpm, detect, waveforms

SPS = 4
DWELL = 128
ESN0_DB = 10.0
REVIEW_CLAIM = 0.4                 # separation claimed, %


def search_metric(z):
    """Largest |Re| + |Im| over the 16 pairs, per symbol."""
    return np.max(np.abs(z.real) + np.abs(z.imag), axis=(-2, -1))


def trial(pair, rng, noise):
    """Dwell averages for sample shifts 0..3 and both hypotheses."""
    symbols = DWELL + 4
    data = cpm.random_symbols(symbols, rng)
    x = cpm.modulate(data, pair, SPS, 0, detect.first_sample(), num_samples=SPS * symbols)
    x = x * np.exp(2j * np.pi * rng.random())
    x = x + noise * channel.box_muller(len(x), rng)
    d = waveforms.derotate_ramp(x, pair)
    out = np.zeros((SPS, 2))
    for shift in range(SPS):
        for hyp in range(2):
            banks = (np.arange(symbols) + hyp) % 2
            z = waveforms.bank_correlations(d, pair, banks, shift)[2:2 + DWELL]
            out[shift, hyp] = search_metric(z).mean()
    return out


def main():
    parser = argparse.ArgumentParser(description="Symbol-phase search metric separation")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--smoke", action="store_true")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    trials = 200 if args.smoke else args.trials
    clean_trials = 20 if args.smoke else 200
    noise = np.sqrt(SPS / 10.0 ** (ESN0_DB / 10.0))

    print(f"search metric over {DWELL} symbols, Es/N0 {ESN0_DB:.0f} dB, random carrier phase, {trials} trials")
    print(f"  {'pair':<13} {'shift':>5} {'hyp':>4} {'mean':>8} {'std':>7} {'sep %':>7} {'scatter %':>9}")
    worst_ratio = np.inf
    worst_pick = 1.0
    for pair in cpm.INDEX_PAIRS:
        runs = np.array([trial(pair, rng, noise) for _ in range(trials)])
        mean = runs.mean(axis=0)
        std = runs.std(axis=0)
        right = mean[0, 0]
        for shift in range(SPS):
            for hyp in range(2):
                sep = 100.0 * (right - mean[shift, hyp]) / right
                print(f"  {cpm.PAIR_NAMES[pair]:<13} {shift:5d} {'AB'[hyp]:>4} {mean[shift, hyp]:8.4f} "
                      f"{std[shift, hyp]:7.4f} {sep:7.2f} {100.0 * std[shift, hyp] / right:9.2f}")
        clean = np.array([trial(pair, rng, 0.0) for _ in range(clean_trials)]).mean(axis=0)
        clean_sep = 100.0 * (clean[0, 0] - np.max(np.delete(clean.reshape(-1), 0))) / clean[0, 0]
        print(f"  {cpm.PAIR_NAMES[pair]:<13} noise-free: right {clean[0, 0]:.4f}, closest wrong {clean_sep:.2f}% below")
        flat = runs.reshape(trials, -1)
        picked = np.mean(np.argmax(flat, axis=1) == 0)
        phase_picked = np.mean(np.argmax(runs.max(axis=2), axis=1) == 0)
        wrong = np.delete(mean.reshape(-1), 0)
        closest = np.max(wrong)
        ratio = (right - closest) / std[0, 0]
        worst_ratio = min(worst_ratio, ratio)
        worst_pick = min(worst_pick, phase_picked)
        print(f"  {cpm.PAIR_NAMES[pair]:<13} closest wrong {100 * (right - closest) / right:.2f}% below, "
              f"{ratio:.1f} scatter; right phase chosen {100 * phase_picked:.1f}%, "
              f"right phase and hypothesis {100 * picked:.1f}%")

    verdict = "refuted" if worst_ratio > 3.0 else "confirmed"
    print(f"verdict: claim of a 0.4% separation lost in the scatter {verdict}; the worst pair separates "
          f"the right phase by {worst_ratio:.1f} times the scatter and picks it in {100 * worst_pick:.1f}% of trials")
    return 0


if __name__ == "__main__":
    sys.exit(main())
