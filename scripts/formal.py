#!/usr/bin/env python3
# ============================================================================
# formal.py : run every SymbiYosys proof of dv/formal
# ============================================================================

import argparse
import concurrent.futures
import glob
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_options(path):
    # The [options] section alone, as "key value" lines
    options = {}
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line.startswith("[") and line.endswith("]"):
                section = line[1:-1].strip()
            elif section == "options" and line:
                key, _, value = line.partition(" ")
                options[key] = value.strip()
    return options


def describe(options):
    # A proof in prove mode holds for every depth, the others up to theirs
    mode = options.get("mode", "")
    if mode == "prove":
        return mode, "induction"
    return mode, "depth " + options.get("depth", "20")


def read_known(path):
    # Proofs listed as formal:NAME fail without failing the target
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                name, _, reason = line.partition(" ")
                if name.startswith("formal:"):
                    known[name[len("formal:"):]] = reason.strip()
    return known


def run_one(sby_path, build_dir, limit):
    name = os.path.splitext(os.path.basename(sby_path))[0]
    work_dir = os.path.join(build_dir, name)
    mode, bound = describe(read_options(sby_path))
    if os.path.isdir(work_dir):
        shutil.rmtree(work_dir)

    # sby runs in a session of its own, so that a time-out also ends the
    # solvers it started
    start = time.monotonic()
    try:
        with open(os.path.join(build_dir, name + ".log"), "w") as log:
            proc = subprocess.Popen(
                ["sby", "-f", "-d", work_dir, os.path.basename(sby_path)],
                cwd=os.path.dirname(sby_path),
                stdout=log,
                stderr=subprocess.STDOUT,
                start_new_session=True,
            )
            try:
                proc.wait(timeout=limit)
                result = read_status(work_dir)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                result = "TIMEOUT"
    except OSError as error:
        result = "ERROR " + str(error)
    return name, mode, bound, result, time.monotonic() - start


def read_status(work_dir):
    # sby writes one line: the verdict, its return code and more
    path = os.path.join(work_dir, "status")
    if not os.path.exists(path):
        return "NO-STATUS"
    with open(path) as handle:
        words = handle.read().split()
    if not words:
        return "NO-STATUS"
    if words[0] in ("PASS", "FAIL", "ERROR", "UNKNOWN", "TIMEOUT"):
        return words[0]
    return "UNPARSED " + " ".join(words)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--limit", type=int, default=300,
                        help="wall-clock limit of one proof in seconds")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.txt"))
    parser.add_argument("--only", default="",
                        help="comma-separated proof names")
    args = parser.parse_args()

    proofs = sorted(glob.glob(os.path.join(ROOT, "dv", "formal", "*", "*.sby")))
    if args.only:
        wanted = set(args.only.split(","))
        proofs = [p for p in proofs
                  if os.path.splitext(os.path.basename(p))[0] in wanted]
    if not proofs:
        print("formal: no proof found")
        print("formal: 0 passed, 1 failed")
        return 1

    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)

    known = read_known(args.known)
    passed = []
    failed = []
    known_failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, p, build_dir, args.limit) for p in proofs]
        for future in concurrent.futures.as_completed(futures):
            name, mode, bound, result, seconds = future.result()
            state = ""
            if result == "PASS":
                passed.append(name)
            elif name in known:
                known_failed.append(name)
                state = "  known issue"
            else:
                failed.append(name)
            print(f"{name:<28} {mode:<6} {bound:<10} {result:<8} {seconds:6.1f} s{state}",
                  flush=True)

    for name in passed:
        if name in known:
            print(f"note: {name} is listed as a known issue but passed")
    for name in known_failed:
        print(f"known issue, not counted: {name}: {known[name]}")
    print(f"formal: {len(passed)} passed, {len(failed)} failed")
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
