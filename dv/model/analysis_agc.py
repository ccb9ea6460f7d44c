#!/usr/bin/env python3
# ============================================================================
# analysis_agc.py : AGC level bias, gain noise and step settling
# ============================================================================

import argparse
import sys
from dataclasses import replace

import numpy as np

from pcpm_model import channel, conditioner, cpm

SPS = 4.0                          # lowest input rate, samples per symbol
RELOCK_SYMBOLS = 3000
STEP_DB = -20.0
SETTLE_DB = 1.0


def gain_trace(settings, amplitude, ebn0_db, symbols, step_at, seed):
    """Gain and output level per sample, the input stepping at step_at."""
    rng = np.random.default_rng(seed)
    count = int(symbols * SPS)
    data = cpm.random_symbols(symbols + 4, rng)
    x = amplitude * cpm.modulate(data, 0, SPS, num_samples=count)
    x = channel.awgn(x, ebn0_db, SPS, rng, amplitude=amplitude)
    x[step_at:] *= 10.0 ** (STEP_DB / 20.0)
    i, q = channel.quantize(x, 16, 1.0)
    stage = conditioner.InputStage()
    gain = np.zeros(count)
    level = np.zeros(count)
    for n, word in enumerate(channel.pack_tdata(i, q)):
        out = stage.sample(int(word), settings)
        gain[n] = out["gain"]
        level[n] = abs(out["i"]) + abs(out["q"])
    return gain, level


def measure(settings, amplitude, ebn0_db, seed=1):
    """Level bias and gain noise before the step, settling after it."""
    symbols = 4 * RELOCK_SYMBOLS + 6000
    step_at = int(6000 * SPS)
    gain, level = gain_trace(settings, amplitude, ebn0_db, symbols, step_at, seed)
    steady = slice(step_at - int(2000 * SPS), step_at)
    bias = level[steady].mean() / settings.agc_ref - 1.0
    noise = gain[steady].std() / gain[steady].mean()
    final = gain[-int(1000 * SPS):].mean()
    outside = np.abs(20.0 * np.log10(np.maximum(gain[step_at:], 1.0) / final)) > SETTLE_DB
    late = np.nonzero(outside)[0]
    settle = (late[-1] + 1 if len(late) else 0) / SPS
    return bias, noise, settle


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[9.0, 30.0])
    parser.add_argument("--amplitude", type=float, nargs="+", default=[0.25, 0.08])
    args = parser.parse_args()

    reset = conditioner.settings_from_registers()
    candidates = [("reset", reset.agc_attack, reset.agc_decay), ("earlier", 4, 8), ("faster", 5, 5)]
    failed = 0
    print(f"AGC at {SPS:.0f} samples per symbol, pair 0, {STEP_DB:+.0f} dB step, "
          f"settled when the gain stays within {SETTLE_DB} dB of its final value")
    print(f"{'settings':10} {'attack':>6} {'decay':>5} {'Eb/N0':>6} {'level':>6} "
          f"{'bias %':>7} {'gain rms %':>10} {'settle sym':>10}")
    for ebn0 in args.ebn0:
        for amplitude in args.amplitude:
            for name, attack, decay in candidates:
                settings = replace(reset, agc_attack=attack, agc_decay=decay, imp_enable=False)
                bias, noise, settle = measure(settings, amplitude, ebn0)
                print(f"{name:10} {attack:6d} {decay:5d} {ebn0:6.1f} {amplitude:6.2f} "
                      f"{100 * bias:7.1f} {100 * noise:10.2f} {settle:10.0f}")
                if name == "reset" and settle > RELOCK_SYMBOLS:
                    print(f"FAIL: reset settings settle in {settle:.0f} symbols, over {RELOCK_SYMBOLS}")
                    failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
