#!/usr/bin/env python3
# ============================================================================
# acq_trials.py : seeded acquisition, relock and noise trials
# ============================================================================

import argparse
import concurrent.futures
import os
import random
import re
import shlex
import subprocess
import sys
import time

import known_issues
import run_times
from cores import Cores

RESULT_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$", re.M)
ACQ_LINE = re.compile(r"^acq: pair (\d+) track (\d+) frame_lock (\d+) good_frame (\d+) "
                      r"frames_good (\d+) frames_wrong (\d+) result (\w+)", re.M)
RELOCK_LINE = re.compile(r"^relock: pair (\d+) flagged (\d+) relocked (\d+)", re.M)
BADIN_LINE = re.compile(r"^badin: pair (\d+) ebn0 \S+ track (\d+) frame_lock (\d+) losses (\d+)", re.M)
NOISE_LINE = re.compile(r"^noise: pair (\d+) track (\d+) frame_lock (\d+) bytes (\d+)", re.M)
PPM_LOG = re.compile(r"[ ,]([-+]?\d+) ppm\b")
PPM_ARG = re.compile(r"\+PPM=([-+]?[\d.]+)")

# Eb/N0 of the float model's BER 1e-3, per index pair (make ber-model)
THRESHOLD_EBN0 = {0: 9.13, 1: 8.00, 2: 5.78}
PAIR_NAMES = {0: "{4/16,5/16}", 1: "{5/16,6/16}", 2: "{9/16,10/16}"}
MAX_OFFSET = 0.02
RAMP = 1e-7
PPM = 100.0


def trial_channel(name, pair, seed):
    """Offset uniform within +-2% of the symbol rate, ramp and clock error of random sign."""
    draw = random.Random(f"{name}-{pair}-{seed}")
    offset = draw.uniform(-MAX_OFFSET, MAX_OFFSET)
    ramp = draw.choice((-RAMP, RAMP))
    ppm = PPM if seed % 2 else -PPM
    return f"+OFFSET={offset:.6f} +RAMP={ramp:.3e} +PPM={ppm:.0f}"


def run_sim(template, build, name, seed, args, cores):
    command = template.format(filelist="dv/top/files.f", top="pcpm_tb", seed=seed,
                              args=f"+SEED={seed} {args}")
    log_path = os.path.join(build, f"{name}_seed{seed}.log")
    try:
        with open(log_path, "w") as log, cores.pinned(shlex.split(command)) as argv:
            proc = subprocess.run(argv, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=1800)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = -1
    with open(log_path, errors="replace") as log:
        text = log.read()
    results = RESULT_LINE.findall(text)
    ok = code == 0 and bool(results) and results[-1][1] == "0"
    return ok, text


def timed_sim(*args):
    start = time.monotonic()
    ok, text = run_sim(*args)
    return ok, text, time.monotonic() - start


# ----------------------------------------------------------------------------
# Trial sets
# ----------------------------------------------------------------------------
def relock_early(pair, seed):
    """Dropout 185 to 426 symbols after TRACK is first read, offset and clock error uniform in their bounds."""
    draw = random.Random(f"relock_early-{pair}-{seed}")
    offset = draw.uniform(-MAX_OFFSET, MAX_OFFSET)
    ppm = draw.uniform(-PPM, PPM)
    after_track = draw.randint(185, 426)
    return (f"+TEST=relock +PAIR={pair} +EBN0={THRESHOLD_EBN0[pair]} +OFFSET={offset:.6f} +PPM={ppm:.1f} "
            f"+DROP_AFTER_TRACK={after_track}")


def relock30_early(pair, seed):
    """Dropout at 30 dB 185 to 1,100 symbols after TRACK is first read, while the lock is young."""
    draw = random.Random(f"relock30_early-{pair}-{seed}")
    offset = draw.uniform(-MAX_OFFSET, MAX_OFFSET)
    ppm = draw.uniform(-PPM, PPM)
    after_track = draw.randint(185, 1100)
    return (f"+TEST=relock +PAIR={pair} +EBN0=30 +OFFSET={offset:.6f} +PPM={ppm:.1f} "
            f"+DROP_AFTER_TRACK={after_track}")


