"""QC-LDPC codes of the decoder, read from the generated table, with an encoder."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "..", "..", "rtl", "gen"))
import gen_ldpc_codes  # noqa: E402

COLS = gen_ldpc_codes.COLS
Z_OF_ZSEL = (32, 64, 128)
BITS_PER_SYMBOL = (2, 3, 4)
_BASES = gen_ldpc_codes.read_table()


def base_matrix(rate):
    return _BASES[rate]


def layers(rate):
    return _BASES[rate].shape[0]


def code_size(rate, z):
    """Return (N, K) in bits."""
    return COLS * z, (COLS - layers(rate)) * z


def parity_check_matrix(rate, z):
    return gen_ldpc_codes.parity_check_matrix(rate, z)


def _circulant(block, shift):
    # row l of a circulant with this shift picks bit (l + shift) mod z
    return np.roll(block, -shift)


def syndrome(word, rate, z):
    """Parity of every check row, zero when the word is a codeword."""
    base = _BASES[rate]
    blocks = np.asarray(word, dtype=np.uint8).reshape(COLS, z)
    result = np.zeros((base.shape[0], z), dtype=np.uint8)
    for r in range(base.shape[0]):
        for col in range(COLS):
            if base[r, col] >= 0:
                result[r] ^= _circulant(blocks[col], gen_ldpc_codes.lifted_shift(base[r, col], z))
    return result.reshape(-1)


def encode(info, rate, z):
    """Systematic codeword, information bits first, then the dual-diagonal parity."""
    base = _BASES[rate]
    rows = base.shape[0]
    info_cols = COLS - rows
    info = np.asarray(info, dtype=np.uint8).reshape(info_cols, z)
    shift = lambda r, col: gen_ldpc_codes.lifted_shift(base[r, col], z)

    partial = np.zeros((rows, z), dtype=np.uint8)
    for r in range(rows):
        for col in range(info_cols):
            if base[r, col] >= 0:
                partial[r] ^= _circulant(info[col], shift(r, col))

    # the first parity column's circulants sum to the identity
    parity = np.zeros((rows, z), dtype=np.uint8)
    parity[0] = np.bitwise_xor.reduce(partial, axis=0)
    for r in range(rows - 1):
        block = partial[r].copy()
        if base[r, info_cols] >= 0:
            block ^= _circulant(parity[0], shift(r, info_cols))
        if r > 0:
            block ^= parity[r]
        parity[r + 1] = block

    word = np.concatenate([info.reshape(-1), parity.reshape(-1)])
    if syndrome(word, rate, z).any():
        raise AssertionError("encoder output fails H at rate %d, Z = %d" % (rate, z))
    return word
