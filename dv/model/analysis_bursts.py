#!/usr/bin/env python3
# ============================================================================
# analysis_bursts.py : blanked burst BER, conditioner on clipped bursts
# ============================================================================

import argparse
import os
import sys

import numpy as np

from pcpm_model import channel, conditioner, cpm, detect

BLOCK = 1024
FLOAT_POINTS = {0: 9.13, 1: 8.00, 2: 5.78}
ALLOWED_RATIO = 2.0
BOUND_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "bursts_bound.txt")

# Bad-input channel of the top-level runs at the top rate: the transmitter
# amplitude, DC offset, clip fraction and bursts of the testbench
INPUT_SPS = 5
INPUT_AMPLITUDE = 0.25
INPUT_BURST = 50                   # samples
INPUT_PERIOD = 25000               # samples, 5,000 symbols
INPUT_FIRST = 15000                # samples, the first burst at symbol 3,000
INPUT_CLIP = 0.10
INPUT_DC = 0.02 - 0.015j
INPUT_SETTLE = 20000               # samples before the first burst counted
CLIP_STEP = 1e-3                   # clip level step of the testbench, of the amplitude
CLIP_DETECTOR_OFF = 0x003          # IN_CLIP with detection off, the level threshold alone


def tracked_clip(x, fraction, amplitude):
    """Clip I and Q at a level that tracks the (1 - fraction) quantile of
    max(|I|, |Q|), as the testbench's channel does: it starts at
    A cos(pi f / 4) and steps by 1e-3 A after every sample. Returns the
    clipped samples, the clipped mask and the level of every sample."""
    level = amplitude * np.cos(np.pi * fraction / 4)
    step = CLIP_STEP * amplitude
    peaks = np.maximum(np.abs(x.real), np.abs(x.imag))
    levels = np.empty(len(x))
    for n, peak in enumerate(peaks):
        levels[n] = level
        level += step * (1.0 - fraction) if peak > level else -step * fraction
    return np.clip(x.real, -levels, levels) + 1j * np.clip(x.imag, -levels, levels), peaks > levels, levels


