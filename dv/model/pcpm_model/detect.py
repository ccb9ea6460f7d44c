# ============================================================================
# detect.py : float 16-state reduced trellis and 256-state MLSD
# ============================================================================

import numpy as np

from . import channel, cpm

START_SYMBOL = 2           # first interval decoded, symbols 0 and 1 known
REDUCED_DELAY = 0.5        # truncated-pulse interval lags the symbol by T/2
SAMPLE_OFFSET = 0.5        # samples at the midpoints of the quarters
TAIL_SYMBOLS = 16          # end of a block left out of the error count


# ----------------------------------------------------------------------------
# Reference waveforms
# ----------------------------------------------------------------------------
def sample_offsets(sps=4, offset=SAMPLE_OFFSET):
    return (np.arange(sps) + offset) / sps


def reduced_references(pair, sps=4, offset=SAMPLE_OFFSET):
    """Truncated L'=2 references, [parity, U(n-1), U(n), sample].

    The parity is that of symbol n, so bank p holds index h_p for the
    current symbol. The references carry the data-independent part of the
    correlative phase but not the tilt v(n-2) of earlier symbols.
    """
    k = cpm.pair_numerators(pair)
    tau = sample_offsets(sps, offset)
    alpha = cpm.symbols_to_alpha(np.arange(4))
    prev_part = cpm.q_trunc(tau + 1.0)
    now_part = cpm.q_trunc(tau)
    ref = np.zeros((2, 4, 4, sps), dtype=complex)
    for p in range(2):
        k_now, k_prev = k[p], k[1 - p]
        phase = (2 * np.pi * k_prev / 16.0 * alpha[:, None, None] * prev_part[None, None, :]
                 + 2 * np.pi * k_now / 16.0 * alpha[None, :, None] * now_part[None, None, :])
        ref[p] = np.exp(1j * phase)
    return ref


def full_references(pair, sps=4, offset=SAMPLE_OFFSET):
    """Full L=3 references, [parity, U(n-2), U(n-1), U(n), sample]."""
    table = cpm.segment_table(pair, 0, sample_offsets(sps, offset))
    return np.exp(1j * table)


def tilt_units(pair, count, start, lag):
    """Tilt v(n-lag) for n = 0..count-1, in units of 2 pi / 32."""
    k = cpm.index_sequence(pair, count, start)
    cum = np.concatenate((np.zeros(lag, dtype=np.int64), np.cumsum(k)))[:count]
    return (-3 * cum) % 32


# ----------------------------------------------------------------------------
# Correlations
# ----------------------------------------------------------------------------
def reduced_correlations(samples, pair, start=0, sps=4, offset=SAMPLE_OFFSET):
    """Z(U(n-1), U(n)) of every symbol, shape [..., symbol, 4, 4]."""
    ref = reduced_references(pair, sps, offset)
    blocks = samples.reshape(samples.shape[:-1] + (-1, sps))
    count = blocks.shape[-2]
    parity = (np.arange(count) + start) % 2
    z = np.einsum("...nm,nabm->...nab", blocks, np.conj(ref[parity]))
    tilt = tilt_units(pair, count, start, 2)
    return z * np.exp(-2j * np.pi * tilt / 32.0)[:, None, None]


def full_correlations(samples, pair, start=0, sps=4, offset=SAMPLE_OFFSET):
    """Z(U(n-2), U(n-1), U(n)) of every symbol, shape [..., symbol, 4, 4, 4]."""
    ref = full_references(pair, sps, offset)
    blocks = samples.reshape(samples.shape[:-1] + (-1, sps))
    count = blocks.shape[-2]
    parity = (np.arange(count) + start) % 2
    z = np.einsum("...nm,nabcm->...nabc", blocks, np.conj(ref[parity]))
    tilt = tilt_units(pair, count, start, 3)
    return z * np.exp(-2j * np.pi * tilt / 32.0)[:, None, None, None]


# ----------------------------------------------------------------------------
# 16-state reduced trellis
# ----------------------------------------------------------------------------
def reduced_predecessors(k):
    """State {label, U(n-1)} feeding new label l' through U(n-1) = a."""
    table = np.zeros((4, 4), dtype=np.int64)
    for new_label in range(4):
        for a in range(4):
            table[new_label, a] = 4 * ((new_label - k * a) % 4) + a
    return table


