# ============================================================================
# mf.py : bit-accurate matched filter bank model
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import cpm

ROM_AMPLITUDE = 2047
ROUND_BIAS = 1024
ROUND_SHIFT = 11
SAT_LIMIT = 131071
SYMBOL_TABLE = 16
SAMPLE_HISTORY = 64


# ----------------------------------------------------------------------------
# Waveform ROM
# ----------------------------------------------------------------------------
def round_half_away(value):
    value = np.asarray(value, dtype=float)
    fraction = np.abs(value) - np.floor(np.abs(value))
    if np.any(np.abs(fraction - 0.5) < 1e-6):
        raise ValueError("ROM value within 1e-6 of a half")
    return (np.sign(value) * np.floor(np.abs(value) + 0.5)).astype(np.int64)


def stored_phase(index_set, bank, alpha_prev, alpha, tau):
    """Phi_b of the ROM, radians, tau in symbols."""
    k0, k1 = cpm.pair_numerators(index_set if index_set != 3 else 0)
    h = (k0 / 16.0, k1 / 16.0)
    offset = 0.0 if bank == 0 else 1.5 * np.pi * (h[0] - h[1])
    return (2 * np.pi * (h[1 - bank] * alpha_prev * cpm.q_trunc(1.0 + tau) + h[bank] * alpha * cpm.q_trunc(tau))
            + 1.5 * np.pi * (h[0] + h[1]) * tau + offset)


def rom_table(index_set):
    """Conjugate references C[bank, U', U, k] as (re, im) int arrays."""
    tau = (np.arange(4) + 0.5) / 4.0
    re = np.zeros((2, 4, 4, 4), dtype=np.int64)
    im = np.zeros_like(re)
    alpha = cpm.symbols_to_alpha(np.arange(4))
    for bank in range(2):
        for up in range(4):
            for u in range(4):
                phi = stored_phase(index_set, bank, alpha[up], alpha[u], tau)
                re[bank, up, u] = round_half_away(ROM_AMPLITUDE * np.cos(phi))
                im[bank, up, u] = round_half_away(-ROM_AMPLITUDE * np.sin(phi))
    return re, im


def rom_words():
    """384-entry image in address order {set, bank, U', U, k}, 12-bit parts."""
    words = []
    for s in range(3):
        re, im = rom_table(s)
        words.extend(zip(re.reshape(-1), im.reshape(-1)))
    return words


# ----------------------------------------------------------------------------
# Arithmetic
# ----------------------------------------------------------------------------
def round_saturate(value):
    """floor((Z + 1024) / 2048), saturated to +-131071, on Python ints."""
    y = (int(value) + ROUND_BIAS) >> ROUND_SHIFT
    return max(-SAT_LIMIT, min(SAT_LIMIT, y))


def correlate(i, q, c_re, c_im):
    """Exact sum of x_k C_k, then rounded. Inputs are length-4 int sequences."""
    re = sum(int(a) * int(b) - int(c) * int(d) for a, b, c, d in zip(i, c_re, q, c_im))
    im = sum(int(a) * int(d) + int(c) * int(b) for a, b, c, d in zip(i, c_re, q, c_im))
    return round_saturate(re), round_saturate(im)


# ----------------------------------------------------------------------------
# Unit model
# ----------------------------------------------------------------------------
@dataclass
class Symbol:
    sym_id: int
    number: int
    base: int
    parity: int
    beats: list                 # 8 beats of (hyp, prev, [(re, im)] * 4), hypothesis A first
    first: int = 0              # hypothesis sent first
    blank: int = 0              # mf_sym_blank: a flagged sample among its four

    def sent(self):
        """The beats in sending order, those of hypothesis `first` ahead."""
        return self.beats[4 * self.first:4 * self.first + 4] + self.beats[4 - 4 * self.first:8 - 4 * self.first]


