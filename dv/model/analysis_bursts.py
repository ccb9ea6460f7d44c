#!/usr/bin/env python3
# ============================================================================
# analysis_bursts.py : blanked burst BER, conditioner on clipped bursts
# ============================================================================

import argparse
import sys

import numpy as np

from pcpm_model import channel, conditioner, cpm, detect

BLOCK = 1024
BURST_SYMBOLS = 10                 # 50 samples at 5 samples per symbol
BURST_PERIOD = 5000                # symbols
FLOAT_POINTS = {0: 9.13, 1: 8.00, 2: 5.78}
ALLOWED_RATIO = 2.0

# Input of the top-level bad-input runs
INPUT_SPS = 5
INPUT_AMPLITUDE = 0.25
INPUT_BURST = 50                   # samples
INPUT_PERIOD = 25000               # samples, 5,000 symbols
INPUT_CLIP = 0.10
INPUT_DC = 0.02 - 0.015j
INPUT_SETTLE = 20000               # samples before the first burst counted
CLIP_DETECTOR_OFF = 0x003          # IN_CLIP with detection off, the level threshold alone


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


def clipped_input(pair, ebn0_db, num_samples, seed, in_clip=CLIP_DETECTOR_OFF):
    """Conditioner run on the bad-input channel of the top level. The bursts
    are added ahead of the clip, so they clip at the signal's own rail.
    Returns the output level relative to REF, the blank and gain traces, the
    burst mask and the burst starts."""
    rng = np.random.default_rng(seed)
    data = cpm.random_symbols(num_samples // INPUT_SPS + 8, rng)
    x = INPUT_AMPLITUDE * cpm.modulate(data, pair, INPUT_SPS, num_samples=num_samples)
    x = channel.awgn(x, ebn0_db, INPUT_SPS, rng, amplitude=INPUT_AMPLITUDE)
    x, starts = channel.impulses(x, INPUT_PERIOD, INPUT_BURST, 20.0, rng, first=INPUT_SETTLE,
                                 rms=INPUT_AMPLITUDE)
    burst = np.zeros(num_samples, dtype=bool)
    for s in starts:
        burst[s:s + INPUT_BURST] = True
    x = channel.clip(x, channel.clip_level_for_fraction(x, INPUT_CLIP))
    i, q = channel.quantize(channel.dc_offset(x, INPUT_DC), 16, 1.0)

    settings = conditioner.settings_from_registers(in_clip=in_clip)
    stage = conditioner.InputStage()
    level = np.zeros(num_samples)
    blank = np.zeros(num_samples, dtype=bool)
    gain = np.zeros(num_samples)
    for n, word in enumerate(channel.pack_tdata(i, q)):
        out = stage.sample(int(word), settings)
        level[n] = abs(out["i"]) + abs(out["q"])
        blank[n] = bool(out["blank"])
        gain[n] = out["gain"]
    return level / settings.agc_ref, blank, gain, burst, starts


def clipped_table(pairs, num_samples, seed):
    """Level of clipped bursts against the blanker threshold, and the gain
    the AGC loses across a burst it does not blank."""
    settings = conditioner.settings_from_registers()
    threshold = settings.imp_mult / 16
    print()
    print(f"conditioner at the reset settings, {INPUT_CLIP:.0%} clipped, 20 dB {INPUT_BURST}-sample "
          f"bursts, levels |I|+|Q| in units of REF, blanker threshold {threshold:.2f}, "
          f"clipped-run detector off")
    print(f"{'pair':>4} {'Eb/N0 dB':>9} {'signal peak':>12} {'signal >2':>10} {'burst mean':>11} "
          f"{'burst >2':>9} {'blanked':>8} {'gain dip':>9} {'after 800':>10}")
    for pair in pairs:
        level, blank, gain, burst, starts = clipped_input(pair, FLOAT_POINTS[pair], num_samples, seed)
        settled = np.arange(num_samples) >= INPUT_SETTLE
        signal = level[settled & ~burst]
        dips = []
        after = []
        for s in starts:
            if s + INPUT_BURST + 800 < num_samples:
                before = gain[s - 1]
                dips.append(gain[s + INPUT_BURST - 1] / before - 1.0)
                after.append(gain[s + INPUT_BURST + 800] / before - 1.0)
        print(f"{pair:>4} {FLOAT_POINTS[pair]:9.2f} {signal.max():12.2f} {np.mean(signal > 2.0):10.1e} "
              f"{level[burst].mean():11.2f} {np.mean(level[burst] > 2.0):9.2f} "
              f"{int(blank[burst].sum()):>3}/{int(burst.sum()):<4} "
              f"{100 * np.mean(dips):8.1f}% {100 * np.mean(after):9.1f}%")
    print(">2: share of samples above 2 REF; gain dip: AGC gain at the last burst sample against the")
    print("sample before the burst; after 800: the same 800 samples after the burst")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--bits", type=int, default=1000000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--input-samples", type=int, default=200000)
    args = parser.parse_args()

    print(f"float 16-state detector, ideal synchronization, {args.bits} bits, "
          f"{BURST_SYMBOLS} blanked symbols per {BURST_PERIOD}")
    print(f"{'pair':>4} {'Eb/N0 dB':>9} {'clean BER':>10} {'blanked BER':>12} {'ratio':>6}")
    for pair in args.pairs:
        clean = run(pair, FLOAT_POINTS[pair], args.bits, args.seed, False)
        blanked = run(pair, FLOAT_POINTS[pair], args.bits, args.seed, True)
        print(f"{pair:>4} {FLOAT_POINTS[pair]:9.2f} {clean:10.3e} {blanked:12.3e} {blanked / clean:6.2f}")
    print(f"a ratio above {ALLOWED_RATIO:.0f} is the cost of the bursts alone, before any loss of the chain")
    clipped_table(args.pairs, args.input_samples, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
