#!/usr/bin/env python3
# ============================================================================
# analysis_bursts.py : float BER with blanked impulse bursts
# ============================================================================

import argparse
import sys

import numpy as np

from pcpm_model import channel, cpm, detect

BLOCK = 1024
BURST_SYMBOLS = 10                 # 50 samples at 5 samples per symbol
BURST_PERIOD = 5000                # symbols
FLOAT_POINTS = {0: 9.13, 1: 8.00, 2: 5.78}
ALLOWED_RATIO = 2.0


def run(pair, ebn0_db, num_bits, seed, blanked):
    """Float 16-state BER with ideal synchronization. With blanked set, one
    run of BURST_SYMBOLS zero samples falls per BURST_PERIOD symbols, as an
    ideal blanker leaves a burst far above the signal."""
    rng = np.random.default_rng(seed)
    place = np.random.default_rng(seed + 1)
    counted = BLOCK - detect.START_SYMBOL - detect.TAIL_SYMBOLS
    num_blocks = -(-num_bits // (cpm.BITS_PER_SYMBOL * counted))
    head = np.array([0, 3])
    errors = 0
    bits = 0
    done = 0
    while done < num_blocks:
        size = min(64, num_blocks - done)
        data = cpm.random_symbols(size * BLOCK, rng).reshape(size, BLOCK)
        data[:, :2] = head
        first = detect.first_sample("reduced")
        x = np.stack([cpm.modulate(d, pair, 4, 0, first, num_samples=4 * BLOCK) for d in data])
        x = x + np.sqrt(channel.noise_variance(ebn0_db, 4)) * channel.box_muller(x.size, rng).reshape(x.shape)

        # Blanked runs
        draws = place.random(size)
        starts = place.integers(0, counted - BURST_SYMBOLS, size)
        if blanked:
            for b in range(size):
                if draws[b] < counted / BURST_PERIOD:
                    at = detect.START_SYMBOL + int(starts[b])
                    x[b, 4 * at:4 * (at + BURST_SYMBOLS)] = 0.0

        decoded = detect.detect(x, pair, head, 0, "reduced")
        sent = data[:, detect.START_SYMBOL:][:, :counted]
        got = decoded[:, :counted]
        errors += int(np.sum(cpm.symbols_to_bits(sent.reshape(-1)) != cpm.symbols_to_bits(got.reshape(-1))))
        bits += sent.size * cpm.BITS_PER_SYMBOL
        done += size
    return errors / bits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--bits", type=int, default=1000000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    print(f"float 16-state detector, ideal synchronization, {args.bits} bits, "
          f"{BURST_SYMBOLS} blanked symbols per {BURST_PERIOD}")
    print(f"{'pair':>4} {'Eb/N0 dB':>9} {'clean BER':>10} {'blanked BER':>12} {'ratio':>6}")
    for pair in args.pairs:
        clean = run(pair, FLOAT_POINTS[pair], args.bits, args.seed, False)
        blanked = run(pair, FLOAT_POINTS[pair], args.bits, args.seed, True)
        print(f"{pair:>4} {FLOAT_POINTS[pair]:9.2f} {clean:10.3e} {blanked:12.3e} {blanked / clean:6.2f}")
    print(f"a ratio above {ALLOWED_RATIO:.0f} is the cost of the bursts alone, before any loss of the chain")
    return 0


if __name__ == "__main__":
    sys.exit(main())
