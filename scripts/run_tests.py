#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run the listed simulations and collect results
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

import known_issues
import run_times
from cores import Cores

RESULT_LINE = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed\s*$")


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line)
    return rows


def parse_tests(path):
    tests = []
    for row in read_table(path):
        fields = row.split("|")
        if len(fields) != 5:
            sys.exit(f"{path}: five fields expected: {row}")
        name, filelist, top, timeout, args = (f.strip() for f in fields)
        tests.append(
            {
                "name": name,
                "filelist": filelist,
                "top": top,
                "timeout": int(timeout),
                "args": args,
            }
        )
    return tests


def parse_known(path):
    """Reasons of the known-issue list by name; a row is listed or not."""
    if not os.path.exists(path):
        return {}
    return {name: reason for name, (_, reason) in known_issues.read(path).items()}


def expand_args(text, seed):
    # random-init:MODULE asks for a random initial state of MODULE
    words = []
    for word in text.split():
        if word.startswith("random-init:"):
            words.append(os.environ["SIM_RANDOM_INIT"].format(
                seed=seed, module=word.split(":", 1)[1]))
        else:
            words.append(word)
    # The testbench seed comes from the runner, so every simulator draws the
    # same stimulus; a row may set its own
    if not any(word.startswith("+SEED=") for word in words):
        words.append(f"+SEED={seed}")
    return " ".join(words)


def run_one(test, template, seed, build_dir, cores):
    log_path = os.path.join(build_dir, test["name"] + ".log")
    command = template.format(
        filelist=test["filelist"],
        top=test["top"],
        seed=seed,
        args=expand_args(test["args"], seed),
    )
    start = time.monotonic()
    try:
        with open(log_path, "w") as log, cores.pinned(shlex.split(command)) as argv:
            proc = subprocess.run(
                argv,
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=test["timeout"],
            )
        code = proc.returncode
        reason = None if code == 0 else f"exit {code}"
    except subprocess.TimeoutExpired:
        code = -1
        reason = f"wall-clock limit of {test['timeout']} s"
    except OSError as error:
        code = -1
        reason = f"cannot start: {error}"
    elapsed = time.monotonic() - start

    checks = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = RESULT_LINE.match(line)
            if match:
                checks = (int(match.group(1)), int(match.group(2)))
    if reason is None:
        if checks is None:
            reason = "no result line"
        elif checks[1] != 0 or checks[0] == 0:
            reason = f"{checks[0]} passed, {checks[1]} failed"
    return {
        "name": test["name"],
        "ok": reason is None,
        "reason": reason,
        "checks": checks,
        "elapsed": elapsed,
        "log": log_path,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", action="append", default=[])
    parser.add_argument("--times", help="times file of earlier runs, by default times.txt "
                        "in the build folder, which every run updates")
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")

    tests = parse_tests(args.list)
    if args.only:
        tests = [t for t in tests if any(re.search(p, t["name"]) for p in args.only)]
    if not tests:
        sys.exit("no test selected")
    known = parse_known(args.known)
    os.makedirs(args.build, exist_ok=True)

    # Longest rows first, by the last measured times or else by their limits
    times_path = args.times or os.path.join(args.build, "times.txt")
    tests = run_times.longest_first(tests, lambda t: t["name"], run_times.load(times_path),
                                    lambda t: t["timeout"])

    results = []
    # Each simulation runs on a core of its own, where the simulator starts
    # one thread. Unpinned, it starts one a core, and with every core busy
    # those threads about double the CPU time of a short run.
    cores = Cores(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [
            pool.submit(run_one, t, template, args.seed, args.build, cores) for t in tests
        ]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            state = "PASS" if result["ok"] else "FAIL"
            if not result["ok"] and result["name"] in known:
                state = "KNOWN"
            detail = "" if result["ok"] else f" ({result['reason']}, {result['log']})"
            print(f"{state:5} {result['name']:32} {result['elapsed']:7.1f} s{detail}",
                  flush=True)

    run_times.save(times_path, {r["name"]: r["elapsed"] for r in results})

    passed = [r for r in results if r["ok"]]
    failed = [r for r in results if not r["ok"] and r["name"] not in known]
    known_failed = [r for r in results if not r["ok"] and r["name"] in known]
    for result in passed:
        if result["name"] in known:
            print(known_issues.note_passes(result["name"]))
    for result in known_failed:
        print(f"known issue, not counted: {result['name']}: {known[result['name']]}")
    print(f"tests: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
