# ============================================================================
# stimulus.py : framed bit streams for unit and top-level tests
# ============================================================================

import numpy as np

from . import cpm


def pattern_bits(cfg):
    """Sync pattern bits in time order, first bit from position L-1."""
    length = cfg.length
    return [(cfg.pattern >> (length - 1 - i)) & 1 for i in range(length)]


def framed_bits(cfg, frames, rng, sync_errors=None, lead=0, trail=80):
    """Frames of sync pattern and random payload between random runs.

    sync_errors maps a frame number to a list of pattern bit positions to
    invert. Returns (bits, payload bytes per frame).
    """
    sync = pattern_bits(cfg)
    bits = list(rng.integers(0, 2, size=lead))
    payloads = []
    for f in range(frames):
        body = list(rng.integers(0, 2, size=cfg.frame_bits - cfg.length))
        head = list(sync)
        for pos in (sync_errors or {}).get(f, []):
            head[pos] ^= 1
        frame = head + body
        bits.extend(frame)
        payloads.append(bytes(int("".join(map(str, frame[i:i + 8])), 2)
                              for i in range(0, cfg.frame_bits, 8)))
    bits.extend(rng.integers(0, 2, size=trail))
    if len(bits) % 2:
        bits.append(int(rng.integers(0, 2)))
    return np.array(bits, dtype=np.int64), payloads


def bits_to_symbols(bits, cfg):
    return cpm.bits_to_symbols(bits, cfg.bit_map)


def derotated_samples(symbols, pair, start=0, amplitude=8192, ebn0_db=None, rng=None,
                      phase=0.0):
    """pcpm_mf input: 4-sps samples at the quarter midpoints, ramp removed.

    The ramp origin is the start of receiver interval 0. Returns int16 I
    and Q, the symbol phase and the parity (bank) of every sample.
    """
    from . import channel, detect

    count = len(symbols)
    x = cpm.modulate(symbols, pair, 4, start, detect.first_sample(), num_samples=4 * count)
    k0, k1 = cpm.pair_numerators(pair)
    t = (np.arange(4 * count) + 0.5) / 4.0
    x = x * np.exp(1j * (1.5 * np.pi * (k0 + k1) / 16.0 * t + phase))
    if ebn0_db is not None:
        x = channel.awgn(x, ebn0_db, 4, rng)
    i = np.clip(np.round(amplitude * x.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(amplitude * x.imag), -32768, 32767).astype(np.int64)
    sym_phase = np.arange(4 * count) % 4
    parity = (np.arange(4 * count) // 4 + start) % 2
    return i, q, sym_phase, parity
