#!/usr/bin/env python3
# ============================================================================
# ber_impair.py : top-level BER with bad input against clean
# ============================================================================

import argparse
import concurrent.futures
import os
import sys

from ber_hw import FLOAT_POINTS, ber_of, known_issues, run_hardware, text_of

ALLOWED_RATIO = 2.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="build/impair")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--burst-seed", type=int, default=1001,
                        help="seed of the bursts' own generator, which keeps the noise that of the clean run")
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")

    # Same seed and bits, clean and with the bad-input channel
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for pair in args.pairs:
            for impaired in (False, True):
                build = os.path.join(args.build, "impaired" if impaired else "clean")
                os.makedirs(build, exist_ok=True)
                impair = f"+IMPAIR +BURST_SEED={args.burst_seed}"
                extra = template.replace("{args}", "{args} " + impair) if impaired else template
                future = pool.submit(run_hardware, extra, pair, FLOAT_POINTS[pair], args.bits,
                                     args.seed, 0, build)
                futures[future] = impaired
        for future in concurrent.futures.as_completed(futures):
            pair, _, _, result = future.result()
            runs[(pair, futures[future])] = result

    print(f"{'pair':>4} {'Eb/N0 dB':>9} {'clean BER':>10} {'bad-input BER':>14} {'ratio':>6} "
          f"{'losses':>7}  result")
    known = known_issues()
    failed = 0
    listed = 0
    for pair in args.pairs:
        clean = runs[(pair, False)]
        impaired = runs[(pair, True)]
        clean_ber = ber_of(clean)
        impaired_ber = ber_of(impaired)
        ratio = None
        if clean_ber and impaired_ber is not None:
            ratio = impaired_ber / clean_ber
        if not clean.get("locked") or not impaired.get("locked"):
            verdict = "no frame lock"
        elif not clean["ok"] or not impaired["ok"]:
            verdict = "count incomplete"
        elif impaired.get("losses", 0) != 0:
            verdict = "lock lost"
        elif ratio is None:
            verdict = "no clean errors to compare"
        else:
            verdict = "pass" if ratio <= ALLOWED_RATIO else "fail"
        if verdict != "pass" and f"ber-impair:pair{pair}" in known:
            verdict += " (known issue)"
            listed += 1
        elif verdict != "pass":
            failed += 1
        ratio_text = "-" if ratio is None else f"{ratio:.2f}"
        print(f"{pair:>4} {FLOAT_POINTS[pair]:9.2f} {text_of(clean_ber):>10} {text_of(impaired_ber):>14} "
              f"{ratio_text:>6} {impaired.get('losses', 0):>7}  {verdict}")

    if listed:
        print(f"known issues, not counted: {listed}")
    print(f"bad input: {len(args.pairs) - failed - listed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
