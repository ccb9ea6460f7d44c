#!/usr/bin/env python3
# ============================================================================
# analysis_patterns.py : offset and data ambiguity of periodic payloads
# ============================================================================

import argparse
import itertools
import sys

import numpy as np

from pcpm_model import cpm

SPS = 4
SYMBOLS = 256
EDGE = 8                           # symbols dropped at each end
FFT_SIZE = 16384
OFFSET_SPAN = 0.04                 # cycles per symbol, two offsets of 2%
TIMING_STEPS = 8
ESN0_DB = 33.0                     # Es/N0 of the cold-start tests (Eb/N0 30 dB)
WINDOW = 6000                      # acquisition bound, symbols
SEPARABLE = 20.0                   # pairwise error probability below 1e-3

# Payloads of the testbench, as symbol indices under the default bit map
PATTERNS = {
    "constant (zero bits)": (0,),
    "constant (alternating bits)": (2,),
    "alternating symbols (0x99)": (2, 1),
    "fill (0xB4)": (2, 3, 1, 0),
}


def signal(period, pair, start, timing):
    symbols = np.resize(np.asarray(period, dtype=np.int64), SYMBOLS + 4)
    x = cpm.modulate(symbols, pair, SPS, start, timing, num_samples=SPS * SYMBOLS)
    return x[EDGE * SPS:-EDGE * SPS]


def best_offset(x, y):
    """Largest normalized correlation of x with y under a frequency offset
    within the span, and that offset in cycles per symbol."""
    spectrum = np.fft.fft(x * np.conj(y), FFT_SIZE)
    freq = np.fft.fftfreq(FFT_SIZE) * SPS
    keep = np.abs(freq) <= OFFSET_SPAN
    magnitude = np.abs(spectrum[keep]) / len(x)
    pick = int(np.argmax(magnitude))
    return float(magnitude[pick]), float(freq[keep][pick])


def rotations(period):
    return {tuple(period[r:] + period[:r]) for r in range(len(period))}


def analyse(pair, name, period):
    """Best rival of the true payload in three classes: other data at the
    same timing and index phase, the other index phase, and timing off by a
    quarter symbol or more. Every rival is a payload of period up to 4."""
    x = signal(period, pair, 0, 0.0)
    best = {}
    for length in (1, 2, 4):
        for rival in itertools.product(range(4), repeat=length):
            for start in (0, 1):
                for step in range(TIMING_STEPS):
                    timing = step / TIMING_STEPS
                    same_data = np.array_equal(np.resize(rival, 4), np.resize(period, 4))
                    if start == 0 and step == 0:
                        if same_data:
                            continue
                        kind = "other data"
                    elif start != 0:
                        kind = "other index phase"
                    elif 4 <= step <= TIMING_STEPS - 4:
                        kind = "timing"
                    else:
                        continue
                    y = signal(rival, pair, start, timing)
                    corr, offset = best_offset(x, y)
                    if kind not in best or corr > best[kind][0]:
                        best[kind] = (corr, offset, rival, start, timing)
    return best


def separation(corr):
    """Squared distance of two unit-envelope signals over the window, 2 (1 -
    corr) per symbol, in units of N0 at the Es/N0 of the tests. The pairwise
    error probability of telling them apart is Q(sqrt(separation / 2))."""
    return 2.0 * (1.0 - corr) * WINDOW * 10 ** (ESN0_DB / 10)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    args = parser.parse_args()

    print(f"Periodic payloads against every payload of period up to 4, offsets within "
          f"+-{OFFSET_SPAN:.2f} cycles per symbol of each other, timing in 1/{TIMING_STEPS} symbol steps")
    print(f"separation: squared distance over {WINDOW} symbols at Es/N0 {ESN0_DB:.0f} dB, in N0; "
          f"below {SEPARABLE:.0f} no receiver tells the two apart with an error under 1e-3")
    ambiguous = 0
    for pair in args.pairs:
        print(f"index pair {cpm.PAIR_NAMES[pair]}")
        for name, period in PATTERNS.items():
            best = analyse(pair, name, period)
            for kind in ("other data", "other index phase", "timing"):
                corr, offset, rival, start, timing = best[kind]
                sep = separation(corr)
                verdict = "ambiguous" if sep < SEPARABLE else "separable"
                ambiguous += verdict == "ambiguous"
                print(f"  {name:30} {kind:18} rival {str(rival):14} start {start} timing {timing:5.3f} "
                      f"offset {offset:+.4f} 1-corr {1.0 - corr:8.1e} separation {sep:9.1f}  {verdict}")
    print(f"patterns: {ambiguous} ambiguous rivals")
    return 0


if __name__ == "__main__":
    sys.exit(main())
