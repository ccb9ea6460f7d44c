#!/usr/bin/env python3
# ============================================================================
# hold_hw.py : loss increments of the top level against the model
# ============================================================================

import argparse
import concurrent.futures
import math
import os
import re
import shlex
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "model"))
import analysis_hold as hold                                          # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cores                                                          # noqa: E402
from acq_trials import THRESHOLD_EBN0, trial_channel                  # noqa: E402

RESULT_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$", re.M)
HOLD_LINE = re.compile(r"^hold: sym (\d+) st (\d+) fade (\d+) inc (-?\d+) both (\d+) level (\d+)"
                       r"(?: amp (\d+) scale (\d+))?(?: peak -?\d+ res -?\d+)?(?: .*)?$", re.M)
QUIET_LINE = re.compile(r"^hold: sym \d+ st (\d+) .* quiet_amp (\d+) quiet (\d+) quiet_level (\d+)\s*$", re.M)
LOSS_LINE = re.compile(r"^ber: pair \d+ ebn0 \S+ bits \d+ errors \d+ missing \d+ frames \d+ losses (\d+)", re.M)
RELOCK_LINE = re.compile(r"^relock: pair \d+ flagged (\d+) relocked (\d+)", re.M)
PAIR_NAMES = {0: "{4/16,5/16}", 1: "{5/16,6/16}", 2: "{9/16,10/16}"}
# Input ratios of the rate plan: the default link of each test (5 input
# samples per symbol, no half-band), the lowest and highest Farrow input
# ratios at 28.75 and 18.2 Msym/s (the latter with the half-band filtering at
# the input rate, 143.75 MS/s), and 16 input samples per symbol through CIC 2
# and the half-band at 64 clocks per symbol
RATIOS = {"default": "", "low": "+SPS=4 +CPS=20", "high": "+SPS=7.9 +CPS=31.6 +HB_FILTER",
          "cic": "+SPS=16 +CPS=64 +CIC=2 +HB_DECIM"}
TRACK = 5
LONG_SPAN = 512           # ticks of the long span, judged without the quiet flag
QUIET_SKIP = 2048          # noise increments before the quiet mean has settled, not taken
QUIET_SHIFT = 6            # time constant of the quiet mean, 2^6 symbols
TRACK_SKIP = 256           # increments after the entry to TRACK not taken, gear steps
MEAN_TOLERANCE = 0.10      # of the model's mean and spread
SCALE_ONE = 32768          # threshold scale of 1.0


def run_sim(template, build, name, seed, args, keep=False):
    command = template.format(filelist="dv/top/files.f", top="pcpm_tb", seed=seed,
                              args=f"+SEED={seed} {args} +TRACE_HOLD")
    log_path = os.path.join(build, f"{name}.log")
    if keep and os.path.exists(log_path):
        with open(log_path, errors="replace") as log:
            text = log.read()
        results = RESULT_LINE.findall(text)
        return bool(results) and results[-1][1] == "0", text
    try:
        with open(log_path, "w") as log, cores.pin(shlex.split(command)) as argv:
            proc = subprocess.run(argv, stdout=log, stderr=subprocess.STDOUT, timeout=3600)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = -1
    with open(log_path, errors="replace") as log:
        text = log.read()
    results = RESULT_LINE.findall(text)
    return code == 0 and bool(results) and results[-1][1] == "0", text


def hold_rows(text):
    """The trace rows; a trace without the scale reads as the scale of 1.0."""
    rows = [[int(v) if v else (SCALE_ONE if i == 7 else 0) for i, v in enumerate(row)]
            for row in HOLD_LINE.findall(text)]
    return np.array(rows, dtype=np.int64).reshape(-1, 8)


def increments(text, scale=None):
    """State, fade flag and loss increments in units of P' + Q'. With a scale,
    the increments are taken again against the thresholds of that scale, as
    a dropout sees those that a lock has learnt."""
    rows = hold_rows(text)
    values = rows[:, 3] / rows[:, 4]
    if scale is not None:
        clipped = (rows[:, 3] + rows[:, 5]) / rows[:, 4] * rows[:, 7] / (scale * SCALE_ONE)
        values = np.clip(clipped, -hold.CLIP, hold.CLIP) - hold.LEVEL_K / 16.0
    return rows[:, 1], rows[:, 2], values


