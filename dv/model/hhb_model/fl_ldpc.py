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


def _checks_hold(hard, tables):
    """True for every word whose hard decisions satisfy every check."""
    ok = np.ones(hard.shape[0], dtype=bool)
    for index in tables:
        ok &= ~np.bitwise_xor.reduce(hard[:, index], axis=1).any(axis=1)
    return ok


def decode(llr, rate, z, max_iter, offset=0.0, early_stop=True):
    """Decode a batch of codewords.

    llr is an array of shape (words, N), positive favouring bit 0. Returns the
    hard decisions (words, N), the iterations used and whether the syndrome held.
    """
    llr = np.atleast_2d(np.asarray(llr, dtype=float))
    words = llr.shape[0]
    tables = _layer_tables(rate, z)
    post = llr.copy()
    checks = [np.zeros((words,) + t.shape) for t in tables]
    iterations = np.zeros(words, dtype=int)
    passed = np.zeros(words, dtype=bool)
    active = np.arange(words)

    for _iteration in range(max_iter):
        if active.size == 0:
            break
        for layer, index in enumerate(tables):
            q = post[active][:, index] - checks[layer][active]
            magnitude = np.abs(q)
            idx = np.argmin(magnitude, axis=1)
            first = np.min(magnitude, axis=1)
            at_idx = np.arange(index.shape[0]).reshape(1, -1, 1) == idx[:, None, :]
            second = np.min(np.where(at_idx, np.inf, magnitude), axis=1)
            size = np.maximum(np.where(at_idx, second[:, None, :], first[:, None, :]) - offset,
                              0.0)
            negative = q < 0
            total = np.bitwise_xor.reduce(negative, axis=1)
            message = np.where(negative ^ total[:, None, :], -size, size)
            checks[layer][active] = message
            block = post[active]
            block[:, index] = q + message
            post[active] = block
        iterations[active] += 1
        ok = _checks_hold((post[active] < 0).astype(np.uint8), tables)
        passed[active] = ok
        if early_stop:
            active = active[~ok]
    return (post < 0).astype(np.uint8), iterations, passed
