# ============================================================================
# waveforms.py : tilt ramp split and derotated reference banks
# ============================================================================

import numpy as np

from . import cpm, detect

SPS = 4


def ramp_radians(pair):
    """Mean tilt ramp per 4-sps sample, radians."""
    return 2 * np.pi * cpm.ramp_step(pair) / 256.0


def tilt_phase(pair, symbol, sps=SPS, start=0):
    """Data-independent phase of interval `symbol` at its sps samples.

    This is v(n-2) plus the alpha = -3 part of the truncated correlative
    phase, in radians, for a transmission that began at symbol 0.
    """
    k = cpm.index_sequence(pair, symbol + 1, start)
    tau = detect.sample_offsets(sps)
    v = -3 * np.sum(k[:max(symbol - 1, 0)]) * 2 * np.pi / 32.0
    k_prev = k[symbol - 1] if symbol >= 1 else 0
    within = -3 * 2 * np.pi / 16.0 * (k_prev * cpm.q_trunc(tau + 1.0) + k[symbol] * cpm.q_trunc(tau))
    return v + within


def tilt_remainder(pair, sps=SPS):
    """Tilt minus the mean ramp, [bank, sample], radians in [-pi, pi).

    The remainder repeats every two symbols once symbol 0 has left the
    truncated window, so it is taken at symbols 2 and 3. Bank p is the bank
    whose index is the current symbol's (start 0 gives symbol 2 bank 0).
    """
    rem = np.zeros((2, sps))
    step = 2 * np.pi * cpm.ramp_step(pair) / 256.0 * SPS / sps
    for n in (2, 3):
        samples = n * sps + np.arange(sps)
        rem[n % 2] = tilt_phase(pair, n, sps) - step * samples
    return np.angle(np.exp(1j * rem))


def bank_references(pair, sps=SPS):
    """References with the tilt remainder, [bank, U(n-1), U(n), sample].

    These match samples derotated by the mean ramp only.
    """
    k = cpm.pair_numerators(pair)
    tau = detect.sample_offsets(sps)
    prev_part = cpm.q_trunc(tau + 1.0)
    now_part = cpm.q_trunc(tau)
    rem = tilt_remainder(pair, sps)
    u = np.arange(4)
    ref = np.zeros((2, 4, 4, sps), dtype=complex)
    for p in range(2):
        phase = (2 * np.pi / 16.0 * 2 * (k[1 - p] * u[:, None, None] * prev_part[None, None, :]
                                         + k[p] * u[None, :, None] * now_part[None, None, :])
                 + rem[p][None, None, :])
        ref[p] = np.exp(1j * phase)
    return ref


def derotate_ramp(samples, pair, first=0, sps=SPS):
    """Remove the mean tilt ramp, counting samples from `first`."""
    step = 2 * np.pi * cpm.ramp_step(pair) / 256.0 * SPS / sps
    index = first + np.arange(samples.shape[-1])
    return samples * np.exp(-1j * step * index)


def bank_correlations(derotated, pair, banks, shift=0, sps=SPS):
    """Z of every receiver symbol against the bank given per symbol.

    Receiver symbol n is samples shift + sps n .. shift + sps n + sps - 1.
    Returns [..., symbol, U(n-1), U(n)].
    """
    ref = bank_references(pair, sps)
    usable = (derotated.shape[-1] - shift) // sps
    blocks = derotated[..., shift:shift + usable * sps].reshape(derotated.shape[:-1] + (usable, sps))
    banks = np.asarray(banks)[:usable]
    return np.einsum("...nm,nabm->...nab", blocks, np.conj(ref[banks]))
