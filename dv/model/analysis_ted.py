#!/usr/bin/env python3
# ============================================================================
# analysis_ted.py : timing detector candidates and symbol information
# ============================================================================

import argparse
import itertools
import sys

import numpy as np

import analysis_acq as acq
import analysis_clock as clock
from pcpm_model import cpm, sync

THRESHOLD_EBN0 = {0: 9.13, 1: 8.00, 2: 5.78}     # float BER 1e-3 points
CLEAN_EBN0     = 30.0
PHASES_DEG     = (-45.0, -22.5, 0.0, 22.5, 45.0)
OFFSETS        = (-1.5, -1.0, -0.75, -0.5, -0.25, 0.0, 0.25, 0.5, 0.75, 1.0, 1.5)
SLOPE_OFFSET   = 0.25                            # samples at 4 per symbol
WARM           = 64                              # symbols before collection
TRIALS         = 32
PATTERN_SYMBOLS = 400                            # per trial, for the pattern table
REF_SHIFT      = 3                               # reference average, 1/8 per symbol
RTL_UNIT       = 6400.0                          # |Y_on| of 25,600 at the AGC reference over REF_LEVEL
ERR_SHIFT      = {0: 14, 1: 15, 2: 16}           # scale of P per index pair
SHIFTS         = {"TIM_ACQ": (3, 11), "TIM_TRK": (5, 13)}
PLL_SHIFTS     = {"PLL_ACQ": (3, 11), "PLL_TRK": (6, 16)}  # PLL_ACQ as applied at depth 3 and 4
RATIOS         = (5.0, 7.9, 16.0, 40.0, 100.0, 160.0, 288.0)
TIMING_STEP_LAST = 3                             # last timing step of the rate plan
DEPTHS         = (1, 2, 4)
FRAME_SYMBOLS  = 512                             # default frame, 1,024 bits
OPEN_IN_SYNC   = {"constant": 13, "constant64": 29}  # strobes the gate keeps open in a 32- and 64-bit pattern
COAST_SYMBOLS  = 400000
FILL           = (2, 3, 1, 0)                    # fill byte 0xB4 under the default bit map
FILL_OFFSETS   = tuple(np.arange(-2.0, 2.01, 0.25))
CLOCK_PPM      = 100.0
COAST_LAST     = 12                              # last shift, reached after 4,032 taken strobes
HISTORY_SHIFT  = 6                               # history mean H of I, 64-symbol time constant
GATED_SYMBOLS  = 8000                            # gated stretch of the drift table
TRACK_SYMBOLS  = (500, 1000, 2000, 4000, 12000)  # tracking symbols before the stretch
DRIFT_TRIALS   = 1000


# ----------------------------------------------------------------------------
# Detectors, in units of the old detector at |Y_on| = REF_LEVEL
# ----------------------------------------------------------------------------
def reference(y_on, shift):
    """Mean of the earlier on-time correlations, R += (Y_on - R)/2^shift after each symbol."""
    ref = np.zeros_like(y_on)
    level = np.full(y_on.shape[0], acq.REF_LEVEL, dtype=complex)
    for n in range(y_on.shape[1]):
        ref[:, n] = level
        level = level + (y_on[:, n] - level) / 2 ** shift
    return ref


def detectors(y, phase, shift=REF_SHIFT):
    """Errors of the four candidates with every Y turned by phase."""
    turn = np.exp(1j * phase)
    y_on, y_e, y_l = y[0] * turn, y[1] * turn, y[2] * turn
    old = (y_l - y_e).real
    referenced = ((y_l - y_e) * np.conj(y_on)).real / acq.REF_LEVEL
    noncoherent = (np.abs(y_l) ** 2 - np.abs(y_e) ** 2) / (2 * acq.REF_LEVEL)
    averaged = ((y_l - y_e) * np.conj(reference(y_on, shift))).real / acq.REF_LEVEL
    return np.stack([old, referenced, noncoherent, averaged])[:, :, WARM:]


NAMES = ("Re(Yl-Ye)", "Re((Yl-Ye)Yon*)", "|Yl|^2-|Ye|^2", "Re((Yl-Ye)R*)")


