"""Max-log demapper arithmetic of the tracking unit, for channel LLRs of the decoder tests."""

import numpy as np

from . import tx

UNIT = 1 << 12
LLR_MAX = 31
COEF = 16384

# signed widths that the RTL holds v, P, D and delta in, from the range of every ring ratio
SCALED_W = 17
PROJ_W = 18
METRIC_W = 19
DELTA_W = 20


def _points(mod):
    table = tx.LABELS[mod]
    labels = np.arange(len(table))
    rings = np.array([table[label][0] for label in labels])
    angle = np.deg2rad([table[label][1] for label in labels])
    return labels, rings, np.round(COEF * np.cos(angle)).astype(np.int64), \
        np.round(COEF * np.sin(angle)).astype(np.int64)


def radii(mod, ring):
    if mod != 2:
        return 16384, 16384, 4096, 4096
    x = (1 << 26) + 3 * ring * ring
    s = int(np.floor(np.sqrt(64 * x)))
    while s * s > 64 * x:
        s -= 1
    while (s + 1) * (s + 1) <= 64 * x:
        s += 1
    r1 = (1 << 31) // s
    r2 = (ring * r1 + (1 << 12)) >> 13
    return r1, r2, (r1 * r1 + (1 << 15)) >> 16, (r2 * r2 + (1 << 15)) >> 16


def _check_range(value, bits, name):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    if value.size and (value.min() < low or value.max() > high):
        raise ValueError("demapper %s outside %d signed bits" % (name, bits))


def llrs(w_i, w_q, mod, ring, snr):
    """6-bit LLRs, shape (symbols, m), of derotated symbols w with 1.0 at 2^12."""
    w_i = np.asarray(w_i, dtype=np.int64)
    w_q = np.asarray(w_q, dtype=np.int64)
    m = tx.bits_per_symbol(mod)
    labels, rings, cos_s, sin_s = _points(mod)
    r1, r2, q1, q2 = radii(mod, ring)
    distance = np.zeros((w_i.size, labels.size), dtype=np.int64)
    for ring_index, radius, power in ((1, r1, q1), (2, r2, q2)):
        v_i = (w_i * radius + (1 << 13)) >> 14
        v_q = (w_q * radius + (1 << 13)) >> 14
        _check_range(v_i, SCALED_W, "v")
        _check_range(v_q, SCALED_W, "v")
        for label in labels[rings == ring_index]:
            p = (v_i * cos_s[label] + v_q * sin_s[label] + (1 << 13)) >> 14
            _check_range(p, PROJ_W, "P")
            distance[:, label] = power - 2 * p
    # an unused label's metric in the RTL, 2^18 - 1, lies above every real one
    _check_range(distance, METRIC_W, "D")
    if distance.size and distance.max() >= (1 << (METRIC_W - 1)) - 1:
        raise ValueError("demapper D reaches the unused-label metric")
    out = np.zeros((w_i.size, m), dtype=np.int64)
    for i in range(m):
        one = ((labels >> (m - 1 - i)) & 1) == 1
        delta = distance[:, one].min(axis=1) - distance[:, ~one].min(axis=1)
        _check_range(delta, DELTA_W, "delta")
        out[:, i] = np.clip((delta * snr + (1 << 18)) >> 19, -LLR_MAX, LLR_MAX)
    return out
