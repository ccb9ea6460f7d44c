#!/usr/bin/env python3
# ============================================================================
# analysis_acq.py : trellis-scored frequency search and acquisition
# ============================================================================

import argparse
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from pcpm_model import channel, cpm, detect, waveforms

# ----------------------------------------------------------------------------
# Link and receiver constants
# ----------------------------------------------------------------------------
SPS             = 4
OVERSAMPLE      = 32
EBN0_1E3        = {0: 9.09, 1: 7.93, 2: 5.82}
MAX_OFFSET      = 0.02           # fraction of the symbol rate
MAX_RAMP        = 1e-7           # fraction of the symbol rate per symbol
TENT_DEPTH      = 2
LOOP_DELAY      = 4              # symbols after the tentative decision
REF_LEVEL       = 4.0            # |Y_on| of a unit-amplitude signal

# ----------------------------------------------------------------------------
# Acquisition settings
# ----------------------------------------------------------------------------
COARSE_GRID     = np.round(np.arange(-0.021, 0.02101, 0.006), 6)
FINE_GRID       = np.round(np.arange(-0.007, 0.00701, 0.001), 6)
SIDE_GRID       = np.array([-0.004, -0.0005, 0.0, 0.0005, 0.004])
GUARD           = 8
SEARCH_DWELL    = 384
FINE_DWELL      = 256
PLL_DWELL       = 256
VERIFY_WIN      = 256
TRACEBACK_LAG   = 128
FRAME_LAG       = 1024
BUDGET          = 6000
CHECK_SYMBOLS   = 1024
MAX_SER         = 0.05
PLL_GAINS       = (0.0383, 6.0e-4)
TIM_GAINS       = (0.031 / 0.64, 2.4e-4 / 0.64)
GFLL_SLOPE      = {0: 32.0, 1: 80.0, 2: 178.0}
GFLL_TAU        = 256
PEAK_ON         = {0: 0.05, 1: 0.08, 2: 0.12}
RES_ON          = {0: 0.05, 1: 0.06, 2: 0.12}
LOCK_CAR        = 0.32
DIAG_FREQS      = (0.0025, 0.005, 0.01, 0.02)
DIAG_PULL       = (0.0005, 0.001, 0.002, 0.004)
DIAG_TIMING     = (-2.0, -1.5, -1.0, -0.5, 0.5, 1.0, 1.5, 2.0)

# ----------------------------------------------------------------------------
# Coarse pick on the fill
# ----------------------------------------------------------------------------
FILL            = (2, 3, 1, 0)   # (+1, +3, -1, -3), fill byte 0xB4 under the default bit map
FILL_EBN0       = 30.0
FILL_DWELLS     = (160, 128)     # coarse and fine dwells of the register defaults
PULL_IN         = 0.6            # samples from which the timing loop reaches the right point


def round_symbols():
    return 4 * (GUARD + SEARCH_DWELL) + GUARD + FINE_DWELL + PLL_DWELL + VERIFY_WIN


# ----------------------------------------------------------------------------
# Link
# ----------------------------------------------------------------------------
class Link:
    """Oversampled received signal of a batch of trials, read at any instant."""

    def __init__(self, pair, trials, symbols, rng, ebn0_db, freq=None, delay=None,
                 phase=None, max_ramp=MAX_RAMP, ppm=0.0, payload=None):
        self.pair = pair
        self.ppm = ppm
        self.trials = trials
        self.rng = rng
        self.t0 = detect.first_sample() - 2.0
        if payload is None:
            self.data = np.stack([cpm.random_symbols(symbols + 8, rng) for _ in range(trials)])
        else:
            # a periodic payload at a random start within its period
            period = len(payload)
            self.data = np.stack([np.resize(np.roll(payload, -int(rng.integers(period))), symbols + 8)
                                  for _ in range(trials)]).astype(np.int64)
        self.freq = rng.uniform(-MAX_OFFSET, MAX_OFFSET, trials) if freq is None else np.full(trials, freq)
        self.ramp = rng.choice([-1.0, 1.0], trials) * max_ramp
        self.delay = rng.uniform(0.0, SPS, trials) if delay is None else np.full(trials, float(delay))
        start = rng.uniform(0, 2 * np.pi, trials) if phase is None else np.asarray(phase, dtype=float)
        count = OVERSAMPLE * (symbols + 4)
        t = np.arange(count) / OVERSAMPLE
        self.x = np.zeros((trials, count), dtype=np.complex128)
        for b in range(trials):
            carrier = 2 * np.pi * (self.freq[b] * t + 0.5 * self.ramp[b] * t * t) + start[b]
            self.x[b] = cpm.modulate(self.data[b], pair, OVERSAMPLE, 0, self.t0, num_samples=count)
            self.x[b] *= np.exp(1j * carrier)
        self.sigma = np.sqrt(SPS / (2 * 10 ** (ebn0_db / 10.0)))
        self.gain = None         # input gain at receiver positions, None for a settled AGC

    def signal_off(self):
        self.x[:] = 0.0

    def offset_at(self, symbol):
        return self.freq + self.ramp * (symbol + 2.0)

    def timing_error(self, position):
        """Samples by which receiver position [trials] lies after the nearest symbol start."""
        t = channel.clock_positions(position + self.delay, self.ppm)
        return (t + SPS / 2) % SPS - SPS / 2

    def samples(self, position):
        """4-sps samples with noise at receiver positions [trials, m]."""
        t = detect.first_sample() + channel.clock_positions(position + self.delay[:, None], self.ppm) / SPS
        j = (t - self.t0) * OVERSAMPLE
        j0 = np.clip(np.floor(j).astype(np.int64), 0, self.x.shape[1] - 2)
        w = j - j0
        rows = np.arange(self.trials)[:, None]
        y = (1 - w) * self.x[rows, j0] + w * self.x[rows, j0 + 1]
        noise = self.rng.standard_normal(y.shape) + 1j * self.rng.standard_normal(y.shape)
        y = y + self.sigma / np.sqrt(2) * noise
        return y if self.gain is None else y * self.gain(position)