def relock_30db(pair, seed, extra=""):
    """Dropout anywhere in TRACK at 30 dB: odd seeds 185 to 600 symbols after TRACK is first read, even seeds
    600 to 4,000."""
    draw = random.Random(f"relock30-{pair}-{seed}")
    offset = draw.uniform(-MAX_OFFSET, MAX_OFFSET)
    ppm = draw.uniform(-PPM, PPM)
    after_track = draw.randint(185, 600) if seed % 2 else draw.randint(600, 4000)
    return (f"+TEST=relock +PAIR={pair} +EBN0=30 +OFFSET={offset:.6f} +PPM={ppm:.1f} "
            f"+DROP_AFTER_TRACK={after_track} {extra}")


# Eb/N0 of the bad-input channel per index pair, that of the filed losses
BADIN_EBN0 = {1: 7.87, 2: 5.85}


def badin(pair, seed):
    if pair not in BADIN_EBN0:
        return None
    return f"+TEST=badin_filed +PAIR={pair} +EBN0={BADIN_EBN0[pair]}"


def relock_very_early(pair, seed, ebn0=None, name="relock_very_early"):
    """Dropout 0 to 185 symbols after TRACK is first read, at the threshold unless ebn0 is given."""
    draw = random.Random(f"{name}-{pair}-{seed}")
    offset = draw.uniform(-MAX_OFFSET, MAX_OFFSET)
    ppm = draw.uniform(-PPM, PPM)
    after_track = draw.randint(0, 185)
    level = THRESHOLD_EBN0[pair] if ebn0 is None else ebn0
    return (f"+TEST=relock +PAIR={pair} +EBN0={level} +OFFSET={offset:.6f} +PPM={ppm:.1f} "
            f"+DROP_AFTER_TRACK={after_track}")


def cold_30db(pair, seed):
    # Offsets of 2% alternate in sign from one seed to the next
    sign = 1.0 if seed % 2 else -1.0
    return f"+TEST=e2e_idx{pair} +OFFSET={sign * MAX_OFFSET:.6f} +RAMP={sign * RAMP:.3e}"


def threshold(pair, seed, extra=""):
    return (f"+TEST=acq +PAIR={pair} +EBN0={THRESHOLD_EBN0[pair]} "
            f"{trial_channel('acq', pair, seed)} {extra}")


# Fill cold starts. The alias grid holds the channel offsets of the defect
# draws (-1.31%, -0.67%, -0.61%) and their mirrors, +-Rs/128, +-Rs/64, +-1.9%
# and zero, so that the Rs/64 aliases above and below the channel both lie in
# the acquisition range for some offsets and one of them for the others.
# +-3 Rs/128 lies outside the range and is not run.
ALIAS_OFFSETS = (-0.019, -0.015625, -0.0131, -0.0078125, -0.0067, -0.0061, 0.0,
                 0.0061, 0.0067, 0.0078125, 0.0131, 0.015625, 0.019)
SYNC_OFFSETS = (-0.0131, -0.0067, 0.0, 0.0067, 0.0131)
# Sync lengths and tolerances besides the reset 32 bits with 2 errors: none,
# the reset 2 and the most at which random data matches at most 2e-5 per bit
SYNC_CONFIGS = ((16, 0), (16, 2), (32, 0), (32, 4), (64, 0), (64, 2), (64, 15))
FILL_SYMBOLS = 8000


def fill_cell(seed, offsets, configs):
    """Offset, sync length, tolerance and noise of one grid cell; the seed runs over the cells."""
    cell = seed - 1
    noise, cell = cell % 2, cell // 2
    offset, cell = offsets[cell % len(offsets)], cell // len(offsets)
    bits, tolerance = configs[cell % len(configs)]
    return offset, bits, tolerance, noise == 1


def fill_alias_args(offsets, configs):
    def make(pair, seed):
        offset, bits, tolerance, clean = fill_cell(seed, offsets, configs)
        return (f"+TEST=accept_cold +DATA=fill +PAIR={pair} +OFFSET={offset:.7f} +PPM=0 +SEEDED_START "
                f"+SYMBOLS={FILL_SYMBOLS} +SYNC_BITS={bits} +SYNC_TOL={tolerance}" + (" +NO_NOISE" if clean else ""))
    return make


