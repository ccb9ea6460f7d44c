# ============================================================================
# ssp.py : bit-accurate label rotation, metrics and decided branch
# ============================================================================

import numpy as np

from . import cpm

C1 = 15137                 # cos(pi/8), Q14
S1 = 6270                  # sin(pi/8), Q14
C2 = 11585                 # cos(pi/4), Q14
SAT_LIMIT = 131071
TILT_STEP = {0: (25833, 20160), 1: (22595, 23732), 2: (5602, 32286)}


def sat(value):
    return np.clip(value, -SAT_LIMIT, SAT_LIMIT)


def rs(value):
    """floor((v + 2^13) / 2^14), then the symmetric saturation."""
    return sat((np.asarray(value, dtype=np.int64) + (1 << 13)) >> 14)


def rt(value):
    return sat((np.asarray(value, dtype=np.int64) + (1 << 14)) >> 15)


def label_rotations(x, y):
    """W_l = (R_l, I_l) for l = 0..3, stacked on a new last axis."""
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    re = np.stack([sat(x), rs(x * C1 + y * S1), rs((x + y) * C2), rs(x * S1 + y * C1)], axis=-1)
    im = np.stack([sat(y), rs(y * C1 - x * S1), rs((y - x) * C2), rs(y * S1 - x * C1)], axis=-1)
    return re, im


def branch_metrics(z_re, z_im, phases):
    """64 metrics from one hypothesis's correlations and survivor phases.

    z_re and z_im are [..., U(n-1), U(n)] and phases [..., 16]. The result
    is [..., 64] with branch b = 4 s + U(n).
    """
    re, im = label_rotations(z_re, z_im)
    states = np.arange(16)
    label, prev = states // 4, states % 4
    r = np.moveaxis(re, -1, -3)[..., label, prev, :]
    i = np.moveaxis(im, -1, -3)[..., label, prev, :]
    phases = np.asarray(phases, dtype=np.int64)
    quadrant = (phases >> 2) & 3
    q = quadrant[..., :, None]
    metric = np.where(q == 0, r, np.where(q == 1, i, np.where(q == 2, -r, -i)))
    return metric.reshape(metric.shape[:-2] + (64,))


def rotation_bank(z_re, z_im):
    """Bank of one hypothesis as on ssp_rot_re and ssp_rot_im, entry 16 l + 4 a + U."""
    re, im = label_rotations(z_re, z_im)
    shape = re.shape[:-3] + (64,)
    return np.moveaxis(re, -1, -3).reshape(shape), np.moveaxis(im, -1, -3).reshape(shape)


def rotate_phase(x, y, phase):
    """Rotation by exp(-j 2 pi phase / 16) through the label rotator."""
    re, im = label_rotations(x, y)
    label, quadrant = phase & 3, (phase >> 2) & 3
    r, i = int(re[..., label]), int(im[..., label])
    return ((r, i), (i, -r), (-r, -i), (-i, r))[quadrant]


def decided(on, early, late, phase, index_pair):
    """Y_on, Y_e and Y_l of one decided pair."""
    c, s = TILT_STEP[index_pair if index_pair != 3 else 0]
    y_on = rotate_phase(on[0], on[1], phase)
    x, y = rotate_phase(early[0], early[1], phase)
    y_e = (int(rt(x * c - y * s)), int(rt(x * s + y * c)))
    x, y = rotate_phase(late[0], late[1], phase)
    y_l = (int(rt(x * c + y * s)), int(rt(y * c - x * s)))
    return y_on, y_e, y_l


def check_constants():
    """The shift-and-add terms and the Q1.15 tilt constants."""
    ok = C1 == 2 ** 14 - 2 ** 10 - 2 ** 8 + 2 ** 5 + 1
    ok &= S1 == 2 ** 12 + 2 ** 11 + 2 ** 7 - 2
    ok &= C2 == 2 ** 13 + 2 ** 11 + 2 ** 10 + 2 ** 8 + 2 ** 6 + 1
    for pair, (c, s) in TILT_STEP.items():
        angle = 2 * np.pi * abs(cpm.ramp_step(pair)) / 256.0
        ok &= c == round(32768 * np.cos(angle)) and s == round(32768 * np.sin(angle))
    return bool(ok)
