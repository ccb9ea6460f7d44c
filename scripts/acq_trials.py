#!/usr/bin/env python3
# ============================================================================
# acq_trials.py : seeded cold-start trials of the top level
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys

RESULT_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$", re.M)


def run_trial(template, pair, seed, offset, ramp, build):
    # Offsets alternate in sign from one seed to the next
    sign = 1.0 if seed % 2 else -1.0
    args = (f"+TEST=e2e_idx{pair} +SEED={seed} +OFFSET={sign * offset:.6f} "
            f"+RAMP={sign * ramp:.3e}")
    command = template.format(filelist="dv/top/files.f", top="pcpm_tb",
                              seed=seed, args=args)
    log_path = os.path.join(build, f"pair{pair}_seed{seed}.log")
    try:
        with open(log_path, "w") as log:
            proc = subprocess.run(shlex.split(command), stdout=log,
                                  stderr=subprocess.STDOUT, timeout=1800)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = -1
    with open(log_path, errors="replace") as log:
        results = RESULT_LINE.findall(log.read())
    ok = code == 0 and bool(results) and results[-1][1] == "0"
    return pair, seed, ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--trials", type=int, default=40)
    parser.add_argument("--needed", type=int, default=38)
    parser.add_argument("--offset", type=float, default=0.02)
    parser.add_argument("--ramp", type=float, default=1e-7)
    parser.add_argument("--build", default="build/acq")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")
    os.makedirs(args.build, exist_ok=True)

    jobs = [(p, s) for p in args.pairs for s in range(1, args.trials + 1)]
    passes = {p: 0 for p in args.pairs}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_trial, template, p, s, args.offset, args.ramp, args.build)
                   for p, s in jobs]
        for future in concurrent.futures.as_completed(futures):
            pair, seed, ok = future.result()
            passes[pair] += ok
            if not ok:
                print(f"FAIL pair {pair} seed {seed}", flush=True)

    short = 0
    for pair in args.pairs:
        verdict = "met" if passes[pair] >= args.needed else "missed"
        short += passes[pair] < args.needed
        print(f"pair {pair}: {passes[pair]} of {args.trials} cold starts framed within "
              f"6,000 symbols at {args.offset:.1%} offset, target {args.needed}: {verdict}")
    print(f"acquisition: {len(args.pairs) - short} passed, {short} failed")
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