def reduced_viterbi(z, k_prev, init_phase, init_symbol, trace=None):
    """Survivor-phase Viterbi over z[block, symbol, U(n-1), U(n)].

    k_prev[n] is the numerator of symbol n-1. Decoding starts in state
    (init_phase mod 4, init_symbol) with survivor phase init_phase. Returns
    the decoded U(n) of every interval of z. trace, if a list, receives the
    survivor phases and metrics after every symbol.
    """
    blocks, count = z.shape[0], z.shape[1]
    metric = np.full((blocks, 16), -1e30)
    phase = np.tile(np.arange(16) // 4, (blocks, 1)).astype(np.int64)
    first = 4 * (init_phase % 4) + init_symbol
    metric[:, first] = 0.0
    phase[:, first] = init_phase % 16
    decisions = np.zeros((count, blocks, 16), dtype=np.int8)
    preds = [reduced_predecessors(k) for k in range(16)]

    for n in range(count):
        k = int(k_prev[n])
        pred = preds[k]
        rot = np.exp(-2j * np.pi * phase / 16.0)
        zs = z[:, n][:, np.arange(16) % 4, :]
        bm = (zs * rot[:, :, None]).real

        # add, compare, select
        cand = metric[:, pred][:, :, :, None] + bm[:, pred, :]
        best = np.argmax(cand, axis=2)
        new_metric = np.take_along_axis(cand, best[:, :, None, :], axis=2)[:, :, 0, :]
        src = pred[np.arange(4)[None, :, None], best].reshape(blocks, 16)
        new_phase = (np.take_along_axis(phase, src, axis=1) + k * best.reshape(blocks, 16)) % 16

        metric = new_metric.reshape(blocks, 16)
        metric -= metric.max(axis=1, keepdims=True)
        phase = new_phase
        decisions[n] = best.reshape(blocks, 16)
        if trace is not None:
            trace.append((phase.copy(), metric.copy()))

    # traceback from the best final state
    decoded = np.zeros((blocks, count), dtype=np.int64)
    state = np.argmax(metric, axis=1)
    for n in range(count - 1, -1, -1):
        decoded[:, n] = state % 4
        a = decisions[n][np.arange(blocks), state]
        state = preds[int(k_prev[n])][state // 4, a]
    return decoded


# ----------------------------------------------------------------------------
# 256-state tilted-phase MLSD
# ----------------------------------------------------------------------------
def full_predecessors(k):
    """State {theta, U(n-2), U(n-1)} feeding (theta', c, u) through b."""
    table = np.zeros((256, 4), dtype=np.int64)
    for new_state in range(256):
        theta_new, c = new_state // 16, (new_state // 4) % 4
        for b in range(4):
            table[new_state, b] = 16 * ((theta_new - k * b) % 16) + 4 * b + c
    return table


def full_viterbi(z, k_prev2, init_symbols):
    """MLSD over z[block, symbol, U(n-2), U(n-1), U(n)] from theta = 0."""
    blocks, count = z.shape[0], z.shape[1]
    metric = np.full((blocks, 256), -1e30)
    metric[:, 4 * init_symbols[0] + init_symbols[1]] = 0.0
    rot = np.exp(-2j * np.pi * np.arange(16) / 16.0)
    u_of = np.arange(256) % 4
    decisions = np.zeros((count, blocks, 256), dtype=np.int8)
    preds = [full_predecessors(k) for k in range(16)]

    for n in range(count):
        pred = preds[int(k_prev2[n])]
        bm = (z[:, n][:, None, :, :, :] * rot[None, :, None, None, None]).real.reshape(blocks, 256, 4)
        cand = metric[:, pred] + bm[:, pred, u_of[:, None]]
        best = np.argmax(cand, axis=2)
        metric = np.take_along_axis(cand, best[:, :, None], axis=2)[:, :, 0]
        metric -= metric.max(axis=1, keepdims=True)
        decisions[n] = best

    decoded = np.zeros((blocks, count), dtype=np.int64)
    state = np.argmax(metric, axis=1)
    for n in range(count - 1, -1, -1):
        decoded[:, n] = state % 4
        b = decisions[n][np.arange(blocks), state]
        state = preds[int(k_prev2[n])][state, b]
    return decoded


# ----------------------------------------------------------------------------
# Detection of known-start blocks
# ----------------------------------------------------------------------------
def window_delay(detector):
    """Start of interval n after the transmitted symbol n, in symbols.

    The truncated pulse is the central 2T of the full one, so the reduced
    trellis sees its interval n from nT + T/2 to (n+1)T + T/2.
    """
    return REDUCED_DELAY if detector == "reduced" else 0.0


def first_sample(detector="reduced", sps=4):
    """Transmitter time of sample 0 of interval 0, in symbols."""
    return window_delay(detector) + SAMPLE_OFFSET / sps


def detect(samples, pair, symbols_head, start=0, detector="reduced", sps=4, offset=SAMPLE_OFFSET):
    """Decode blocks of samples[block, 4 N] whose symbols 0 and 1 are known.

    Sample j of a block must be taken at j / sps + first_sample(detector)
    symbols. Returns U(n) for n = 2..N-1 of every block.
    """
    count = samples.shape[-1] // sps
    k = cpm.index_sequence(pair, count, start)
    head = np.asarray(symbols_head)
    if detector == "reduced":
        z = reduced_correlations(samples, pair, start, sps, offset)[:, START_SYMBOL:]
        k_prev = k[START_SYMBOL - 1:count - 1]
        init_phase = int(k[0] * head[0]) % 16
        return reduced_viterbi(z, k_prev, init_phase, int(head[1]))
    z = full_correlations(samples, pair, start, sps, offset)[:, START_SYMBOL:]
    k_prev2 = k[START_SYMBOL - 2:count - 2]
    return full_viterbi(z, k_prev2, head)


# ----------------------------------------------------------------------------
# Bit error rate with ideal synchronization
# ----------------------------------------------------------------------------
def simulate(pair, ebn0_db, num_bits=200000, detector="reduced", seed=1,
             block=1024, start=0, bit_map=cpm.BIT_MAP_DEFAULT, chunk=64):
    """Count bit errors of the float detector. Returns (errors, bits)."""
    rng = np.random.default_rng(seed)
    counted = block - START_SYMBOL - TAIL_SYMBOLS
    num_blocks = -(-num_bits // (cpm.BITS_PER_SYMBOL * counted))
    errors = 0
    bits = 0
    head = np.array([0, 3])
    done = 0
    while done < num_blocks:
        size = min(chunk, num_blocks - done)
        data = cpm.random_symbols(size * block, rng).reshape(size, block)
        data[:, :2] = head
        first = first_sample(detector)
        x = np.stack([cpm.modulate(d, pair, 4, start, first, num_samples=4 * block) for d in data])
        x = x + np.sqrt(channel.noise_variance(ebn0_db, 4)) * channel.box_muller(x.size, rng).reshape(x.shape)
        decoded = detect(x, pair, head, start, detector)
        keep = slice(0, counted)
        sent = data[:, START_SYMBOL:][:, keep]
        got = decoded[:, keep]
        errors += int(np.sum(cpm.symbols_to_bits(sent.reshape(-1), bit_map)
                             != cpm.symbols_to_bits(got.reshape(-1), bit_map)))
        bits += sent.size * cpm.BITS_PER_SYMBOL
        done += size
    return errors, bits


def float_ber(pair, ebn0_db, num_bits=200000, seed=1, detector="reduced", **kwargs):
    """BER of the float model with ideal synchronization."""
    errors, bits = simulate(pair, ebn0_db, num_bits, detector, seed, **kwargs)
    return errors / bits


def ebn0_at_ber(ebn0_db, ber, target=1e-3):
    """Eb/N0 where a measured curve crosses target, by log-linear interpolation."""
    ebn0_db = np.asarray(ebn0_db, dtype=float)
    ber = np.maximum(np.asarray(ber, dtype=float), 1e-12)
    logb = np.log10(ber)
    goal = np.log10(target)
    for i in range(len(ebn0_db) - 1):
        if logb[i] >= goal >= logb[i + 1]:
            w = (logb[i] - goal) / (logb[i] - logb[i + 1])
            return float(ebn0_db[i] + w * (ebn0_db[i + 1] - ebn0_db[i]))
    return float("nan")
