#!/usr/bin/env python3
# ============================================================================
# ber_hw.py : top-level BER against the float model
# ============================================================================

import argparse
import concurrent.futures
import hashlib
import math
import multiprocessing
import os
import re
import shlex
import subprocess
import sys

import cores
import known_issues as known_list

RESULT_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$", re.M)
BER_LINE = re.compile(r"^ber: pair (\d+) ebn0 (\S+) bits (\d+) errors (\d+) missing (\d+) "
                      r"frames (\d+) losses (\d+) locked (\d)\s*$", re.M)
FLOAT_LINE = re.compile(r"^(\d+) (\S+) (\d+) (\d+) (\S+)\s*$", re.M)
FRAME_LINE = re.compile(r"^frame errors: frame (\d+) bits (\d+) age (\d+) symbols\s*$", re.M)
LOOPS_LINE = re.compile(r"^loops: symbol (\d+) acq \d+ frame \d+ hyp \d+ timing \S+ freq (\S+)", re.M)
EARLY = 3000               # symbols after frame LOCK counted as early

# NCO_FREQ of the carrier offset in fractions of the symbol rate: cycles per
# resampler sample (4 per symbol) times 2^32
def nco_truth(offset):
    return offset / 4 * 2 ** 32

# Eb/N0 in dB at BER 1e-3 of the float 16-state model, 200,000 bits per point
FLOAT_POINTS = {0: 9.13, 1: 8.00, 2: 5.78}
TARGET = 1e-3


# Sources of the top-level simulation, hashed into the key of each run
SOURCE_DIRS = ("rtl", "dv/tb", "dv/top", "dv/checkers")


def sources_digest():
    digest = hashlib.sha256()
    for folder in SOURCE_DIRS:
        for root, dirs, files in os.walk(folder):
            dirs.sort()
            for name in sorted(files):
                path = os.path.join(root, name)
                digest.update(path.encode() + b"\0")
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


# A run whose log, exit code and key (command and sources) are kept beside it
# in another build folder is read from there instead of being run again, so
# that targets sharing a simulation run it once.
# A sample width or a carrier offset other than the testbench's (16 bits, 1%
# of the symbol rate) is given as a define and a plusarg, and named in the log.
def run_hardware(template, pair, ebn0, bits, seed, settle, build, reuse=None, sample_w=None, offset=None):
    args = f"+TEST=ber +PAIR={pair} +SEED={seed} +EBN0={ebn0:.2f} +BITS={bits} +SETTLE={settle} +TRACE"
    variant = ""
    if offset is not None:
        args += f" +OFFSET={offset}"
        variant += f"_offset{offset}"
    if sample_w is not None:
        args += f" +define+SAMPLE_W={sample_w}"
        variant += f"_w{sample_w}"
    command = template.format(filelist="dv/top/files.f", top="pcpm_tb", seed=seed, args=args)
    name = f"pair{pair}_ebn0_{ebn0:.2f}_seed{seed}{variant}.log"
    log_path = os.path.join(build, name)
    key = hashlib.sha256((command + "\n" + sources_digest()).encode()).hexdigest()
    code = None
    if reuse:
        kept = os.path.join(reuse, name)
        try:
            with open(kept + ".key") as handle:
                kept_key, kept_code = handle.read().split()
            if kept_key == key:
                log_path, code = kept, int(kept_code)
        except (OSError, ValueError):
            pass
    if code is None:
        try:
            with open(log_path, "w") as log, cores.pin(shlex.split(command)) as argv:
                proc = subprocess.run(argv, stdout=log,
                                      stderr=subprocess.STDOUT, timeout=3600)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = -1
        with open(log_path + ".key", "w") as handle:
            handle.write(f"{key} {code}\n")
    with open(log_path, errors="replace") as log:
        text = log.read()
    results = RESULT_LINE.findall(text)
    counts = BER_LINE.findall(text)
    result = {"ok": code == 0 and bool(results) and results[-1][1] == "0", "log": log_path,
              "frames": [(int(f), int(b), int(a)) for f, b, a in FRAME_LINE.findall(text)]}
    loops = LOOPS_LINE.findall(text)
    if loops:
        # Carrier frequency error at the first poll of the count, cycles per symbol
        truth = nco_truth(0.01 if offset is None else offset)
        result["freq_error"] = (int(loops[0][1]) - truth) * 4 / 2 ** 32
    if counts:
        _, _, bits_counted, errors, missing, frames, losses, locked = counts[-1]
        result.update(bits=int(bits_counted), errors=int(errors), missing=int(missing),
                      tallied=int(frames), losses=int(losses), locked=locked == "1")
    return pair, ebn0, seed, result


