#!/usr/bin/env python3
# ============================================================================
# ebn0_range.py : Eb/N0 span of float BER 1e-2 to 1e-6
# ============================================================================

import argparse
import math
import sys

import numpy as np

from pcpm_model import cpm, detect

STARTS = {0: 6.0, 1: 5.0, 2: 2.5}
STEP = 0.25
HIGH = 1e-2
LOW = 1e-6


def measure(pair, ebn0, max_bits, wanted_errors, seed):
    errors = 0
    bits = 0
    chunk = 100_000
    while bits < max_bits and errors < wanted_errors:
        e, b = detect.simulate(pair, ebn0, chunk, "reduced", seed + bits // chunk)
        errors += e
        bits += b
    return errors, bits


def log_erfc(x):
    return math.log10(max(math.erfc(x), 1e-300))


# Fit log10 BER = log10 a + log10 erfc(sqrt(b Eb/N0)) through the points with
# enough errors. The scale b is searched on a grid and a follows in closed
# form, because the fit is linear in log10 a.
def fit_tail(points):
    best = None
    for b in np.arange(0.05, 3.0, 0.0025):
        residual = [math.log10(ber) - log_erfc(math.sqrt(b * 10 ** (e / 10))) for e, ber in points]
        log_a = sum(residual) / len(residual)
        cost = sum((r - log_a) ** 2 for r in residual)
        if best is None or cost < best[0]:
            best = (cost, log_a, b)
    return best[1], best[2]


def solve_fit(log_a, b, target):
    low, high = 0.0, 30.0
    for _ in range(60):
        mid = (low + high) / 2
        if log_a + log_erfc(math.sqrt(b * 10 ** (mid / 10))) > math.log10(target):
            low = mid
        else:
            high = mid
    return (low + high) / 2


def main():
    parser = argparse.ArgumentParser(description="Eb/N0 span of float BER 1e-2 to 1e-6 per index pair")
    parser.add_argument("--pairs", default="0,1,2")
    parser.add_argument("--max-bits", type=int, default=2_000_000)
    parser.add_argument("--errors", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rule = "# " + "=" * 76
    print(rule)
    print("# ebn0_range.txt : float BER span 1e-2 to 1e-6 per index pair")
    print(rule)
    print(f"# Written by dv/model/ebn0_range.py --max-bits {args.max_bits} --errors {args.errors} --seed {args.seed}")
    print("# The 1e-2 edge is interpolated between measured points. The 1e-6 edge is")
    print("# extrapolated from a fit of a erfc(sqrt(b Eb/N0)) to the points with at")
    print("# least 20 errors, because 1e-6 is out of reach of a direct count.")
    print("# pair | Eb/N0 at 1e-2 | Eb/N0 at 1e-6 | fit log10 a | fit b")
    details = []
    for pair in [int(p) for p in args.pairs.split(",")]:
        points = []
        ebn0 = STARTS[pair]
        while True:
            errors, bits = measure(pair, ebn0, args.max_bits, args.errors, args.seed)
            ber = errors / bits
            details.append(f"#   pair {pair} {ebn0:6.2f} dB {errors:6d} errors in {bits:8d} bits, BER {ber:.3e}")
            print(details[-1], file=sys.stderr, flush=True)
            points.append((ebn0, errors, bits))
            if errors < 20:
                break
            ebn0 += STEP
        measured = [(e, n / b) for e, n, b in points]
        if measured[0][1] < HIGH:
            sys.exit(f"pair {pair}: first point {measured[0][0]} dB already below {HIGH}")
        high_edge = detect.ebn0_at_ber([e for e, _ in measured], [b for _, b in measured], HIGH)
        tail = [(e, n / b) for e, n, b in points if n >= 20 and n / b < HIGH]
        log_a, b = fit_tail(tail)
        low_edge = solve_fit(log_a, b, LOW)
        print(f"{pair} | {high_edge:.2f} | {low_edge:.2f} | {log_a:.4f} | {b:.4f}")
    print("# measured points")
    for line in details:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
