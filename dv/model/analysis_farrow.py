#!/usr/bin/env python3
# ============================================================================
# analysis_farrow.py : folded-noise loss of an unfiltered cubic Farrow
# ============================================================================

import argparse
import sys

import numpy as np

from pcpm_model import channel, cpm, detect, rsmp

SPS = 4
INPUT_SPS = 7.9
REVIEW_CLAIM = 1.4                 # loss claimed, dB


def lagrange_taps(mu):
    """Cubic Lagrange weights of samples i-1, i, i+1, i+2 at i + mu."""
    return np.stack([
        -mu * (mu - 1) * (mu - 2) / 6.0,
        (mu + 1) * (mu - 1) * (mu - 2) / 2.0,
        -(mu + 1) * mu * (mu - 2) / 2.0,
        (mu + 1) * mu * (mu - 1) / 6.0,
    ], axis=-1)


def catmull_rom_taps(mu):
    """Cubic convolution with a = -1/2, same sample order."""
    mu2, mu3 = mu * mu, mu * mu * mu
    return np.stack([
        (-mu3 + 2 * mu2 - mu) / 2.0,
        (3 * mu3 - 5 * mu2 + 2) / 2.0,
        (-3 * mu3 + 4 * mu2 + mu) / 2.0,
        (mu3 - mu2) / 2.0,
    ], axis=-1)


def half_band(samples):
    """The resampler's half-band in filter mode, in floating point."""
    taps = np.zeros(15)
    taps[7] = 0.5
    for j, h in rsmp.HB_TAPS.items():
        taps[7 - j] = taps[7 + j] = h / 65536.0
    return np.convolve(samples, taps)[7:7 + len(samples)]


KERNELS = {"Lagrange": lagrange_taps, "Catmull-Rom": catmull_rom_taps}


def farrow(samples, positions, kernel=lagrange_taps):
    base = np.floor(positions).astype(np.int64)
    taps = kernel(positions - base)
    out = np.zeros(len(positions), dtype=complex)
    for j in range(4):
        out += taps[:, j] * samples[np.clip(base - 1 + j, 0, len(samples) - 1)]
    return out


def decided_correlations(samples, pair, data):
    """Z of the transmitted pair in every interval, first intervals dropped."""
    z = detect.reduced_correlations(samples, pair)
    n = np.arange(4, len(z) - 1)
    return z[n, data[n - 1], data[n]]


def loss_db(pair, input_sps, symbols, rng, repeats=8, kernel=lagrange_taps, prefilter=False):
    """MF-output SNR loss against white noise at 4 sps of the same N0.

    Each repeat draws a new input sampling phase, so ratios whose
    interpolation phases repeat (6.0 sps) are averaged over phases too.
    """
    acc = np.zeros(6)
    for _ in range(repeats):
        data = cpm.random_symbols(symbols // repeats, rng)
        outputs = SPS * (len(data) - 8)
        shift = rng.random()
        positions = (detect.first_sample() + np.arange(outputs) / SPS) * input_sps + shift

        # unfiltered resampler path, Es/N0 = 0 dB
        x_in = cpm.modulate(data, pair, input_sps, 0, -shift / input_sps,
                            num_samples=int(positions[-1]) + 4)
        w_in = np.sqrt(input_sps) * channel.box_muller(len(x_in), rng)
        if prefilter:
            x_in, w_in = half_band(x_in), half_band(w_in)
        zs = decided_correlations(farrow(x_in, positions, kernel), pair, data)
        zn = decided_correlations(farrow(w_in, positions, kernel), pair, data)

        # ideal 4-sps samples with band-limited white noise
        x_ref = cpm.modulate(data, pair, SPS, 0, detect.first_sample(), num_samples=outputs)
        w_ref = np.sqrt(SPS) * channel.box_muller(outputs, rng)
        zs_ref = decided_correlations(x_ref, pair, data)
        zn_ref = decided_correlations(w_ref, pair, data)

        mu = positions - np.floor(positions)
        acc += [np.mean(np.abs(zs) ** 2), np.mean(np.abs(zn) ** 2), np.mean(np.abs(zs_ref) ** 2),
                np.mean(np.abs(zn_ref) ** 2), np.mean(np.sum(kernel(mu) ** 2, axis=1)), 0.0]
    sig, noise, sig_ref, noise_ref, gain, _ = acc / repeats
    loss = 10 * np.log10((sig_ref / noise_ref) / (sig / noise))
    white = 10 * np.log10(input_sps / SPS * gain)
    return loss, 10 * np.log10(sig_ref / sig), white


def main():
    parser = argparse.ArgumentParser(description="Farrow folded-noise loss")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--smoke", action="store_true")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    symbols = 8000 if args.smoke else 80000

    print(f"cubic Farrow to {SPS} sps, matched-filter output SNR loss against white noise at {SPS} sps")
    print(f"  {'pair':<13} {'input sps':>9} {'kernel':>12} {'half-band':>9} {'loss dB':>8} {'signal dB':>9} "
          f"{'white est dB':>12}")
    losses = []
    for pair in cpm.INDEX_PAIRS:
        for input_sps, name, prefilter in ((INPUT_SPS, "Lagrange", False), (INPUT_SPS, "Catmull-Rom", False),
                                           (INPUT_SPS, "Catmull-Rom", True), (6.0, "Catmull-Rom", False),
                                           (5.0, "Catmull-Rom", False)):
            loss, signal, white = loss_db(pair, input_sps, symbols, rng, kernel=KERNELS[name], prefilter=prefilter)
            if input_sps == INPUT_SPS and name == "Lagrange":
                losses.append(loss)
            print(f"  {cpm.PAIR_NAMES[pair]:<13} {input_sps:9.1f} {name:>12} {'filter' if prefilter else 'none':>9} "
                  f"{loss:8.2f} {signal:9.2f} {white:12.2f}")
    worst = max(losses)
    verdict = "confirmed" if abs(worst - REVIEW_CLAIM) <= 0.3 else "not confirmed"
    print(f"verdict: claim of about {REVIEW_CLAIM} dB at {INPUT_SPS} sps {verdict}, "
          f"measured {min(losses):.2f} to {worst:.2f} dB with a Lagrange cubic over the three pairs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
