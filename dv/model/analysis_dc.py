#!/usr/bin/env python3
# ============================================================================
# analysis_dc.py : DC estimate on payload lines and on the bad-input channel
# ============================================================================
#
# A periodic payload whose phase turn per period, together with the carrier
# offset, is a whole number of cycles has a spectral line at zero frequency.
# An estimator of the input mean cannot tell it from a converter offset; the
# constant-modulus estimate of the conditioner can, because the signal's
# envelope is constant and an offset is what breaks it. This script runs the
# conditioner of the model on such payloads and on the bad-input channel
# (random data, a DC offset ahead of a 10% clip) up to the start of PLL,
# where the estimate is frozen, at the top rate, at 30 dB and at each index
# pair's float 1e-3 point, and gives the estimate error as a fraction of the
# signal envelope, with the input mean followed at the same time constant
# for comparison. A second table gives the part of the bad-input offset left
# at the start of PLL at several input levels, from the reset gain of 1.0.
# A third gives the distance between the input mean and the constant-modulus
# estimate, in units of the envelope after the gain, against which the
# conditioner selects the estimate it removes.

import argparse

import numpy as np

from pcpm_model import channel, conditioner, cpm

SPS = 5                      # input samples per symbol at the top rate
AMPLITUDE = 0.25             # signal envelope, fraction of full scale
SPAN = 812                   # start of PLL at the top rate, symbols
FULL = 32767.0
RS64 = 1.0 / 64.0
THRESHOLD_EBN0 = {0: 9.13, 1: 8.00, 2: 5.78}   # float 1e-3 points
LEVELS = (0.25, 0.08, 0.05, 0.02)                # input envelopes, of full scale
MEAN_SHIFT = 12              # reset DC shift, for the input mean

# (label, pair, fill byte or None for random data, offset, dc, clip)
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
    ("random data, no offset", 0, None, 0.0, 0j, 0.0),
    ("random data, no offset", 1, None, 0.0, 0j, 0.0),
    ("random data, no offset", 2, None, 0.0, 0j, 0.0),
]


def payload_symbols(fill, count, rng):
    if fill is None:
        return cpm.random_symbols(count, rng)
    bits = [(fill >> (7 - i)) & 1 for i in range(8)]
    return np.resize(cpm.bits_to_symbols(bits), count)


def words_of(pair, fill, offset, dc, clip, seed, ebn0_db, span, amplitude=AMPLITUDE):
    """tdata words, the envelope and DC in input LSBs, and the line."""
    rng = np.random.default_rng(seed)
    symbols = payload_symbols(fill, span + 8, rng)
    x = cpm.modulate(symbols, pair, SPS, num_samples=int(SPS * span),
                     phase=rng.uniform(0, 2 * np.pi))
    x = amplitude * channel.carrier(x, SPS, offset)
    line = abs(np.mean(x)) / amplitude
    x = channel.awgn(x, ebn0_db, SPS, rng, amplitude=amplitude)
    scale = FULL
    x = x + dc
    if clip:
        level = channel.clip_level_for_fraction(x, clip)
        x = channel.clip(x, level)
        scale = FULL / level
    i = np.clip(np.round(x.real * scale), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(x.imag * scale), -32768, 32767).astype(np.int64)
    return channel.pack_tdata(i, q), amplitude * scale, dc * scale, line


def input_mean(words):
    """The input mean followed at the reset time constant, in input LSBs."""
    est = [0, 0]
    for word in words:
        for rail, raw in enumerate((int(word) & 0xFFFF, (int(word) >> 16) & 0xFFFF)):
            x = (raw ^ 0x8000) - 0x8000
            est[rail] += ((x << 16) - est[rail]) >> MEAN_SHIFT
    return complex(est[0] >> 16, est[1] >> 16)


SELECTION_SPS = (4.0, 5.0, 7.9, 16.0, 40.0)
SELECTION_RANDOM = [  # label, dc, clip, 30 dB as well, seeds
    ("random data", 0j, 0.0, True, range(1, 9)),
    ("random data, offset of 0.1", 0.02 - 0.015j, 0.0, False, range(1, 9)),
    ("bad input", 0.02 - 0.015j, 0.10, False, range(1, 5)),
]
SELECTION_LINES = [  # label, fill, offset, pairs, 30 dB or threshold
    ("fill 0x02, +Rs/64", 0x02, RS64, (0,), False),
    ("fill 0x2A, -Rs/64", 0x2A, -RS64, (0, 1), False),
    ("fill 0x2A, -Rs/64", 0x2A, -RS64, (0,), True),
    ("fill 0xB4, zero offset", 0xB4, 0.0, (0,), False),
]


def selection_distance(words, shift=12):
    """Largest and last distance of the two estimates over the span, in
    units of sqrt(M), as the selection compare sees them."""
    settings = conditioner.settings_from_registers(in_dc=0x100 | shift)
    stage = conditioner.InputStage()
    largest = last = 0.0
    for word in words:
        stage.sample(int(word), settings)
        gain = (stage.acc >> 4) / 4096.0
        d_i = (stage.mean[0] >> 16) - (stage.est[0] >> 16)
        d_q = (stage.mean[1] >> 16) - (stage.est[1] >> 16)
        last = float(np.hypot(d_i, d_q)) * gain / np.sqrt(stage.power)
        largest = max(largest, last)
    return largest, last