def collect(pair, ebn0_db, offset, symbols, seed, payload=None):
    """Decided Y and U over symbols after the PLL settles, timing held at offset.
    A payload repeats its symbols in place of random data."""
    rng = np.random.default_rng([seed, pair, int(1000 * offset) + 5000, int(10 * ebn0_db)])
    link = acq.Link(pair, TRIALS, symbols + WARM + 600, rng, ebn0_db, freq=0.0,
                    delay=offset, max_ramp=0.0)
    if payload is not None:
        count = link.x.shape[1]
        for b in range(TRIALS):
            link.data[b] = np.resize(np.asarray(payload), link.data.shape[1])
            link.x[b] = cpm.modulate(link.data[b], pair, acq.OVERSAMPLE, 0, link.t0, num_samples=count)
            link.x[b] *= np.exp(2j * np.pi * rng.random())
    rx = acq.Receiver(link)
    loops = acq.Loops(rx, fll=False, timing=False)
    ys, us = [], []
    for j in range(512 + WARM + symbols):
        z = rx.step()
        y, u = rx.decided()
        loops.update(z, y, j >= acq.TENT_DEPTH + 2)
        if j >= 512:
            ys.append(y)
            us.append(u)
    return np.stack(ys, axis=-1), np.stack(us, axis=-1)


# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
def s_curves(pair, symbols, seed):
    print(f"S-curves, pair {pair}, {CLEAN_EBN0:.0f} dB, mean error per carrier phase error (deg)")
    print("  offset  detector            " + "".join(f"{p:>9.1f}" for p in PHASES_DEG))
    for offset in OFFSETS:
        y, _ = collect(pair, CLEAN_EBN0, offset, symbols, seed)
        for k, name in enumerate(NAMES):
            row = [detectors(y, np.radians(p))[k].mean() for p in PHASES_DEG]
            print(f"  {offset:6.2f}  {name:18s}" + "".join(f"{v:9.3f}" for v in row))


def noise(pair, symbols, seed):
    """Slope from +-SLOPE_OFFSET and spread at zero offset, threshold Eb/N0."""
    ebn0 = THRESHOLD_EBN0[pair]
    y0, _ = collect(pair, ebn0, 0.0, symbols, seed)
    yp, _ = collect(pair, ebn0, SLOPE_OFFSET, symbols, seed)
    ym, _ = collect(pair, ebn0, -SLOPE_OFFSET, symbols, seed)
    print(f"Noise, pair {pair}, {ebn0} dB")
    print("  detector            slope/sample  std     std/slope (samples)")
    for k, name in enumerate(NAMES):
        slope = (detectors(yp, 0.0)[k].mean() - detectors(ym, 0.0)[k].mean()) / (2 * SLOPE_OFFSET)
        spread = detectors(y0, 0.0)[k].std()
        print(f"  {name:18s}  {slope:12.3f}  {spread:6.3f}  {spread / abs(slope):8.3f}")
    for shift in (1, 2, 4):
        slope = (detectors(yp, 0.0, shift)[3].mean() - detectors(ym, 0.0, shift)[3].mean()) / (2 * SLOPE_OFFSET)
        spread = detectors(y0, 0.0, shift)[3].std()
        print(f"  {'R, k = ' + str(shift):18s}  {slope:12.3f}  {spread:6.3f}  {spread / abs(slope):8.3f}")


def patterns(pair, detector, symbols, seed):
    """Slope per decided pattern. y[n] belongs to U[n], the later symbol of its pair."""
    yp, up = collect(pair, CLEAN_EBN0, SLOPE_OFFSET, symbols, seed)
    ym, um = collect(pair, CLEAN_EBN0, -SLOPE_OFFSET, symbols, seed)
    total = (detectors(yp, 0.0)[detector].mean() - detectors(ym, 0.0)[detector].mean())
    print(f"Slope per pattern, pair {pair}, detector {NAMES[detector]}, relative to the mean")
    for name, lags in (("U(n-2) U(n-1) U(n)", (-2, -1, 0)), ("U(n-1) U(n) U(n+1)", (-1, 0, 1)),
                       ("class of U(n-2)..U(n+1)", None)):
        print(f"  {name}")
        table = {}
        for y, u, sign in ((yp, up, 1), (ym, um, -1)):
            e = detectors(y, 0.0)[detector][:, 2:-2]
            u = u[:, WARM:]
            n = u.shape[1]
            if lags is None:
                a, b, c, d = (u[:, 2 + s:n - 2 + s] for s in (-2, -1, 0, 1))
                key = (a == b) * 1 + (b == c) * 2 + (c == d) * 4 + (a == c) * 8 + (b == d) * 16
            else:
                key = sum(u[:, 2 + s:n - 2 + s] * 4 ** i for i, s in enumerate(lags))
            for k in np.unique(key):
                table.setdefault(int(k), [[], []])[sign < 0].append(e[key == k])
        for k in sorted(table):
            plus, minus = (np.concatenate(v) for v in table[k])
            if len(plus) < 20 or len(minus) < 20:
                continue
            ratio = (plus.mean() - minus.mean()) / total
            if lags is None:
                label = " ".join(f for f, bit in zip(("a=b", "b=c", "c=d", "a=c", "b=d"), range(5))
                                 if k >> bit & 1) or "none"
            else:
                label = " ".join(str(k >> (2 * i) & 3) for i in range(3))
            print(f"    {label:24s} {ratio:7.3f}  ({len(plus) + len(minus)})")


