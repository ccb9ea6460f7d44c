#!/usr/bin/env python3
# ============================================================================
# ber_coast.py : BER of periodic payloads between random frames
# ============================================================================

import argparse
import concurrent.futures
import multiprocessing
import os
import re
import shlex
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import known_issues as known_list  # noqa: E402
from ber_hw import FLOAT_POINTS, known_issues  # noqa: E402

RESULT_LINE = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$", re.M)
CLASS_LINE = re.compile(r"^coast: pair (\d+) ebn0 (\S+) class (\S+) frames (\d+) bits (\d+) errors (\d+) "
                        r"missing (\d+)\s*$", re.M)
ERROR_LINE = re.compile(r"^\[\d+\] ERROR: (.*)$", re.M)
# Failed checks that a loss of lock fails by itself
LOSS_CHECKS = re.compile(r"^(\d+ losses of lock|no loss of frame lock) through the periodic stretches$")
LOCK_LINE = re.compile(r"^coast: pair (\d+) ebn0 (\S+) locked (\d)(?: losses (\d+) frame_losses (\d+))?\s*$", re.M)
CLASSES = ("random", "fill_00", "fill_ff", "fill_55", "fill_33")
FILLS = {"fill_00": 0x00, "fill_ff": 0xFF, "fill_55": 0x55, "fill_33": 0x33}


def run_hardware(template, pair, ebn0, seed, build):
    args = f"+TEST=coast +PAIR={pair} +SEED={seed} +EBN0={ebn0:.2f}"
    command = template.format(filelist="dv/top/files.f", top="pcpm_tb", seed=seed, args=args)
    log_path = os.path.join(build, f"coast_pair{pair}_seed{seed}.log")
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(shlex.split(command), stdout=log, stderr=subprocess.STDOUT,
                                  timeout=3600).returncode
    except subprocess.TimeoutExpired:
        code = -1
    with open(log_path, errors="replace") as log:
        text = log.read()
    results = RESULT_LINE.findall(text)
    result = {"ok": code == 0 and bool(results) and results[-1][1] == "0", "log": log_path, "classes": {},
              "failed_checks": int(results[-1][1]) if results else None,
              "loss_checks": sum(bool(LOSS_CHECKS.match(e)) for e in ERROR_LINE.findall(text))}
    for _, _, name, frames, bits, errors, missing in CLASS_LINE.findall(text):
        result["classes"][name] = (int(frames), int(bits), int(errors), int(missing))
    locks = LOCK_LINE.findall(text)
    if locks:
        _, _, locked, losses, frame_losses = locks[-1]
        result.update(locked=locked == "1", losses=int(losses or 0), frame_losses=int(frame_losses or 0))
    return pair, seed, result


