# ============================================================================
# vit.py : bit-accurate ACS, resolver, tentative and block traceback
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import cpm

METRIC_BITS = 22
MOD = 1 << METRIC_BITS
HALF = 1 << (METRIC_BITS - 1)
SPREAD_BOUND = 3 * ((1 << 18) - 1)
RES_LIMIT = 1 << 23
DECODE_BLOCK = 32


# ----------------------------------------------------------------------------
# Modulo arithmetic
# ----------------------------------------------------------------------------
def ahead(x, y):
    d = (x - y) % MOD
    return (d >= 1) & (d <= HALF - 1)


def signed(value, bits=METRIC_BITS):
    value = value % (1 << bits)
    return np.where(value >= 1 << (bits - 1), value - (1 << bits), value)


def predecessors(k):
    """p[l', a] = {(l' - k a) mod 4, a}."""
    table = np.zeros((4, 4), dtype=np.int64)
    for new_label in range(4):
        for a in range(4):
            table[new_label, a] = 4 * ((new_label - k * a) % 4) + a
    return table


PREDECESSORS = [predecessors(k) for k in range(16)]


def best_state(metric):
    """4-level tree, the higher index winning only when ahead."""
    index = np.broadcast_to(np.arange(16), metric.shape).copy()
    value = metric.copy()
    while value.shape[-1] > 1:
        low_v, high_v = value[..., 0::2], value[..., 1::2]
        low_i, high_i = index[..., 0::2], index[..., 1::2]
        take = ahead(high_v, low_v)
        value = np.where(take, high_v, low_v)
        index = np.where(take, high_i, low_i)
    return index[..., 0], value[..., 0]


