#!/usr/bin/env python3
# ============================================================================
# analysis_ted.py : timing detector candidates and symbol information
# ============================================================================

import argparse
import sys

import numpy as np

import analysis_acq as acq
import analysis_clock as clock
from pcpm_model import cpm

THRESHOLD_EBN0 = {0: 9.13, 1: 8.00, 2: 5.78}     # float BER 1e-3 points
CLEAN_EBN0     = 30.0
PHASES_DEG     = (-45.0, -22.5, 0.0, 22.5, 45.0)
OFFSETS        = (-1.5, -1.0, -0.75, -0.5, -0.25, 0.0, 0.25, 0.5, 0.75, 1.0, 1.5)
SLOPE_OFFSET   = 0.25                            # samples at 4 per symbol
WARM           = 64                              # symbols before collection
TRIALS         = 32
PATTERN_SYMBOLS = 400                            # per trial, for the pattern table
REF_SHIFT      = 3                               # reference average, 1/8 per symbol
RTL_UNIT       = 6400.0                          # |Y_on| of 25,600 at the AGC reference over REF_LEVEL
ERR_SHIFT      = {0: 14, 1: 15, 2: 16}           # scale of P per index pair
SHIFTS         = {"TIM_ACQ": (3, 11), "TIM_TRK": (5, 13)}
DEPTHS         = (1, 2, 4)
FRAME_SYMBOLS  = 512                             # default frame, 1,024 bits
OPEN_IN_SYNC   = 13                              # strobes of the sync pattern the gate keeps open
COAST_SYMBOLS  = 400000
FILL           = (2, 3, 1, 0)                    # fill byte 0xB4 under the default bit map
FILL_OFFSETS   = tuple(np.arange(-2.0, 2.01, 0.25))
CLOCK_PPM      = 100.0


# ----------------------------------------------------------------------------
# Detectors, in units of the old detector at |Y_on| = REF_LEVEL
# ----------------------------------------------------------------------------
def reference(y_on, shift):
    """Mean of the earlier on-time correlations, R += (Y_on - R)/2^shift after each symbol."""
    ref = np.zeros_like(y_on)
    level = np.full(y_on.shape[0], acq.REF_LEVEL, dtype=complex)
    for n in range(y_on.shape[1]):
        ref[:, n] = level
        level = level + (y_on[:, n] - level) / 2 ** shift
    return ref


def detectors(y, phase, shift=REF_SHIFT):
    """Errors of the four candidates with every Y turned by phase."""
    turn = np.exp(1j * phase)
    y_on, y_e, y_l = y[0] * turn, y[1] * turn, y[2] * turn
    old = (y_l - y_e).real
    referenced = ((y_l - y_e) * np.conj(y_on)).real / acq.REF_LEVEL
    noncoherent = (np.abs(y_l) ** 2 - np.abs(y_e) ** 2) / (2 * acq.REF_LEVEL)
    averaged = ((y_l - y_e) * np.conj(reference(y_on, shift))).real / acq.REF_LEVEL
    return np.stack([old, referenced, noncoherent, averaged])[:, :, WARM:]


NAMES = ("Re(Yl-Ye)", "Re((Yl-Ye)Yon*)", "|Yl|^2-|Ye|^2", "Re((Yl-Ye)R*)")


def collect(pair, ebn0_db, offset, symbols, seed, payload=None):
    """Decided Y and U over symbols after the PLL settles, timing held at offset.
    A payload repeats its symbols in place of random data."""
    rng = np.random.default_rng([seed, pair, int(1000 * offset) + 5000, int(10 * ebn0_db)])
    link = acq.Link(pair, TRIALS, symbols + WARM + 600, rng, ebn0_db, freq=0.0,
                    delay=offset, max_ramp=0.0)
    if payload is not None:
        count = link.x.shape[1]
        for b in range(TRIALS):
            link.data[b] = np.resize(np.asarray(payload), link.data.shape[1])
            link.x[b] = cpm.modulate(link.data[b], pair, acq.OVERSAMPLE, 0, link.t0, num_samples=count)
            link.x[b] *= np.exp(2j * np.pi * rng.random())
    rx = acq.Receiver(link)
    loops = acq.Loops(rx, fll=False, timing=False)
    ys, us = [], []
    for j in range(512 + WARM + symbols):
        z = rx.step()
        y, u = rx.decided()
        loops.update(z, y, j >= acq.TENT_DEPTH + 2)
        if j >= 512:
            ys.append(y)
            us.append(u)
    return np.stack(ys, axis=-1), np.stack(us, axis=-1)


# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
def s_curves(pair, symbols, seed):
    print(f"S-curves, pair {pair}, {CLEAN_EBN0:.0f} dB, mean error per carrier phase error (deg)")
    print("  offset  detector            " + "".join(f"{p:>9.1f}" for p in PHASES_DEG))
    for offset in OFFSETS:
        y, _ = collect(pair, CLEAN_EBN0, offset, symbols, seed)
        for k, name in enumerate(NAMES):
            row = [detectors(y, np.radians(p))[k].mean() for p in PHASES_DEG]
            print(f"  {offset:6.2f}  {name:18s}" + "".join(f"{v:9.3f}" for v in row))


