#!/usr/bin/env python3
# ============================================================================
# analysis_fll.py : FLL self-noise and S-curve from random data
# ============================================================================

import argparse
import sys

import numpy as np

from pcpm_model import channel, cpm, nco, waveforms

SPS = 4
WINDOW_SYMBOLS = 1012
REVIEW_CLAIM = {0: 1.0, 2: 2.1}      # rms error claimed, % of symbol rate


def discriminator(samples, pair):
    """Im of the lag product of ramp-derotated samples, ramp step added back."""
    derotated = waveforms.derotate_ramp(samples, pair)
    lag = derotated[1:] * np.conj(derotated[:-1])
    lag = lag * np.exp(1j * waveforms.ramp_radians(pair))
    return lag.imag


def data_signal(pair, symbols, rng):
    data = cpm.random_symbols(symbols, rng)
    x = cpm.modulate(data, pair, SPS, 0, rng.random(), num_samples=SPS * (symbols - 1))
    return x * np.exp(2j * np.pi * rng.random())


def s_curve(x, pair, freqs):
    """Mean output at each offset, the same data reused for every point."""
    return np.array([discriminator(channel.carrier(x, SPS, f), pair).mean() for f in freqs])


def zero_slope(x, pair):
    """Slope at zero, E[cos] of the data phase step times 2 pi / SPS.

    Data self-noise swamps a finite-difference slope, so the slope is taken
    from the mean of the real part, which sets the gain of the sine law.
    """
    derotated = waveforms.derotate_ramp(x, pair)
    lag = derotated[1:] * np.conj(derotated[:-1]) * np.exp(1j * waveforms.ramp_radians(pair))
    return float(np.mean(lag.real)) * 2 * np.pi / SPS


def self_noise(x, pair, windows):
    """Block averages of the discriminator over WINDOW_SYMBOLS symbols."""
    d = discriminator(x, pair)[:windows * WINDOW_SYMBOLS * SPS]
    return d.reshape(windows, -1).mean(axis=1)


# ----------------------------------------------------------------------------
# Lag-product FLL of the original plan
# ----------------------------------------------------------------------------
FLL_GAIN = 12
LOOP_DELAY = 4             # samples from the last sample of a symbol to the step that takes its E
MASK32 = (1 << 32) - 1
SINE = [int(v) for v in np.round(32767 * np.sin((np.arange(64) + 0.5) * 2 * np.pi / 256))]


def sat(value, bits):
    top = 1 << (bits - 1)
    return max(-top, min(top - 1, value))


def sincos(theta):
    p = (theta >> 24) & 0xFF
    quadrant, k = p >> 6, p & 63
    a, b = SINE[63 - k], SINE[k]
    return ((a, b), (-b, a), (-a, -b), (b, -a))[quadrant]


def derotate(i, q, theta):
    c, s = sincos(theta)
    return sat((i * c + q * s + (1 << 14)) >> 15, 16), sat((q * c - i * s + (1 << 14)) >> 15, 16)


def fll_loop(x, pair, gain=FLL_GAIN):
    """Frequency word per sample of the integer FLL closed through the NCO.

    Every sample is derotated by the top byte of the phase accumulator, whose
    step is F plus the mean ramp. The lag product of successive outputs,
    turned back by the ramp step, is summed over the four samples of a
    symbol into E, and F takes (E << 20) >> G after LOOP_DELAY samples.
    """
    ramp = cpm.ramp_step(pair)
    angle = 2 * np.pi * ramp / 256.0
    ramp_cos, ramp_sin = int(round(32767 * np.cos(angle))), int(round(32767 * np.sin(angle)))
    freq = acc = 0
    prev = (0, 0)
    total = 0
    pending = {}
    words = np.zeros(len(x))
    for j, v in enumerate(x):
        if j in pending:
            freq = sat(freq + pending.pop(j), 32)
        yi, yq = derotate(int(round(v.real)), int(round(v.imag)), acc)
        acc = (acc + freq + (ramp << 24)) & MASK32
        z_re = sat((yi * prev[0] + yq * prev[1] + (1 << 13)) >> 14, 16)
        z_im = sat((yq * prev[0] - yi * prev[1] + (1 << 13)) >> 14, 16)
        total += (z_im * ramp_cos + z_re * ramp_sin + (1 << 14)) >> 15
        prev = (yi, yq)
        if j % SPS == SPS - 1:
            pending[j + LOOP_DELAY] = sat((total << 20) >> gain, 32)
            total = 0
        words[j] = freq
    return words


