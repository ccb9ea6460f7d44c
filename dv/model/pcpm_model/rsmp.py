# ============================================================================
# rsmp.py : bit-accurate CIC, half-band and Farrow resampler
# ============================================================================

from dataclasses import dataclass, field

CIC_ORDER = 4
CIC_MASK = (1 << 40) - 1
HB_TAPS = {1: 20373, 3: -5006, 5: 1164, 7: -147}
HB_BYPASS, HB_DECIM, HB_FILTER = 0, 1, 2
ONE = 1 << 30
STEP_MIN = 1 << 29
STEP_MAX = (1 << 32) - 1
FLAG_COUNT_MAX = 255


def sat16(value):
    return max(-32768, min(32767, value))


def signed40(value):
    value &= CIC_MASK
    return value - (1 << 40) if value >> 39 else value


def effective_factor(register):
    return min(max(register, 1), 64)


def gain_constants(factor):
    """(s, m) of the gain normalization for R = 2^a b, b odd."""
    a = (factor & -factor).bit_length() - 1
    b = factor >> a
    b4 = b ** 4
    k = (b4 - 1).bit_length() if b4 > 1 else 0
    m = ((1 << (k + 16)) + b4) // (2 * b4)
    return 4 * a + k, m


def hb_mode(register):
    return register if register in (HB_DECIM, HB_FILTER) else HB_BYPASS


# ----------------------------------------------------------------------------
# Stages
# ----------------------------------------------------------------------------
class Cic:
    def __init__(self, factor):
        self.factor = effective_factor(factor)
        self.shift, self.mult = gain_constants(self.factor)
        self.integ = [0] * CIC_ORDER
        self.comb = [0] * CIC_ORDER
        self.count = 0

    def push(self, x):
        value = x
        for k in range(CIC_ORDER):
            self.integ[k] = (self.integ[k] + value) & CIC_MASK
            value = self.integ[k]
        if self.count != self.factor - 1:
            self.count += 1
            return None
        self.count = 0
        w = self.integ[-1]
        for k in range(CIC_ORDER):
            c = (w - self.comb[k]) & CIC_MASK
            self.comb[k] = w
            w = c
        v = signed40(w) >> self.shift
        return sat16((v * self.mult + (1 << 14)) >> 15)


class HalfBand:
    def __init__(self, mode):
        self.mode = hb_mode(mode)
        self.line = [0] * 15
        self.flags = [False] * 15
        self.count = 0
        self.blank = False

    def push(self, x, blank=False):
        """The flag of the output made is left in self.blank."""
        self.line = [x] + self.line[:-1]
        self.flags = [bool(blank)] + self.flags[:-1]
        if self.mode == HB_BYPASS:
            self.blank = bool(blank)
            return x
        self.count += 1
        if self.mode == HB_DECIM and self.count % 2:
            return None
        self.blank = any(self.flags)
        x = self.line
        total = (1 << 15) * x[7] + sum(h * (x[7 - j] + x[7 + j]) for j, h in HB_TAPS.items())
        return sat16((total + (1 << 15)) >> 16)


def farrow_weights(mu):
    """Q1.14 weights of p0..p3 for a Q3.30 position below 1.0."""
    u = mu >> 14
    u2 = (u * u) >> 16
    u3 = (u2 * u) >> 16
    e = (u3 - u2, 4 * u2 - 3 * u3 + u, 3 * u3 - 5 * u2 + 131072, 2 * u2 - u3 - u)
    return tuple((v + 4) >> 3 for v in e)


@dataclass
class Farrow:
    window: list = field(default_factory=lambda: [(0, 0)] * 4)
    flags: list = field(default_factory=lambda: [False] * 4)
    position: int = 3 * ONE
    phase: int = 3
    parity: int = 1
    slip: bool = False

    def push(self, sample, step, blank=False):
        """One Farrow input with its step T. Returns the outputs made, each
        flagged when any window sample is, whatever mu."""
        step = min(max(step, STEP_MIN), STEP_MAX)
        self.window = [sample] + self.window[:-1]
        self.flags = [bool(blank)] + self.flags[:-1]
        self.position -= ONE
        outputs = []
        for _ in range(2):
            if self.position >= ONE:
                break
            weights = farrow_weights(self.position)
            rails = [sat16((sum(w * p[r] for w, p in zip(weights, self.window)) + (1 << 13)) >> 14)
                     for r in range(2)]
            outputs.append(self.tag(rails) + (int(any(self.flags)),))
            self.position += step
        return outputs

    def tag(self, rails):
        if self.slip:
            self.slip = False
        else:
            self.phase = (self.phase + 1) % 4
            if self.phase == 0:
                self.parity ^= 1
        return (rails[0], rails[1], self.phase, self.parity, int(self.phase == 0))


# ----------------------------------------------------------------------------
# Unit model
# ----------------------------------------------------------------------------
class Resampler:
    """Transaction model of pcpm_rsmp.

    push() takes one conditioned sample with the Farrow step in effect and
    its blank flag, and returns the output samples (i, q, phase, parity,
    sym_start, blank) it causes. slip() marks a pending slip for the next
    output; flush() is a commit.
    """

    def __init__(self, cic_factor=1, mode=HB_BYPASS):
        self.settings = (cic_factor, mode)
        self.flush()

    def flush(self):
        factor, mode = self.settings
        self.cic = [Cic(factor), Cic(factor)]
        self.hb = [HalfBand(mode), HalfBand(mode)]
        self.farrow = Farrow()
        self.since_flag = FLAG_COUNT_MAX

    def configure(self, cic_factor, mode):
        self.settings = (cic_factor, mode)
        self.flush()

    def slip(self):
        self.farrow.slip = True

    def push(self, i, q, step, blank=False):
        # CIC flag: a flagged input among the last 4R - 3
        self.since_flag = 0 if blank else min(self.since_flag + 1, FLAG_COUNT_MAX)
        c = [self.cic[0].push(int(i)), self.cic[1].push(int(q))]
        if c[0] is None:
            return []
        cic_blank = self.since_flag <= 4 * self.cic[0].factor - 4
        h = [self.hb[0].push(c[0], cic_blank), self.hb[1].push(c[1], cic_blank)]
        if h[0] is None:
            return []
        return self.farrow.push((h[0], h[1]), int(step), self.hb[0].blank)
