# ============================================================================
# cpm.py : quaternary 3RC multi-h pulse and transmitter
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Signal constants
# ----------------------------------------------------------------------------
PULSE_LENGTH = 3           # L, symbols
TRUNC_LENGTH = 2           # L'
BITS_PER_SYMBOL = 2
INDEX_PAIRS = {
    0: (4, 5),
    1: (5, 6),
    2: (9, 10),
}
PAIR_NAMES = {
    0: "{4/16,5/16}",
    1: "{5/16,6/16}",
    2: "{9/16,10/16}",
}
BIT_MAP_DEFAULT = 0xE4     # natural binary, as the BIT_MAP reset value


def pair_numerators(pair):
    """Numerators (k0, k1) of h = k/16 for an index-pair code or tuple."""
    if isinstance(pair, (tuple, list)):
        return int(pair[0]), int(pair[1])
    return INDEX_PAIRS[int(pair)]


def ramp_step(pair):
    """Mean tilt ramp per 4-sps sample, in 1/256 cycle."""
    k0, k1 = pair_numerators(pair)
    return -3 * (k0 + k1)


def index_sequence(pair, count, start=0, first=0):
    """Numerator k_n of every symbol n = first .. first+count-1."""
    k0, k1 = pair_numerators(pair)
    parity = (np.arange(first, first + count) + start) % 2
    return np.where(parity == 0, k0, k1).astype(np.int64)


# ----------------------------------------------------------------------------
# Phase pulse
# ----------------------------------------------------------------------------
def q_full(t):
    """3RC phase pulse q(t), t in symbols."""
    t = np.asarray(t, dtype=float)
    inside = t / (2 * PULSE_LENGTH) - np.sin(2 * np.pi * t / PULSE_LENGTH) / (4 * np.pi)
    return np.where(t < 0, 0.0, np.where(t >= PULSE_LENGTH, 0.5, inside))


def q_trunc(t):
    """Truncated pulse q0(t) = q(t + T/2) over 0 <= t < 2T."""
    t = np.asarray(t, dtype=float)
    shift = 0.5 * (PULSE_LENGTH - TRUNC_LENGTH)
    return np.where(t < 0, 0.0, np.where(t >= TRUNC_LENGTH, 0.5, q_full(t + shift)))


def symbols_to_alpha(symbols):
    return 2 * np.asarray(symbols, dtype=np.int64) - 3


# ----------------------------------------------------------------------------
# Lookup-table transmitter
# ----------------------------------------------------------------------------
def pulse_segments(tau):
    """Segments q(tau + j), j = 0..2, for offsets tau in [0, 1)."""
    tau = np.asarray(tau, dtype=float)
    return np.stack([q_full(tau + j) for j in range(PULSE_LENGTH)], axis=-1)


def segment_table(pair, start, tau):
    """Correlative phase of every symbol triple, per parity and offset.

    Entry [p, u2, u1, u0, m] is the phase in radians of symbols
    (n-2, n-1, n) = (u2, u1, u0) at offset tau[m] of a symbol n of parity p.
    """
    k0, k1 = pair_numerators(pair)
    seg = pulse_segments(tau)
    alpha = symbols_to_alpha(np.arange(4))
    table = np.zeros((2, 4, 4, 4, len(tau)))
    for p in range(2):
        k_now = (k0, k1)[p]
        k_prev = (k0, k1)[1 - p]
        ks = (k_now, k_prev, k_now)        # symbols n, n-1, n-2
        term = [2 * np.pi * ks[j] / 16.0 * alpha[:, None] * seg[None, :, j] for j in range(3)]
        table[p] = (term[2][:, None, None, :] + term[1][None, :, None, :]
                    + term[0][None, None, :, :])
    return table


def modulate(symbols, pair, sps=4.0, start=0, offset=0.0, ppm=0.0,
             num_samples=None, phase=0.0):
    """Complex baseband CPM at any sample rate.

    Sample m is taken at t = offset + m (1 + ppm 1e-6) / sps symbols of the
    transmitter clock, so a positive ppm is a fast transmitter. Symbols
    before 0 and after the end carry no phase. The cumulative phase is kept
    as an exact integer in units of 2 pi / 32.
    """
    symbols = np.asarray(symbols, dtype=np.int64)
    count = len(symbols)
    alpha = symbols_to_alpha(symbols)
    k = index_sequence(pair, count, start)
    step = (1.0 + ppm * 1e-6) / sps
    if num_samples is None:
        num_samples = int(np.floor((count - offset) / step))
    t = offset + step * np.arange(num_samples)
    n = np.floor(t).astype(np.int64)
    tau = t - n

    # cumulative phase of symbols up to n-3
    cum = np.concatenate(([0], np.cumsum(k * alpha) % 32))
    theta = 2 * np.pi / 32.0 * cum[np.clip(n - 3, -1, count - 1) + 1]

    # correlative part from the segment table
    seg = pulse_segments(tau)
    for j in range(PULSE_LENGTH):
        idx = n - j
        valid = (idx >= 0) & (idx < count)
        safe = np.clip(idx, 0, count - 1)
        theta = theta + np.where(valid, 2 * np.pi * k[safe] / 16.0 * alpha[safe] * seg[:, j], 0.0)
    return np.exp(1j * (theta + phase))


def random_symbols(count, rng):
    return rng.integers(0, 4, size=count, dtype=np.int64)


# ----------------------------------------------------------------------------
# Bit map
# ----------------------------------------------------------------------------
def symbols_to_bits(symbols, bit_map=BIT_MAP_DEFAULT):
    """Dibits of each symbol, first bit from the upper position of the map."""
    symbols = np.asarray(symbols, dtype=np.int64)
    dibit = (bit_map >> (2 * symbols)) & 3
    return np.stack([(dibit >> 1) & 1, dibit & 1], axis=-1).reshape(-1)


def bits_to_symbols(bits, bit_map=BIT_MAP_DEFAULT):
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, 2)
    dibit = 2 * bits[:, 0] + bits[:, 1]
    inverse = np.zeros(4, dtype=np.int64)
    for u in range(4):
        inverse[(bit_map >> (2 * u)) & 3] = u
    return inverse[dibit]
