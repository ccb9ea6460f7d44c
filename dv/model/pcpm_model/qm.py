# ============================================================================
# qm.py : bit-accurate Eb/N0 estimate of pcpm_qm
# ============================================================================

import numpy as np

MANT_BITS = 6              # mantissa bits that address the log2 table
LOG_FRAC = 8               # fraction bits of the log2 values
DB_PER_LOG2 = 12330        # 10 log10(2), Q2.12
DB_SHIFT = 12
EBN0_MIN = -32768
EBN0_MAX = 32767


def log2_table():
    """log2(1 + (m + 1/2) / 64) in units of 1/256, m = 0..63."""
    m = np.arange(1 << MANT_BITS)
    return np.round((1 << LOG_FRAC) * np.log2(1.0 + (m + 0.5) / (1 << MANT_BITS))).astype(np.int64)


LOG2_TABLE = log2_table()


def log2_fixed(x):
    """Leading-one position and table fraction, 0 taken as 1/2 of the LSB row."""
    x = int(x)
    if x <= 0:
        exponent, mantissa = 0, 0
    else:
        exponent = x.bit_length() - 1
        normal = x << (63 - exponent)
        mantissa = (normal >> (63 - MANT_BITS)) & ((1 << MANT_BITS) - 1)
    return (exponent << LOG_FRAC) + int(LOG2_TABLE[mantissa])


def window_sums(y_re, y_im, marks=None):
    """Sum of Re/4 and sum of (Im/4)^2 over one window, as the accumulators
    hold them. Symbols with a blank mark are left out."""
    a = np.asarray(y_re, dtype=np.int64) >> 2
    b = np.asarray(y_im, dtype=np.int64) >> 2
    if marks is not None:
        taken = ~np.asarray(marks, dtype=bool)
        a, b = a[taken], b[taken]
    return int(np.sum(a)), int(np.sum(b * b))


def marked_window(y_re, y_im, marks, k, start=0):
    """Sums of the window of 2^k unmarked symbols from start, and the index
    after its last symbol, or None when the stream ends first."""
    taken = np.flatnonzero(~np.asarray(marks[start:], dtype=bool))
    if len(taken) < (1 << k):
        return None
    end = start + int(taken[(1 << k) - 1]) + 1
    sums = window_sums(y_re[start:end], y_im[start:end], marks[start:end])
    return sums, end


def raw_log(sum_re, sum_sq, k):
    """2 log2|S1| - log2 Q - K in 1/256 units."""
    return 2 * log2_fixed(abs(sum_re)) - log2_fixed(sum_sq) - (k << LOG_FRAC)


def estimate(sum_re, sum_sq, k, correction):
    """Signed Q8.8 Eb/N0 estimate from the window sums."""
    product = raw_log(sum_re, sum_sq, k) * DB_PER_LOG2
    rounded = (product + (1 << (DB_SHIFT - 1))) >> DB_SHIFT
    return int(min(max(rounded + correction, EBN0_MIN), EBN0_MAX))