def fill_bound(clean):
    """Offset uniform within 2% of Rs, the same draw with and without noise, no clock error."""
    def make(pair, seed):
        offset = random.Random(f"fill_bound-{pair}-{seed}").uniform(-MAX_OFFSET, MAX_OFFSET)
        return (f"+TEST=frame_bound +DATA=fill +PAIR={pair} +OFFSET={offset:.6f} +PPM=0 +HOLD_FRAMES=4"
                + (" +NO_NOISE" if clean else ""))
    return make


SETS = {
    # name: (trials per pair, arguments, what it measures)
    "cold30": (40, cold_30db, "cold starts at 30 dB Eb/N0, 2% offset"),
    "threshold": (40, threshold, "cold starts at threshold Eb/N0"),
    "relock": (40, lambda p, s: (f"+TEST=relock +PAIR={p} +EBN0={THRESHOLD_EBN0[p]} "
                                 f"{trial_channel('relock', p, s)}"), "500-symbol dropouts in TRACK"),
    "relock_early": (48, relock_early, "500-symbol dropouts early in TRACK; run by name only"),
    "relock30_early": (40, relock30_early, "500-symbol dropouts at 30 dB early in TRACK; run by name only"),
    "relock_very_early": (48, relock_very_early,
                          "500-symbol dropouts in the first 185 symbols of TRACK; run by name only"),
    "relock30_very_early": (48, lambda p, s: relock_very_early(p, s, 30, "relock30_very_early"),
                            "500-symbol dropouts at 30 dB in the first 185 symbols of TRACK; run by name only"),
    "noise": (3, lambda p, s: f"+TEST=acq_noise +PAIR={p} +EBN0={THRESHOLD_EBN0[p]}",
              "200,000 symbols of noise alone"),
    "low_rate": (1, lambda p, s: threshold(p, s, "+RATE=low"), "cold starts at 0.5 Msym/s"),
    "fail_first": (4, lambda p, s: threshold(p, s, "+FADE_FIRST=2400"),
                   "cold starts with the first round on noise alone"),
    "fail_first_long": (4, lambda p, s: threshold(p, s, "+FADE_FIRST=2400 +TB_DEPTH=96 +SYNC_BITS=64"),
                        "as fail_first at traceback depth 96 with a 64-bit sync pattern"),
    "wrong_hyp": (2, lambda p, s: threshold(p, s, "+WRONG_HYP"),
                  "cold starts on the wrong hypothesis"),
    "edge": (2, lambda p, s: (f"+TEST=acq +PAIR={p} +EBN0={THRESHOLD_EBN0[p]} "
                              f"+OFFSET={0.025 if s % 2 else -0.025} +RAMP=0 +EDGE"),
             "offset of 2.5%: found, or no wrong data"),
    "threshold_fll_on": (40, lambda p, s: threshold(p, s, "+NCO_FLL=10C"),
                         "cold starts at threshold Eb/N0, FLL on at gain shift 12"),
    "relock_fll_on": (40, lambda p, s: (f"+TEST=relock +PAIR={p} +EBN0={THRESHOLD_EBN0[p]} "
                                        f"{trial_channel('relock', p, s)} +NCO_FLL=10C"),
                      "500-symbol dropouts in TRACK, FLL on at gain shift 12"),
    "depth1": (4, lambda p, s: threshold(p, s, "+TENT_DEPTH=1"), "cold starts at tentative depth 1"),
    "depth4": (4, lambda p, s: threshold(p, s, "+TENT_DEPTH=4"), "cold starts at tentative depth 4"),
    "fill_alias": (2 * len(ALIAS_OFFSETS), fill_alias_args(ALIAS_OFFSETS, ((32, 2),)),
                   "fill cold starts on the alias grid, reset sync, 30 dB and no noise; run by name only"),
    "fill_alias_sync": (2 * len(SYNC_OFFSETS) * len(SYNC_CONFIGS), fill_alias_args(SYNC_OFFSETS, SYNC_CONFIGS),
                        "fill cold starts at other sync lengths and tolerances; run by name only"),
    "fill_bound": (20, fill_bound(False), "fill cold starts within 2%, 30 dB; run by name only"),
    "fill_bound_clean": (20, fill_bound(True), "fill cold starts within 2%, no noise; run by name only"),
    "relock30": (32, relock_30db, "500-symbol dropouts early and late in TRACK at 30 dB; run by name only"),
    "relock30_w12": (32, lambda p, s: relock_30db(p, s, "+define+SAMPLE_W=12"),
                     "as relock30 on 12-bit samples; run by name only"),
    "badin": (40, badin, "cold starts on the bad-input channel, no loss of lock; run by name only"),
}
FILL_SETS = ("fill_alias", "fill_alias_sync", "fill_bound", "fill_bound_clean")
COLD_LINE = re.compile(r"^cold: pair (\d+) lock (\d+) frames (\d+) wrong (\d+) misframed (\d+)", re.M)
BOUND_LINE = re.compile(r"^bound: pair (\d+) lock (\d+) bound (\d+) frames (\d+) wrong (\d+) "
                        r"byte_errors (\d+) misframed (\d+)", re.M)
