# ============================================================================
# channel.py : AWGN, carrier, impairments and ADC model
# ============================================================================

import numpy as np

from .cpm import BITS_PER_SYMBOL


# ----------------------------------------------------------------------------
# Noise
# ----------------------------------------------------------------------------
def box_muller(count, rng):
    """Unit-variance complex Gaussian samples (E|w|^2 = 1)."""
    u1 = 1.0 - rng.random(count)            # (0, 1], keeps log finite
    u2 = rng.random(count)
    radius = np.sqrt(-np.log(u1))
    return radius * np.exp(2j * np.pi * u2)


def noise_variance(ebn0_db, sps, amplitude=1.0):
    """Complex noise variance per sample for a given Eb/N0."""
    esn0 = BITS_PER_SYMBOL * 10.0 ** (ebn0_db / 10.0)
    return amplitude ** 2 * sps / esn0


def awgn(x, ebn0_db, sps, rng, amplitude=1.0):
    sigma = np.sqrt(noise_variance(ebn0_db, sps, amplitude))
    return x + sigma * box_muller(len(x), rng)


# ----------------------------------------------------------------------------
# Carrier
# ----------------------------------------------------------------------------
def carrier(x, sps, freq=0.0, ramp=0.0, phase=0.0):
    """Frequency offset and linear ramp.

    freq is in fractions of the symbol rate, ramp in fractions of the symbol
    rate per symbol, and phase in radians.
    """
    t = np.arange(len(x)) / sps
    return x * np.exp(1j * (2 * np.pi * (freq * t + 0.5 * ramp * t * t) + phase))


def phase_noise(x, sps, rms_per_symbol, rng):
    """Wiener phase noise with the given rms step per symbol, radians."""
    steps = rng.standard_normal(len(x)) * rms_per_symbol / np.sqrt(sps)
    return x * np.exp(1j * np.cumsum(steps))


# ----------------------------------------------------------------------------
# Sample clock
# ----------------------------------------------------------------------------
def clock_positions(index, ppm, ratio=1.0, offset=0.0):
    """Positions in input samples of receiver samples at a clock error.

    Receiver sample m falls at offset + m ratio (1 + ppm 1e-6), the
    convention of the top-level testbench, so a positive ppm is a fast
    transmitter whose symbols come ever earlier in the receiver's samples.
    """
    return offset + np.asarray(index, dtype=float) * ratio * (1.0 + ppm * 1e-6)


def interpolate(x, position):
    """Cubic Lagrange interpolation of x at fractional sample positions.

    Positions outside the signal read its first or last sample.
    """
    position = np.clip(np.asarray(position, dtype=float), 0.0, len(x) - 1.0)
    base = np.clip(np.floor(position).astype(np.int64), 1, max(len(x) - 3, 1))
    mu = position - base
    pad = np.concatenate(([x[0]], x, [x[-1]] * 2))
    p0, p1, p2, p3 = (pad[base + j] for j in range(4))      # samples base-1 .. base+2
    return (p0 * (-mu * (mu - 1) * (mu - 2) / 6) + p1 * ((mu + 1) * (mu - 1) * (mu - 2) / 2)
            + p2 * (-(mu + 1) * mu * (mu - 2) / 2) + p3 * ((mu + 1) * mu * (mu - 1) / 6))


def sample_clock(x, ppm, ratio=1.0, offset=0.0, count=None):
    """Resample x as taken by a receiver clock off by ppm.

    ratio is the input samples per nominal receiver sample, so an input
    oversampled by 8 gives 4 samples per symbol from 32 with ratio 8. The
    input should be oversampled, because the cubic is exact only for slow
    waveforms.
    """
    step = ratio * (1.0 + ppm * 1e-6)
    if count is None:
        count = int(np.floor((len(x) - 1 - offset) / step)) + 1
    return interpolate(x, clock_positions(np.arange(count), ppm, ratio, offset))