def track_scale(text):
    """Mean threshold scale of the TRACK increments, 1.0 at the reference."""
    rows = hold_rows(text)
    track = rows[rows[:, 1] == TRACK, 7]
    return float(track.mean()) / SCALE_ONE if track.size else 1.0


def quiet_rows(text):
    """State, quiet mean, quiet flag and its level of every trace row."""
    rows = QUIET_LINE.findall(text)
    return np.array(rows, dtype=np.int64).reshape(-1, 4)


def quiet_clear(noise, good, level):
    """Chance that the quiet mean is at or above its level in one clock at
    the end of the first span wholly in the noise, from a normal law of the
    measured mean and spread of noise alone, with the share of the signal's
    mean that the quiet mean still keeps after SPAN ticks of noise."""
    if noise.size == 0 or good.size == 0:
        return 1.0
    kept = math.exp(-hold.SPAN / 2.0 ** QUIET_SHIFT) * (good.mean() - noise.mean())
    return 0.5 * math.erfc((level - noise.mean() - kept) / (noise.std() * math.sqrt(2.0)))


def contiguous_parts(state, values, states):
    """Sums of 32 increments within each run of increments in the given states."""
    inside = np.isin(state, states)
    parts = []
    start = None
    for i, flag in enumerate(np.append(inside, False)):
        if flag and start is None:
            start = i
        elif not flag and start is not None:
            run = values[start:i]
            count = run.size // hold.PART
            if count:
                parts.append(run[:count * hold.PART].reshape(count, hold.PART).sum(axis=1))
            start = None
    return np.concatenate(parts) if parts else np.zeros(0)


