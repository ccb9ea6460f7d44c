#!/usr/bin/env python3
# ============================================================================
# analysis_patterns.py : offset and data ambiguity of periodic payloads
# ============================================================================

import argparse
import itertools
import sys

import numpy as np

from pcpm_model import cpm, detect

SPS = 4
SYMBOLS = 256
EDGE = 8                           # symbols dropped at each end
FFT_SIZE = 16384
OFFSET_SPAN = 0.04                 # cycles per symbol, two offsets of 2%
TIMING_STEPS = 8
ESN0_DB = 33.0                     # Es/N0 of the cold-start tests (Eb/N0 30 dB)
WINDOW = 6000                      # acquisition bound, symbols
SEPARABLE = 20.0                   # pairwise error probability below 1e-3

# Frames of the interface defaults: 32-bit sync pattern, 1,024-bit frames
SYNC_PATTERN = 0xFE6B2840
SYNC_BITS = 32
FRAME_BITS = 1024
FRAME_SYMBOLS = FRAME_BITS // 2
SYNC_SYMBOLS = SYNC_BITS // 2
FRAMES = 4
NEAR = 16                          # bits each side of a sync pattern counted as near it
SETTLE = 16                        # symbols each side of a sync pattern left out of metrics
DWELL = 160                        # coarse search dwell, symbols
SYNC_TOLERANCE = 2                 # bit errors accepted in a sync pattern
SEARCH_RANGE = 0.02                # acquisition range, fraction of the symbol rate
DETECTOR_STEP = 1 / 16             # timing error of the detector slope, symbols
WEAK_SLOPE = 0.10                  # detector slope below which a payload barely fixes the timing
RELEASE_SLOPE = 0.25               # least detector slope of a released payload of period up to 4
WORD_RELEASE_SLOPE = 0.13          # the same for 16-bit fill words, the weakest run as a cold start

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


# ----------------------------------------------------------------------------
# Framed payloads under the receiver's hypotheses
# ----------------------------------------------------------------------------
# Cold-start cases of the testbench: payload, index pair, carrier offset
COLD_STARTS = (
    ("fill (0xB4)", (2, 3, 1, 0), 0, 0.0),
    ("constant (alternating bits)", (2,), 0, 1 / 64),
    ("alternating symbols (0x99)", (2, 1), 0, 1 / 64),
    ("constant (zero bits)", (0,), 1, 0.01),
    ("alternating symbols (0x99)", (2, 1), 1, -1 / 64),
    ("alternating symbols (0x99)", (2, 1), 2, 1 / 64),
)


# Payload symbols of the second frame, clear of both sync patterns
PAYLOAD = slice(FRAME_SYMBOLS + SYNC_SYMBOLS + SETTLE, 2 * FRAME_SYMBOLS - SETTLE)


