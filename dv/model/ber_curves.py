#!/usr/bin/env python3
# ============================================================================
# ber_curves.py : float BER of the 16-state trellis and MLSD
# ============================================================================

import argparse
import multiprocessing
import sys

import numpy as np

from pcpm_model import chain, cpm, detect

GRIDS = {
    0: np.arange(6.0, 12.01, 0.5),
    1: np.arange(5.0, 11.01, 0.5),
    2: np.arange(2.0, 9.01, 0.5),
}
TARGET = 1e-3


def run_point(job):
    pair, detector, ebn0, bits, seed = job
    if detector == "fixed":
        errors, counted = chain.run(pair, ebn0, bits, seed)
    else:
        errors, counted = detect.simulate(pair, ebn0, bits, detector, seed)
    return pair, detector, ebn0, errors, counted


def main():
    parser = argparse.ArgumentParser(description="Float BER curves per index pair")
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--pairs", default="0,1,2")
    parser.add_argument("--smoke", action="store_true", help="20,000 bits, 1 dB steps")
    parser.add_argument("--point", type=float, help="print only the 16-state BER at this Eb/N0")
    args = parser.parse_args()

    if args.point is not None:
        for pair in [int(p) for p in args.pairs.split(",")]:
            errors, counted = detect.simulate(pair, args.point, args.bits, "reduced", args.seed)
            print(f"{pair} {args.point:.2f} {errors} {counted} {errors / counted:.4e}")
        return 0

    bits = 20000 if args.smoke else args.bits
    pairs = [int(p) for p in args.pairs.split(",")]
    jobs = []
    for pair in pairs:
        grid = GRIDS[pair][::2] if args.smoke else GRIDS[pair]
        for detector in ("reduced", "full", "fixed"):
            for ebn0 in grid:
                jobs.append((pair, detector, float(ebn0), bits, args.seed))

    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(run_point, jobs)

    # tables
    table = {}
    for pair, detector, ebn0, errors, counted in results:
        table.setdefault((pair, detector), []).append((ebn0, errors, counted))
    status = 0
    for pair in pairs:
        print(f"index pair {cpm.PAIR_NAMES[pair]}, {bits} bits per point, bit map 0x{cpm.BIT_MAP_DEFAULT:02X}")
        print(f"  {'Eb/N0 dB':>9} {'16-state BER':>13} {'256-state BER':>14} {'fixed-point BER':>16}")
        reduced = table[(pair, "reduced")]
        full = table[(pair, "full")]
        fixed = table[(pair, "fixed")]
        for (ebn0, er, cr), (_, ef, cf), (_, ex, cx) in zip(reduced, full, fixed):
            print(f"  {ebn0:9.1f} {er / cr:13.3e} {ef / cf:14.3e} {ex / cx:16.3e}")
        at_reduced = detect.ebn0_at_ber([r[0] for r in reduced], [r[1] / r[2] for r in reduced], TARGET)
        at_full = detect.ebn0_at_ber([r[0] for r in full], [r[1] / r[2] for r in full], TARGET)
        at_fixed = detect.ebn0_at_ber([r[0] for r in fixed], [r[1] / r[2] for r in fixed], TARGET)
        print(f"  BER 1e-3: 16-state {at_reduced:.2f} dB, 256-state {at_full:.2f} dB, "
              f"gap {at_reduced - at_full:.2f} dB; fixed-point MF, SSP and VIT {at_fixed:.2f} dB, "
              f"loss {at_fixed - at_reduced:.2f} dB")
        if np.isnan(at_reduced):
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