def closed_loop(pair, symbols, rng, offset=0.015, amplitude=6400):
    """Mean error and rms of F after the pull-in, % of Rs."""
    count = SPS * symbols
    data = cpm.random_symbols(symbols, rng)
    x = amplitude * cpm.modulate(data, pair, SPS, 0, rng.random(), num_samples=count)
    x = channel.carrier(x, SPS, offset, 0.0, 2 * np.pi * rng.random())
    settled = fll_loop(x, pair)[count // 3::4] / 2.0 ** 32 * SPS * 100.0
    return settled.mean() - 100.0 * offset, settled.std()


def main():
    parser = argparse.ArgumentParser(description="FLL data noise and S-curve")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--smoke", action="store_true")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    windows = 100 if args.smoke else 1000
    curve_symbols = 20000 if args.smoke else 100000
    freqs = np.linspace(-0.03, 0.03, 13)

    print(f"FLL self-noise, {WINDOW_SYMBOLS}-symbol block average, no channel noise")
    print(f"  {'pair':<13} {'slope /Rs':>10} {'fit +-3%':>10} {'rms out':>10} {'rms err %Rs':>12} {'claim':>7}")
    worst = 0.0
    rows = {}
    for pair in cpm.INDEX_PAIRS:
        x = data_signal(pair, windows * WINDOW_SYMBOLS + 2, rng)
        curve = s_curve(x[:curve_symbols * SPS], pair, freqs)
        slope = zero_slope(x, pair)
        fit = np.polyfit(freqs, curve, 1)[0]
        averages = self_noise(x, pair, windows)
        rms = np.std(averages) / slope * 100.0
        rows[pair] = (slope, fit, curve, rms)
        claim = REVIEW_CLAIM.get(pair)
        claim_text = f"{claim:.1f}" if claim is not None else "-"
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {slope:10.4f} {fit:10.4f} "
              f"{np.std(averages):10.2e} {rms:12.3f} {claim_text:>7}")

    print("FLL S-curve, mean discriminator output against offset (% of Rs)")
    print("  " + f"{'offset %':>9}" + "".join(f" {cpm.PAIR_NAMES[p]:>13}" for p in cpm.INDEX_PAIRS))
    for i, f in enumerate(freqs):
        print("  " + f"{100 * f:9.1f}" + "".join(f" {rows[p][2][i]:13.5f}" for p in cpm.INDEX_PAIRS))
    kp = 2 * np.pi * 25600 * 2.0 ** (-18 - nco.NcoControls().pll_kp_acq)
    pll_range = 100.0 * kp / (2 * np.pi)
    loop_symbols = 1500 if args.smoke else 6000
    print(f"closed FLL at G = {FLL_GAIN}, +1.5% offset, last two thirds of "
          f"{loop_symbols} symbols")
    print(f"  {'pair':<13} {'mean %Rs':>9} {'rms %Rs':>8}")
    loop_rms = []
    for pair in cpm.INDEX_PAIRS:
        bias, rms = closed_loop(pair, loop_symbols, rng)
        loop_rms.append(rms)
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {bias:9.3f} {rms:8.3f}")
    print(f"  PLL lock-in range at the acquisition gains, about Kp / 2 pi: {pll_range:.2f}% of Rs")

    positive = all(rows[p][0] > 0 for p in cpm.INDEX_PAIRS)
    monotonic = all(np.all(np.diff(rows[p][2]) > 0) for p in cpm.INDEX_PAIRS)
    print("  slope at zero: " + ", ".join(f"{cpm.PAIR_NAMES[p]} {rows[p][0]:+.4f}" for p in cpm.INDEX_PAIRS))

    agree = all(abs(rows[p][3] - c) <= 0.25 * c for p, c in REVIEW_CLAIM.items())
    verdict = "confirmed" if agree else "not confirmed"
    print(f"verdict: data-noise figures {verdict} ("
          + ", ".join(f"{cpm.PAIR_NAMES[p]} {rows[p][3]:.2f}% against {c:.1f}%" for p, c in REVIEW_CLAIM.items())
          + f"); S-curve slope positive at zero: {positive}, monotonic over +-3%: {monotonic}; "
          f"closed-loop rms {min(loop_rms):.2f} to {max(loop_rms):.2f}% exceeds the PLL lock-in range "
          f"of {pll_range:.2f}%: {min(loop_rms) > pll_range}")
    return 0 if positive else 1


if __name__ == "__main__":
    sys.exit(main())
