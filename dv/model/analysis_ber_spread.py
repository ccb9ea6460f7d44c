#!/usr/bin/env python3
# ============================================================================
# analysis_ber_spread.py : spread of short BER counts, float detector
# ============================================================================

import argparse

import numpy as np

from pcpm_model import channel, cpm, detect

BLOCK = 1024
BLOCKS_PER_COUNT = 10
FLOAT_POINTS = {0: 9.13, 1: 8.00, 2: 5.78}


# Bit errors of the 16-state float detector in one count of ten blocks
def count_errors(pair, ebn0, rng):
    counted = BLOCK - detect.START_SYMBOL - detect.TAIL_SYMBOLS
    head = np.array([0, 3])
    data = cpm.random_symbols(BLOCKS_PER_COUNT * BLOCK, rng).reshape(BLOCKS_PER_COUNT, BLOCK)
    data[:, :2] = head
    first = detect.first_sample("reduced")
    x = np.stack([cpm.modulate(d, pair, 4, 0, first, num_samples=4 * BLOCK) for d in data])
    x = x + np.sqrt(channel.noise_variance(ebn0, 4)) * channel.box_muller(x.size, rng).reshape(x.shape)
    got = detect.detect(x, pair, head, 0, "reduced")[:, :counted]
    sent = data[:, detect.START_SYMBOL:][:, :counted]
    return int(np.sum(cpm.symbols_to_bits(sent.reshape(-1), cpm.BIT_MAP_DEFAULT)
                      != cpm.symbols_to_bits(got.reshape(-1), cpm.BIT_MAP_DEFAULT)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pair", type=int, default=2)
    parser.add_argument("--ebn0", type=float, help="Eb/N0 in dB, the pair's float 1e-3 point by default")
    parser.add_argument("--counts", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--bound", type=float, default=5e-3)
    args = parser.parse_args()
    ebn0 = FLOAT_POINTS[args.pair] if args.ebn0 is None else args.ebn0
    rng = np.random.default_rng(args.seed)
    bits = BLOCKS_PER_COUNT * (BLOCK - detect.START_SYMBOL - detect.TAIL_SYMBOLS) * cpm.BITS_PER_SYMBOL
    counts = np.array([count_errors(args.pair, ebn0, rng) for _ in range(args.counts)])
    print(f"pair {args.pair}, {ebn0:.2f} dB, {args.counts} counts of {bits} bits: mean {counts.mean():.1f}, "
          f"99th percentile {np.quantile(counts, 0.99):.0f}, largest {counts.max()}")
    for bound in (2e-3, args.bound):
        print(f"above {bound:g}: {np.mean(counts > bound * bits):.2%}")


if __name__ == "__main__":
    main()