def run_float(pair, ebn0, bits, seed):
    command = [sys.executable, "dv/model/ber_curves.py", "--point", f"{ebn0:.2f}",
               "--pairs", str(pair), "--bits", str(bits), "--seed", str(seed)]
    output = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    _, _, errors, counted, _ = FLOAT_LINE.findall(output)[-1]
    return pair, ebn0, seed, int(errors) / int(counted)


# Fixed-point MF, SSP and trellis models with ideal synchronization
def run_fixed(pair, ebn0, bits, seed):
    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "dv", "model"))
    from pcpm_model import chain
    errors, counted = chain.run(pair, ebn0, bits, seed)
    return pair, ebn0, seed, errors / counted


# Eb/N0 at BER 1e-3 of the 256-state MLSD, from points below the float point
def run_mlsd(pair, bits, seed):
    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "dv", "model"))
    from pcpm_model import detect
    grid = [FLOAT_POINTS[pair] - 3.0 + 0.5 * k for k in range(7)]
    bers = []
    for ebn0 in grid:
        errors, counted = detect.simulate(pair, ebn0, bits, "full", seed)
        bers.append(errors / counted)
    return pair, detect.ebn0_at_ber(grid, bers, TARGET)


def ber_of(result):
    if not result.get("bits"):
        return None
    return result["errors"] / result["bits"]


def text_of(ber):
    return "-" if ber is None else f"{ber:.3e}"


# Eb/N0 where the log BER line through two points crosses the target
def crossing(points):
    usable = [(e, b) for e, b in points if b]
    if len(usable) < 2 or usable[1][1] >= usable[0][1]:
        return None
    (e0, b0), (e1, b1) = usable[:2]
    slope = (math.log10(b1) - math.log10(b0)) / (e1 - e0)
    return e0 + (math.log10(TARGET) - math.log10(b0)) / slope


def known_issues(path="dv/known_issues.txt"):
    # Rows such as "ber-hw:pair0:seed2 0.45dB reason" name a measured miss that
    # is not counted while it is no worse than its figure; a reference row at
    # the float point is named with ":reference" after the seed
    return known_list.read(path) if os.path.exists(path) else {}