def run(pair, ebn0_db, num_bits, seed, impair=("clip", "dc", "bursts")):
    """Float 16-state BER with ideal synchronization, clean and on the
    bad-input channel of the top level with ideal DC removal and ideal
    blanking: samples at 5 per symbol with the DC offset added, 20 dB
    bursts of 50 samples every 5,000 symbols and 10% of the samples clipped
    at a tracked level, the DC taken off, the burst samples set to zero, and
    the cubic interpolation to 4 samples per symbol. Clean and bad input
    share the data and the noise. impair names the impairments applied, so
    that each can be taken alone. Returns both BERs, the clipped share and
    the bit errors added per burst (None without bursts)."""
    rng = np.random.default_rng(seed)
    bursts = np.random.default_rng(seed + 1000)
    counted = BLOCK - detect.START_SYMBOL - detect.TAIL_SYMBOLS
    num_blocks = -(-num_bits // (cpm.BITS_PER_SYMBOL * counted))
    head = np.array([0, 3])
    first = detect.first_sample("reduced")
    start = first - 2.0 / INPUT_SPS
    length = INPUT_SPS * BLOCK + 8
    positions = 2.0 + np.arange(4 * BLOCK) * INPUT_SPS / 4.0
    errors = [0, 0]
    bits = 0
    clipped = 0
    samples = 0
    burst_count = 0
    done = 0
    while done < num_blocks:
        size = min(64, num_blocks - done)
        data = cpm.random_symbols(size * BLOCK, rng).reshape(size, BLOCK)
        data[:, :2] = head
        x = np.stack([cpm.modulate(d, pair, INPUT_SPS, 0, start, num_samples=length) for d in data])
        noisy = x + np.sqrt(channel.noise_variance(ebn0_db, INPUT_SPS)) * channel.box_muller(x.size, rng).reshape(x.shape)

        # Bursts at their places in a stream of the counted symbols
        burst = np.zeros(x.shape, dtype=bool)
        for b in range(size):
            low = (done + b) * counted * INPUT_SPS
            for at in range(INPUT_FIRST + max(0, -(-(low - INPUT_FIRST) // INPUT_PERIOD)) * INPUT_PERIOD,
                            low + counted * INPUT_SPS, INPUT_PERIOD):
                place = min(at - low, (counted - 4) * INPUT_SPS - INPUT_BURST)
                place += INPUT_SPS * detect.START_SYMBOL + 2
                burst[b, place:place + INPUT_BURST] = True
        if "bursts" not in impair:
            burst[:] = False
        burst_count += int(burst.sum()) // INPUT_BURST
        loud = noisy + (INPUT_DC / INPUT_AMPLITUDE if "dc" in impair else 0.0)
        loud[burst] += 10.0 * channel.box_muller(int(burst.sum()), bursts)
        if "clip" in impair:
            flat, hit, _ = tracked_clip(loud.reshape(-1), INPUT_CLIP, 1.0)
            flat = flat.reshape(x.shape)
            clipped += int(hit.sum())
        else:
            flat = loud
        samples += flat.size
        flat = flat - np.mean(flat[~burst])
        flat[burst] = 0.0

        sent = data[:, detect.START_SYMBOL:][:, :counted]
        for k, y in enumerate((noisy, flat)):
            z = np.stack([channel.interpolate(row, positions) for row in y])
            got = detect.detect(z, pair, head, 0, "reduced")[:, :counted]
            errors[k] += int(np.sum(cpm.symbols_to_bits(sent.reshape(-1)) != cpm.symbols_to_bits(got.reshape(-1))))
        bits += sent.size * cpm.BITS_PER_SYMBOL
        done += size
    per_burst = (errors[1] - errors[0]) / burst_count if burst_count else None
    return errors[0] / bits, errors[1] / bits, clipped / samples, per_burst


def clipped_input(pair, ebn0_db, num_samples, seed, in_clip=CLIP_DETECTOR_OFF):
    """Conditioner run on the bad-input channel of the top level. The bursts
    are added ahead of the clip, so they clip at the converter's rail.
    Returns the output level relative to REF, the blank and gain traces, the
    burst mask and the burst starts."""
    rng = np.random.default_rng(seed)
    data = cpm.random_symbols(num_samples // INPUT_SPS + 8, rng)
    x = INPUT_AMPLITUDE * cpm.modulate(data, pair, INPUT_SPS, num_samples=num_samples)
    x = channel.awgn(x, ebn0_db, INPUT_SPS, rng, amplitude=INPUT_AMPLITUDE)
    x, starts = channel.impulses(x, INPUT_PERIOD, INPUT_BURST, 20.0, rng, first=INPUT_FIRST,
                                 rms=INPUT_AMPLITUDE)
    burst = np.zeros(num_samples, dtype=bool)
    for s in starts:
        burst[s:s + INPUT_BURST] = True
    # the clip level sits on the converter's top code, as in the testbench
    x, _, levels = tracked_clip(channel.dc_offset(x, INPUT_DC), INPUT_CLIP, INPUT_AMPLITUDE)
    i, q = channel.quantize(x * (1.0 - 2.0 ** -15) / levels, 16, 1.0)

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
    # 400 bursts: one burst adds 0 to over 30 bit errors, so the ratio of
    # 100 bursts (1,000,000 bits) moves by 0.2 to 0.4 between seeds
    parser.add_argument("--bits", type=int, default=4000000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--input-samples", type=int, default=200000)
    parser.add_argument("--no-write", action="store_true", help="leave the bound file as it is")
    parser.add_argument("--impair", nargs="+", choices=("clip", "dc", "bursts"), default=["clip", "dc", "bursts"],
                        help="impairments of the bad-input channel, all three by default (the bound)")
    args = parser.parse_args()

    print(f"float 16-state detector, ideal synchronization, {args.bits} bits, the top-level bad-input channel "
          f"({INPUT_CLIP:.0%} clipped at a tracked level, DC {INPUT_DC.real / INPUT_AMPLITUDE:.2f}"
          f"{INPUT_DC.imag / INPUT_AMPLITUDE:+.2f}j of the amplitude, 20 dB bursts of {INPUT_BURST} samples every "
          f"{INPUT_PERIOD // INPUT_SPS} symbols at {INPUT_SPS} samples per symbol), DC removed and bursts set to zero")
    print(f"impairments applied: {', '.join(args.impair)}")
    print(f"{'pair':>4} {'Eb/N0 dB':>9} {'clean BER':>10} {'bad-input BER':>14} {'ratio':>6} {'clipped':>8} "
          f"{'per burst':>10}")
    ratios = {}
    for pair in args.pairs:
        clean, bad, share, per_burst = run(pair, FLOAT_POINTS[pair], args.bits, args.seed, args.impair)
        ratios[pair] = bad / clean if clean else float("nan")
        per_text = "-" if per_burst is None else f"{per_burst:.2f}"
        print(f"{pair:>4} {FLOAT_POINTS[pair]:9.2f} {clean:10.3e} {bad:14.3e} {ratios[pair]:6.2f} {share:8.3f} "
              f"{per_text:>10}")
    print("per burst: all the bit errors that the bad input adds, over the bursts")
    print(f"a ratio above {ALLOWED_RATIO:.0f} is the cost of the channel alone, before any loss of the chain")
    if not args.no_write and set(args.impair) == {"clip", "dc", "bursts"}:
        with open(BOUND_FILE, "w") as handle:
            handle.write("# bursts_bound.txt : float erasure bound of the bad-input runs, written by analysis_bursts.py\n")
            handle.write(f"# pair, bad-input BER over clean BER; {args.bits} bits per pair, seed {args.seed}\n")
            for pair, ratio in ratios.items():
                handle.write(f"{pair} {ratio:.3f}\n")
        print(f"bound written to {os.path.relpath(BOUND_FILE)}")
    clipped_table(args.pairs, args.input_samples, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