@dataclass
class MatchedFilter:
    """Transaction model of pcpm_mf without input-buffer overrun.

    Feed samples with sample() and decisions with request(); commit() is a
    commit strobe in a clock with no sample, optionally with a new index
    set, and hyp_sel is sync_hyp_sel when a symbol completes. Symbols and
    results are appended to self.symbols and self.results in output order.
    Tags go on across a commit from the last symbol sent since reset.
    A sample's blank flag marks its symbol (Symbol.blank) and every
    decided-pair result whose sums read it (dec_marks, beside results).
    """
    index_set: int = 0
    hyp_sel: int = 0
    samples: dict = field(default_factory=dict)
    index: int = 0
    run: list = field(default_factory=list)
    number: int = 0
    next_tag: int = 0
    symbols: list = field(default_factory=list)
    table: list = field(default_factory=list)
    results: list = field(default_factory=list)
    dropped: list = field(default_factory=list)
    flags: dict = field(default_factory=dict)
    dec_marks: list = field(default_factory=list)
    dec_pairs: list = field(default_factory=list)

    def __post_init__(self):
        self.rom = rom_table(self.index_set)

    def commit(self, index_set=None):
        if index_set is not None:
            self.index_set = index_set
            self.rom = rom_table(index_set)
        self.samples = {}
        self.flags = {}
        self.index = 0
        self.run = []
        self.next_tag = self.symbols[-1].sym_id + 1 if self.symbols else 0
        self.table = []

    def sample(self, i, q, phase, parity, blank=0):
        n = self.index
        self.index += 1
        self.samples[n] = (int(i), int(q))
        self.samples.pop(n - SAMPLE_HISTORY, None)
        self.flags[n] = int(bool(blank))
        self.flags.pop(n - SAMPLE_HISTORY, None)
        expected = len(self.run)
        if phase != expected:
            self.run = []
            if phase != 0:
                return
        self.run.append((n, int(i), int(q), int(parity)))
        if len(self.run) == 4:
            self.emit()
            self.run = []

    def emit(self):
        base, parity = self.run[0][0], self.run[0][3]
        i = [s[1] for s in self.run]
        q = [s[2] for s in self.run]
        beats = []
        for hyp in range(2):
            bank = parity ^ hyp
            for prev in range(4):
                values = [correlate(i, q, self.rom[0][bank, prev, u], self.rom[1][bank, prev, u])
                          for u in range(4)]
                beats.append((hyp, prev, values))
        tag = self.next_tag + ((self.next_tag ^ parity) & 1)
        self.next_tag = tag + 1
        marked = int(any(self.flags.get(base + k, 0) for k in range(4)))
        symbol = Symbol(tag % 256, self.number, base, parity, beats, self.hyp_sel, marked)
        self.number += 1
        self.symbols.append(symbol)
        self.table.append(symbol)
        del self.table[:-SYMBOL_TABLE]

    def x(self, n):
        if n >= self.index or (n >= 0 and n < self.index - SAMPLE_HISTORY):
            raise IndexError(f"sample {n} outside the history ending at {self.index - 1}")
        return self.samples.get(n, (0, 0))

    def request(self, sym_id, pair, phase, hyp):
        match = [s for s in self.table if s.sym_id == sym_id]
        if not match:
            self.dropped.append((sym_id, pair, phase, hyp))
            return None
        symbol = match[-1]
        bank = symbol.parity ^ hyp
        up, u = (pair >> 2) & 3, pair & 3
        c_re, c_im = self.rom[0][bank, up, u], self.rom[1][bank, up, u]
        taps = {}
        for name, shift in (("early", -1), ("on", 0), ("late", 1)):
            points = [self.x(symbol.base + k + shift) for k in range(4)]
            taps[name] = correlate([p[0] for p in points], [p[1] for p in points], c_re, c_im)
        result = (sym_id, phase, taps["on"], taps["early"], taps["late"])
        self.results.append(result)
        self.dec_marks.append(int(any(self.flags.get(symbol.base + k, 0) for k in range(-1, 5))))
        self.dec_pairs.append(int(pair))
        return result


def symbol_correlations(i, q, parity, index_set):
    """Rounded correlations of aligned symbols, vectorized.

    i and q are [..., symbol, 4] sample values and parity [symbol]. Returns
    re and im as [..., symbol, hyp, U', U], hypothesis A on bank = parity.
    """
    c_re, c_im = rom_table(index_set)
    banks = np.stack([parity, 1 - np.asarray(parity)], axis=-1)          # [symbol, hyp]
    cr = c_re[banks]                                                     # [symbol, hyp, U', U, k]
    ci = c_im[banks]
    i = np.asarray(i, dtype=np.int64)[..., :, None, None, None, :]
    q = np.asarray(q, dtype=np.int64)[..., :, None, None, None, :]
    re = np.sum(i * cr - q * ci, axis=-1)
    im = np.sum(i * ci + q * cr, axis=-1)
    limit = SAT_LIMIT
    return (np.clip((re + ROUND_BIAS) >> ROUND_SHIFT, -limit, limit),
            np.clip((im + ROUND_BIAS) >> ROUND_SHIFT, -limit, limit))
