#!/usr/bin/env python3
# ============================================================================
# ber_impair.py : top-level BER with bad input against clean
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import sys

import cores
import known_issues as known_list
from ber_hw import FLOAT_POINTS, ber_of, known_issues, run_hardware, text_of

ALLOWED_RATIO = 2.0
LONG_BURSTS = 480          # bursts per pair that the long run must pass
BOUND_FILE = os.path.join(os.path.dirname(__file__), "..", "dv", "model", "bursts_bound.txt")
BURST_LINE = re.compile(r"^impair: bursts (\d+) clipped (\d+) samples (\d+) symbols (\d+)\s*$", re.M)
BURST_PERIOD = 5000        # symbols between the bursts of the bad-input channel
LONG_SEEDS = list(range(1, 25))
RATES = {"top": "", "mid": "+RATE=mid", "low": "+RATE=low"}


# Bursts and symbols of the count of a bad-input run
def bursts_of(result):
    with open(result["log"], errors="replace") as log:
        found = BURST_LINE.findall(log.read())
    if not found:
        return None, None
    return int(found[-1][0]), int(found[-1][3])


# Float erasure bound of each pair, written by make analysis on the channel
# of these runs
def erasure_bounds(path=BOUND_FILE):
    bounds = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    bounds[int(fields[0])] = float(fields[1])
    return bounds