# ----------------------------------------------------------------------------
# Trellis
# ----------------------------------------------------------------------------
PRED = np.stack([detect.reduced_predecessors(k) for k in range(16)])     # [k, l', a]


def acs(metric, phase, z, k_prev, turn):
    """One survivor-phase ACS step over any leading axes.

    z is [..., a, u] and turn the extra phase of each trellis in 1/16 cycle.
    Returns the normalized metric, new phases, chosen predecessors, their
    phases, the growth and the best state.
    """
    pred = PRED[k_prev]
    lead = metric.shape[:-1]
    zs = z[..., np.arange(16) % 4, :]
    rot = np.exp(-2j * np.pi * (phase + turn[..., None]) / 16.0)
    bm = (zs * rot[..., None]).real
    cand = metric[..., pred][..., None] + bm[..., pred, :]                  # [..., l', a, u]
    pick = np.argmax(cand, axis=-2)
    value = np.take_along_axis(cand, pick[..., None, :], axis=-2)[..., 0, :].reshape(lead + (16,))
    chosen = pred[np.arange(4)[:, None], pick].reshape(lead + (16,))
    used = np.take_along_axis(phase, chosen, axis=-1)
    new_phase = (used + k_prev * pick.reshape(lead + (16,))) % 16
    top = value.max(axis=-1)
    return value - top[..., None], new_phase, chosen, used, top, np.argmax(value, axis=-1)


