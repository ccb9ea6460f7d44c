# ============================================================================
# nco.py : bit-accurate carrier NCO, derotator and loops
# ============================================================================

from collections import defaultdict
from dataclasses import dataclass

import numpy as np

from . import cpm

MASK32 = (1 << 32) - 1
OUTPUT_DELAY = 6
PLL_UPDATE = 3             # ssp_dec_valid to the update clock
P_VISIBLE = 3              # ssp_dec_valid to the clock that uses the new P
GEAR_UPDATES = 64          # PLL updates per gear step in TRACK
GEAR_SLOW_STEPS = 2        # first gear steps that move ki by one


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


def ramp_step(index_pair):
    return cpm.ramp_step(index_pair if index_pair != 3 else 0)


def pll_error(yon_re, yon_im, mant=256, exp=0):
    """Im(Y_on) times the loop scale mant 2^(exp-8), limited to 16 bits."""
    if yon_re < 0:
        return 32767 if yon_im >= 0 else -32767
    return max(-32767, min(32767, (yon_im * mant) >> (8 - exp)))


def acquisition_shifts(ctl):
    """PLL shifts at acquisition, one and two larger at tentative depth 3 and 4."""
    if ctl.tent_depth >= 3:
        return min(ctl.pll_kp_acq + 1, 31), min(ctl.pll_ki_acq + 2, 31)
    return ctl.pll_kp_acq, ctl.pll_ki_acq


def toward(value, target, step):
    return value + max(-step, min(step, target - value))


def gear_step(shifts, ctl, taken):
    """kp one toward the tracking pair, ki one on the first steps and two
    after, stopping at it when one away."""
    kp, ki = shifts
    stride = 1 if taken < GEAR_SLOW_STEPS else 2
    return toward(kp, ctl.pll_kp_trk, 1), toward(ki, ctl.pll_ki_trk, stride)


# ----------------------------------------------------------------------------
# Clocked model
# ----------------------------------------------------------------------------
@dataclass
class NcoControls:
    index_pair: int = 0
    pll_kp_acq: int = 2
    pll_ki_acq: int = 9
    pll_kp_trk: int = 6
    pll_ki_trk: int = 16
    tent_depth: int = 2
    pll_en: bool = False
    gear: bool = False
    freq_hold: bool = False
    scale_mant: int = 256
    scale_exp: int = 0


class Nco:
    """Clock-by-clock model of pcpm_nco.

    Call clock() once per clock with the sample, Y_on, clear, frequency
    load and controls of that clock. It returns the derotated sample
    presented in that clock (or None) and nco_freq as seen in that clock.
    """

    def __init__(self):
        self.cycle = 0
        self.freq = 0
        self.acc = 0
        self.phase = 0
        self.ramp = ramp_step(0)
        self.word = (self.ramp << 24) & MASK32
        self.events = defaultdict(list)
        self.gear = acquisition_shifts(NcoControls())
        self.gear_count = 0
        self.gear_taken = 0

    def schedule(self, when, kind, value):
        self.events[when].append((kind, value))

    def clock(self, sample=None, yon=None, clear=False, ctl=None, load=None):
        ctl = ctl or NcoControls()
        c = self.cycle
        pending = self.events.pop(c, [])
        out = None
        freq_seen = self.freq

        # derotation of this clock's sample
        acc_next = self.acc
        if sample is not None:
            i, q, sym_phase, parity = sample[:4]
            y = rotate(int(i), int(q), (self.acc + self.phase) & MASK32)
            self.schedule(c + OUTPUT_DELAY, "out", (y[0], y[1], sym_phase, parity) + tuple(sample[4:5]))
            acc_next = (self.acc + self.word) & MASK32

        # scheduled output and loop terms
        freq_add = None
        phase_add = 0
        for kind, value in pending:
            if kind == "out":
                out = value
            elif kind == "F":
                freq_add = (freq_add or 0) + value
            elif kind == "P":
                phase_add += value

        # PLL phase error and filter
        # the count waits at its last value, so the first update in TRACK takes the first step
        gear_next, count_next, taken_next = acquisition_shifts(ctl), GEAR_UPDATES - 1, 0
        if ctl.gear:
            gear_next, count_next, taken_next = self.gear, self.gear_count, self.gear_taken
        if yon is not None and ctl.pll_en:
            e = pll_error(int(yon[0]), int(yon[1]), ctl.scale_mant, ctl.scale_exp)
            kp, ki = self.gear if ctl.gear else acquisition_shifts(ctl)
            w = e << 14
            self.schedule(c + P_VISIBLE - 1, "P", w >> kp)
            self.schedule(c + PLL_UPDATE, "F", w >> ki)
            if ctl.gear:
                # the update's own shifts were taken before the step
                if self.gear_count == GEAR_UPDATES - 1:
                    gear_next = gear_step(self.gear, ctl, self.gear_taken)
                    taken_next = min(self.gear_taken + 1, GEAR_SLOW_STEPS)
                count_next = (self.gear_count + 1) % GEAR_UPDATES

        # register updates at the end of the clock
        freq_next = self.freq
        if freq_add is not None and not ctl.freq_hold:
            freq_next = max(-(1 << 31), min((1 << 31) - 1, self.freq + freq_add))
        if load is not None:
            freq_next = to_signed32(load)
        word_next = (self.freq + (self.ramp << 24)) & MASK32
        phase_next = (self.phase + phase_add) & MASK32
        ramp = ramp_step(ctl.index_pair)

        if clear:
            # W still loads the old F in the clear clock, as every clock
            freq_next = acc_next = phase_next = 0
            for when in list(self.events):
                self.events[when] = [e for e in self.events[when] if e[0] == "out"]

        self.freq, self.acc, self.phase, self.word = freq_next, acc_next, phase_next, word_next
        self.gear, self.gear_count, self.gear_taken = gear_next, count_next, taken_next
        self.ramp = ramp
        self.cycle += 1
        return out, freq_seen


def run(samples, clocks, yon=None, clears=(), controls=None, loads=None):
    """Run the model over a whole stream.

    samples maps a clock to (i, q, sym_phase, parity[, blank]), the blank
    flag passed with the sample, yon maps a clock to
    (re, im), loads maps a clock to a frequency word, and controls maps a
    clock to NcoControls (the last one given holds). Returns outputs
    [(clock, i, q, phase, parity)] and nco_freq per clock.
    """
    model = Nco()
    yon = yon or {}
    loads = loads or {}
    controls = controls or {}
    clears = set(clears)
    ctl = controls.get(0, NcoControls())
    outputs, freq = [], []
    for c in range(clocks):
        ctl = controls.get(c, ctl)
        out, f = model.clock(samples.get(c), yon.get(c), c in clears, ctl, loads.get(c))
        if out is not None:
            outputs.append((c,) + tuple(out))
        freq.append(f)
    return outputs, np.array(freq)
