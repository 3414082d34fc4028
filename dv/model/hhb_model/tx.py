"""Transmitter: information bits, LDPC encoding, interleaving, mapping and burst framing."""

import numpy as np

from . import codes

SQRT_HALF = np.sqrt(0.5)
PILOT = complex(SQRT_HALF, SQRT_HALF)
RING_LSB = 2.0 ** -13


def bits_per_symbol(mod):
    return codes.BITS_PER_SYMBOL[mod]


def interleave_order(n, m, depth):
    """Codeword bit index carried at every transmitted bit position.

    The codeword is written column by column into C = m d columns, the first
    n mod C columns one row longer, and read row by row.
    """
    columns = m * depth
    rows = -(-n // columns)
    long_columns = n % columns
    lengths = [rows if long_columns == 0 or c < long_columns else rows - 1
               for c in range(columns)]
    starts = np.concatenate([[0], np.cumsum(lengths)[:-1]])
    order = [int(starts[c] + r) for r in range(rows) for c in range(columns) if r < lengths[c]]
    assert sorted(order) == list(range(n))
    return order


# label (b0 in the most significant place) to ring and angle in degrees
LABELS = {
    0: {0b00: (1, 45), 0b01: (1, 315), 0b10: (1, 135), 0b11: (1, 225)},
    1: {0b000: (1, 45), 0b001: (1, 0), 0b010: (1, 180), 0b011: (1, 225),
        0b100: (1, 90), 0b101: (1, 315), 0b110: (1, 135), 0b111: (1, 270)},
    2: {0b0000: (2, 45), 0b0001: (2, 315), 0b0010: (2, 135), 0b0011: (2, 225),
        0b0100: (2, 15), 0b0101: (2, 345), 0b0110: (2, 165), 0b0111: (2, 195),
        0b1000: (2, 75), 0b1001: (2, 285), 0b1010: (2, 105), 0b1011: (2, 255),
        0b1100: (1, 45), 0b1101: (1, 315), 0b1110: (1, 135), 0b1111: (1, 225)},
}


def constellation(mod, ring=2.85):
    """Points indexed by label, unit mean energy."""
    table = LABELS[mod]
    radius = {1: 1.0, 2: ring}
    points = np.array([radius[table[label][0]] * np.exp(1j * np.deg2rad(table[label][1]))
                       for label in range(len(table))])
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def random_info(rng, rate, z, count):
    _n, k = codes.code_size(rate, z)
    return [rng.integers(0, 2, k).astype(np.uint8) for _ in range(count)]


def data_symbols(job, infos, wrong=0.0, rng=None):
    """Data symbols of a burst from the information bits of its codewords.

    A fraction ``wrong`` of the coded bits of every codeword, drawn from ``rng``,
    is sent inverted.
    """
    rate, z, mod = job["rate"], codes.Z_OF_ZSEL[job["zsel"]], job["mod"]
    m = bits_per_symbol(mod)
    n, _k = codes.code_size(rate, z)
    order = interleave_order(n, m, job["depth"] + 1)
    points = constellation(mod, job["ring"] * RING_LSB if job["ring"] else 2.85)
    symbols = []
    for info in infos:
        word = codes.encode(info, rate, z)
        if wrong:
            word = word.copy()
            word[rng.choice(n, int(round(wrong * n)), replace=False)] ^= 1
        sent = word[order].reshape(-1, m)
        labels = sum(sent[:, i].astype(int) << (m - 1 - i) for i in range(m))
        symbols.append(points[labels])
    return np.concatenate(symbols) if symbols else np.zeros(0, complex)


def unique_word(job):
    length = job["uw_len"] + 1
    bits = [(job["uw"] >> k) & 1 for k in range(length)]
    return np.array([(1 - 2 * b) * PILOT for b in bits])


def frame(job, data):
    """Unique word, then data symbols with a pilot block after every PILOT_NP of them."""
    parts = [unique_word(job)]
    step = job["pilot_np"]
    block = np.full(job["pilot_lp"], PILOT)
    for first in range(0, len(data), step if job["pilot_lp"] else max(len(data), 1)):
        last = first + (step if job["pilot_lp"] else len(data))
        parts.append(data[first:last])
        if job["pilot_lp"] and last < len(data):
            parts.append(block)
    return np.concatenate(parts)