def frame_symbols(period):
    sync = [(SYNC_PATTERN >> (SYNC_BITS - 1 - i)) & 1 for i in range(SYNC_BITS)]
    frame = np.concatenate((cpm.bits_to_symbols(np.array(sync)),
                            np.resize(np.asarray(period, dtype=np.int64), (FRAME_BITS - SYNC_BITS) // 2)))
    return np.tile(frame, FRAMES)


def trellis(z, k_prev):
    """16-state survivor-phase trellis from every state at once, as a blind
    receiver starts. Returns the decoded symbols and the best-metric growth
    of every symbol."""
    count = z.shape[0]
    metric = np.zeros(16)
    phase = np.arange(16) // 4
    choice = np.zeros((count, 16), dtype=np.int64)
    growth = np.zeros(count)
    preds = [detect.reduced_predecessors(k) for k in range(16)]
    for n in range(count):
        pred = preds[int(k_prev[n])]
        bm = (z[n][np.arange(16) % 4, :] * np.exp(-2j * np.pi * phase / 16.0)[:, None]).real
        cand = metric[pred][:, :, None] + bm[pred, :]
        best = np.argmax(cand, axis=1)
        value = np.take_along_axis(cand, best[:, None, :], axis=1)[:, 0, :].reshape(16)
        source = pred[np.arange(4)[:, None], best].reshape(16)
        phase = (phase[source] + int(k_prev[n]) * best.reshape(16)) % 16
        top = value.max()
        growth[n] = top - metric.max() if n else top
        metric = value
        choice[n] = best.reshape(16)
    decoded = np.zeros(count, dtype=np.int64)
    state = int(np.argmax(metric))
    for n in range(count - 1, -1, -1):
        decoded[n] = state % 4
        state = int(preds[int(k_prev[n])][state // 4, choice[n][state]])
    return decoded, growth


def decode_frames(symbols, pair, offset, start, timing, rival_offset):
    """Decoded bits and growth of the frames sent at `offset`, read by a
    receiver whose NCO sits at `rival_offset`, with index phase `start` and
    its symbol clock `timing` symbols late. The carrier phase is set from the
    payload of a first pass, as the PLL would set it, because the trellis
    phases lie on a grid of 1/16 cycle and a rival can sit half a step off
    it."""
    count = len(symbols)
    t0 = detect.first_sample()
    x = cpm.modulate(symbols, pair, SPS, 0, t0 + timing, num_samples=SPS * count)
    x = x * np.exp(2j * np.pi * (offset - rival_offset) * (t0 + timing + np.arange(SPS * count) / SPS))
    k = cpm.index_sequence(pair, count + 1, start)
    payload = slice(SPS * PAYLOAD.start, SPS * PAYLOAD.stop)
    for _ in range(2):
        z = detect.reduced_correlations(x[None], pair, start)[0]
        decoded, growth = trellis(z[1:], k[:count - 1])
        decoded = np.concatenate((symbols[:1], decoded))
        replica = cpm.modulate(decoded, pair, SPS, start, t0, num_samples=SPS * count)
        x = x * np.exp(-1j * np.angle(np.sum(x[payload] * np.conj(replica[payload]))))
    return cpm.symbols_to_bits(decoded), growth


def frame_errors(bits, sent):
    """Bit errors per frame position, at the symbol shift of the decoded
    stream that best matches the sent one away from the ends."""
    best = None
    for shift in range(-2, 3):
        got = np.roll(bits, -2 * shift)[FRAME_BITS:-FRAME_BITS]
        want = sent[FRAME_BITS:-FRAME_BITS]
        wrong = got != want
        if best is None or wrong.sum() < best[0].sum():
            best = (wrong, shift)
    wrong, shift = best
    per_position = wrong.reshape(-1, FRAME_BITS).sum(axis=0)
    return per_position, shift


def frame_case(name, period, pair, offset):
    symbols = frame_symbols(period)
    sent = cpm.symbols_to_bits(symbols)
    frames = FRAMES - 2
    rows = []
    for rival_offset in sorted({offset, offset - 1 / 32, offset + 1 / 32}):
        if abs(rival_offset) > SEARCH_RANGE:
            continue
        for start in (0, 1):
            for step in range(TIMING_STEPS):
                timing = step / TIMING_STEPS
                bits, growth = decode_frames(symbols, pair, offset, start, timing, rival_offset)
                errors, shift = frame_errors(bits, sent)
                payload = errors[SYNC_BITS + NEAR:FRAME_BITS - NEAR].sum() / frames
                sync = errors[:SYNC_BITS].sum() / frames
                near = (errors[:SYNC_BITS + NEAR].sum() + errors[FRAME_BITS - NEAR:].sum()) / frames
                rows.append((rival_offset, start, timing, shift, payload, sync, near, growth[PAYLOAD].mean()))

    # Separation from the best hypothesis, over one dwell without a sync pattern
    reference = max(row[7] for row in rows)
    print(f"  {name}, index pair {cpm.PAIR_NAMES[pair]}, offset {offset:+.5f}")
    rivals = 0
    for rival_offset, start, timing, shift, payload, sync, near, mean in rows:
        dwell = 2.0 * (1.0 - mean / reference) * DWELL * 10 ** (ESN0_DB / 10)
        rival = rival_offset != offset and timing == 0
        if payload > 0 or (dwell >= 10 * SEPARABLE and not rival):
            continue
        search = ("best" if mean == reference else "ambiguous" if dwell < SEPARABLE
                  else "weak" if dwell < 10 * SEPARABLE else "separable")
        if sync == 0 and near == 0:
            frame = "right frames"
        elif sync > SYNC_TOLERANCE:
            frame = "frame sync rejects"
        else:
            frame = "wrong bytes accepted"
        rivals += frame != "right frames"
        print(f"    nco {rival_offset:+.5f} start {start} timing {timing:5.3f} shift {shift:+d}  "
              f"dwell {dwell:8.1f} {search:9}  bound {dwell * WINDOW / DWELL:9.1f}  "
              f"sync errors {sync:4.1f} near sync {near:4.1f}  {frame}")
    return rivals


# ----------------------------------------------------------------------------
# Timing detector
# ----------------------------------------------------------------------------
def detector_slope(symbols, pair, region):
    """Mean Re(Y_l) - Re(Y_e) of the sent path at a symbol clock
    DETECTOR_STEP early, early and late correlations one sample either side,
    with the carrier phase of the on-time correlations removed."""
    count = len(symbols)
    k = cpm.index_sequence(pair, count, 0)
    phase = np.concatenate(([0, 0], np.cumsum(k * symbols)[:-2])) % 16
    previous = np.concatenate(([0], symbols[:-1]))
    parts = []
    for shift in (0.0, -1.0 / SPS, 1.0 / SPS):
        x = cpm.modulate(symbols, pair, SPS, 0, detect.first_sample() - DETECTOR_STEP + shift,
                         num_samples=SPS * count)
        z = detect.reduced_correlations(x[None], pair, 0)[0]
        parts.append((z[np.arange(count), previous, symbols] * np.exp(-2j * np.pi * phase / 16))[region])
    on, early, late = parts
    turn = np.exp(-1j * np.angle(np.sum(on)))
    return np.mean((late * turn).real - (early * turn).real)


def detector_slopes(pair):
    rng = np.random.default_rng(1)
    reference = detector_slope(cpm.random_symbols(4 * FRAME_SYMBOLS, rng), pair, slice(64, -64))
    print(f"  index pair {cpm.PAIR_NAMES[pair]}: random data {reference:+.4f}")
    for name, period in PATTERNS.items():
        symbols = frame_symbols(period)
        payload = detector_slope(symbols, pair, PAYLOAD)
        frame = detector_slope(symbols, pair, slice(FRAME_SYMBOLS, 2 * FRAME_SYMBOLS))
        print(f"    {name:30} payload {payload:+.4f} ({payload / reference:6.1%})  "
              f"whole frame {frame:+.4f} ({frame / reference:6.1%})")


def rule_slopes(pair):
    """Detector slope of every payload of period 1, 2 and 4 symbols against
    random data, split by the payload judgement of frame sync. A payload
    passes when a quarter of its bits differ from the bit two symbols
    earlier and an eighth of its bits belong to symbols that step by two or
    more from the symbol two earlier."""
    rng = np.random.default_rng(1)
    reference = detector_slope(cpm.random_symbols(1024, rng), pair, slice(64, -64))
    released, held, held_varying = [], [], []
    for length in (1, 2, 4):
        for period in itertools.product(range(4), repeat=length):
            if len(set(rotations(list(period)))) < length or (length == 4 and period[:2] == period[2:]):
                continue
            symbols = np.resize(np.asarray(period, dtype=np.int64), 1024)
            slope = abs(detector_slope(symbols, pair, slice(64, -64)) / reference)
            varies, steps = payload_judgement(period)
            if 4 * varies >= 1 and 8 * steps >= 1:
                released.append((slope, period))
            else:
                held.append((slope, period))
                if 4 * varies >= 1:
                    held_varying.append((slope, period))
    weakest = min(released)
    print(f"  index pair {cpm.PAIR_NAMES[pair]}: {len(released)} released, weakest {weakest[0]:6.1%} "
          f"{weakest[1]}; {len(held)} held, strongest {max(held)[0]:6.1%}; {len(held_varying)} held that "
          f"vary, from {min(held_varying)[0]:6.1%} to {max(held_varying)[0]:6.1%}, "
          f"{sum(s < WEAK_SLOPE for s, _ in held_varying)} of them under {WEAK_SLOPE:.0%}")
    return weakest[0]


def payload_judgement(period):
    """Fractions of the bits of a periodic payload that vary and that step,
    under the default bit map (symbol index U gives the dibit U)."""
    count = len(period)
    varies = sum(bin(period[i] ^ period[(i - 2) % count]).count("1") for i in range(count))
    steps = sum(2 * (abs(period[i] - period[(i - 2) % count]) >= 2) for i in range(count))
    return varies / (2 * count), steps / (2 * count)


# ----------------------------------------------------------------------------
# Reach of the errors of an off timing next to the sync patterns
# ----------------------------------------------------------------------------
GUARD_PAYLOADS = ((0,), (2,), (2, 1), (1, 0, 0, 0), (0, 1, 0, 0), (0, 0, 1, 0), (0, 0, 0, 1))
SPAN_HEAD_CLEAR = 15               # bits after a pattern clear of every counted bit and reference
SPAN_TAIL_CLEAR = 12               # bits before a pattern clear of every counted bit


def guard_reach(pair):
    """Largest distance from a sync pattern of a bit error, on the right
    carrier and index phase with the symbol clock 1/8 to 7/8 symbol late,
    over the hypotheses whose frames pass the sync check. Payloads that the
    judgement holds back: constant, alternating symbols, 0x40 at every
    rotation."""
    head = tail = 0
    for period in GUARD_PAYLOADS:
        symbols = frame_symbols(period)
        sent = cpm.symbols_to_bits(symbols)
        for step in range(1, TIMING_STEPS):
            bits, _ = decode_frames(symbols, pair, 0.0, 0, step / TIMING_STEPS, 0.0)
            errors, _ = frame_errors(bits, sent)
            if errors[:SYNC_BITS].sum() / (FRAMES - 2) > SYNC_TOLERANCE:
                continue
            wrong = np.flatnonzero(errors[SYNC_BITS:]) + SYNC_BITS
            head = max([head] + [p - SYNC_BITS + 1 for p in wrong if p < FRAME_BITS // 2])
            tail = max([tail] + [FRAME_BITS - p for p in wrong if p >= FRAME_BITS // 2])
    print(f"  index pair {cpm.PAIR_NAMES[pair]}: errors reach {head} bits after and {tail} bits before "
          f"a pattern (clear: {SPAN_HEAD_CLEAR} and {SPAN_TAIL_CLEAR})")
    return head <= SPAN_HEAD_CLEAR and tail <= SPAN_TAIL_CLEAR


def period_six_slopes(pair):
    """Detector slope of every payload of period three or six symbols that
    the judgement releases, under both alignments to the index phase.
    Returns the weakest."""
    reference = detector_slope(cpm.random_symbols(1024, np.random.default_rng(1)), pair, slice(64, -64))
    slopes = []
    for period in itertools.product(range(4), repeat=6):
        if min(rotations(list(period))) != period:
            continue
        varies, steps = payload_judgement(period)
        if 4 * varies < 1 or 8 * steps < 1:
            continue
        for rotation in (0, 1):
            symbols = np.resize(np.asarray(period[rotation:] + period[:rotation], dtype=np.int64), 256)
            slopes.append((abs(detector_slope(symbols, pair, slice(64, -64)) / reference), period, rotation))
    slopes.sort()
    weakest = slopes[0]
    print(f"  index pair {cpm.PAIR_NAMES[pair]}: {len(slopes) // 2} released, weakest {weakest[0]:6.1%} "
          f"{weakest[1]} alignment {weakest[2]}, {sum(v < WEAK_SLOPE for v, _, _ in slopes)} under "
          f"{WEAK_SLOPE:.0%}", flush=True)
    return weakest[0]


def word_slopes(pair):
    """Detector slope of every 16-bit fill word (period eight symbols) that
    the judgement releases with a step fraction of 1/8 or 1/4, under both
    alignments to the index phase. Returns the weakest."""
    reference = detector_slope(cpm.random_symbols(1024, np.random.default_rng(1)), pair, slice(64, -64))
    slopes = []
    for word in range(1 << 16):
        period = tuple((word >> (14 - 2 * i)) & 3 for i in range(8))
        varies, steps = payload_judgement(period)
        if 4 * varies < 1 or not 1 <= 8 * steps <= 2:
            continue
        for rotation in (0, 1):
            # 32 periods are enough for the mean of a periodic payload
            symbols = np.resize(np.asarray(period[rotation:] + period[:rotation], dtype=np.int64), 256)
            slope = abs(detector_slope(symbols, pair, slice(64, -64)) / reference)
            slopes.append((slope, word, rotation))
    slopes.sort()
    weakest = slopes[0]
    print(f"  index pair {cpm.PAIR_NAMES[pair]}: {len(slopes) // 2} such words, weakest {weakest[0]:6.1%} "
          f"(0x{weakest[1]:04X}, alignment {weakest[2]}), {sum(v < WEAK_SLOPE for v, _, _ in slopes)} under "
          f"{WEAK_SLOPE:.0%}, {sum(v < RELEASE_SLOPE for v, _, _ in slopes)} under {RELEASE_SLOPE:.0%} "
          f"of {len(slopes)}", flush=True)
    return weakest[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--frames-only", action="store_true")
    args = parser.parse_args()

    print(f"Framed cold-start payloads ({SYNC_BITS}-bit sync, {FRAME_BITS}-bit frames), read by a 16-state "
          f"trellis at every index phase and 1/{TIMING_STEPS}-symbol timing, NCO at the offset or Rs/32 "
          f"from it within +-{SEARCH_RANGE:.2f}")
    print(f"listed: hypotheses that decode the payload without error, with the trellis separation from "
          f"the best over a {DWELL}-symbol dwell and over the {WINDOW}-symbol bound in N0 at Es/N0 "
          f"{ESN0_DB:.0f} dB (ambiguous below {SEPARABLE:.0f}, weak below "
          f"{10 * SEPARABLE:.0f}, the Rs/32 rivals at any separation), and the sync bit errors per frame "
          f"against the tolerance of {SYNC_TOLERANCE}")
    rivals = sum(frame_case(*case) for case in COLD_STARTS)
    print(f"frames: {rivals} rival hypotheses that decode the payload right and the frames wrong")

    print(f"Timing detector Re(Y_l) - Re(Y_e) at a symbol clock {DETECTOR_STEP} symbol early, per symbol of a "
          f"unit signal, on the payload and on whole frames, against random data")
    for pair in args.pairs:
        detector_slopes(pair)
    print("Timing detector slope of every payload of period 1, 2 and 4 symbols against random data, "
          "split by the payload judgement of frame sync")
    weakest = min(rule_slopes(pair) for pair in args.pairs)
    if weakest < RELEASE_SLOPE:
        print(f"a released payload gives {weakest:.1%} of the random-data slope, under {RELEASE_SLOPE:.0%}")
        return 1
    print("Released payloads of period three and six symbols")
    weakest = min(period_six_slopes(pair) for pair in args.pairs)
    if weakest < WORD_RELEASE_SLOPE:
        print(f"a released payload of period six gives {weakest:.1%} of the random-data slope, under "
              f"{WORD_RELEASE_SLOPE:.0%}")
        return 1
    print("Released 16-bit fill words stepping in 1/8 or 1/4 of their symbols")
    weakest = min(word_slopes(pair) for pair in args.pairs)
    if weakest < WORD_RELEASE_SLOPE:
        print(f"a released 16-bit word gives {weakest:.1%} of the random-data slope, under "
              f"{WORD_RELEASE_SLOPE:.0%}")
        return 1
    print(f"Bit errors next to the sync patterns of frames that pass the sync check, symbol clock 1/"
          f"{TIMING_STEPS} to {TIMING_STEPS - 1}/{TIMING_STEPS} symbol late")
    if not all([guard_reach(pair) for pair in args.pairs]):
        print("errors of an off timing reach the payload span or its references")
        return 1
    if args.frames_only:
        return 0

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