BY_NAME = ("relock_early", "relock30_early", "relock_very_early", "relock30_very_early", "relock30", "relock30_w12",
           "badin") + FILL_SETS

# Seeds 1 to 150 of the bad-input channel ran as single rows, so the set
# starts past them
FIRST_SEED = {"badin": 151}


def make_pair_args(name, pair):
    """Arguments of the first trial of a set for a pair, None where the set skips the pair."""
    return SETS[name][1](pair, FIRST_SEED.get(name, 1))


def judge(name, pair, seed, ok, text):
    """Returns (passed, value) of one trial; value is the figure to print."""
    if name in ("threshold", "threshold_fll_on", "low_rate", "fail_first", "fail_first_long", "wrong_hyp",
                "depth1", "depth4", "edge"):
        found = ACQ_LINE.findall(text)
        if not found:
            return False, None
        frame_lock = int(found[-1][2])
        return ok, frame_lock
    if name.startswith("relock"):
        found = RELOCK_LINE.findall(text)
        if not found:
            return False, None
        return ok, (int(found[-1][1]), int(found[-1][2]))
    # Fill sets: (frame LOCK symbol, frames delivered wrong or misframed)
    if name.startswith("fill_alias"):
        found = COLD_LINE.findall(text)
        if not found:
            return False, None
        return ok, (int(found[-1][1]), int(found[-1][3]) + int(found[-1][4]))
    if name.startswith("fill_bound"):
        found = BOUND_LINE.findall(text)
        if not found:
            return False, None
        wrong = int(found[-1][4]) + int(found[-1][6]) + (int(found[-1][5]) > 0 and int(found[-1][4]) == 0)
        return ok, (int(found[-1][1]), wrong)
    if name == "badin":
        found = BADIN_LINE.findall(text)
        if not found:
            return False, None
        return ok, int(found[-1][3])
    return ok, None


def clock_error(text, args):
    """Clock error of a trial in ppm, from its log or else its plusargs."""
    found = PPM_LOG.search(text) or PPM_ARG.search(args)
    return float(found.group(1)) if found else None