def noise(pair, symbols, seed):
    """Slope from +-SLOPE_OFFSET and spread at zero offset, threshold Eb/N0."""
    ebn0 = THRESHOLD_EBN0[pair]
    y0, _ = collect(pair, ebn0, 0.0, symbols, seed)
    yp, _ = collect(pair, ebn0, SLOPE_OFFSET, symbols, seed)
    ym, _ = collect(pair, ebn0, -SLOPE_OFFSET, symbols, seed)
    print(f"Noise, pair {pair}, {ebn0} dB")
    print("  detector            slope/sample  std     std/slope (samples)")
    for k, name in enumerate(NAMES):
        slope = (detectors(yp, 0.0)[k].mean() - detectors(ym, 0.0)[k].mean()) / (2 * SLOPE_OFFSET)
        spread = detectors(y0, 0.0)[k].std()
        print(f"  {name:18s}  {slope:12.3f}  {spread:6.3f}  {spread / abs(slope):8.3f}")
    for shift in (1, 2, 4):
        slope = (detectors(yp, 0.0, shift)[3].mean() - detectors(ym, 0.0, shift)[3].mean()) / (2 * SLOPE_OFFSET)
        spread = detectors(y0, 0.0, shift)[3].std()
        print(f"  {'R, k = ' + str(shift):18s}  {slope:12.3f}  {spread:6.3f}  {spread / abs(slope):8.3f}")


def patterns(pair, detector, symbols, seed):
    """Slope per decided pattern. y[n] belongs to U[n], the later symbol of its pair."""
    yp, up = collect(pair, CLEAN_EBN0, SLOPE_OFFSET, symbols, seed)
    ym, um = collect(pair, CLEAN_EBN0, -SLOPE_OFFSET, symbols, seed)
    total = (detectors(yp, 0.0)[detector].mean() - detectors(ym, 0.0)[detector].mean())
    print(f"Slope per pattern, pair {pair}, detector {NAMES[detector]}, relative to the mean")
    for name, lags in (("U(n-2) U(n-1) U(n)", (-2, -1, 0)), ("U(n-1) U(n) U(n+1)", (-1, 0, 1)),
                       ("class of U(n-2)..U(n+1)", None)):
        print(f"  {name}")
        table = {}
        for y, u, sign in ((yp, up, 1), (ym, um, -1)):
            e = detectors(y, 0.0)[detector][:, 2:-2]
            u = u[:, WARM:]
            n = u.shape[1]
            if lags is None:
                a, b, c, d = (u[:, 2 + s:n - 2 + s] for s in (-2, -1, 0, 1))
                key = (a == b) * 1 + (b == c) * 2 + (c == d) * 4 + (a == c) * 8 + (b == d) * 16
            else:
                key = sum(u[:, 2 + s:n - 2 + s] * 4 ** i for i, s in enumerate(lags))
            for k in np.unique(key):
                table.setdefault(int(k), [[], []])[sign < 0].append(e[key == k])
        for k in sorted(table):
            plus, minus = (np.concatenate(v) for v in table[k])
            if len(plus) < 20 or len(minus) < 20:
                continue
            ratio = (plus.mean() - minus.mean()) / total
            if lags is None:
                label = " ".join(f for f, bit in zip(("a=b", "b=c", "c=d", "a=c", "b=d"), range(5))
                                 if k >> bit & 1) or "none"
            else:
                label = " ".join(str(k >> (2 * i) & 3) for i in range(3))
            print(f"    {label:24s} {ratio:7.3f}  ({len(plus) + len(minus)})")


def periodic(pair, symbols, seed):
    """Mean referenced error on the fill at each held offset, and its stable points."""
    means = []
    for offset in FILL_OFFSETS:
        y, _ = collect(pair, CLEAN_EBN0, offset, symbols, seed, FILL)
        means.append(detectors(y, 0.0)[3].mean())
    print(f"Fill (a, b, -a, -b), pair {pair}, {CLEAN_EBN0:.0f} dB, referenced error over |Y_on| "
          "at offsets " + " ".join(f"{o:+g}" for o in FILL_OFFSETS))
    print("  " + " ".join(f"{m:+6.3f}" for m in means))
    stable = []
    for k in range(len(means) - 1):
        if means[k] > 0.0 >= means[k + 1]:
            lo, hi = FILL_OFFSETS[k], FILL_OFFSETS[k + 1]
            stable.append(lo + (hi - lo) * means[k] / (means[k] - means[k + 1]))
    print("  stable points (samples): " + " ".join(f"{p:+.2f}" for p in stable))


