# ============================================================================
# nco.py : bit-accurate carrier NCO, derotator and loops
# ============================================================================

from collections import defaultdict
from dataclasses import dataclass

import numpy as np

from . import cpm

MASK32 = (1 << 32) - 1
OUTPUT_DELAY = 6
E_DELAY = 6                # phase-3 output to E
FLL_UPDATE = 3             # E to the update clock
PLL_UPDATE = 3             # ssp_dec_valid to the update clock
P_VISIBLE = 3              # ssp_dec_valid to the clock that uses the new P
M_VISIBLE = 2
ERR_VISIBLE = 3


# ----------------------------------------------------------------------------
# Tables and arithmetic
# ----------------------------------------------------------------------------
def sine_table():
    k = np.arange(64)
    return [int(v) for v in np.round(32767 * np.sin((k + 0.5) * 2 * np.pi / 256))]


SINE = sine_table()


def sincos(theta):
    """(cos, sin) of the top byte of a 32-bit phase."""
    p = (theta >> 24) & 0xFF
    quadrant, k = p >> 6, p & 63
    a, b = SINE[63 - k], SINE[k]
    return ((a, b), (-b, a), (-a, -b), (b, -a))[quadrant]


def sat(value, bits):
    top = 1 << (bits - 1)
    return max(-top, min(top - 1, value))


def to_signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def rotate(i, q, theta):
    c, s = sincos(theta)
    yi = sat((i * c + q * s + (1 << 14)) >> 15, 16)
    yq = sat((q * c - i * s + (1 << 14)) >> 15, 16)
    return yi, yq


def ramp_constants(index_pair):
    ramp = cpm.ramp_step(index_pair if index_pair != 3 else 0)
    angle = 2 * np.pi * ramp / 256.0
    return ramp, int(round(32767 * np.cos(angle))), int(round(32767 * np.sin(angle)))


def pll_error(yon_re, yon_im):
    if yon_re < 0:
        return 32767 if yon_im >= 0 else -32767
    return max(-32767, min(32767, yon_im))


# ----------------------------------------------------------------------------
# Clocked model
# ----------------------------------------------------------------------------
@dataclass
class NcoControls:
    index_pair: int = 0
    fll_gain: int = 12
    pll_kp_acq: int = 2
    pll_ki_acq: int = 9
    pll_kp_trk: int = 6
    pll_ki_trk: int = 16
    fll_en: bool = False
    pll_en: bool = False
    gear: bool = False
    freq_hold: bool = False


class Nco:
    """Clock-by-clock model of pcpm_nco.

    Call clock() once per clock with the sample, Y_on, clear and controls
    of that clock. It returns the derotated sample presented in that clock
    (or None), and nco_freq and nco_fll_err as seen in that clock.
    """

    def __init__(self):
        self.cycle = 0
        self.freq = 0
        self.acc = 0
        self.phase = 0
        self.ramp = ramp_constants(0)[0]
        self.word = (self.ramp << 24) & MASK32
        self.rot = ramp_constants(0)[1:]
        self.prev = (0, 0)
        self.fsum = 0
        self.mean = 0
        self.err = 0
        self.events = defaultdict(list)

    def schedule(self, when, kind, value):
        self.events[when].append((kind, value))

    def clock(self, sample=None, yon=None, clear=False, ctl=None):
        ctl = ctl or NcoControls()
        c = self.cycle
        pending = self.events.pop(c, [])
        out = None
        freq_seen, err_seen = self.freq, self.err

        # derotation of this clock's sample
        acc_next = self.acc
        if sample is not None:
            i, q, sym_phase, parity = sample
            y = rotate(int(i), int(q), (self.acc + self.phase) & MASK32)
            self.schedule(c + OUTPUT_DELAY, "out", (y[0], y[1], sym_phase, parity))
            acc_next = (self.acc + self.word) & MASK32

        # output, lag product and symbol sum
        freq_add = 0
        phase_add = 0
        mean_next, err_next = self.mean, self.err
        for kind, value in pending:
            if kind == "out":
                out = value
                yi, yq, sym_phase, _ = value
                pi, pq = self.prev
                z_re = sat((yi * pi + yq * pq + (1 << 13)) >> 14, 16)
                z_im = sat((yq * pi - yi * pq + (1 << 13)) >> 14, 16)
                cr, sr = self.rot
                self.fsum += (z_im * cr + z_re * sr + (1 << 14)) >> 15
                self.prev = (yi, yq)
                if sym_phase == 3:
                    self.schedule(c + E_DELAY, "E", self.fsum)
                    self.fsum = 0
            elif kind == "E":
                if ctl.fll_en:
                    delta = sat((value << 20) >> ctl.fll_gain, 32)
                    self.schedule(c + FLL_UPDATE, "F", delta)
                updated = self.mean + (value - (self.mean >> 6))
                self.schedule(c + M_VISIBLE - 1, "M", updated)
                self.schedule(c + ERR_VISIBLE - 1, "err", sat(updated >> 6, 16))
            elif kind == "F":
                freq_add += value
            elif kind == "P":
                phase_add += value
            elif kind == "M":
                mean_next = value
            elif kind == "err":
                err_next = value

        # PLL phase error and filter
        if yon is not None and ctl.pll_en:
            e = pll_error(int(yon[0]), int(yon[1]))
            kp, ki = (ctl.pll_kp_trk, ctl.pll_ki_trk) if ctl.gear else (ctl.pll_kp_acq, ctl.pll_ki_acq)
            w = e << 14
            self.schedule(c + P_VISIBLE - 1, "P", w >> kp)
            self.schedule(c + PLL_UPDATE, "F", w >> ki)

        # register updates at the end of the clock
        freq_next = self.freq
        if freq_add and not ctl.freq_hold:
            freq_next = max(-(1 << 31), min((1 << 31) - 1, self.freq + freq_add))
        word_next = (self.freq + (self.ramp << 24)) & MASK32
        phase_next = (self.phase + phase_add) & MASK32
        ramp, cr, sr = ramp_constants(ctl.index_pair)

        if clear:
            # W still loads the old F in the clear clock, as every clock
            freq_next = acc_next = phase_next = 0
            mean_next = err_next = 0
            self.fsum = 0
            for when in list(self.events):
                self.events[when] = [e for e in self.events[when] if e[0] == "out"]

        self.freq, self.acc, self.phase, self.word = freq_next, acc_next, phase_next, word_next
        self.ramp, self.rot = ramp, (cr, sr)
        self.mean, self.err = mean_next, err_next
        self.cycle += 1
        return out, freq_seen, err_seen


def run(samples, clocks, yon=None, clears=(), controls=None):
    """Run the model over a whole stream.

    samples maps a clock to (i, q, sym_phase, parity), yon maps a clock to
    (re, im), and controls maps a clock to NcoControls (the last one given
    holds). Returns outputs [(clock, i, q, phase, parity)], nco_freq and
    nco_fll_err per clock.
    """
    model = Nco()
    yon = yon or {}
    controls = controls or {}
    clears = set(clears)
    ctl = controls.get(0, NcoControls())
    outputs, freq, err = [], [], []
    for c in range(clocks):
        ctl = controls.get(c, ctl)
        out, f, e = model.clock(samples.get(c), yon.get(c), c in clears, ctl)
        if out is not None:
            outputs.append((c,) + tuple(out))
        freq.append(f)
        err.append(e)
    return outputs, np.array(freq), np.array(err)