def periodic(pair, symbols, seed):
    """Mean error of every detector on the fill at each held offset, the
    stable points of the referenced one, and the period the trellis decides
    there (the most common four symbols, as indices, at a fixed position)."""
    means = []
    decided = []
    for offset in FILL_OFFSETS:
        y, u = collect(pair, CLEAN_EBN0, offset, symbols, seed, FILL)
        means.append([d.mean() for d in detectors(y, 0.0)])
        windows = [tuple(int(v) for v in u[b, WARM + 20:WARM + 24]) for b in range(u.shape[0])]
        common = max(set(windows), key=windows.count)
        decided.append((common, windows.count(common)))
    print(f"Fill (a, b, -a, -b), pair {pair}, {CLEAN_EBN0:.0f} dB, mean error over |Y_on| per detector, "
          f"and the decided period (indices) in {TRIALS} trials")
    print("  offset  " + "".join(f"{name:>17s}" for name in NAMES) + "  decided")
    for offset, row, (common, count) in zip(FILL_OFFSETS, means, decided):
        print(f"  {offset:+6.2f}  " + "".join(f"{v:17.3f}" for v in row) + f"  {common} in {count}")
    for k, name in enumerate(NAMES):
        stable = []
        for j in range(len(means) - 1):
            if means[j][k] > 0.0 >= means[j + 1][k]:
                lo, hi = FILL_OFFSETS[j], FILL_OFFSETS[j + 1]
                stable.append(lo + (hi - lo) * means[j][k] / (means[j][k] - means[j + 1][k]))
        print(f"  stable points of {name} (samples): " + " ".join(f"{p:+.2f}" for p in stable))


# ----------------------------------------------------------------------------
# Released periodic payloads
# ----------------------------------------------------------------------------
CURVE_OFFSETS  = (-1.0, -0.75, -0.5, -0.25, 0.0, 0.25, 0.5, 0.75, 1.0)
CURVE_REPEATS  = 2                               # trials per payload and alignment
RANDOM_TRIALS  = 16
RUN_SETTING    = 2                               # TIM_INFO run setting at reset
QUAD_RUN       = 4                               # period-four run that closes the proposed gate
HOLD_SYMBOLS   = 8192
HOLD_TRIALS    = 8
HOLD_OFFSET    = 1 / 64                          # carrier offset of the cold-start rows, Rs
HOLD_GAINS     = {"acquisition": acq.TIM_GAINS,
                  "tracking": tuple(g / 4 for g in acq.TIM_GAINS)}  # tracking shifts two steps lower


def released_periods():
    """Payloads of period four that the payload judgement of frame sync
    releases, one per rotation class. Periods one and two never pass it."""
    import analysis_patterns as patterns
    out = []
    for period in itertools.product(range(4), repeat=4):
        turns = {period[r:] + period[:r] for r in range(4)}
        if len(turns) < 4 or period[:2] == period[2:] or min(turns) != period:
            continue
        varies, steps = patterns.payload_judgement(period)
        if 4 * varies >= 1 and 8 * steps >= 1:
            out.append(period)
    return out


def gate_open(u, quad=False):
    """Strobes the information gate lets through, from the decided symbols
    [trials, n]. quad adds the proposed run on U(n) = U(n-4)."""
    keep = np.ones(u.shape, dtype=bool)
    run = np.zeros(u.shape[0], dtype=np.int64)
    run4 = np.zeros(u.shape[0], dtype=np.int64)
    for n in range(u.shape[1]):
        same = u[:, n] == u[:, n - 2] if n >= 2 else np.zeros(u.shape[0], dtype=bool)
        run = np.where(same, np.minimum(run + 1, 7), 0)
        closed = run >= RUN_SETTING
        if quad:
            same4 = u[:, n] == u[:, n - 4] if n >= 4 else np.zeros(u.shape[0], dtype=bool)
            run4 = np.where(same4, np.minimum(run4 + 1, 7), 0)
            closed |= run4 >= QUAD_RUN
        keep[:, n] = ~closed
    return keep


def gated_error(y, u, quad=False):
    e = detectors(y, 0.0)[3]
    return np.where(gate_open(u, quad)[:, WARM:], e, 0.0)


