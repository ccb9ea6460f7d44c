#!/usr/bin/env python3
# ============================================================================
# analysis_ted.py : timing detector candidates and symbol information
# ============================================================================

import argparse
import sys

import numpy as np

import analysis_acq as acq

THRESHOLD_EBN0 = {0: 9.13, 1: 8.00, 2: 5.78}     # float BER 1e-3 points
CLEAN_EBN0     = 30.0
PHASES_DEG     = (-45.0, -22.5, 0.0, 22.5, 45.0)
OFFSETS        = (-1.5, -1.0, -0.75, -0.5, -0.25, 0.0, 0.25, 0.5, 0.75, 1.0, 1.5)
SLOPE_OFFSET   = 0.25                            # samples at 4 per symbol
WARM           = 64                              # symbols before collection
TRIALS         = 32
REF_SHIFT      = 3                               # reference average, 1/8 per symbol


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


def collect(pair, ebn0_db, offset, symbols, seed):
    """Decided Y and U over symbols after the PLL settles, timing held at offset."""
    rng = np.random.default_rng([seed, pair, int(1000 * offset) + 5000, int(10 * ebn0_db)])
    link = acq.Link(pair, TRIALS, symbols + WARM + 600, rng, ebn0_db, freq=0.0,
                    delay=offset, max_ramp=0.0)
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


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--symbols", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--detector", type=int, default=3, help="detector of the pattern table")
    parser.add_argument("--part", choices=("curves", "noise", "patterns", "all"), default="all")
    args = parser.parse_args(argv)
    for pair in args.pairs:
        if args.part in ("curves", "all"):
            s_curves(pair, args.symbols, args.seed)
        if args.part in ("noise", "all"):
            noise(pair, args.symbols, args.seed)
        if args.part in ("patterns", "all"):
            patterns(pair, args.detector, args.symbols, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