# ----------------------------------------------------------------------------
# Level impairments
# ----------------------------------------------------------------------------
def fade(x, start, length, depth_db):
    """Scale a run of samples down by depth_db; None gives a dropout."""
    y = x.copy()
    gain = 0.0 if depth_db is None else 10.0 ** (-depth_db / 20.0)
    y[start:start + length] *= gain
    return y


def impulses(x, period, length, level_db, rng, first=None, rms=1.0):
    """Bursts of complex Gaussian impulses, level_db above the signal rms."""
    y = x.copy()
    if first is None:
        first = period // 2
    sigma = rms * 10.0 ** (level_db / 20.0)
    starts = np.arange(first, len(x), period)
    for s in starts:
        stop = min(s + length, len(x))
        y[s:stop] += sigma * box_muller(stop - s, rng)
    return y, starts


def dc_offset(x, offset):
    return x + offset


def clip(x, level):
    """Clip I and Q separately at +-level."""
    return np.clip(x.real, -level, level) + 1j * np.clip(x.imag, -level, level)


def clip_level_for_fraction(x, fraction):
    """Rail level at which the given fraction of samples has I or Q clipped."""
    peak = np.maximum(np.abs(x.real), np.abs(x.imag))
    return float(np.quantile(peak, 1.0 - fraction))


# ----------------------------------------------------------------------------
# ADC
# ----------------------------------------------------------------------------
def quantize(x, bits, full_scale):
    """Round to a bits-wide signed code, left-justified in 16 bits.

    full_scale is the value mapped to the positive rail. Codes saturate.
    """
    top = 2 ** (bits - 1)
    scale = top / full_scale
    i = np.clip(np.round(x.real * scale), -top, top - 1).astype(np.int64)
    q = np.clip(np.round(x.imag * scale), -top, top - 1).astype(np.int64)
    shift = 16 - bits
    return (i << shift).astype(np.int16), (q << shift).astype(np.int16)


def pack_tdata(i, q):
    """32-bit tdata words, I in [15:0] and Q in [31:16]."""
    i = np.asarray(i, dtype=np.int64) & 0xFFFF
    q = np.asarray(q, dtype=np.int64) & 0xFFFF
    return ((q << 16) | i).astype(np.uint32)


def unpack_tdata(words):
    words = np.asarray(words, dtype=np.int64)
    i = (words & 0xFFFF).astype(np.uint16).astype(np.int16)
    q = ((words >> 16) & 0xFFFF).astype(np.uint16).astype(np.int16)
    return i, q


# ----------------------------------------------------------------------------
# Composite channel
# ----------------------------------------------------------------------------
def apply(x, sps, rng, ebn0_db=None, freq=0.0, ramp=0.0, phase=0.0,
          phase_rms=0.0, fades=(), impulse=None, dc=0.0, clip_fraction=None,
          adc_bits=None, full_scale=None, ppm=0.0, oversample=1):
    """Apply the impairments in the order of a real front end.

    impulse is (period, length, level_db) and each fade (start, length,
    depth_db). x is taken at oversample times sps, and the sample clock
    with its error ppm brings it to sps. Returns complex samples, or (i, q)
    int16 codes when adc_bits is set.
    """
    if ppm or oversample != 1:
        x = sample_clock(x, ppm, oversample)
    y = carrier(x, sps, freq, ramp, phase)
    if phase_rms:
        y = phase_noise(y, sps, phase_rms, rng)
    for start, length, depth in fades:
        y = fade(y, start, length, depth)
    if ebn0_db is not None:
        y = awgn(y, ebn0_db, sps, rng)
    if impulse is not None:
        y, _ = impulses(y, impulse[0], impulse[1], impulse[2], rng)
    y = dc_offset(y, dc)
    if clip_fraction:
        y = clip(y, clip_level_for_fraction(y, clip_fraction))
    if adc_bits is None:
        return y
    if full_scale is None:
        full_scale = 1.05 * float(np.max(np.abs(np.concatenate([y.real, y.imag]))))
    return quantize(y, adc_bits, full_scale)
