"""Floating-point layered offset min-sum decoder, the reference of the FER target."""

import numpy as np

from . import codes


def _layer_tables(rate, z):
    base = codes.base_matrix(rate)
    tables = []
    lanes = np.arange(z)
    for row in base:
        cols = [c for c in range(codes.COLS) if row[c] >= 0]
        # gather index of every edge and lane into the flat codeword
        index = np.array([c * z + (lanes + int(row[c]) % z) % z for c in cols])
        tables.append(index)
    return tables


def decode(llr, rate, z, max_iter, offset=0.0, early_stop=True):
    """Decode a batch of codewords.

    llr is an array of shape (words, N), positive favouring bit 0. Returns the
    hard decisions (words, N), the iterations used and whether the syndrome held.
    """
    llr = np.atleast_2d(np.asarray(llr, dtype=float))
    words, n = llr.shape
    tables = _layer_tables(rate, z)
    post = llr.copy()
    checks = [np.zeros((words,) + t.shape) for t in tables]
    active = np.ones(words, dtype=bool)
    iterations = np.zeros(words, dtype=int)
    passed = np.zeros(words, dtype=bool)

    for _iteration in range(max_iter):
        rows = np.flatnonzero(active)
        if rows.size == 0:
            break
        for layer, index in enumerate(tables):
            q = post[rows][:, index] - checks[layer][rows]
            sign = np.where(q < 0, -1.0, 1.0)
            magnitude = np.abs(q)
            order = np.argsort(magnitude, axis=1)
            first = np.take_along_axis(magnitude, order[:, :1], axis=1)
            second = np.take_along_axis(magnitude, order[:, 1:2], axis=1)
            is_min = np.zeros_like(magnitude, dtype=bool)
            np.put_along_axis(is_min, order[:, :1], True, axis=1)
            other = np.where(is_min, second, first)
            other = np.maximum(other - offset, 0.0)
            total_sign = np.prod(sign, axis=1, keepdims=True)
            message = total_sign * sign * other
            checks[layer][rows] = message
            updated = post[rows]
            np.put_along_axis(updated, index.reshape(1, -1).repeat(rows.size, 0),
                              (q + message).reshape(rows.size, -1), axis=1)
            post[rows] = updated
        iterations[rows] += 1
        hard = (post[rows] < 0).astype(np.uint8)
        ok = np.array([not codes.syndrome(word, rate, z).any() for word in hard])
        passed[rows] = ok
        if early_stop:
            active[rows[ok]] = False
    return (post < 0).astype(np.uint8), iterations, passed