def selection_table(span):
    global SPS
    print()
    print("Distance of the input mean from the constant-modulus estimate over %d symbols, in" % span)
    print("units of the envelope after the gain (selection at 1/8): largest for random data,")
    print("smallest at the end of the span for the lines.")
    print("%-46s" % "input" + "".join("%8.1f" % sps for sps in SELECTION_SPS))
    rows = []
    for label, dc, clip, loud, seeds in SELECTION_RANDOM:
        for ebn0 in ((None, 30.0) if loud else (None,)):
            cells = []
            for sps in SELECTION_SPS:
                SPS = sps
                worst = 0.0
                for pair in (0, 1, 2):
                    for seed in seeds:
                        e = THRESHOLD_EBN0[pair] if ebn0 is None else ebn0
                        words = words_of(pair, None, 0.0, dc, clip, seed, e, span)[0]
                        worst = max(worst, selection_distance(words)[0])
                cells.append(worst)
            rows.append(("%s, %s, largest" % (label, "threshold" if ebn0 is None else "30 dB"),
                         cells))
    for label, fill, offset, pairs, threshold in SELECTION_LINES:
        cells = []
        for sps in SELECTION_SPS:
            SPS = sps
            least = None
            for pair in pairs:
                for seed in (1, 2):
                    e = THRESHOLD_EBN0[pair] if threshold else 30.0
                    words = words_of(pair, fill, offset, 0j, 0.0, seed, e, span)[0]
                    end = selection_distance(words)[1]
                    least = end if least is None else min(least, end)
            cells.append(least)
        names = "+".join(cpm.PAIR_NAMES[p] for p in pairs)
        rows.append(("%s, %s, %s, smallest" % (label, names, "threshold" if threshold else "30 dB"),
                     cells))
    for label, cells in rows:
        print("%-46s" % label + "".join("%8.3f" % c for c in cells))


def main():
    global SPS, MEAN_SHIFT
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2])
    parser.add_argument("--span", type=int, default=SPAN, help="symbols to the freeze")
    parser.add_argument("--sps", type=int, default=SPS, help="input samples per symbol")
    parser.add_argument("--shift", type=int, default=MEAN_SHIFT, help="DC shift of both estimators")
    parser.add_argument("--only", help="run only the cases whose label starts with this")
    parser.add_argument("--selection", action="store_true",
                        help="give only the distance table of the DC selection")
    args = parser.parse_args()
    if args.selection:
        selection_table(args.span)
        return
    SPS, MEAN_SHIFT = args.sps, args.shift
    settings = conditioner.settings_from_registers(in_dc=0x100 | args.shift)
    print("DC estimate error after %d symbols at %d samples per symbol, reset settings, as a"
          % (args.span, SPS))
    print("fraction of the envelope; line = |mean| of the noiseless payload, DC = the offset.")
    print("%-32s %-13s %5s %4s %6s %6s  %-14s %-14s" % (
        "case", "pair", "Eb/N0", "seed", "line", "DC", "input mean", "conditioner"))
    for threshold in (False, True):
        for label, pair, fill, offset, dc, clip in CASES:
            if args.only and not label.startswith(args.only):
                continue
            ebn0_db = THRESHOLD_EBN0[pair] if threshold else 30.0
            for seed in args.seeds:
                words, envelope, dc_lsb, line = words_of(pair, fill, offset, dc, clip, seed,
                                                         ebn0_db, args.span)
                out = conditioner.run(words, settings)
                est = complex(out[-1]["dc_i"], out[-1]["dc_q"])
                mean = input_mean(words)
                print("%-32s %-13s %5.2f %4d %6.3f %6.3f  %-14.3f %-14.3f" % (
                    label, cpm.PAIR_NAMES[pair], ebn0_db, seed, line, abs(dc_lsb) / envelope,
                    abs(mean - dc_lsb) / envelope, abs(est - dc_lsb) / envelope))
    print()
    print("Part of a DC offset of 0.1 of the envelope left after %d symbols, from the reset"
          % args.span)
    print("gain of 1.0: random data, pair %s, 30 dB, no clip." % cpm.PAIR_NAMES[0])
    print("%-8s %4s  %-14s %-14s" % ("envelope", "seed", "input mean", "conditioner"))
    for level in LEVELS:
        for seed in args.seeds:
            dc = (0.02 - 0.015j) * level / AMPLITUDE
            words, envelope, dc_lsb, line = words_of(0, None, 0.0, dc, 0.0, seed, 30.0,
                                                     args.span, amplitude=level)
            out = conditioner.run(words, settings)
            est = complex(out[-1]["dc_i"], out[-1]["dc_q"])
            mean = input_mean(words)
            print("%-8.2f %4d  %-14.3f %-14.3f" % (
                level, seed, abs(mean - dc_lsb) / abs(dc_lsb), abs(est - dc_lsb) / abs(dc_lsb)))
    selection_table(args.span)


if __name__ == "__main__":
    main()
