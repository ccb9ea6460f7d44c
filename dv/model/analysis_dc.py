#!/usr/bin/env python3
# ============================================================================
# analysis_dc.py : DC estimate on payload lines and on the bad-input channel
# ============================================================================
#
# A periodic payload whose phase turn per period, together with the carrier
# offset, is a whole number of cycles has a spectral line at zero frequency.
# The DC estimator cannot tell it from a converter offset. This script runs
# the conditioner of the model on such payloads and on the bad-input channel
# (random data, a DC offset ahead of a 10% clip) for the acquisition span,
# and gives the estimate as a fraction of the signal envelope, with and
# without the bound of the estimate (input conditioning chapter, DC removal).

import argparse

import numpy as np

from pcpm_model import channel, conditioner, cpm

SPS = 5                      # input samples per symbol at the top rate
AMPLITUDE = 0.25             # signal envelope, fraction of full scale
EBN0_DB = 30.0
SPAN = 4594                  # acquisition bound, symbols
FULL = 32767.0
RS64 = 1.0 / 64.0
UNBOUNDED = -32              # bound shift that no estimate reaches

# (label, pair, payload symbols or None for random, offset, dc, clip)
CASES = [
    ("fill 0xB4, zero offset", 0, 0xB4, 0.0, 0j, 0.0),
    ("fill 0xB4, zero offset", 1, 0xB4, 0.0, 0j, 0.0),
    ("fill 0xB4, zero offset", 2, 0xB4, 0.0, 0j, 0.0),
    ("fill 0x02, +Rs/64", 0, 0x02, RS64, 0j, 0.0),
    ("fill 0x2A, -Rs/64", 0, 0x2A, -RS64, 0j, 0.0),
    ("fill 0x2A, -Rs/64", 1, 0x2A, -RS64, 0j, 0.0),
    ("bad input, random data", 0, None, 0.0, 0.02 - 0.015j, 0.10),
    ("bad input, random data", 1, None, 0.0, 0.02 - 0.015j, 0.10),
    ("bad input, random data", 2, None, 0.0, 0.02 - 0.015j, 0.10),
    ("bad input, random data, +Rs/64", 0, None, RS64, 0.02 - 0.015j, 0.10),
]


def payload_symbols(fill, count, rng):
    if fill is None:
        return cpm.random_symbols(count, rng)
    bits = [(fill >> (7 - i)) & 1 for i in range(8)]
    return np.resize(cpm.bits_to_symbols(bits), count)


def words_of(pair, fill, offset, dc, clip, seed):
    """tdata words and the envelope and DC in input LSBs."""
    rng = np.random.default_rng(seed)
    symbols = payload_symbols(fill, SPAN + 8, rng)
    x = cpm.modulate(symbols, pair, SPS, num_samples=SPS * SPAN,
                     phase=rng.uniform(0, 2 * np.pi))
    x = AMPLITUDE * channel.carrier(x, SPS, offset)
    x = channel.awgn(x, EBN0_DB, SPS, rng, amplitude=AMPLITUDE)
    line = abs(np.mean(x)) / AMPLITUDE
    scale = FULL
    x = x + dc
    if clip:
        level = channel.clip_level_for_fraction(x, clip)
        x = channel.clip(x, level)
        scale = FULL / level
    i = np.clip(np.round(x.real * scale), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(x.imag * scale), -32768, 32767).astype(np.int64)
    return channel.pack_tdata(i, q), AMPLITUDE * scale, dc * scale, line


def final_estimate(words, bound_shift):
    conditioner.DC_BOUND_SHIFT = bound_shift
    out = conditioner.run(words, conditioner.settings_from_registers())
    return complex(out[-1]["dc_i"], out[-1]["dc_q"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2])
    parser.add_argument("--bounds", type=int, nargs="+", default=[3, 4, conditioner.DC_BOUND_SHIFT],
                        help="bound shifts K (bound REF / 2^K) to compare")
    args = parser.parse_args()
    product = conditioner.DC_BOUND_SHIFT
    shifts = [UNBOUNDED] + args.bounds
    names = ["no bound"] + ["REF/%d%s" % (1 << k, " (design)" if k == product else "")
                            for k in args.bounds]
    print("Estimate after %d symbols at %d samples per symbol, Eb/N0 %.0f dB, reset settings,"
          % (SPAN, SPS, EBN0_DB))
    print("as a fraction of the envelope (largest rail, and the vector); line = |mean| of the payload.")
    print("%-32s %-13s %4s %6s %6s  " % ("case", "pair", "seed", "line", "DC")
          + "".join("%-13s  " % n for n in names))
    for label, pair, fill, offset, dc, clip in CASES:
        for seed in args.seeds:
            words, envelope, dc_lsb, line = words_of(pair, fill, offset, dc, clip, seed)
            cells = []
            for shift in shifts:
                est = final_estimate(words, shift)
                rail = max(abs(est.real), abs(est.imag)) / envelope
                cells.append("%5.3f %5.3f  " % (rail, abs(est) / envelope))
            print("%-32s %-13s %4d %6.3f %6.3f  " % (label, cpm.PAIR_NAMES[pair], seed, line,
                                                    abs(dc_lsb) / envelope) + "".join(cells))
    conditioner.DC_BOUND_SHIFT = product


if __name__ == "__main__":
    main()
