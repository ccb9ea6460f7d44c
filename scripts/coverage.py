#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover-point coverage in Verilator
# ============================================================================

import argparse
import glob
import heapq
import itertools
import os
import queue
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_times  # noqa: E402
from run_tests import RESULT_LINE, parse_known, parse_tests, read_table  # noqa: E402

TARGET = 90.0
# As --binary, with the C++ build run by the script
BUILD_FLAGS = [
    "--main", "--exe", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
RANDOM_INIT = "+verilator+rand+reset+2"
# Unit testbenches spend far longer in the C++ compiler than in their runs,
# so they are compiled without optimization. The top-level rows run for
# minutes, so that testbench keeps Verilator's default optimization.
OPTIMIZED_TOPS = {"pcpm_tb"}
UNOPTIMIZED = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
# A fast-path file over this size holds the top-level testbench's test
# sequence as one coroutine of about 100,000 lines. The compiler spends over
# a quarter of an hour on it at -Os and about a minute unoptimized, and the
# model spends little time in it, so it is moved to the slow-path list.
# Grouping is turned off for that build, because a group that takes the file
# in would hide it.
LARGE_FAST_FILE = 4 << 20
UNGROUPED = ["--output-groups", "0"]

# Decision arms among Verilator's line points, and its branch points
ARM_COMMENTS = {"if", "else", "elsif", "case"}
# Wrappers and the top keep their own names in the per-unit table
UNITS = ["in", "rsmp", "nco", "mf", "ssp", "vit", "sync", "srch", "fs", "qm",
         "cap", "reg", "top"]


def fail(text):
    print(f"coverage: {text}", file=sys.stderr)
    sys.exit(1)


# ----------------------------------------------------------------------------
# Pool that starts the most urgent task first
# ----------------------------------------------------------------------------
class Pool:
    def __init__(self, workers):
        self.tasks = []
        self.count = itertools.count()
        self.ready = threading.Condition()
        self.results = queue.Queue()
        self.pending = 0
        self.workers = workers
        for _ in range(workers):
            threading.Thread(target=self.work, daemon=True).start()

    def submit(self, urgency, function, *args):
        with self.ready:
            heapq.heappush(self.tasks, (-urgency, next(self.count), function, args))
            self.pending += 1
            self.ready.notify()

    def work(self):
        while True:
            with self.ready:
                while not self.tasks:
                    self.ready.wait()
                _, _, function, args = heapq.heappop(self.tasks)
            if function is None:
                return
            try:
                self.results.put((True, function(*args)))
            except BaseException as error:  # noqa: B902
                self.results.put((False, error))

    def outcomes(self):
        # Submit is called only from the loop that reads the outcomes
        while self.pending:
            ok, value = self.results.get()
            self.pending -= 1
            if not ok:
                raise value
            yield value
        for _ in range(self.workers):
            self.submit(float("-inf"), None)


# ----------------------------------------------------------------------------
# Builds, one per file list, top and define set
# ----------------------------------------------------------------------------
def split_args(text):
    defines, plusargs, random_init = [], [], False
    for word in text.split():
        if word.startswith("+define+"):
            defines.append(word)
        elif word.startswith("random-init:"):
            random_init = True
        else:
            plusargs.append(word)
    return defines, plusargs, random_init


def build_name(test, defines):
    suffix = "".join("_" + re.sub(r"\W", "", d[len("+define+"):]) for d in defines)
    return test["top"] + suffix


def class_lists(path):
    # VM_CLASSES_FAST and VM_CLASSES_SLOW of Verilator's class list
    lists, current = {"VM_CLASSES_FAST": [], "VM_CLASSES_SLOW": []}, None
    with open(path) as handle:
        for line in handle:
            words = line.replace("\\", " ").split()
            if len(words) >= 2 and words[1] == "+=":
                current = words[0] if words[0] in lists else None
                words = words[2:]
            elif not words:
                current = None
            if current:
                lists[current] += words
    return lists


def make_arguments(job):
    if job["top"] not in OPTIMIZED_TOPS:
        return UNOPTIMIZED
    lists = class_lists(os.path.join(job["dir"], f"V{job['top']}_classes.mk"))
    large = [name for name in lists["VM_CLASSES_FAST"]
             if os.path.getsize(os.path.join(job["dir"], name + ".cpp")) > LARGE_FAST_FILE]
    if not large:
        return []
    fast = [name for name in lists["VM_CLASSES_FAST"] if name not in large]
    return ["VM_CLASSES_FAST=" + " ".join(fast),
            "VM_CLASSES_SLOW=" + " ".join(lists["VM_CLASSES_SLOW"] + large)]


def build(job, build_jobs):
    os.makedirs(job["dir"], exist_ok=True)
    command = (["verilator"] + BUILD_FLAGS
               + ["-j", str(build_jobs), "--top-module", job["top"],
                  "-f", job["filelist"], "-Mdir", job["dir"]]
               + job["defines"])
    if job["top"] in OPTIMIZED_TOPS:
        command += UNGROUPED
    start = time.monotonic()
    with open(job["dir"] + ".log", "w") as log:
        code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
        if code == 0:
            compile_command = (["make", "-C", job["dir"], "-f", f"V{job['top']}.mk",
                                "-j", str(build_jobs)] + make_arguments(job))
            log.write(" ".join(compile_command) + "\n")
            log.flush()
            code = subprocess.run(compile_command, stdout=log,
                                  stderr=subprocess.STDOUT).returncode
    binary = os.path.join(job["dir"], "V" + job["top"])
    ok = code == 0 and os.path.exists(binary)
    return job, ok, time.monotonic() - start


# ----------------------------------------------------------------------------
# Runs, one per row of the test list
# ----------------------------------------------------------------------------
def run(test, job, seed, dat_dir):
    defines, plusargs, random_init = split_args(test["args"])
    dat = os.path.join(dat_dir, test["name"] + ".dat")
    log_path = os.path.join(dat_dir, test["name"] + ".log")
    if os.path.exists(dat):
        os.remove(dat)
    if not any(word.startswith("+SEED=") for word in plusargs):
        plusargs.append(f"+SEED={seed}")
    command = [os.path.join(job["dir"], "V" + job["top"]),
               f"+verilator+seed+{seed}", "+verilator+coverage+file+" + dat] + plusargs
    if random_init:
        command.append(RANDOM_INIT)
    start = time.monotonic()
    reason = None
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=test["timeout"]).returncode
        if code != 0:
            reason = f"exit {code}"
    except subprocess.TimeoutExpired:
        reason = f"wall-clock limit of {test['timeout']} s"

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
    if reason is None and not os.path.exists(dat):
        reason = "no coverage data written"
    return test, reason, time.monotonic() - start, log_path


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
def in_rtl(path):
    path = os.path.relpath(path)
    return path.startswith("rtl/") and not path.startswith("rtl/sim/")


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    words = stem.split("_")
    if len(words) > 1 and words[1] in UNITS:
        return "pcpm_" + words[1]
    return stem