# Float 16-state detector with ideal synchronization on a payload of one
# repeated byte, as the model's random-data run but with the data fixed
def float_payload(pair, ebn0, bits, seed, payload):
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "model"))
    import numpy as np
    from pcpm_model import channel, cpm, detect
    if payload == "random":
        errors, counted = detect.simulate(pair, ebn0, bits, "reduced", seed)
        return pair, ebn0, payload, errors / counted
    pattern = cpm.bits_to_symbols(np.unpackbits(np.array([FILLS[payload]] * 2, dtype=np.uint8)))
    rng = np.random.default_rng(seed)
    block = 1024
    counted_symbols = block - detect.START_SYMBOL - detect.TAIL_SYMBOLS
    blocks = -(-bits // (cpm.BITS_PER_SYMBOL * counted_symbols))
    head = np.array([0, 3])
    first = detect.first_sample("reduced")
    errors = 0
    counted = 0
    done = 0
    while done < blocks:
        size = min(64, blocks - done)
        phase = rng.integers(0, len(pattern), size=size)
        data = np.stack([np.roll(np.resize(pattern, block), -int(p)) for p in phase])
        data[:, :2] = head
        x = np.stack([cpm.modulate(d, pair, 4, 0, first, num_samples=4 * block) for d in data])
        x = x + np.sqrt(channel.noise_variance(ebn0, 4)) * channel.box_muller(x.size, rng).reshape(x.shape)
        decoded = detect.detect(x, pair, head, 0, "reduced")
        sent = data[:, detect.START_SYMBOL:][:, :counted_symbols]
        got = decoded[:, :counted_symbols]
        errors += int(np.sum(cpm.symbols_to_bits(sent.reshape(-1)) != cpm.symbols_to_bits(got.reshape(-1))))
        counted += sent.size * cpm.BITS_PER_SYMBOL
        done += size
    return pair, ebn0, payload, errors / counted


def ber_text(errors, bits):
    return "-" if not bits else f"{errors / bits:.3e}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--loss", type=float, default=0.4, help="allowed implementation loss, dB")
    parser.add_argument("--model-bits", type=int, default=200000)
    parser.add_argument("--build", default="build/coast")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        sys.exit("SIM_TEMPLATE is not set; run through make")
    os.makedirs(args.build, exist_ok=True)

    # Simulations from threads, the model in spawned processes
    hardware = {}
    model = {}
    spawn = multiprocessing.get_context("spawn")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        sims = [pool.submit(run_hardware, template, p, FLOAT_POINTS[p], s, args.build)
                for p in args.pairs for s in args.seeds]
        for future in concurrent.futures.as_completed(sims):
            pair, seed, result = future.result()
            hardware[(pair, seed)] = result
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs, mp_context=spawn) as workers:
        runs = [workers.submit(float_payload, p, FLOAT_POINTS[p] + shift, args.model_bits, 1, c)
                for p in args.pairs for c in CLASSES for shift in (0.0, -args.loss)]
        for future in runs:
            pair, ebn0, payload, ber = future.result()
            model[(pair, round(ebn0, 2), payload)] = ber

    # Table
    print(f"top-level BER at the float model's 1e-3 point; line: float BER of the same payload "
          f"{args.loss} dB lower")
    print(f"{'pair':>4} {'seed':>4} {'payload':>8} {'frames':>6} {'bits':>7} {'errors':>7} {'missing':>7} "
          f"{'top BER':>10} {'float BER':>10} {'line':>10}  result")
    known = known_issues()
    failed = 0
    listed = 0
    notes = []
    for pair in args.pairs:
        point = FLOAT_POINTS[pair]
        for seed in args.seeds:
            result = hardware[(pair, seed)]
            name = f"coast:pair{pair}:seed{seed}"
            verdicts = []
            if not result.get("locked"):
                verdicts.append("no frame lock")
            if result.get("losses") or result.get("frame_losses"):
                verdicts.append("lock lost")
            if not result["ok"]:
                verdicts.append("test failed")
            periodic = [0, 0]
            above_without_loss = 0
            for payload in CLASSES:
                frames, bits, errors, missing = result["classes"].get(payload, (0, 0, 0, 0))
                line = model[(pair, round(point - args.loss, 2), payload)]
                own = model[(pair, round(point, 2), payload)]
                if payload != "random":
                    periodic[0] += bits
                    periodic[1] += errors
                verdict = "-" if not bits else ("pass" if errors <= line * bits else "fail")
                if verdict == "fail":
                    verdicts.append(f"{payload} above the line")
                    above_without_loss += missing == 0
                print(f"{pair:>4} {seed:>4} {payload:>8} {frames:>6} {bits:>7} {errors:>7} {missing:>7} "
                      f"{ber_text(errors, bits):>10} {own:10.3e} {line:10.3e}  {verdict}")
            random_bits = result["classes"].get("random", (0, 0, 0, 0))[1]
            random_errors = result["classes"].get("random", (0, 0, 0, 0))[2]
            ratio = "-"
            if random_errors and periodic[0]:
                ratio = f"{(periodic[1] / periodic[0]) / (random_errors / random_bits):.2f}"
            outcome = "pass" if not verdicts else "fail: " + ", ".join(verdicts)
            # A listed run is waived down to its figure of losses of lock when
            # they are all that fails: every failed check of the test is one of
            # the two that a loss of lock fails by itself, and a payload is
            # above its line only where bits were missed while lock was lost
            losses_only = (all(v in ("lock lost", "test failed") or v.endswith(" above the line")
                               for v in verdicts)
                           and result.get("losses") and above_without_loss == 0
                           and result["failed_checks"] == result["loss_checks"])
            state, suffix, note = known_list.verdict(known, name, not verdicts, "lost" if losses_only else None,
                                                     result.get("losses"))
            outcome += suffix
            listed += state == "known"
            failed += state == "fail"
            if note:
                notes.append(note)
            print(f"     pair {pair} seed {seed}: periodic {ber_text(periodic[1], periodic[0])} over "
                  f"{periodic[0]} bits, random {ber_text(random_errors, random_bits)}, ratio {ratio}, "
                  f"losses {result.get('losses', '-')}, {outcome}")
    for note in notes:
        print(note)
    if listed:
        print(f"known issues, not counted: {listed}")
    print(f"coasting at the threshold, every pair and seed: "
          f"{len(args.pairs) * len(args.seeds) - failed - listed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