def read_model_table():
    table = {}
    with open(hold.TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            pair, seed, good_mean, good_std, noise_mean, noise_std, _, _ = line.split()
            table.setdefault(int(pair), []).append(
                (float(good_mean), float(good_std), float(noise_mean), float(noise_std)))
    return {pair: np.mean(rows, axis=0) for pair, rows in table.items()}


def trial(template, build, pair, seed, bits, keep, ratio):
    ebn0 = THRESHOLD_EBN0[pair]
    good_ok, good_text = run_sim(template, build, f"ber_pair{pair}_seed{seed}", seed,
                                 f"+TEST=ber +PAIR={pair} +EBN0={ebn0:.2f} +BITS={bits} {ratio}", keep)
    noise_ok, noise_text = run_sim(template, build, f"noise_pair{pair}_seed{seed}", seed,
                                   f"+TEST=acq_noise +PAIR={pair} +EBN0={ebn0:.2f} {ratio}", keep)
    drop_ok, drop_text = run_sim(template, build, f"relock_pair{pair}_seed{seed}", seed,
                                 f"+TEST=relock +PAIR={pair} +EBN0={ebn0:.2f} {trial_channel('relock', pair, seed)} "
                                 f"{ratio}", keep)
    out = {"ok": good_ok and noise_ok and drop_ok}

    # good lock: TRACK of the BER run after the gear steps, at the scale it learns
    state, _, values = increments(good_text)
    out["scale"] = track_scale(good_text)
    track = values[state == TRACK][TRACK_SKIP:]
    parts = track[:track.size // hold.PART * hold.PART].reshape(-1, hold.PART).sum(axis=1)
    out["good"] = track
    out["good_ratio"] = float(parts.var() / (hold.PART * track.var())) if track.size else 0.0
    quiet = quiet_rows(good_text)
    out["quiet_good"] = quiet[quiet[:, 0] == TRACK][TRACK_SKIP:, 1]
    out["quiet_good_set"] = int(quiet[quiet[:, 0] == TRACK][TRACK_SKIP:, 2].sum())
    losses = LOSS_LINE.findall(good_text)
    out["losses"] = int(losses[-1]) if losses else -1

    # noise alone: whole parts inside the PLL and verify windows, judged
    # against the thresholds that the good lock learnt
    state, _, values = increments(noise_text, out["scale"])
    out["noise"] = values
    out["noise_parts"] = contiguous_parts(state, values, (3, 4))
    quiet = quiet_rows(noise_text)
    out["quiet_noise"] = quiet[QUIET_SKIP:, 1]
    out["quiet_level"] = int(quiet[-1, 3]) if quiet.size else 0

    # dropout: increments inside the fade, and the flag
    _, faded, values = increments(drop_text)
    out["drop"] = values[faded == 1][hold.NOISE_SKIP:]
    flags = RELOCK_LINE.findall(drop_text)
    out["flagged"] = int(flags[-1][0]) if flags else -1
    return pair, seed, out


def main():
    parser = argparse.ArgumentParser(description="Loss increments of the top level against the model")
    parser.add_argument("--build", default="build/hold")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--keep", action="store_true", help="read the logs already in the build folder")
    parser.add_argument("--ratio", choices=sorted(RATIOS), default="default",
                        help="input samples per symbol: the tests' default of 5, low (4), high (7.9) or cic (16)")
    args = parser.parse_args()
    cores.setup(args.jobs)
    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")
    build = os.path.join(args.build, args.ratio) if args.ratio != "default" else args.build
    os.makedirs(build, exist_ok=True)
    expected = read_model_table()
    per_hour = hold.RATE * 3600.0 / hold.PART

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(trial, template, build, p, s, args.bits, args.keep, RATIOS[args.ratio]) for p in args.pairs for s in args.seeds]
        rows = sorted(f.result() for f in futures)

    print(f"Input ratio: {args.ratio}")
    print("Loss increments of the top level in units of P + Q (clipped, less the level), the model's mean of "
          "three seeds in brackets. Good lock: TRACK of a BER run at the float 1e-3 point. Noise: the PLL and "
          "verify windows of 200,000 symbols of noise alone. Dropout: the fade of a relock trial")
    print("The noise increments are taken against the thresholds at the scale s that the good lock learnt "
          "(the mean scale of its TRACK increments)")
    print(f"  {'pair':<13} {'seed':>4} {'good':>7} {'mean':>15} {'std':>15} {'ratio':>5} {'s':>5} {'noise':>6} "
          f"{'mean':>16} {'std':>15} {'drop':>5} {'mean':>7} {'flag':>5}")
    failed = 0
    for pair, seed, f in rows:
        model = expected[pair]
        good, noise, drop = f["good"], f["noise"], f["drop"]
        print(f"  {PAIR_NAMES[pair]:<13} {seed:4d} {good.size:7d} {good.mean():7.3f} ({model[0]:5.3f}) "
              f"{good.std():6.3f} ({model[1]:5.3f}) {f['good_ratio']:5.2f} {f['scale']:5.3f} {noise.size:6d} "
              f"{noise.mean():7.3f} "
              f"({model[2]:6.3f}) {noise.std():6.3f} ({model[3]:5.3f}) {drop.size:5d} {drop.mean():7.3f} "
              f"{f['flagged']:5d}")

    print(f"Rates at level {hold.LEVEL_K}/16 from the measured increments of the top level, by the method of the "
          f"model: false losses from the {hold.SPAN}-fold law of a good lock's increments, {per_hour:.3e} part ends "
          f"per hour at {hold.RATE / 1e6:.2f} Msym/s; late flags from the laws of noise spans built of "
          f"independent parts")
    print(f"The short span flags only with the quiet flag set, so its false rate is at most the one above. "
          f"The long span of {LONG_SPAN} ticks flags without it, from the {LONG_SPAN}-fold law (long/hour). "
          f"A dropout is also late when the quiet mean of noise alone stays at or above its level (quiet/clock, "
          f"normal tail of the mean over the noise run, with the signal's share left after {hold.SPAN} ticks), "
          f"which late+quiet adds")
    print(f"  {'pair':<13} {'seed':>4} {'false/span':>10} {'false/hour':>10} {'Chernoff':>9} {'long/hour':>9} "
          f"{'losses':>6} {'parts':>5} {'late':>9} {'one span':>9} {'quiet/clk':>9} {'late+quiet':>10}  result")
    for pair, seed, f in rows:
        model = expected[pair]
        # A run whose trace was not read fails here, before the rates
        if f["good"].size == 0 or f["noise"].size == 0 or f["drop"].size == 0:
            failed += 1
            print(f"  {PAIR_NAMES[pair]:<13} {seed:4d}  no hold trace read")
            continue
        false_span, false_chernoff, late, one_span = hold.rates(f["good"], f["good_ratio"], f["noise_parts"])
        hourly = false_span * per_hour
        long_span, _ = hold.span_tail(hold.stretch(f["good"], f["good_ratio"]), LONG_SPAN, below=True)
        clear = quiet_clear(f["quiet_noise"], f["quiet_good"], f["quiet_level"])
        faults = []
        if not f["ok"]:
            faults.append("simulation failed")
        if abs(f["good"].mean() - model[0]) > MEAN_TOLERANCE * model[0]:
            faults.append("good mean off the model")
        if abs(f["good"].std() - model[1]) > MEAN_TOLERANCE * model[1]:
            faults.append("good spread off the model")
        # The noise law is the model's at the default link only: at another
        # ratio the AGC lifts noise alone by another factor, and the late
        # rate below judges it
        if args.ratio == "default" and abs(f["noise"].mean() - model[2]) > MEAN_TOLERANCE * model[3]:
            faults.append("noise mean off the model")
        if args.ratio == "default" and abs(f["noise"].std() - model[3]) > MEAN_TOLERANCE * model[3]:
            faults.append("noise spread off the model")
        if hourly > hold.FALSE_GOAL or f["losses"] != 0:
            faults.append("false losses")
        if long_span * per_hour > hold.FALSE_GOAL:
            faults.append("false losses of the long span")
        if late + clear >= hold.LATE_GOAL or not 0 < f["flagged"] <= hold.LIMIT:
            faults.append("late flags")
        failed += bool(faults)
        print(f"  {PAIR_NAMES[pair]:<13} {seed:4d} {false_span:10.2e} {hourly:10.2e} {false_chernoff * per_hour:9.2e} "
              f"{long_span * per_hour:9.2e} {f['losses']:6d} {f['noise_parts'].size:5d} {late:9.2e} {one_span:9.2e} "
              f"{clear:9.2e} {late + clear:10.2e}  "
              f"{'; '.join(faults) if faults else 'pass'}")
    # The far tail of one seed's law moves by a factor of ten or more from
    # seed to seed; the pooled law of each pair is printed beside the rows,
    # which alone are judged
    print("Pooled over the seeds of each pair (not judged)")
    for pair in sorted({row[0] for row in rows}):
        runs = [f for p, _, f in rows if p == pair]
        good = np.concatenate([f["good"] for f in runs])
        parts = np.concatenate([f["good"][:f["good"].size // hold.PART * hold.PART].reshape(-1, hold.PART).sum(axis=1)
                                for f in runs])
        ratio = float(parts.var() / (hold.PART * good.var()))
        false_span, _, late, _ = hold.rates(good, ratio, np.concatenate([f["noise_parts"] for f in runs]))
        print(f"  {PAIR_NAMES[pair]:<13} good mean {good.mean():6.3f} std {good.std():6.3f} false/span "
              f"{false_span:9.2e} false/hour {false_span * per_hour:9.2e} late {late:9.2e}")
    print("Quiet mean: noise alone after its first 2,048 increments, and TRACK of the BER run, against the level")
    print(f"  {'pair':<13} {'seed':>4} {'level':>6} {'noise mean':>10} {'std':>6} {'max':>6} {'good mean':>9} "
          f"{'std':>6} {'min':>6} {'q set':>6}")
    for pair, seed, f in rows:
        noise, good = f["quiet_noise"], f["quiet_good"]
        if noise.size == 0 or good.size == 0:
            failed += 1
            print(f"  {PAIR_NAMES[pair]:<13} {seed:4d}  no quiet trace read")
            continue
        print(f"  {PAIR_NAMES[pair]:<13} {seed:4d} {f['quiet_level']:6d} {noise.mean():10.0f} {noise.std():6.0f} "
              f"{noise.max():6d} {good.mean():9.0f} {good.std():6.0f} {good.min():6d} {f['quiet_good_set']:6d}")
    print(f"{len(rows) - failed} of {len(rows)} rows pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