def read_points(path):
    # Merged data: one point a line, keys and values split by \x01 and \x02
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                fail(f"unparsed line in {path}: {line.strip()[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_lines(info_path):
    # lcov records: SF opens a file, DA gives one line and its count
    lines, current = {}, None
    with open(info_path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = os.path.relpath(line[3:])
            elif line.startswith("DA:") and current:
                number, count = line[3:].split(",")[:2]
                key = (current, int(number))
                lines[key] = max(lines.get(key, 0), int(count))
    return lines


def read_exclusions(path):
    # file:line | text on that line | reason
    exclusions = {}
    for row in read_table(path):
        fields = [f.strip() for f in row.split("|")]
        if len(fields) != 3 or not all(fields) or ":" not in fields[0]:
            fail(f"{path}: file:line | text | reason expected: {row}")
        source, _, number = fields[0].rpartition(":")
        if not in_rtl(source) or not number.isdigit():
            fail(f"{path}: not a line of the RTL: {fields[0]}")
        with open(source) as handle:
            text = handle.read().splitlines()
        number = int(number)
        if number > len(text) or fields[1] not in text[number - 1]:
            fail(f"{path}: {fields[0]} no longer reads '{fields[1]}'")
        exclusions[(source, number)] = fields[2]
    return exclusions


def read_cover_plan(path):
    # unit | cover point of the test plan | property labels
    plan = []
    for row in read_table(path):
        fields = [f.strip() for f in row.split("|")]
        if len(fields) != 3 or not all(fields):
            fail(f"{path}: unit | cover point | labels expected: {row}")
        plan.append((fields[0], fields[1], fields[2].split()))
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("--times", help="times file of make test, used to order the rows"
                        " until coverage has timed them itself")
    args = parser.parse_args()

    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            fail(f"missing tool: {tool}")
    exclusions = read_exclusions(args.exclusions)
    plan = read_cover_plan(args.cover_points)
    tests = parse_tests(args.list)
    known = parse_known(args.known)
    dat_dir = os.path.join(args.build, "runs")
    os.makedirs(dat_dir, exist_ok=True)

    # Builds and runs
    jobs = {}
    for test in tests:
        defines = split_args(test["args"])[0]
        name = build_name(test, defines)
        job = jobs.setdefault(name, {
            "dir": os.path.join(args.build, "obj", name), "top": test["top"],
            "filelist": test["filelist"], "defines": defines, "tests": []})
        job["tests"].append(test)

    failed = []
    if not args.report_only:
        for stale in glob.glob(os.path.join(dat_dir, "*.dat")):
            os.remove(stale)
        start = time.monotonic()

        # Every build goes ahead of every run, the build with the most
        # expected run time first. Each row then starts longest first, by
        # the times of the last coverage run, else of make test, else by
        # its wall-clock limit.
        times_path = os.path.join(args.build, "times.txt")
        times = run_times.load(args.times, times_path)
        measured = {}
        urgency = run_times.estimates(tests, lambda t: t["name"], times, lambda t: t["timeout"])
        tops = [j for j in jobs.values() if j["top"] in OPTIMIZED_TOPS]
        top_threads = max(1, args.jobs // max(1, len(tops)))
        pool = Pool(args.jobs)
        for job in jobs.values():
            expected = sum(urgency[t["name"]] for t in job["tests"])
            threads = top_threads if job in tops else 1
            pool.submit(1e9 + expected, build, job, threads)
        for result in pool.outcomes():
            if len(result) == 3:
                job, ok, elapsed = result
                print(f"{'BUILT' if ok else 'FAIL':5} {os.path.basename(job['dir']):32}"
                      f" {elapsed:7.1f} s", flush=True)
                if ok:
                    for test in job["tests"]:
                        pool.submit(urgency[test["name"]], run, test, job, args.seed, dat_dir)
                else:
                    failed.append(f"build {job['dir']} ({job['dir']}.log)")
                continue
            test, reason, elapsed, log_path = result
            measured[test["name"]] = elapsed
            state = "PASS" if reason is None else "FAIL"
            # A row may fail here alone, listed as coverage:NAME
            if reason and (test["name"] in known or "coverage:" + test["name"] in known):
                state = "KNOWN"
            elif reason:
                failed.append(f"{test['name']}: {reason} ({log_path})")
            detail = f" ({reason}, {log_path})" if reason else ""
            print(f"{state:5} {test['name']:32} {elapsed:7.1f} s{detail}", flush=True)
        run_times.save(times_path, measured)
        print(f"coverage: builds and runs took {time.monotonic() - start:.0f} s"
              f" on {args.jobs} jobs")

    # Merge
    dats = [os.path.join(dat_dir, t["name"] + ".dat") for t in tests]
    dats = [dat for dat in dats if os.path.exists(dat)]
    if not dats:
        fail("no coverage data")
    merged = os.path.join(args.build, "merged.dat")
    info = os.path.join(args.build, "lines.info")
    annotated = os.path.join(args.build, "annotated")
    for command in (["verilator_coverage", "--write", merged] + dats,
                    ["verilator_coverage", "--filter-type", "line", "--write-info",
                     info, merged],
                    ["verilator_coverage", "--annotate", annotated, merged]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            fail("verilator_coverage failed: " + " ".join(command[:3]))

    # Lines and branches of the RTL
    lines = {k: v for k, v in read_lines(info).items() if in_rtl(k[0])}
    arms = {}
    arm_spans = {}
    users = {}
    for point in read_points(merged):
        source = os.path.relpath(point.get("f", ""))
        kind, comment = point.get("t"), point.get("o")
        if kind == "user":
            users[comment] = users.get(comment, 0) + point["count"]
        elif in_rtl(source) and (kind == "branch" or comment in ARM_COMMENTS):
            key = (source, int(point["l"]), point.get("n"), comment)
            arms[key] = max(arms.get(key, 0), point["count"])
            arm_spans[key] = point.get("S", "")
    if not lines or not arms:
        fail("no line or branch points of the RTL in the merged data")

    # An excluded point takes the source lines of its block with it
    excluded_lines = set(exclusions)
    for (source, number, _, _), spans in arm_spans.items():
        if (source, number) in exclusions:
            for span in filter(None, spans.split(",")):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    excluded_lines.add((source, line))

    used = set()
    table = {}
    for (source, number), count in lines.items():
        if (source, number) in excluded_lines:
            used.add((source, number))
            continue
        entry = table.setdefault(unit_of(source), [0, 0, 0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for (source, number, _, _), count in arms.items():
        if (source, number) in exclusions:
            used.add((source, number))
            continue
        entry = table.setdefault(unit_of(source), [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1
    for key in exclusions:
        if key not in used:
            failed.append(f"exclusion {key[0]}:{key[1]} matches no coverage point")

    # Report
    report = ["Unit               Lines            Branches",
              "-----------------  ---------------  ---------------"]
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        entry = table[unit]
        totals = [a + b for a, b in zip(totals, entry)]
        report.append(f"{unit:17}  {entry[0]:5}/{entry[1]:<5} {percent(*entry[0:2]):5.1f}%"
                      f"  {entry[2]:5}/{entry[3]:<5} {percent(*entry[2:4]):5.1f}%")
    line_total, branch_total = percent(*totals[0:2]), percent(*totals[2:4])
    report.append(f"{'total':17}  {totals[0]:5}/{totals[1]:<5} {line_total:5.1f}%"
                  f"  {totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}%")
    report.append(f"{len(exclusions)} exclusions, target {TARGET:.0f}% of lines"
                  " and of branches")
    report.append("")
    report.append("Cover points")
    missed = 0
    listed = 0
    for unit, text, labels in plan:
        counts = [users.get(label) for label in labels]
        if any(c is None for c in counts):
            state = "ABSENT"
        elif all(c > 0 for c in counts):
            state = "hit"
        else:
            state = "MISSED"
        # A point not reached yet may be listed as coverage:point:LABEL
        short = [label for label, c in zip(labels, counts) if not c]
        if state != "hit" and all("coverage:point:" + label in known for label in short):
            state = "KNOWN"
            listed += 1
        missed += state not in ("hit", "KNOWN")
        detail = " ".join(f"{label}={'-' if c is None else c}"
                          for label, c in zip(labels, counts))
        report.append(f"  {state:6} {unit:10} {text} ({detail})")
    report.append(f"{len(plan) - missed - listed} of {len(plan)} cover points hit,"
                  f" {listed} listed as known issues")

    print("\n".join(report))
    with open(os.path.join(args.build, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    if line_total < TARGET:
        failed.append(f"line coverage {line_total:.1f}% under {TARGET:.0f}%")
    if branch_total < TARGET:
        failed.append(f"branch coverage {branch_total:.1f}% under {TARGET:.0f}%")
    if missed:
        failed.append(f"{missed} cover points missed or absent")
    for item in failed:
        print(f"coverage: FAIL {item}")
    print(f"coverage: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