def row_verdict(result, judged):
    """Verdict of one row, with the kind of its miss for the known-issue figure."""
    if not result.get("locked"):
        return "no frame lock", None
    if not result["ok"]:
        return "count incomplete", None
    if result.get("losses", 0):
        return "lock lost", "lost"
    if judged:
        return ("pass" if ber_of(result) <= TARGET else "fail"), "loss"
    return "pass", None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--loss", type=float, default=0.4, help="allowed implementation loss, dB")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--settle", type=int, default=0, help="symbols skipped after frame lock")
    parser.add_argument("--sample-w", type=int, default=None, help="SAMPLE_W of the design, 12 to 16")
    parser.add_argument("--offset", type=float, default=None, help="carrier offset, fraction of Rs")
    parser.add_argument("--build", default="build/ber")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")
    os.makedirs(args.build, exist_ok=True)

    # Both points of every pair and seed
    points = [(p, FLOAT_POINTS[p] + shift, seed) for p in args.pairs for seed in args.seeds
              for shift in (0.0, args.loss)]
    hardware = {}
    model = {}
    mlsd = {}
    # Simulations and the float model from threads, the Python models in
    # processes. The processes are spawned, not forked, because a fork taken
    # while the simulation threads run can copy a held lock and hang.
    spawn = multiprocessing.get_context("spawn")
    cores.setup(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool, \
         concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs, mp_context=spawn) as workers:
        sims = [pool.submit(run_hardware, template, p, e, args.bits, seed, args.settle, args.build,
                            sample_w=args.sample_w, offset=args.offset)
                for p, e, seed in points]
        floats = [pool.submit(run_float, p, e, args.bits, seed) for p, e, seed in points]
        fixed_runs = [workers.submit(run_fixed, p, e, args.bits, seed) for p, e, seed in points]
        gaps = [workers.submit(run_mlsd, p, args.bits, args.seeds[0]) for p in args.pairs]
        for future in concurrent.futures.as_completed(sims):
            pair, ebn0, seed, result = future.result()
            hardware[(pair, ebn0, seed)] = result
        for future in floats:
            pair, ebn0, seed, ber = future.result()
            model[(pair, ebn0, seed)] = ber
        fixed = {}
        for future in fixed_runs:
            pair, ebn0, seed, ber = future.result()
            fixed[(pair, ebn0, seed)] = ber
        for future in gaps:
            pair, at = future.result()
            mlsd[pair] = at

    # Table
    print("fixed: fixed-point MF, SSP and trellis models with ideal synchronization; early: bit errors")
    print("in frames within 3,000 symbols of frame LOCK; freq: NCO frequency error at the first poll")
    print("after frame LOCK, cycles per symbol")
    print(f"{'pair':>4} {'seed':>4} {'Eb/N0 dB':>9} {'float BER':>10} {'fixed BER':>10} {'top BER':>10} "
          f"{'errors':>7} {'bits':>7} {'missing':>8} {'losses':>7} {'early':>6} {'freq':>9}  result")
    known = known_issues()
    failed = 0
    listed = 0
    rows = 0
    notes = []
    for pair in args.pairs:
        for seed in args.seeds:
            top_crossing = crossing([(e, ber_of(hardware[(pair, e, seed)]))
                                     for e in (FLOAT_POINTS[pair], FLOAT_POINTS[pair] + args.loss)])
            loss = None if top_crossing is None else top_crossing - FLOAT_POINTS[pair]
            for ebn0 in (FLOAT_POINTS[pair], FLOAT_POINTS[pair] + args.loss):
                result = hardware[(pair, ebn0, seed)]
                ber = ber_of(result)
                judged = ebn0 > FLOAT_POINTS[pair]
                early = sum(b for _, b, age in result["frames"] if age < EARLY)

                # Every row must hold lock; the BER is judged at float + loss. A
                # listed row is waived down to its figure: the loss in dB of the
                # two points, or the losses of lock
                verdict, kind = row_verdict(result, judged)
                rows += 1
                name = f"ber-hw:pair{pair}:seed{seed}" + ("" if judged else ":reference")
                value = loss if kind == "loss" else result.get("losses", 0)
                state, suffix, note = known_list.verdict(known, name, verdict == "pass", kind, value)
                verdict += suffix
                listed += state == "known"
                failed += state == "fail"
                if note:
                    notes.append(note)
                if not judged:
                    verdict = "reference, " + verdict
                freq = result.get("freq_error")
                freq_text = "-" if freq is None else f"{freq:+.1e}"
                print(f"{pair:>4} {seed:>4} {ebn0:9.2f} {text_of(model[(pair, ebn0, seed)]):>10} "
                      f"{text_of(fixed[(pair, ebn0, seed)]):>10} {text_of(ber):>10} "
                      f"{result.get('errors', 0):>7} {result.get('bits', 0):>7} {result.get('missing', 0):>8} "
                      f"{result.get('losses', 0):>7} {early:>6} {freq_text:>9}  {verdict}")
                worst = max(result["frames"], key=lambda f: f[1], default=None)
                if worst and worst[1] >= 32:
                    print(f"{'':>20} worst frame {worst[0]}: {worst[1]} bit errors, "
                          f"{worst[2]} symbols after frame LOCK")
            if top_crossing is not None:
                print(f"     pair {pair} seed {seed}: BER 1e-3 near {top_crossing:.2f} dB, float "
                      f"{FLOAT_POINTS[pair]:.2f} dB, loss about {loss:.2f} dB")
            else:
                print(f"     pair {pair} seed {seed}: loss not found from the two points")
        if mlsd.get(pair) is not None and not math.isnan(mlsd[pair]):
            print(f"     pair {pair}: 256-state MLSD at BER 1e-3 near {mlsd[pair]:.2f} dB, gap of the "
                  f"16-state detector {FLOAT_POINTS[pair] - mlsd[pair]:.2f} dB (printed, not enforced)")
        else:
            print(f"     pair {pair}: 256-state MLSD crossing not found in its grid")

    for note in notes:
        print(note)
    if listed:
        print(f"known issues, not counted: {listed}")
    print(f"implementation loss and lock, every row: {rows - failed - listed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