class Receiver:
    """Derotator, matched filter, two-hypothesis trellis and tentative tap."""

    def __init__(self, link, history=8):
        self.link = link
        self.pair = link.pair
        self.trials = link.trials
        self.k = cpm.pair_numerators(self.pair)
        self.ref_conj = np.conj(waveforms.bank_references(self.pair))
        self.ramp = waveforms.ramp_radians(self.pair)
        self.shift = np.zeros(self.trials, dtype=np.int64)
        self.tau = np.zeros(self.trials)
        self.theta = np.zeros(self.trials)
        self.omega = np.zeros(self.trials)
        self.hyp = np.zeros(self.trials, dtype=np.int64)
        self.n = 0
        self.history = history
        self.reset_trellis()

    def reset_trellis(self):
        b, h = self.trials, self.history
        self.metric = np.zeros((b, 2, 16))
        self.phase = np.tile(np.arange(16) // 4, (b, 2, 1)).astype(np.int64)
        self.src = np.zeros((h, b, 2, 16), dtype=np.int64)
        self.used = np.zeros((h, b, 2, 16), dtype=np.int64)
        self.best = np.zeros((h, b, 2), dtype=np.int64)
        self.z = np.zeros((h, 3, b, 2, 4, 4), dtype=np.complex128)

    def frequency(self):
        return self.omega * SPS / (2 * np.pi)

    def step(self):
        n = self.n
        index = 4 * n + self.shift[:, None] + np.arange(-1, 5)[None, :]
        y = self.link.samples(index + self.tau[:, None])
        d = y * np.exp(-1j * (self.theta[:, None] + self.omega[:, None] * np.arange(-1, 5)[None, :]))
        self.theta = (self.theta + SPS * self.omega) % (2 * np.pi)

        # on-time, early and late share the on-time ramp, so early and late need no turn
        ramp = np.exp(-1j * self.ramp * (index[:, 1:5] % 256))
        parts = np.stack([d[:, 1:5] * ramp, d[:, 0:4] * ramp, d[:, 2:6] * ramp])
        z = np.einsum("pbm,kaum->pbkau", parts, self.ref_conj)

        slot = n % self.history
        for h in range(2):
            bank = (n + h) % 2
            k_prev = self.k[(n - 1 + h) % 2]
            out = acs(self.metric[:, h], self.phase[:, h], z[0, :, bank], k_prev, np.zeros(self.trials))
            self.metric[:, h], self.phase[:, h] = out[0], out[1]
            self.src[slot, :, h], self.used[slot, :, h] = out[2], out[3]
            self.best[slot, :, h] = out[5]
        self.z[slot] = z
        self.n += 1
        return z[0]

    def decided(self, depth=TENT_DEPTH):
        """Y_on, Y_e, Y_l and U of symbol n-1-depth on the selected hypothesis."""
        rows = np.arange(self.trials)
        last = self.n - 1
        h = self.hyp
        state = self.best[last % self.history, rows, h]
        for j in range(depth):
            state = self.src[(last - j) % self.history, rows, h, state]
        slot = (last - depth) % self.history
        prev = self.src[slot, rows, h, state]
        phi = self.used[slot, rows, h, state]
        bank = (last - depth + h) % 2
        z = self.z[slot][:, rows, bank, prev % 4, state % 4]
        return z * np.exp(-2j * np.pi * phi / 16.0), state % 4


class SearchTrellis:
    """16-state trellises for frequency and index hypotheses on shared correlations.

    A frequency hypothesis adds its phase ramp to every survivor phase,
    rounded to 1/16 cycle, so it needs no multiplier.
    """

    def __init__(self, pair, trials, freqs, start):
        self.k = cpm.pair_numerators(pair)
        self.freqs = np.asarray(freqs)
        self.trials = trials
        f = len(self.freqs)
        self.metric = np.zeros((trials, f, 2, 16))
        self.phase = np.tile(np.arange(16) // 4, (trials, f, 2, 1)).astype(np.int64)
        self.score = np.zeros((trials, f, 2))
        self.growth = np.zeros((trials, f, 2))
        self.n = start

    def step(self, z, count=True):
        n = self.n
        turn = np.floor(16 * self.freqs * n + 0.5) % 16
        turn = np.broadcast_to(turn[None, :], (self.trials, len(self.freqs)))
        for h in range(2):
            bank = (n + h) % 2
            k_prev = self.k[(n - 1 + h) % 2]
            out = acs(self.metric[:, :, h], self.phase[:, :, h], z[:, None, bank], k_prev, turn)
            self.metric[:, :, h], self.phase[:, :, h] = out[0], out[1]
            self.growth[:, :, h] = out[4]
        if count:
            self.score += self.growth
        self.n += 1


# ----------------------------------------------------------------------------
# Loops
# ----------------------------------------------------------------------------
class Loops:
    """PLL, growth FLL and timing loop, applied D+4 symbols after the sample."""

    def __init__(self, rx, fll=True, timing=True):
        self.rx = rx
        self.pending = []
        self.timing_integ = np.zeros(rx.trials)
        self.side = SearchTrellis(rx.pair, rx.trials, SIDE_GRID, rx.n)
        self.fll_gain = 1.0 / (GFLL_TAU * GFLL_SLOPE[rx.pair]) if fll else 0.0
        self.timing_on = timing

    def update(self, z, y, warm):
        rx = self.rx
        rows = np.arange(rx.trials)
        self.side.step(z)
        g = self.side.growth[rows, :, rx.hyp]
        other = self.side.growth[rows, 2, 1 - rx.hyp]
        peak = 2 * g[:, 2] - g[:, 0] - g[:, 4]
        resolver = g[:, 2] - other

        # growth FLL from the two near side trellises
        df = self.fll_gain * (g[:, 3] - g[:, 1]) * 2 * np.pi / SPS
        e_p = np.where(warm, y[0].imag / REF_LEVEL, 0.0)
        e_t = np.where(warm and self.timing_on, (y[2].real - y[1].real) / REF_LEVEL, 0.0)
        kp, ki = PLL_GAINS
        tp, ti = TIM_GAINS
        self.timing_integ += ti * e_t
        self.pending.append((kp * e_p, ki * e_p / SPS + df, tp * e_t + self.timing_integ))
        if len(self.pending) > LOOP_DELAY:
            dp, dw, dt = self.pending.pop(0)
            rx.theta += dp
            rx.omega += dw
            rx.tau += dt
        return peak, resolver


# ----------------------------------------------------------------------------
# Acquisition round
# ----------------------------------------------------------------------------
def search(rx, freqs, dwell):
    st = SearchTrellis(rx.pair, rx.trials, freqs, rx.n)
    for j in range(GUARD + dwell):
        st.step(rx.step(), count=j >= GUARD)
    return st.score


def acquire(rx, link, fll=False, dwells=None):
    """SEARCH, FINE, PLL and VERIFY from the current symbol. Returns a record."""
    search_dwell, fine_dwell = (SEARCH_DWELL, FINE_DWELL) if dwells is None else dwells
    b = rx.trials
    rows = np.arange(b)
    rx.omega[:] = 0.0
    rx.tau[:] = 0.0
    base = rx.shift.copy()

    # coarse search, one symbol phase per dwell
    contrast = np.zeros((4, b))
    cell = np.zeros((4, b), dtype=np.int64)
    for d in range(4):
        rx.shift = base + d
        score = search(rx, COARSE_GRID, search_dwell).reshape(b, -1)
        contrast[d] = score.max(axis=1) - score.mean(axis=1)
        cell[d] = np.argmax(score, axis=1)
    best = np.argmax(contrast, axis=0)
    rx.shift = base + best
    rx.hyp = cell[best, rows] % 2
    rx.omega = 2 * np.pi * COARSE_GRID[cell[best, rows] // 2] / SPS
    coarse_err = rx.frequency() - link.offset_at(rx.n)

    # fine search on the chosen hypothesis
    score = search(rx, FINE_GRID, fine_dwell)
    rx.omega = rx.omega + 2 * np.pi * FINE_GRID[np.argmax(score[rows, :, rx.hyp], axis=1)] / SPS
    fine_err = rx.frequency() - link.offset_at(rx.n)

    # PLL, then verify
    rx.reset_trellis()
    loops = Loops(rx, fll=fll)
    sums = np.zeros((3, b))
    for j in range(PLL_DWELL + VERIFY_WIN):
        z = rx.step()
        y, _ = rx.decided()
        peak, resolver = loops.update(z, y, j >= TENT_DEPTH + 2)
        if j >= PLL_DWELL:
            sums += [peak, resolver, (y[0].real - np.abs(y[0].imag)) / REF_LEVEL]
    peak, resolver, carrier = sums / VERIFY_WIN
    passed = (peak > PEAK_ON[rx.pair]) & (resolver > RES_ON[rx.pair])
    return dict(passed=passed, peak=peak, resolver=resolver, carrier=carrier, coarse_err=coarse_err,
                fine_err=fine_err, verify_err=rx.frequency() - link.offset_at(rx.n), loops=loops,
                coarse_dwell=best, coarse_shift=base + best)


def track(rx, link, loops, symbols):
    """Tentative symbol error rate after lock, at the best alignment."""
    start = rx.n
    got = np.zeros((rx.trials, symbols), dtype=np.int64)
    for j in range(symbols):
        z = rx.step()
        y, u = rx.decided()
        loops.update(z, y, True)
        got[:, j] = u
    first = start - 1 - TENT_DEPTH
    ser = np.ones(rx.trials)
    for b in range(rx.trials):
        nominal = first + int(np.round((rx.shift[b] + link.delay[b] + rx.tau[b]) / SPS))
        for slip in range(-2, 3):
            index = nominal + slip + np.arange(64, symbols)
            if index[-1] < link.data.shape[1]:
                ser[b] = min(ser[b], np.mean(got[b, 64:] != link.data[b, index]))
    return ser


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def run_trials(pair, trials, seed, rounds, fll=False):
    rng = np.random.default_rng([seed, pair, trials])
    link = Link(pair, trials, rounds * (round_symbols() + CHECK_SYMBOLS) + 64, rng, EBN0_1E3[pair])
    rx = Receiver(link)
    out = dict(lock=np.full(trials, -1), ser=np.ones(trials), coarse=[], fine=[], verify=[],
               car_bad=[], car_good=[])
    for r in range(rounds):
        rec = acquire(rx, link, fll)
        ser = track(rx, link, rec["loops"], CHECK_SYMBOLS)
        fresh = out["lock"] < 0
        if r == 0:
            out["coarse"], out["fine"], out["verify"] = rec["coarse_err"], rec["fine_err"], rec["verify_err"]
            wrong = ser > 0.2
            out["car_bad"], out["car_good"] = rec["carrier"][wrong], rec["carrier"][~wrong]
            out["peak_bad"] = np.minimum(rec["peak"][wrong] / PEAK_ON[pair], rec["resolver"][wrong] / RES_ON[pair])
        take = fresh & rec["passed"]
        out["lock"][take] = (r + 1) * round_symbols()
        out["ser"][take] = ser[take]
    return out


def run_noise(pair, trials, seed, rounds):
    rng = np.random.default_rng([seed, pair, trials, 1])
    link = Link(pair, trials, rounds * round_symbols() + 64, rng, EBN0_1E3[pair])
    link.signal_off()
    rx = Receiver(link)
    passes, peaks, resolvers = 0, [], []
    for _ in range(rounds):
        rec = acquire(rx, link)
        passes += int(np.sum(rec["passed"]))
        peaks.append(rec["peak"])
        resolvers.append(rec["resolver"])
    return dict(passes=passes, windows=rounds * trials, symbols=rounds * trials * round_symbols(),
                peak=np.concatenate(peaks), resolver=np.concatenate(resolvers))


def run_ideal(pair, trials, seed, symbols):
    """Tentative SER with the symbol phase, hypothesis and frequency known."""
    rng = np.random.default_rng([seed, pair, trials, 2])
    link = Link(pair, trials, symbols + 600, rng, EBN0_1E3[pair], freq=0.0, delay=0.0, max_ramp=0.0)
    rx = Receiver(link)
    loops = Loops(rx)
    for j in range(512):
        z = rx.step()
        loops.update(z, rx.decided()[0], j >= TENT_DEPTH + 2)
    return track(rx, link, loops, symbols)


def run_diagnostics(pair, trials, seed, symbols):
    """Decided cross-product FLL, PLL pull-in with and without the growth FLL, EL S-curve."""
    out = {}
    for f in DIAG_FREQS:
        rng = np.random.default_rng([seed, pair, 3])
        link = Link(pair, trials, symbols + 64, rng, EBN0_1E3[pair], freq=f, delay=0.0, max_ramp=0.0)
        rx = Receiver(link)
        prev, turn = None, []
        for j in range(symbols):
            rx.step()
            y = rx.decided()[0][0]
            if j > 16:
                turn.append(np.angle(y * np.conj(prev)) / (2 * np.pi))
            prev = y
        out[("ddfll", f)] = float(np.mean(turn))
    for f in DIAG_PULL:
        for fll in (False, True):
            rng = np.random.default_rng([seed, pair, 4])
            link = Link(pair, trials, PLL_DWELL + VERIFY_WIN + 64, rng, EBN0_1E3[pair], freq=f, max_ramp=0.0)
            rx = Receiver(link)
            rx.shift = -np.round(link.delay).astype(np.int64)
            loops = Loops(rx, fll=fll)
            for j in range(PLL_DWELL + VERIFY_WIN):
                z = rx.step()
                loops.update(z, rx.decided()[0], j >= TENT_DEPTH + 2)
            err = rx.frequency() - link.offset_at(rx.n)
            out[("pull", f, fll)] = float(np.sqrt(np.mean(err ** 2)))

    # 16th-power line at each sample phase of the ramp-derotated samples
    rng = np.random.default_rng([seed, pair, 6])
    link = Link(pair, trials, symbols + 64, rng, EBN0_1E3[pair], freq=0.0, delay=0.0, max_ramp=0.0)
    index = np.arange(4 * symbols)[None, :].repeat(trials, axis=0)
    y = link.samples(index) * np.exp(-1j * waveforms.ramp_radians(pair) * index)
    power = (y ** 16).reshape(trials, symbols, 4)
    line = np.abs(power.mean(axis=(0, 1))) ** 2
    out[("line16", 0)] = float(np.max(line / power.var(axis=(0, 1))))
    for offset in DIAG_TIMING:
        rng = np.random.default_rng([seed, pair, 5])
        link = Link(pair, trials, symbols + 64, rng, EBN0_1E3[pair], freq=0.0, delay=0.0, max_ramp=0.0)
        rx = Receiver(link)
        rx.tau[:] = offset
        loops = Loops(rx, timing=False)
        detector = []
        for j in range(symbols):
            z = rx.step()
            y = rx.decided()[0]
            loops.update(z, y, j >= TENT_DEPTH + 2)
            if j > 64:
                detector.append((y[2].real - y[1].real) / REF_LEVEL)
        out[("timing", offset)] = float(np.mean(detector))
    return out


def false_fill_shift(pair):
    """Symbols by which a payload (a, b, -a, -b) of the same first harmonic lies from the fill.

    The frequency pulses h_n a_n of (a, b, -a, -b) have no mean and no
    harmonic at half the symbol rate, and their first harmonic is 2(h0 a - j h1 b).
    (-1, +3, +1, -3) has the magnitude of the fill's (+1, +3, -1, -3), turned by
    pi - 2 atan(3 h1 / h0), which is a shift of that over pi/2 symbols.
    """
    k0, k1 = cpm.pair_numerators(pair)
    return (np.pi - 2 * np.arctan(3 * k1 / k0)) / (np.pi / 2)


def fill_alias(pair, oversample=64, symbols=400):
    """Shift in samples and correlation loss of (-1, +3, +1, -3) best aligned to the fill, noise-free."""
    x = cpm.modulate(np.resize(FILL, symbols), pair, oversample, num_samples=oversample * symbols)
    y = cpm.modulate(np.resize((1, 3, 2, 0), symbols), pair, oversample, num_samples=oversample * symbols)
    span = slice(40 * oversample, (symbols - 100) * oversample)
    best = (2.0, 0)
    for shift in range(-SPS * oversample // 2, SPS * oversample // 2):
        c = np.vdot(np.roll(y, shift)[span], x[span]) / np.vdot(x[span], x[span])
        best = min(best, (1.0 - abs(c), shift))
    return best[1] * SPS / oversample, best[0]


def fill_offset_alias(pair, oversample=16, symbols=320):
    """Closest payload of period four at +-Rs/64 to the fill at zero offset: correlation loss, payload, offset."""
    x = cpm.modulate(np.resize(FILL, symbols), pair, oversample, num_samples=oversample * symbols)
    span = slice(40 * oversample, (symbols - 40) * oversample)
    energy = np.vdot(x[span], x[span]).real
    ramp = np.exp(2j * np.pi * np.arange(oversample * symbols) / oversample / 64)
    best = (2.0, None, 0)
    for seq in np.ndindex(4, 4, 4, 4):
        y0 = cpm.modulate(np.resize(seq, symbols), pair, oversample, num_samples=oversample * symbols)
        for sign in (1, -1):
            y = y0 * ramp ** sign
            for shift in range(-2 * oversample, 2 * oversample):
                loss = 1.0 - abs(np.vdot(np.roll(y, shift)[span], x[span])) / energy
                best = min(best, (loss, tuple(2 * v - 3 for v in seq), sign), key=lambda b: b[0])
    return best


def pick_statistics(scores, timing):
    """Picks of four phase statistics of the coarse scores [4, b, 16]; counts within the pull-in."""
    rows = np.arange(scores.shape[1])
    best = scores.argmax(axis=2)
    per_hyp = scores.reshape(scores.shape[0], scores.shape[1], 8, 2)
    same = np.take_along_axis(per_hyp, (best % 2)[..., None, None].repeat(8, axis=2), axis=3)[..., 0]
    other = np.take_along_axis(per_hyp, (1 - best % 2)[..., None, None].repeat(8, axis=2), axis=3)[..., 0]
    stats = {
        "contrast": scores.max(axis=2) - scores.mean(axis=2),
        "best": scores.max(axis=2),
        "best-hyp mean": scores.max(axis=2) - same.mean(axis=2),
        "best-other": scores.max(axis=2) - other.max(axis=2),
    }
    out = {}
    for name, value in stats.items():
        pick = value.argmax(axis=0)
        out[name] = int(np.sum(np.abs(timing[pick, rows]) < PULL_IN))
    pick = stats["contrast"].argmax(axis=0)
    cell = COARSE_GRID[best[pick, rows] // 2]
    return out, cell


def run_fill(pair, trials, seed):
    """Coarse pick and one acquisition round on the fill at 30 dB and zero offset.

    Against it, the coarse pick on random symbols at the 1e-3 point.
    """
    out = {}
    for name, payload, ebn0 in (("fill", FILL, FILL_EBN0), ("random", None, EBN0_1E3[pair])):
        rng = np.random.default_rng([seed, pair, trials, 7])
        link = Link(pair, trials, 4 * (GUARD + FILL_DWELLS[0]) + 64, rng, ebn0, freq=0.0, max_ramp=0.0,
                    payload=payload)
        rx = Receiver(link)
        scores = np.zeros((4, trials, 16))
        for d in range(4):
            rx.shift = np.full(trials, d, dtype=np.int64)
            scores[d] = search(rx, COARSE_GRID, FILL_DWELLS[0]).reshape(trials, -1)
        timing = (np.arange(4)[:, None] + link.delay[None, :] + SPS / 2) % SPS - SPS / 2
        picks, cell = pick_statistics(scores, timing)
        out[(name, "picks")] = picks
        out[(name, "far cell")] = int(np.sum(np.abs(cell) > 0.01))

    # one round on the fill, timing error and frequency where VERIFY ends
    rng = np.random.default_rng([seed, pair, trials, 8])
    link = Link(pair, trials, round_symbols() + 600, rng, FILL_EBN0, freq=0.0, max_ramp=0.0, payload=FILL)
    rx = Receiver(link)
    rec = acquire(rx, link, dwells=FILL_DWELLS)
    timing = (rx.shift + link.delay + rx.tau + SPS / 2) % SPS - SPS / 2
    ser = track(rx, link, rec["loops"], 256)
    freq_off = np.abs(rec["verify_err"]) > 0.005
    right = ~freq_off & (np.abs(timing) < 0.5)
    out["round"] = dict(
        trials=trials,
        framed=int(np.sum(right & rec["passed"] & (ser < 0.01))),
        right_failed=int(np.sum(right & ~rec["passed"])),
        early=int(np.sum(~freq_off & (timing <= -0.5) & rec["passed"])),
        late=int(np.sum(~freq_off & (timing >= 0.5) & rec["passed"])),
        off_rejected=int(np.sum(~right & ~rec["passed"])),
        freq=int(np.sum(freq_off & rec["passed"])),
        freq_err=np.abs(rec["verify_err"][freq_off & rec["passed"]]),
        early_at=timing[~freq_off & (timing <= -0.5) & rec["passed"]],
        resolver=rec["resolver"][right] / RES_ON[pair],
        peak=rec["peak"][right] / PEAK_ON[pair],
    )
    return out


def report_fill(results, pairs, trials):
    print(f"coarse pick on the fill (+1, +3, -1, -3) at {FILL_EBN0:.0f} dB and zero offset, {trials} trials per pair, "
          f"dwells {FILL_DWELLS[0]} and {FILL_DWELLS[1]}")
    print(f"  picks within {PULL_IN} sample of the right instant by contrast / best score / best less the mean of "
          "its hypothesis / best less the best of the other; random symbols at the 1e-3 point beside")
    for pair in pairs:
        r = results[("fill", pair)][0]
        f, n = r[("fill", "picks")], r[("random", "picks")]
        print(f"  {cpm.PAIR_NAMES[pair]:<13} fill " + " / ".join(f"{v:2d}" for v in f.values())
              + f", cell 1.2% or more off {r[('fill', 'far cell')]:2d};  random " + " / ".join(f"{v:2d}" for v in n.values())
              + f", cell 1.2% or more off {r[('random', 'far cell')]:2d}")
    print("  one round on the fill: framed / right instant failing verify / passed 0.5 sample or more early (where) / "
          "0.5 sample or more late / passed at a frequency 0.5% of Rs or more off (how far) / rejected elsewhere")
    for pair in pairs:
        r = results[("fill", pair)][0]["round"]
        early = f"{r['early_at'].min():+.2f} to {r['early_at'].max():+.2f}" if r["early_at"].size else "-"
        far = f"{100 * r['freq_err'].min():.2f} to {100 * r['freq_err'].max():.2f}%" if r["freq_err"].size else "-"
        res = f"{r['resolver'].min():.2f} to {r['resolver'].max():.2f}" if r["resolver"].size else "-"
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {r['framed']:2d} / {r['right_failed']:2d} / {r['early']:2d} ({early}) / "
              f"{r['late']:2d} / {r['freq']:2d} ({far}) / {r['off_rejected']:2d} of {r['trials']}; resolver mean "
              f"over its threshold at the right instant {res}")
    print("  a payload (a, b, -a, -b) of the fill's first harmonic lies "
          + ", ".join(f"{SPS * false_fill_shift(p):.2f}" for p in pairs) + " samples from it")
    alias = [fill_alias(p) for p in pairs]
    print("  (-1, +3, +1, -3) best aligned to the fill: shift " + ", ".join(f"{a[0]:+.2f}" for a in alias)
          + " samples, correlation loss " + ", ".join(f"{100 * a[1]:.3f}%" for a in alias)
          + f"; rounding the carrier phase to 1/16 cycle loses {100 * (1 - np.sinc(1 / 16)):.2f}% on average")
    for pair in pairs:
        loss, seq, sign = fill_offset_alias(pair)
        print(f"  {cpm.PAIR_NAMES[pair]:<13} closest payload of period four at {'+' if sign > 0 else '-'}Rs/64: "
              f"{seq}, correlation loss {100 * loss:.2f}%")


def job(args):
    kind, pair, trials, seed, size = args
    if kind == "fill":
        return kind, pair, run_fill(pair, trials, seed)
    if kind == "fll":
        return kind, pair, run_trials(pair, trials, seed, size, fll=True)
    if kind == "diag":
        return kind, pair, run_diagnostics(pair, trials, seed, size)
    if kind == "trials":
        return kind, pair, run_trials(pair, trials, seed, size)
    if kind == "noise":
        return kind, pair, run_noise(pair, trials, seed, size)
    return kind, pair, run_ideal(pair, trials, seed, size)


def merge(parts):
    out = {}
    for key in parts[0]:
        values = [p[key] for p in parts]
        out[key] = sum(values) if np.isscalar(values[0]) else np.concatenate(values)
    return out


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Acquisition by trellis-scored frequency search")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=40)
    parser.add_argument("--smoke", action="store_true")
    parser.add_argument("--fill", action="store_true", help="only the coarse pick on the fill")
    args = parser.parse_args()
    trials = 8 if args.smoke else args.trials
    chunks = 1 if args.smoke else 2
    rounds = 1 if args.smoke else 2
    noise_rounds = 1 if args.smoke else 2
    noise_trials = 8 if args.smoke else 48
    ideal = 512 if args.smoke else 2048
    pairs = list(cpm.INDEX_PAIRS)
    fill_trials = 8 if args.smoke else 64

    if args.fill:
        with ProcessPoolExecutor(max_workers=min(2, os.cpu_count() or 1)) as pool:
            results = {}
            for kind, pair, value in pool.map(job, [("fill", p, fill_trials, args.seed, 0) for p in pairs]):
                results.setdefault((kind, pair), []).append(value)
        report_fill(results, pairs, fill_trials)
        return 0

    jobs = []
    for pair in pairs:
        for c in range(chunks):
            jobs.append(("trials", pair, trials // chunks, args.seed + c, rounds))
            if not args.smoke:
                jobs.append(("fll", pair, trials // chunks, args.seed + c, rounds))
        for c in range(chunks):
            jobs.append(("noise", pair, noise_trials // chunks, args.seed + c, noise_rounds))
        jobs.append(("ideal", pair, 8, args.seed, ideal))
        jobs.append(("diag", pair, 4 if args.smoke else 16, args.seed, 300 if args.smoke else 600))
    results = {}
    with ProcessPoolExecutor(max_workers=min(8, os.cpu_count() or 1)) as pool:
        for kind, pair, value in pool.map(job, jobs):
            results.setdefault((kind, pair), []).append(value)

    latency = TRACEBACK_LAG + FRAME_LAG
    print(f"acquisition, {trials} trials per pair, offset up to {100 * MAX_OFFSET:.0f}% of Rs, ramp "
          f"{MAX_RAMP:.0e} Rs per symbol, Eb/N0 at the 1e-3 point, D = {TENT_DEPTH}, loop delay D+{LOOP_DELAY}")
    print(f"  round of {round_symbols()} symbols: 4 x ({GUARD}+{SEARCH_DWELL}) search, {GUARD}+{FINE_DWELL} fine, "
          f"{PLL_DWELL} PLL, {VERIFY_WIN} verify; data out adds {latency}")
    head = (f"  {'scheme':<10} {'pair':<13} {'Eb/N0':>5} {'ok':>6} {'round1':>6} {'round2':>6} "
            f"{'coarse rms/max %':>17} {'fine rms/max %':>15} {'verify rms %':>12} {'SER med':>8} {'ideal':>6}")
    print(head)
    worst = trials
    false_total = 0
    for kind, label in (("trials", "PLL"), ("fll", "PLL+GFLL")):
        for pair in pairs:
            if (kind, pair) not in results:
                continue
            r = merge(results[(kind, pair)])
            lock = r["lock"]
            ok = (lock > 0) & (lock + latency <= BUDGET) & (r["ser"] < MAX_SER)
            if kind == "trials":
                worst = min(worst, int(ok.sum()))
            first = int(np.sum(lock == round_symbols()))
            second = int(np.sum(lock == 2 * round_symbols()))
            ideal_ser = np.median(np.concatenate(results[("ideal", pair)]))
            c, f, v = (100 * np.abs(r[k]) for k in ("coarse", "fine", "verify"))
            print(f"  {label:<10} {cpm.PAIR_NAMES[pair]:<13} {EBN0_1E3[pair]:5.2f} {int(ok.sum()):3d}/{len(ok):<2d} "
                  f"{first:6d} {second:6d} {np.sqrt(np.mean(c ** 2)):8.3f}/{c.max():<8.3f} "
                  f"{np.sqrt(np.mean(f ** 2)):7.3f}/{f.max():<7.3f} {np.sqrt(np.mean(v ** 2)):12.3f} "
                  f"{np.median(r['ser'][ok]):8.4f} {ideal_ser:6.4f}")
    print(f"  symbols to frame-synced data: {round_symbols() + latency} after round 1, "
          f"{2 * round_symbols() + latency} after round 2, against {BUDGET}")

    print("verify on wrong locks of round 1 and on noise alone")
    print(f"  {'pair':<13} {'wrong':>5} {'car wrong min':>13} {'car right min':>13} {'wrong margin':>14} "
          f"{'noise windows':>13} {'passes':>6} {'noise largest':>13}")
    for pair in pairs:
        r = merge(results[("trials", pair)])
        n = merge(results[("noise", pair)])
        false_total += n["passes"]
        ratio = max(np.max(n["peak"]) / PEAK_ON[pair], np.max(n["resolver"]) / RES_ON[pair])
        bad = r["car_bad"]
        car_bad = f"{bad.min():13.2f}" if bad.size else f"{'-':>13}"
        wrong_best = f"{np.max(r['peak_bad']):14.2f}" if r["peak_bad"].size else f"{'-':>14}"
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {bad.size:5d} {car_bad} {r['car_good'].min():13.2f} {wrong_best} "
              f"{n['windows']:13d} {n['passes']:6d} {ratio:13.2f}")
    print(f"  car: planned carrier lock value (mean Re - |Im| of Y_on over |Y_on|, threshold {LOCK_CAR}); "
          "margin: smaller of peak and resolver over their thresholds, a pass above 1")

    print("diagnostics at the 1e-3 point, symbol phase and hypothesis right")
    print("  mean decided cross-product turn (% of Rs) at offset " + ", ".join(f"{100 * f:g}%" for f in DIAG_FREQS))
    for pair in pairs:
        d = results[("diag", pair)][0]
        print(f"  {cpm.PAIR_NAMES[pair]:<13} " + " ".join(f"{100 * d[('ddfll', f)]:8.3f}" for f in DIAG_FREQS))
    print(f"  rms frequency error (% of Rs) after {PLL_DWELL + VERIFY_WIN} symbols of PLL, alone / with growth FLL, "
          "from " + ", ".join(f"{100 * f:g}%" for f in DIAG_PULL))
    for pair in pairs:
        d = results[("diag", pair)][0]
        print(f"  {cpm.PAIR_NAMES[pair]:<13} " + " ".join(
            f"{100 * d[('pull', f, False)]:7.3f}/{100 * d[('pull', f, True)]:<7.3f}" for f in DIAG_PULL))
    print("  16th-power line to noise per symbol, best sample phase (dB)")
    for pair in pairs:
        d = results[("diag", pair)][0]
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {10 * np.log10(d[('line16', 0)]):8.1f}")
    print("  early-late detector mean (of |Y_on|) at timing error in samples " + ", ".join(f"{t:+g}" for t in DIAG_TIMING))
    for pair in pairs:
        d = results[("diag", pair)][0]
        print(f"  {cpm.PAIR_NAMES[pair]:<13} " + " ".join(f"{d[('timing', t)]:7.3f}" for t in DIAG_TIMING))

    verdict = "met" if worst >= (38 * trials + 39) // 40 and false_total == 0 else "not met"
    if args.smoke:
        verdict = "not judged in the smoke run"
    print(f"verdict: acquisition target {verdict}, worst pair {worst}/{trials} locked with frame-syncable data "
          f"within {BUDGET} symbols, {false_total} verify passes on noise alone")
    return 0


if __name__ == "__main__":
    sys.exit(main())
