# ============================================================================
# chain.py : fixed-point detector chain with ideal synchronization
# ============================================================================

import numpy as np

from . import channel, cpm, mf, ssp, stimulus, vit

AMPLITUDE = 6400           # AGC reference level of the derotated samples
SKIP = 64                  # start-up symbols left out of the count


def carrier_constant(pair, start):
    """Phase of the true-pair correlation relative to theta(n-2)."""
    rng = np.random.default_rng(0)
    count = 64
    data = cpm.random_symbols(count, rng)
    i, q, _, parity = stimulus.derotated_samples(data, pair, start, AMPLITUDE)
    z_re, z_im = mf.symbol_correlations(i.reshape(-1, 4), q.reshape(-1, 4), parity[::4], pair)
    k = cpm.index_sequence(pair, count, start)
    n = np.arange(2, count)
    theta = np.array([np.sum(k[:m - 1] * data[:m - 1]) % 16 for m in n])
    z = (z_re + 1j * z_im)[n, 0, data[n - 1], data[n]] * np.exp(-2j * np.pi * theta / 16)
    return float(np.angle(np.mean(z)))


def run(pair, ebn0_db, num_bits, seed=1, start=0, block=2048, chunk=32, tb_depth=64):
    """Bit errors of MF, SSP and VIT on hypothesis A. Returns (errors, bits).

    Blocks start with the cumulative phase at zero, as after a carrier loop
    that has settled, and the constant phase of the waveform table is
    removed from the input.
    """
    rng = np.random.default_rng(seed)
    counted = block - SKIP - (tb_depth + 32)
    num_blocks = -(-num_bits // (cpm.BITS_PER_SYMBOL * counted))
    offset = -carrier_constant(pair, start)
    errors = 0
    bits = 0
    done = 0
    while done < num_blocks:
        size = min(chunk, num_blocks - done)
        data = cpm.random_symbols(size * block, rng).reshape(size, block)
        i = np.zeros((size, 4 * block), dtype=np.int64)
        q = np.zeros_like(i)
        for b in range(size):
            i[b], q[b], _, parity = stimulus.derotated_samples(data[b], pair, start, AMPLITUDE, ebn0_db,
                                                               rng, phase=offset)
        z_re, z_im = mf.symbol_correlations(i.reshape(size, block, 4), q.reshape(size, block, 4),
                                            parity[::4], pair)
        trellis = vit.Trellis(size)
        columns = []
        for n in range(block):
            bm = ssp.branch_metrics(z_re[:, n, 0], z_im[:, n, 0], trellis.phase)
            columns.append(trellis.acs(bm, vit.previous_k(pair, n % 256, 0)))
        decoded = np.zeros((size, block), dtype=np.int64)
        tb = tb_depth
        for e in range(tb + 31, block, vit.DECODE_BLOCK):
            state = columns[e].best
            states = [state] + vit.trace(columns, e, state, tb + 31)
            for m in range(e - tb - 31, e - tb + 1):
                decoded[:, m] = states[e - m] % 4
        keep = slice(SKIP, SKIP + counted)
        sent = data[:, keep].reshape(-1)
        got = decoded[:, keep].reshape(-1)
        errors += int(np.sum(cpm.symbols_to_bits(sent) != cpm.symbols_to_bits(got)))
        bits += sent.size * cpm.BITS_PER_SYMBOL
        done += size
    return errors, bits