# ----------------------------------------------------------------------------
# One hypothesis
# ----------------------------------------------------------------------------
class Trellis:
    """Path metrics and survivor phases of one hypothesis, over blocks."""

    def __init__(self, blocks=1):
        self.blocks = blocks
        self.reset()

    def reset(self):
        self.metric = np.zeros((self.blocks, 16), dtype=np.int64)
        self.phase = np.tile(np.arange(16) // 4, (self.blocks, 1)).astype(np.int64)
        self.best_prev = np.zeros(self.blocks, dtype=np.int64)

    def acs(self, bm, k):
        """One symbol. bm is [blocks, 64] signed. Returns the column.

        The column holds the decisions [blocks, 16], the phases the branch
        metrics used [blocks, 16], the best state and the growth.
        """
        pred = PREDECESSORS[int(k)]
        used = self.phase.copy()
        dest_u = np.arange(4)
        src = pred[:, :, None].repeat(4, axis=2)                     # [l', a, u]
        branch = 4 * src + dest_u[None, None, :]
        cand = (self.metric[:, src] + bm[:, branch]) % MOD           # [B, l', a, u]
        c0, c1, c2, c3 = (cand[:, :, a, :] for a in range(4))
        take1 = ahead(c1, c0)
        low_v, low_a = np.where(take1, c1, c0), np.where(take1, 1, 0)
        take3 = ahead(c3, c2)
        high_v, high_a = np.where(take3, c3, c2), np.where(take3, 3, 2)
        take = ahead(high_v, low_v)
        new_metric = np.where(take, high_v, low_v)                   # [B, l', u]
        decision = np.where(take, high_a, low_a)
        chosen = pred[np.arange(4)[None, :, None], decision]         # [B, l', u]
        new_phase = (np.take_along_axis(self.phase, chosen.reshape(self.blocks, 16), axis=1)
                     + int(k) * decision.reshape(self.blocks, 16)) % 16
        self.metric = new_metric.reshape(self.blocks, 16)
        self.phase = new_phase
        best, value = best_state(self.metric)
        growth = signed(value - self.best_prev)
        self.best_prev = value
        return Column(decision.reshape(self.blocks, 16), used, best, growth, int(k))

    def spread(self):
        return np.max(signed(self.metric - self.metric[:, :1]), axis=1) - np.min(
            signed(self.metric - self.metric[:, :1]), axis=1)


@dataclass
class Column:
    decision: np.ndarray
    phase_used: np.ndarray
    best: np.ndarray
    growth: np.ndarray
    k: int
    tag: int = 0


def previous_k(index_pair, sym_id, hyp):
    """Numerator of symbol n-1 from the tag parity and the hypothesis."""
    k0, k1 = cpm.pair_numerators(index_pair if index_pair != 3 else 0)
    bank = (1 - (sym_id & 1)) ^ hyp
    return (k0, k1)[bank]


def trace(columns, start, state, count):
    """States at times start, start-1, ... for count columns read.

    Reading column m at its state gives the state at time m, whose low
    bits are U(m-1).
    """
    states = []
    for m in range(start, start - count, -1):
        column = columns[m]
        a = column.decision[np.arange(len(state)), state]
        state = PREDECESSORS[column.k][state // 4, a]
        states.append(state)
    return states


# ----------------------------------------------------------------------------
# Unit model
# ----------------------------------------------------------------------------
@dataclass
class Viterbi:
    """Transaction model of pcpm_vit for one stream.

    Feed branch-metric sets with metrics(); restart() covers the restart
    events of the unit. Outputs collect in tentative, reports, growth and
    decoded.
    """
    index_pair: int = 0
    tb_depth: int = 64
    tent_depth: int = 2
    res_window: int = 64
    hyp_sel: int = 0
    trellis: list = field(default_factory=lambda: [Trellis(), Trellis()])
    columns: list = field(default_factory=list)
    tentative: list = field(default_factory=list)
    reports: list = field(default_factory=list)
    growth: list = field(default_factory=list)
    growth_tags: list = field(default_factory=list)      # vit_metric_sym_id of each growth
    decoded: list = field(default_factory=list)
    held: tuple = None
    res_sum: int = 0
    res_count: int = 0
    tb_latched: int = 64
    spreads: list = field(default_factory=list)

    def __post_init__(self):
        self.restart()

    def restart(self, commit_acq=False):
        if commit_acq:
            for t in self.trellis:
                t.reset()
            self.held = None
            self.res_sum = 0
            self.res_count = 0
        self.columns = []
        self.tb_latched = min(max(self.tb_depth, 32), 96)

    def set_hyp(self, hyp):
        if hyp != self.hyp_sel:
            self.hyp_sel = hyp
            self.restart()

    def metrics(self, hyp, sym_id, bm):
        trellis = self.trellis[hyp]
        k = previous_k(self.index_pair, sym_id, hyp)
        column = trellis.acs(np.asarray(bm, dtype=np.int64).reshape(1, 64), k)
        column.tag = sym_id
        self.spreads.append(int(trellis.spread()[0]))
        self.resolve(hyp, sym_id, int(column.growth[0]))
        if hyp != self.hyp_sel:
            return column
        self.growth.append(int(column.growth[0]))
        self.growth_tags.append(sym_id)
        self.columns.append(column)
        self.tent()
        self.traceback()
        return column

    def resolve(self, hyp, sym_id, growth):
        if self.held is None or self.held[1] != sym_id or self.held[0] == hyp:
            self.held = (hyp, sym_id, growth)
            return
        g = {hyp: growth, self.held[0]: self.held[2]}
        self.held = None
        difference = g[1] - g[0]
        if self.index_pair == 2:
            difference //= 4
        self.res_sum = max(-RES_LIMIT, min(RES_LIMIT - 1, self.res_sum + difference))
        self.res_count += 1
        if self.res_count >= max(self.res_window, 1):
            self.reports.append((int(self.res_sum > 0), self.res_sum))
            self.res_sum = 0
            self.res_count = 0

    def tent(self):
        depth = min(max(self.tent_depth, 1), 4)
        n = len(self.columns) - 1
        if n < depth:
            return
        state = self.columns[n].best
        states = [state] + trace(self.columns, n, state, depth + 1)
        # states[j] is the state at time n + 1 - j
        at = states[depth]                  # time n - D + 1, low bits U(n - D)
        before = states[depth + 1]          # time n - D, low bits U(n - D - 1)
        column = self.columns[n - depth]
        pair = int(4 * (before[0] % 4) + at[0] % 4)
        phase = int(column.phase_used[0, before[0]])
        self.tentative.append((column.tag, pair, phase, self.hyp_sel))

    def traceback(self):
        tb = self.tb_latched
        e = len(self.columns) - 1
        if e < tb + 31 or (e - tb - 31) % DECODE_BLOCK:
            return
        state = self.columns[e].best
        states = [state] + trace(self.columns, e, state, tb + 31)
        # states[j] is the state at time e + 1 - j, low bits U(e - j)
        block = [int(states[e - m][0] % 4) for m in range(e - tb - 31, e - tb + 1)]
        self.decoded.extend(block)
