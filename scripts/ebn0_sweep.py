#!/usr/bin/env python3
# ============================================================================
# ebn0_sweep.py : top-level Eb/N0 estimate against the channel
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys

import cores

RESULT_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$", re.M)
ESTIMATE_LINE = re.compile(r"^ebn0: pair (\d+) truth (\S+) estimate (\S+) error (\S+) window (\d+)\s*$", re.M)
POINT_LINE = re.compile(r"^ebn0 point: pair (\d+) truth (\S+) estimates (\d+) mean_error (\S+) "
                        r"worst_error (\S+) locked (\d)\s*$", re.M)
RANGE_LINE = re.compile(r"^(\d+) \| (\S+) \| (\S+) \|")
LIMIT_DB = 1.0
STEP_DB = 0.5


def read_ranges(path):
    ranges = {}
    with open(path) as handle:
        for line in handle:
            match = RANGE_LINE.match(line)
            if match:
                ranges[int(match.group(1))] = (float(match.group(2)), float(match.group(3)))
    return ranges


# From the 1e-2 edge up in steps of STEP_DB, and the 1e-6 edge itself
def sweep_points(low, high):
    points = []
    value = low
    while value <= high + 1e-9:
        points.append(round(value, 2))
        value += STEP_DB
    if high - points[-1] > 0.05:
        points.append(round(high, 2))
    return points


def run_point(template, pair, ebn0, windows, seed, build):
    args = f"+TEST=qm_ebn0 +PAIR={pair} +EBN0={ebn0:.2f} +WINDOWS={windows} +SEED={seed}"
    command = template.format(filelist="dv/top/files.f", top="pcpm_tb", seed=seed, args=args)
    log_path = os.path.join(build, f"pair{pair}_ebn0_{ebn0:.2f}.log")
    try:
        with open(log_path, "w") as log, cores.pin(shlex.split(command)) as argv:
            proc = subprocess.run(argv, stdout=log, stderr=subprocess.STDOUT, timeout=1800)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = -1
    with open(log_path, errors="replace") as log:
        text = log.read()
    results = RESULT_LINE.findall(text)
    estimates = [float(m[2]) for m in ESTIMATE_LINE.findall(text)]
    points = POINT_LINE.findall(text)
    result = {"ok": code == 0 and bool(results) and results[-1][1] == "0", "log": log_path,
              "estimates": estimates, "locked": bool(points) and points[-1][5] == "1"}
    return pair, ebn0, result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--ranges", default="dv/model/ebn0_range.txt")
    parser.add_argument("--windows", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default="build/ebn0")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    cores.setup(args.jobs)

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")
    ranges = read_ranges(args.ranges)
    missing = [p for p in args.pairs if p not in ranges]
    if missing:
        sys.exit(f"{args.ranges}: no range for pairs {missing}")
    os.makedirs(args.build, exist_ok=True)

    jobs = [(p, e) for p in args.pairs for e in sweep_points(*ranges[p])]
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_point, template, p, e, args.windows, args.seed, args.build) for p, e in jobs]
        for future in concurrent.futures.as_completed(futures):
            pair, ebn0, result = future.result()
            results[(pair, ebn0)] = result

    print(f"{'pair':>4} {'Eb/N0 dB':>9} {'estimates dB':>24} {'worst error':>12}  result")
    failed = 0
    for pair, ebn0 in jobs:
        result = results[(pair, ebn0)]
        estimates = result["estimates"]
        worst = max((e - ebn0 for e in estimates), key=abs, default=None)
        if not estimates:
            verdict = "no estimate" if result["locked"] else "no lock"
        elif abs(worst) > LIMIT_DB:
            verdict = "fail"
        elif not result["ok"] or len(estimates) < args.windows:
            verdict = "incomplete"
        else:
            verdict = "pass"
        failed += verdict != "pass"
        text = " ".join(f"{e:.2f}" for e in estimates) or "-"
        worst_text = "-" if worst is None else f"{worst:+.2f}"
        print(f"{pair:>4} {ebn0:9.2f} {text:>24} {worst_text:>12}  {verdict}")
    print(f"Eb/N0 estimate within {LIMIT_DB:.0f} dB: {len(jobs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