def verdict_of(clean_runs, impaired_runs, ratio, losses, clean_losses=0):
    """Verdict of a pair, with the kind of its miss for the known-issue figure."""
    if not all(r.get("locked") for r in clean_runs + impaired_runs):
        return "no frame lock", None
    if not all(r["ok"] for r in clean_runs + impaired_runs):
        return "count incomplete", None
    if losses != 0:
        return "lock lost", "lost"
    if clean_losses != 0:
        return "clean lock lost", None
    if ratio is None:
        return "no clean errors to compare", None
    return ("pass" if ratio <= ALLOWED_RATIO else "fail"), "ratio"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--rate", choices=sorted(RATES), default="top")
    parser.add_argument("--long", action="store_true",
                        help="bad-input runs alone on seeds 1 to 24, counting losses of lock over the bursts")
    parser.add_argument("--build", default="build/impair")
    parser.add_argument("--reuse", help="build folder of make ber-hw, whose runs at the float point "
                        "are the clean runs here")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--burst-offset", type=int, default=1000,
                        help="the bursts' own generator is seeded with the seed plus this, which keeps "
                             "the noise that of the clean run")
    parser.add_argument("--impair", choices=("all", "clip", "dc", "bursts"), default="all",
                        help="impairments of the bad-input runs: all three, or one alone against clean")
    args = parser.parse_args()
    cores.setup(args.jobs)

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")
    seeds = LONG_SEEDS if args.long else args.seeds
    modes = (True,) if args.long else (False, True)
    rate_args = RATES[args.rate]
    key = "ber-impair" + ("" if args.rate == "top" else f":{args.rate}") + (":long" if args.long else "")
    key += "" if args.impair == "all" else f":{args.impair}"

    # Same seed and bits, clean and with the bad-input channel
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for pair in args.pairs:
            for seed in seeds:
                for impaired in modes:
                    build = os.path.join(args.build, args.rate,
                                         ("impaired" if args.impair == "all" else args.impair)
                                         if impaired else "clean")
                    os.makedirs(build, exist_ok=True)
                    extra = rate_args
                    if impaired:
                        extra += " +IMPAIR" if args.impair == "all" else f" +IMPAIR={args.impair}"
                        extra += f" +BURST_SEED={seed + args.burst_offset}"
                    command = template.replace("{args}", "{args} " + extra) if extra else template
                    reuse = args.reuse if not extra else None
                    future = pool.submit(run_hardware, command, pair, FLOAT_POINTS[pair], args.bits,
                                         seed, 0, build, reuse)
                    futures[future] = impaired
        for future in concurrent.futures.as_completed(futures):
            pair, _, seed, result = future.result()
            runs[(pair, seed, futures[future])] = result

    known = known_issues()
    bounds = erasure_bounds()
    failed = 0
    listed = 0
    notes = []
    print(f"rate {args.rate}, seeds {seeds[0]} to {seeds[-1]}" if args.long else
          f"rate {args.rate}, seeds {' '.join(str(s) for s in seeds)}")
    print(f"ratio: bad-input BER over clean BER, target at most {ALLOWED_RATIO:.2f}; losses: bad-input run, "
          f"then clean run")
    print(f"{'pair':>4} {'seed':>4} {'Eb/N0 dB':>9} {'clean BER':>10} {'bad-input BER':>14} {'ratio':>6} "
          f"{'bursts':>7} {'losses':>7}  result")
    for pair in args.pairs:
        clean_errors = clean_bits = bad_errors = bad_bits = 0
        bursts = losses = clean_losses = symbols = 0
        counted = True
        for seed in seeds:
            impaired = runs[(pair, seed, True)]
            clean = runs.get((pair, seed, False), {})
            burst_count, burst_symbols = bursts_of(impaired)
            if burst_count is None:
                counted = False
            bursts += burst_count or 0
            symbols += burst_symbols or 0
            losses += impaired.get("losses", 0)
            clean_losses += clean.get("losses", 0)
            bad_errors += impaired.get("errors", 0)
            bad_bits += impaired.get("bits", 0)
            clean_errors += clean.get("errors", 0)
            clean_bits += clean.get("bits", 0)
            ratio = None
            if ber_of(clean) and ber_of(impaired) is not None:
                ratio = ber_of(impaired) / ber_of(clean)
            ratio_text = "-" if ratio is None else f"{ratio:.2f}"
            print(f"{pair:>4} {seed:>4} {FLOAT_POINTS[pair]:9.2f} {text_of(ber_of(clean)):>10} "
                  f"{text_of(ber_of(impaired)):>14} {ratio_text:>6} "
                  f"{'-' if burst_count is None else burst_count:>7} "
                  f"{str(impaired.get('losses', 0)) + '/' + str(clean.get('losses', '-')):>7}")

        # Pair verdict on the pooled counts
        impaired_runs = [runs[(pair, s, True)] for s in seeds]
        clean_runs = [runs[(pair, s, False)] for s in seeds if (pair, s, False) in runs]
        ratio = None
        if not args.long and clean_errors and bad_bits and clean_bits:
            ratio = (bad_errors / bad_bits) / (clean_errors / clean_bits)
        # A listed pair is waived down to its figure: the ratio to clean, or
        # the losses of lock of the long run
        kind = None
        if not counted:
            verdict = "burst count missing"
        elif args.long and bursts < LONG_BURSTS:
            verdict = f"{bursts} bursts, {LONG_BURSTS} wanted"
        elif args.long:
            verdict, kind = verdict_of([], impaired_runs, 0.0, losses)
        else:
            verdict, kind = verdict_of(clean_runs, impaired_runs, ratio, losses, clean_losses)
        name = f"{key}:pair{pair}"
        state, suffix, note = known_list.verdict(known, name, verdict == "pass", kind,
                                                 ratio if kind == "ratio" else losses)
        verdict += suffix
        listed += state == "known"
        failed += state == "fail"
        if note:
            notes.append(note)
        ratio_text = "-" if ratio is None else f"{ratio:.2f}"
        print(f"{pair:>4} {'all':>4} {FLOAT_POINTS[pair]:9.2f} {'':>10} {'':>14} {ratio_text:>6} "
              f"{bursts:>7} {str(losses) + '/' + (str(clean_losses) if not args.long else '-'):>7}  {verdict}")
        # The count starts at frame LOCK, which comes shortly before the first
        # burst, so a short count holds more bursts than the channel's rate
        # and reads a higher ratio than a long one
        if bursts and symbols and bad_bits and clean_bits:
            added = bad_errors - clean_errors * bad_bits / clean_bits
            print(f"{'':>10} {bursts} bursts in {symbols} counted symbols, "
                  f"{bursts * BURST_PERIOD / symbols:.2f} times the channel's rate; "
                  f"{added / bursts:.1f} bit errors added per burst")
        if args.rate == "top" and ratio is not None and ratio > ALLOWED_RATIO:
            if pair in bounds:
                print(f"{'':>10} float 16-state detector, ideal synchronization and ideal blanking of the same "
                      f"bursts: {bounds[pair]:.2f} times clean")
            else:
                print(f"{'':>10} float erasure bound of pair {pair} not found, run make analysis")

    for note in notes:
        print(note)
    if listed:
        print(f"known issues, not counted: {listed}")
    print(f"bad input: {len(args.pairs) - failed - listed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