def collect_payloads(pair, ebn0_db, offset, symbols, seed, payloads, repeats):
    """As collect, with trial b carrying payloads[b // repeats], None for random data."""
    rng = np.random.default_rng([seed, pair, int(1000 * offset) + 5000, int(10 * ebn0_db), 77])
    trials = len(payloads) * repeats
    link = acq.Link(pair, trials, symbols + WARM + 600, rng, ebn0_db, freq=0.0, delay=offset, max_ramp=0.0)
    count = link.x.shape[1]
    for b in range(trials):
        payload = payloads[b // repeats]
        if payload is None:
            continue
        link.data[b] = np.resize(np.asarray(payload), link.data.shape[1])
        link.x[b] = cpm.modulate(link.data[b], pair, acq.OVERSAMPLE, 0, link.t0, num_samples=count)
        link.x[b] *= np.exp(2j * np.pi * rng.random())
    rx = acq.Receiver(link)
    loops = acq.Loops(rx, fll=False, timing=False)
    ys, us = [], []
    for j in range(512 + WARM + symbols):
        z = rx.step()
        y, u = rx.decided()
        loops.update(z, y, j >= acq.TENT_DEPTH + 2)
        if j >= 512:
            ys.append(y)
            us.append(u)
    return np.stack(ys, axis=-1), np.stack(us, axis=-1)


def zero_and_slope(means, offsets):
    """Stable zero nearest the lock point and the slope there (per sample)."""
    best = None
    for k in range(len(means) - 1):
        if means[k] > 0.0 >= means[k + 1]:
            lo, hi = offsets[k], offsets[k + 1]
            point = lo + (hi - lo) * means[k] / (means[k] - means[k + 1])
            slope = (means[k] - means[k + 1]) / (hi - lo)
            if best is None or abs(point) < abs(best[0]):
                best = (point, slope)
    return best if best is not None else (float("nan"), float("nan"))


def symbols_text(period):
    return ",".join(f"{2 * u - 3:+d}" for u in period)


def byte_text(period):
    return f"0x{sum(u << (6 - 2 * i) for i, u in enumerate(period)):02X}"


def released(pair, symbols, seed):
    """S-curve of the gated referenced error on every released payload of
    period four at 30 dB, both alignments to the index phase, with the
    zero's offset from the random-data zero and the slope there."""
    periods = released_periods()
    payloads = [None] + [p[r:] + p[:r] for p in periods for r in (0, 1)]
    repeats = [RANDOM_TRIALS] + [CURVE_REPEATS] * (len(payloads) - 1)
    rows = np.repeat(np.arange(len(payloads)), repeats)
    means = {False: np.zeros((len(payloads), len(CURVE_OFFSETS))),
             True: np.zeros((len(payloads), len(CURVE_OFFSETS)))}
    for i, offset in enumerate(CURVE_OFFSETS):
        order = [payloads[r] for r in rows]
        y, u = collect_payloads(pair, CLEAN_EBN0, offset, symbols, seed, order, 1)
        for quad in (False, True):
            e = gated_error(y, u, quad).mean(axis=1)
            for k in range(len(payloads)):
                means[quad][k, i] = e[rows == k].mean()
    base_zero, base_slope = zero_and_slope(means[False][0], CURVE_OFFSETS)
    print(f"Released period-four payloads, pair {pair}, {CLEAN_EBN0:.0f} dB, gated Re((Yl-Ye)R*) at offsets "
          + " ".join(f"{o:+g}" for o in CURVE_OFFSETS) + " samples")
    print(f"  random data zero {base_zero:+.3f} samples, slope {base_slope:.3f} per sample")
    print("  byte  align  symbols        zero-lock  slope/random  open share (gate, proposed)  curve")
    table = []
    for k in range(1, len(payloads)):
        zero, slope = zero_and_slope(means[False][k], CURVE_OFFSETS)
        period = payloads[k]
        base = periods[(k - 1) // 2]
        align = (k - 1) % 2
        u = np.resize(np.asarray(period), (1, 256))
        share = gate_open(u)[:, 16:].mean(), gate_open(u, True)[:, 16:].mean()
        table.append((abs(zero - base_zero) if np.isfinite(zero) else 9.0, base, align, zero - base_zero,
                      slope / base_slope))
        print(f"  {byte_text(base)}  {align}      {symbols_text(base):13s}  {zero - base_zero:+7.3f}"
              f"    {slope / base_slope:7.3f}       {share[0]:5.3f} {share[1]:5.3f}          "
              + " ".join(f"{m:+.3f}" for m in means[False][k]))
    table.sort(key=lambda r: -r[0])
    print("  largest offsets: " + "; ".join(f"{byte_text(b)}/{a} {z:+.3f}" for _, b, a, z, _ in table[:6]))
    quad_mean = means[True][1:]
    print(f"  proposed gate: largest |mean error| on a released payload {np.abs(quad_mean).max():.4f} "
          f"against random-data slope {base_slope:.3f} per sample")
    return table


def hold(pair, ebn0_db, period, quad, gains, seed):
    """Closed timing loop with the PLL over framed payload from the lock point.
    Returns the sampling error per symbol [trials, n] in samples."""
    import analysis_patterns as patterns
    rng = np.random.default_rng([seed, pair, int(10 * ebn0_db), 91])
    count = HOLD_SYMBOLS + 600
    link = acq.Link(pair, HOLD_TRIALS, count, rng, ebn0_db, freq=HOLD_OFFSET, delay=0.0, max_ramp=0.0)
    span = link.x.shape[1]
    t = np.arange(span) / acq.OVERSAMPLE
    for b in range(HOLD_TRIALS):
        if period is None:
            frames = link.data.shape[1] // patterns.FRAME_SYMBOLS + 2
            data = np.concatenate([patterns.frame_symbols(tuple(rng.integers(0, 4, 496)))[:patterns.FRAME_SYMBOLS]
                                   for _ in range(frames)])
        else:
            data = patterns.frame_symbols(period)
        start = rng.integers(0, patterns.FRAME_SYMBOLS)
        link.data[b] = np.resize(np.roll(data, -start), link.data.shape[1])
        link.x[b] = cpm.modulate(link.data[b], pair, acq.OVERSAMPLE, 0, link.t0, num_samples=span)
        link.x[b] *= np.exp(1j * (2 * np.pi * HOLD_OFFSET * t + 2 * np.pi * rng.random()))
    rx = acq.Receiver(link)
    rx.omega[:] = 2 * np.pi * HOLD_OFFSET / acq.SPS
    loops = acq.Loops(rx, fll=False, timing=False)
    tp, ti = gains
    integ = np.zeros(HOLD_TRIALS)
    level = np.full(HOLD_TRIALS, acq.REF_LEVEL, dtype=complex)
    run = np.zeros(HOLD_TRIALS, dtype=np.int64)
    run4 = np.zeros(HOLD_TRIALS, dtype=np.int64)
    history = [np.zeros(HOLD_TRIALS, dtype=np.int64) for _ in range(4)]
    pending = []
    taus = []
    for j in range(HOLD_SYMBOLS):
        z = rx.step()
        y, u = rx.decided()
        loops.update(z, y, j >= acq.TENT_DEPTH + 2)
        e = ((y[2] - y[1]) * np.conj(level)).real / acq.REF_LEVEL
        level = level + (y[0] - level) / 2 ** REF_SHIFT
        run = np.where(u == history[1], np.minimum(run + 1, 7), 0)
        run4 = np.where(u == history[3], np.minimum(run4 + 1, 7), 0)
        closed = run >= RUN_SETTING
        if quad:
            closed |= run4 >= QUAD_RUN
        history = [u] + history[:3]
        e = np.where(closed | (j < acq.TENT_DEPTH + 2 + WARM), 0.0, e)
        integ += ti * e
        pending.append(tp * e + integ)
        if len(pending) > acq.LOOP_DELAY:
            rx.tau += pending.pop(0)
        taus.append(rx.tau.copy())
    return np.stack(taus, axis=-1)


def holding(pair, seed, periods=((0, 0, 0, 2),)):
    """Sampling error over framed stretches of released payloads, current and
    proposed gate, 30 dB and the threshold Eb/N0, and over random data."""
    print(f"Hold from the lock point, pair {pair}, {HOLD_SYMBOLS} symbols, {HOLD_TRIALS} trials, "
          f"carrier offset {HOLD_OFFSET:g} Rs, PLL locked, 1,024-bit frames with the sync pattern")
    print("  payload     Eb/N0  gains        gate      mean    rms    lowest  highest (samples)")
    for period in (None,) + tuple(periods):
        for ebn0 in (CLEAN_EBN0, THRESHOLD_EBN0[pair]):
            for label, gains in HOLD_GAINS.items():
                for quad in (False, True):
                    tau = hold(pair, ebn0, period, quad, gains, seed)[:, 1024:]
                    name = "random" if period is None else byte_text(period)
                    print(f"  {name:10s}  {ebn0:5.2f}  {label:11s}  {'proposed' if quad else 'current ':8s}  "
                          f"{tau.mean():+.3f}  {np.sqrt((tau ** 2).mean()):.3f}  {tau.min():+.3f}  {tau.max():+.3f}",
                          flush=True)


# ----------------------------------------------------------------------------
# Loop gains, phase margins and coasting
# ----------------------------------------------------------------------------
def slopes(pair, symbols, seed):
    """Slope of the chosen detector per sample at the threshold and at 30 dB, and std/slope."""
    out = {}
    for ebn0 in (THRESHOLD_EBN0[pair], CLEAN_EBN0):
        yp, _ = collect(pair, ebn0, SLOPE_OFFSET, symbols, seed)
        ym, _ = collect(pair, ebn0, -SLOPE_OFFSET, symbols, seed)
        y0, _ = collect(pair, ebn0, 0.0, symbols, seed)
        slope = abs(detectors(yp, 0.0)[3].mean() - detectors(ym, 0.0)[3].mean()) / (2 * SLOPE_OFFSET)
        out[ebn0] = (slope, detectors(y0, 0.0)[3].std() / slope)
    return out


def rtl_slope(pair, slope, ebn0):
    """K_e in LSB of e per sample, with the AGC signal share g at the input rate."""
    g = clock.agc_level(ebn0)
    return RTL_UNIT ** 2 * g * g * acq.REF_LEVEL * slope / 2 ** ERR_SHIFT[pair], g


def phase_margin(kp, ki, delay):
    """Discrete PI loop, delay symbols from an instant to the step that it
    corrects, the instant integrating the step. Degrees."""
    w = np.linspace(1e-5, np.pi, 200000)
    z = np.exp(1j * w)
    loop = (kp + ki / (1 - 1 / z)) * z ** (-delay) / (1 - 1 / z)
    cross = np.nonzero(np.abs(loop) < 1.0)[0]
    if len(cross) == 0:
        return float("nan")
    return float(np.degrees(np.angle(loop[cross[0]])) + 180.0) % 360.0


class CoastMean:
    """Mean of I in the tracking gear: one step per open strobe while the
    closed-strobe count is below its limit, the shift growing from
    COAST_SHIFT_FIRST by one after 2^shift steps up to COAST_LAST."""

    def __init__(self, integ):
        self.value = np.array(integ, dtype=float)
        self.shift = sync.COAST_SHIFT_FIRST
        self.count = 0
        self.closed = sync.CLOSED_MAX
        self.taken = 0

    def strobe(self, integ, open_strobe):
        if not open_strobe:
            self.closed = min(self.closed + sync.CLOSED_STEP, sync.CLOSED_MAX)
            return
        take = self.closed < sync.CLOSED_LIMIT
        self.closed = max(self.closed - 1, 0)
        if take:
            self.step(integ)

    def step(self, integ):
        self.taken += 1
        self.value = self.value + (integ - self.value) / 2 ** self.shift
        if self.shift < COAST_LAST:
            if self.count == 2 ** self.shift - 1:
                self.shift, self.count = self.shift + 1, 0
            else:
                self.count += 1


def coast(kp, ki, sigma, delay, payload, rng):
    """Linear tracking loop on noise of sigma samples per strobe, coasting on
    the mean of I through closed strobes. Returns the rms rate jitter of I
    and of the mean, the rms and largest instant error, in samples, the
    share of strobes taken, and the rms rate error of the history mean H
    and of the value the loop history copies (M once its shift is
    COAST_SHIFT_LONG or more, else H)."""
    drift = CLOCK_PPM * 1e-6 * acq.SPS
    tau, integ = 0.0, drift
    mean = CoastMean(integ)
    hmean = integ
    herr = np.zeros(COAST_SYMBOLS)
    copied = np.zeros(COAST_SYMBOLS)
    history = [0.0] * delay
    noise = rng.standard_normal(COAST_SYMBOLS) * sigma
    taus = np.zeros(COAST_SYMBOLS)
    rates = np.zeros(COAST_SYMBOLS)
    means = np.zeros(COAST_SYMBOLS)
    for n in range(COAST_SYMBOLS):
        # a framed payload follows random data over the part left out of the figures
        open_strobe = payload == "random" or n < COAST_SYMBOLS // 10 or n % FRAME_SYMBOLS < OPEN_IN_SYNC[payload]
        e = history[n % delay] + noise[n] if open_strobe else 0.0
        integ += ki * e
        history[n % delay] = tau
        mean.strobe(integ, open_strobe)
        tau += drift - (kp * e + integ if open_strobe else float(mean.value))
        taus[n] = tau
        rates[n] = integ
        means[n] = mean.value
        hmean += (integ - hmean) / 2 ** HISTORY_SHIFT
        herr[n] = hmean - drift
        copied[n] = (float(mean.value) if mean.shift >= sync.COAST_SHIFT_LONG else hmean) - drift
    keep = slice(COAST_SYMBOLS // 10, None)
    return (float(np.std(rates[keep])), float(np.std(means[keep])), float(np.sqrt(np.mean(taus[keep] ** 2))),
            float(np.max(np.abs(taus[keep]))), mean.taken / COAST_SYMBOLS,
            float(np.sqrt(np.mean(herr[keep] ** 2))), float(np.sqrt(np.mean(copied[keep] ** 2))))


def coast_drift(kp, ki, sigma, delay, track, rng):
    """Drift of the instant over GATED_SYMBOLS closed strobes after track
    symbols of random data in the tracking gear (1/16 of them closed),
    coasting on the last I and on the mean. Each trial enters the tracking
    gear with I off by up to twice the clock error. Returns the drifts in
    symbols, one per trial, for I and for the mean, and the largest
    excursion of the instant over the same stretch of a constant payload in
    default frames, whose sync patterns open 13 strobes in 512, the closed
    strobes coasting on the mean."""
    drift = CLOCK_PPM * 1e-6 * acq.SPS
    tau = np.zeros(DRIFT_TRIALS)
    integ = drift * (1.0 + rng.uniform(-2.0, 2.0, DRIFT_TRIALS))
    mean = CoastMean(integ)
    history = np.zeros((delay, DRIFT_TRIALS))
    for n in range(track):
        open_strobe = n % 16 != 15
        e = history[n % delay] + rng.standard_normal(DRIFT_TRIALS) * sigma if open_strobe else 0.0
        integ = integ + ki * e
        history[n % delay] = tau
        mean.strobe(integ, open_strobe)
        tau = tau + drift - (kp * e + integ if open_strobe else mean.value)
    integ_track, mean_track = integ.copy(), mean.value.copy()
    scale = GATED_SYMBOLS / acq.SPS
    start = tau.copy()
    largest = np.zeros(DRIFT_TRIALS)
    for n in range(GATED_SYMBOLS):
        open_strobe = n % FRAME_SYMBOLS < OPEN_IN_SYNC["constant"]
        e = history[n % delay] + rng.standard_normal(DRIFT_TRIALS) * sigma if open_strobe else 0.0
        integ = integ + ki * e
        history[n % delay] = tau
        mean.strobe(integ, open_strobe)
        tau = tau + drift - (kp * e + integ if open_strobe else mean.value)
        largest = np.maximum(largest, np.abs(tau - start))
    return (integ_track - drift) * scale, (mean_track - drift) * scale, largest / acq.SPS


def margins(pair, symbols, seed):
    table = slopes(pair, symbols, seed)
    print(f"Gains, pair {pair}, error scale 2^-{ERR_SHIFT[pair]}")
    print("  Eb/N0    g     K_e    register  K_p      K_i       margin at depth " +
          " ".join(str(d) for d in DEPTHS))
    for ebn0, (slope, _) in table.items():
        k_e, g = rtl_slope(pair, slope, ebn0)
        for name, (kp, ki) in SHIFTS.items():
            gain_p, gain_i = k_e * 2.0 ** (-14 - kp), k_e * 2.0 ** (-14 - ki)
            pm = [phase_margin(gain_p, gain_i, d + 5) for d in DEPTHS]
            print(f"  {ebn0:5.2f}  {g:5.3f}  {k_e:6.0f}  {name}   {gain_p:7.4f}  {gain_i:8.2e}  " +
                  "  ".join(f"{m:5.1f}" for m in pm))
    slope, sigma = table[THRESHOLD_EBN0[pair]]
    k_e, _ = rtl_slope(pair, slope, THRESHOLD_EBN0[pair])
    kp, ki = SHIFTS["TIM_TRK"]
    rng = np.random.default_rng([seed, pair, 11])
    print(f"Coasting, pair {pair}, tracking pair at {THRESHOLD_EBN0[pair]} dB, depth 2, "
          f"{sigma:.3f} samples per strobe")
    gain_p, gain_i = k_e * 2.0 ** (-14 - kp), k_e * 2.0 ** (-14 - ki)
    for payload in ("random", "constant", "constant64"):
        rate, mean_rate, rms, peak, taken, h_err, copy_err = coast(gain_p, gain_i, sigma, 6, payload, rng)
        print(f"  {payload:10s} I jitter {rate:.2e}, mean jitter {mean_rate:.2e} samples/symbol, "
              f"instant rms {rms:.3f}, largest {peak:.3f} samples, mean takes {taken:.3f} of the strobes, "
              f"rate error of H {h_err:.2e}, of the history copy {copy_err:.2e}")
    print(f"Drift over {GATED_SYMBOLS} gated symbols after n tracking symbols, symbols, "
          f"{DRIFT_TRIALS} trials: rms and 99th percentile of |drift| coasting on the last I and on "
          f"the mean, and median and 99th percentile of the largest excursion on framed constant payload")
    for track in TRACK_SYMBOLS:
        last, mean, framed = coast_drift(gain_p, gain_i, sigma, 6, track, rng)
        print(f"  n {track:6d}  last I {np.std(last):6.3f} {np.quantile(np.abs(last), 0.99):6.3f}   "
              f"mean {np.std(mean):6.3f} {np.quantile(np.abs(mean), 0.99):6.3f}   "
              f"framed {np.median(framed):6.3f} {np.quantile(framed, 0.99):6.3f}")


# Loop gains at high input ratios
# ----------------------------------------------------------------------------
def share(ebn0_db, ratio):
    esn0 = 2.0 * 10.0 ** (ebn0_db / 10.0)
    return np.sqrt(esn0 / (esn0 + ratio))


def rate_plan_steps(pair, ratio):
    """Shift steps of the rate plan: timing by the squared share loss at the
    float 1e-3 point, stopped at TIMING_STEP_LAST, PLL by the share loss."""
    loss = (share(THRESHOLD_EBN0[pair], 5.0) / share(THRESHOLD_EBN0[pair], ratio)) ** 2
    timing = max(0, min(int(np.floor(np.log2(loss) + 0.5)), TIMING_STEP_LAST))
    pll = max(0, int(np.floor(0.5 * np.log2(loss) + 0.5)))
    return timing, pll


def loop_figures(kp, ki, delay):
    """Crossover (rad/symbol), phase margin (degrees) and damping of a PI loop."""
    w = np.linspace(1e-5, np.pi, 200000)
    z = np.exp(1j * w)
    loop = (kp + ki / (1 - 1 / z)) * z ** (-delay) / (1 - 1 / z)
    cross = np.nonzero(np.abs(loop) < 1.0)[0]
    if len(cross) == 0:
        return float("nan"), float("nan"), kp / (2.0 * np.sqrt(ki))
    margin = (float(np.degrees(np.angle(loop[cross[0]]))) + 180.0) % 360.0
    if margin > 180.0:
        margin -= 360.0
    return float(w[cross[0]]), margin, kp / (2.0 * np.sqrt(ki))


def ratio_gains(pair, symbols, seed):
    """Timing and PLL loops at each input ratio, at the float 1e-3 point and
    at 30 dB, with the reset shifts and with the steps of the rate plan (one
    step for the acquisition pairs, which the rate plan leaves at reset)."""
    table = slopes(pair, symbols, seed)
    print(f"Gains by input ratio, pair {pair}: crossover rad/symbol, phase margin, damping; "
          f"timing at depth 4 (9 symbols), PLL at depth 4 (8 symbols)")
    for ratio in RATIOS:
        timing, pll = rate_plan_steps(pair, ratio)
        print(f"  ratio {ratio:6.1f}  steps: timing {timing}, PLL {pll}")
        for ebn0, (slope, _) in table.items():
            k_e5, g5 = rtl_slope(pair, slope, ebn0)
            g = share(ebn0, ratio) * g5 / share(ebn0, 5.0)
            k_e = k_e5 * (g / g5) ** 2
            for name, (kp, ki) in list(SHIFTS.items()) + list(PLL_SHIFTS.items()):
                if name.startswith("TIM"):
                    gain = k_e * 2.0 ** -14
                    step = timing if name == "TIM_TRK" else 1
                    delay, pi_ratio = 9, 1.0
                else:
                    gain = 2.0 * np.pi * 25600.0 * g * 2.0 ** -18
                    step = pll if name == "PLL_TRK" else 1
                    delay, pi_ratio = 8, 4.0
                cells = []
                for lowered in sorted({0, step}):
                    kp_l, ki_l = max(kp - lowered, 0), max(ki - lowered, 0)
                    w, pm, zeta = loop_figures(gain * 2.0 ** -kp_l, pi_ratio * gain * 2.0 ** -ki_l, delay)
                    cells.append(f"-{lowered}: {w:6.4f} {pm:6.1f} {zeta:5.2f}")
                print(f"    {ebn0:5.2f} dB  g {g:5.3f}  {name}  " + "   ".join(cells))


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pairs", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--symbols", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--detector", type=int, default=3, help="detector of the pattern table")
    parser.add_argument("--part", choices=("curves", "noise", "patterns", "margins", "periodic", "released",
                                           "hold", "ratio", "all"),
                        default="all")
    args = parser.parse_args(argv)
    for pair in args.pairs:
        if args.part in ("curves", "all"):
            s_curves(pair, args.symbols, args.seed)
        if args.part in ("noise", "all"):
            noise(pair, args.symbols, args.seed)
        if args.part in ("patterns", "all"):
            patterns(pair, args.detector, PATTERN_SYMBOLS, args.seed)
        if args.part in ("margins", "all"):
            margins(pair, args.symbols, args.seed)
        if args.part in ("periodic", "all"):
            periodic(pair, args.symbols, args.seed)
        if args.part == "released":
            released(pair, args.symbols, args.seed)
        if args.part == "hold":
            holding(pair, args.seed)
        if args.part == "ratio":
            ratio_gains(pair, args.symbols, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