# ----------------------------------------------------------------------------
# Loop gains, phase margins and coasting
# ----------------------------------------------------------------------------
def slopes(pair, symbols, seed):
    """Slope of the chosen detector per sample at the threshold and at 30 dB, and std/slope."""
    out = {}
    for ebn0 in (THRESHOLD_EBN0[pair], CLEAN_EBN0):
        yp, _ = collect(pair, ebn0, SLOPE_OFFSET, symbols, seed)
        ym, _ = collect(pair, ebn0, -SLOPE_OFFSET, symbols, seed)
        y0, _ = collect(pair, ebn0, 0.0, symbols, seed)
        slope = abs(detectors(yp, 0.0)[3].mean() - detectors(ym, 0.0)[3].mean()) / (2 * SLOPE_OFFSET)
        out[ebn0] = (slope, detectors(y0, 0.0)[3].std() / slope)
    return out


def rtl_slope(pair, slope, ebn0):
    """K_e in LSB of e per sample, with the AGC signal share g at the input rate."""
    g = clock.agc_level(ebn0)
    return RTL_UNIT ** 2 * g * g * acq.REF_LEVEL * slope / 2 ** ERR_SHIFT[pair], g


def phase_margin(kp, ki, delay):
    """Discrete PI loop, delay symbols from an instant to the step that it
    corrects, the instant integrating the step. Degrees."""
    w = np.linspace(1e-5, np.pi, 200000)
    z = np.exp(1j * w)
    loop = (kp + ki / (1 - 1 / z)) * z ** (-delay) / (1 - 1 / z)
    cross = np.nonzero(np.abs(loop) < 1.0)[0]
    if len(cross) == 0:
        return float("nan")
    return float(np.degrees(np.angle(loop[cross[0]])) + 180.0) % 360.0


def coast(kp, ki, sigma, delay, payload, rng):
    """Linear tracking loop on noise of sigma samples per strobe. Returns the
    rms rate jitter of I, and the rms and largest instant error, in samples."""
    drift = CLOCK_PPM * 1e-6 * acq.SPS
    tau, integ = 0.0, drift
    history = [0.0] * delay
    noise = rng.standard_normal(COAST_SYMBOLS) * sigma
    taus = np.zeros(COAST_SYMBOLS)
    rates = np.zeros(COAST_SYMBOLS)
    for n in range(COAST_SYMBOLS):
        open_strobe = payload == "random" or n % FRAME_SYMBOLS < OPEN_IN_SYNC
        e = history[n % delay] + noise[n] if open_strobe else 0.0
        integ += ki * e
        history[n % delay] = tau
        tau += drift - (kp * e + integ)
        taus[n] = tau
        rates[n] = integ
    keep = slice(COAST_SYMBOLS // 10, None)
    return (float(np.std(rates[keep])), float(np.sqrt(np.mean(taus[keep] ** 2))),
            float(np.max(np.abs(taus[keep]))))


def margins(pair, symbols, seed):
    table = slopes(pair, symbols, seed)
    print(f"Gains, pair {pair}, error scale 2^-{ERR_SHIFT[pair]}")
    print("  Eb/N0    g     K_e    register  K_p      K_i       margin at depth " +
          " ".join(str(d) for d in DEPTHS))
    for ebn0, (slope, _) in table.items():
        k_e, g = rtl_slope(pair, slope, ebn0)
        for name, (kp, ki) in SHIFTS.items():
            gain_p, gain_i = k_e * 2.0 ** (-14 - kp), k_e * 2.0 ** (-14 - ki)
            pm = [phase_margin(gain_p, gain_i, d + 5) for d in DEPTHS]
            print(f"  {ebn0:5.2f}  {g:5.3f}  {k_e:6.0f}  {name}   {gain_p:7.4f}  {gain_i:8.2e}  " +
                  "  ".join(f"{m:5.1f}" for m in pm))
    slope, sigma = table[THRESHOLD_EBN0[pair]]
    k_e, _ = rtl_slope(pair, slope, THRESHOLD_EBN0[pair])
    kp, ki = SHIFTS["TIM_TRK"]
    rng = np.random.default_rng([seed, pair, 11])
    print(f"Coasting, pair {pair}, tracking pair at {THRESHOLD_EBN0[pair]} dB, depth 2, "
          f"{sigma:.3f} samples per strobe")
    for payload in ("random", "constant"):
        rate, rms, peak = coast(k_e * 2.0 ** (-14 - kp), k_e * 2.0 ** (-14 - ki), sigma, 6, payload, rng)
        print(f"  {payload:9s} I jitter {rate:.2e} samples/symbol, instant rms {rms:.3f}, "
              f"largest {peak:.3f} samples")


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--symbols", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--detector", type=int, default=3, help="detector of the pattern table")
    parser.add_argument("--part", choices=("curves", "noise", "patterns", "margins", "periodic", "all"),
                        default="all")
    args = parser.parse_args(argv)
    for pair in args.pairs:
        if args.part in ("curves", "all"):
            s_curves(pair, args.symbols, args.seed)
        if args.part in ("noise", "all"):
            noise(pair, args.symbols, args.seed)
        if args.part in ("patterns", "all"):
            patterns(pair, args.detector, PATTERN_SYMBOLS, args.seed)
        if args.part in ("margins", "all"):
            margins(pair, args.symbols, args.seed)
        if args.part in ("periodic", "all"):
            periodic(pair, args.symbols, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