def sign_split(rows):
    """Passes per clock-error sign, with the seeds that missed."""
    parts = []
    for label, test in (("+", lambda v: v is not None and v > 0), ("-", lambda v: v is not None and v < 0),
                        ("0", lambda v: v == 0), ("?", lambda v: v is None)):
        group = [r for r in rows if test(r[3])]
        if not group:
            continue
        missed = [str(r[0]) for r in group if not r[1]]
        part = f"{label}ppm {sum(r[1] for r in group)} of {len(group)}"
        if missed:
            part += f" (missed seeds {' '.join(missed)})"
        parts.append(part)
    return ", ".join(parts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sets", nargs="+", default=[name for name in SETS
                                                     if not name.endswith("fll_on") and name not in BY_NAME])
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--trials", type=int, default=None, help="trials per pair, overriding each set")
    parser.add_argument("--build", default="build/acq")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--extra", default="", help="plusargs added to every trial")
    parser.add_argument("--known", default="dv/known_issues.txt")
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")
    os.makedirs(args.build, exist_ok=True)

    jobs = []
    for name in args.sets:
        count, make_args, _ = SETS[name]
        count = args.trials or count
        for pair in args.pairs:
            first = FIRST_SEED.get(name, 1)
            for seed in range(first, first + count):
                trial_args = make_args(pair, seed)
                if trial_args is not None:
                    jobs.append((name, pair, seed, f"{trial_args} {args.extra}"))

    # Longest trials first, by the times of the last run in this folder
    times_path = os.path.join(args.build, "times.txt")
    def trial_name(job):
        return f"{job[0]}_pair{job[1]}_seed{job[2]}"

    jobs = run_times.longest_first(jobs, trial_name, run_times.load(times_path), lambda job: 1)
    measured = {}

    results = {}
    # One core a trial, as in run_tests.py
    cores = Cores(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(timed_sim, template, args.build, f"{n}_pair{p}", s, a, cores): (n, p, s, a)
                   for n, p, s, a in jobs}
        for future in concurrent.futures.as_completed(futures):
            name, pair, seed, trial_args = futures[future]
            ok, text, elapsed = future.result()
            measured[trial_name((name, pair, seed))] = elapsed
            passed, value = judge(name, pair, seed, ok, text)
            ppm = clock_error(text, trial_args)
            results.setdefault((name, pair), []).append((seed, passed, value, ppm))
            if not passed:
                print(f"FAIL {name} pair {pair} seed {seed}", flush=True)
    run_times.save(times_path, measured)

    # Targets: 38 of 40 for cold starts, every trial for relock and noise. A
    # set listed as a known issue (acq:SET:pairN) with a figure P/N is not
    # counted while it passes at least P of its N trials.
    known = known_issues.read(args.known) if not args.extra else {}
    failed_sets = 0
    known_sets = 0
    total = 0
    notes = []
    for name in args.sets:
        for pair in args.pairs:
            rows = sorted(results.get((name, pair), []))
            if not rows and make_pair_args(name, pair) is None:
                continue
            total += 1
            passes = sum(r[1] for r in rows)
            needed = ((38 * len(rows) + 39) // 40 if name in ("cold30", "threshold", "threshold_fll_on", "fill_bound",
                                                              "fill_bound_clean")
                      else len(rows))
            wrong_seeds = [str(r[0]) for r in rows if name in FILL_SETS and r[2] and r[2][1] > 0]
            met = passes >= needed and bool(rows) and not wrong_seeds
            state, suffix, note = known_issues.verdict(known, f"acq:{name}:pair{pair}", met, "passes",
                                                       (passes, len(rows)))
            failed_sets += state == "fail"
            known_sets += state == "known"
            if note:
                notes.append(note)
            line = f"{name} pair {pair} {PAIR_NAMES[pair]}: {passes} of {len(rows)} passed, {needed} needed"
            if name in ("threshold", "threshold_fll_on", "low_rate", "fail_first", "fail_first_long", "wrong_hyp",
                        "depth1", "depth4"):
                times = sorted(r[2] for r in rows if r[1] and r[2])
                if times:
                    line += f", frame lock median {times[len(times) // 2]} worst {times[-1]} symbols"
            if name in FILL_SETS:
                locks = sorted(r[2][0] for r in rows if r[2] and r[2][0] and r[2][1] == 0)
                if locks:
                    line += f", frame lock median {locks[len(locks) // 2]} worst {locks[-1]} symbols"
                if wrong_seeds:
                    line += f", wrong or misframed frames at seeds {' '.join(wrong_seeds)}"
            if name.startswith("relock"):
                flags = [r[2][0] for r in rows if r[2]]
                relocks = [r[2][1] for r in rows if r[2]]
                if flags:
                    line += f", loss flagged worst {max(flags)} symbols"
                if relocks:
                    line += f", frame-synced data worst {max(relocks)} symbols after return"
            if name == "badin":
                losses = [r[2] for r in rows if r[2] is not None]
                line += f", {sum(losses)} losses of lock in {sum(1 for v in losses if v)} runs"
            print(line + (": met" if met else ": missed") + suffix)
            if rows:
                print(f"  {name} pair {pair} by clock error: {sign_split(rows)}")
    for note in notes:
        print(note)
    print(f"acquisition: {total - failed_sets - known_sets} passed, {failed_sets} failed, "
          f"{known_sets} known issues")
    return 1 if failed_sets else 0


if __name__ == "__main__":
    sys.exit(main())
