"""Double-precision tracking and demapping, written from the tracking chapter.

The loop keeps the structure, delay, weights and gains of the chapter but none
of its rounding, tables or word widths. Phases are in cycles.
"""

import numpy as np

from . import codes, fx_trk, tx

WEIGHT_MAX = 8191.0 / 4096.0
PLL_K1_LSB = 2.0 ** -16
PLL_K2_LSB = 2.0 ** -22
RING_LSB = 2.0 ** -13
SNR_CEILING = 65535.0 / 256.0


def ring_radii(mod, ring):
    if mod != 2:
        return 1.0, 1.0
    ratio = ring * RING_LSB
    inner = 2.0 / np.sqrt(1.0 + 3.0 * ratio * ratio)
    return inner, ratio * inner


def points(mod, ring):
    """Constellation points indexed by label, on the chapter's ring radii."""
    inner, outer = ring_radii(mod, ring)
    table = tx.LABELS[mod]
    return np.array([(inner if table[label][0] == 1 else outer)
                     * np.exp(1j * np.deg2rad(table[label][1])) for label in range(len(table))])


def phase_error(residual, mod, pilot, magnitude, threshold):
    if pilot:
        return (residual - 0.125 + 0.5) % 1.0 - 0.5
    if mod == 0 or (mod == 2 and magnitude < threshold):
        return residual % 0.25 - 0.125
    if mod == 1:
        return (residual + 1.0 / 16.0) % 0.125 - 1.0 / 16.0
    sector = np.floor(12.0 * residual)
    return residual - (2.0 * sector + 1.0) / 24.0


def track(job, symbols, estimates):
    """Derotated data symbols of one burst, with 1.0 at the unit constellation.

    symbols are the on-time symbols after the unique word, estimates the
    frequency (cycles per symbol), phase (radians, at the first data symbol)
    and amplitude of the unique word.
    """
    mod = job["mod"]
    k1 = job["pll_k1"] * PLL_K1_LSB
    k2 = job["pll_k2"] * PLL_K2_LSB
    total = job["ncw"] * fx_trk.symbols_per_codeword(mod, job["zsel"])
    flags = fx_trk.classify(total, job["pilot_np"], job["pilot_lp"])
    inner, outer = ring_radii(mod, job["ring"])
    threshold = 0.5 * (inner + outer)
    used = np.asarray(symbols[:len(flags)], dtype=complex) / estimates["amp"]
    base = estimates["phase"] / (2.0 * np.pi)
    freq = estimates["freq"]

    phi = [0.0, 0.0]
    integral = 0.0
    out = []
    for n, value in enumerate(used):
        magnitude = abs(value)
        theta = base + freq * n + phi[n]
        residual = (np.angle(value) / (2.0 * np.pi) - theta) % 1.0
        error = phase_error(residual, mod, flags[n], magnitude, threshold)
        weight = min(magnitude, WEIGHT_MAX)
        integral += k2 * weight * error
        phi.append(phi[n + 1] + k1 * weight * error + integral)
        if not flags[n]:
            out.append(value * np.exp(-2j * np.pi * theta))
    return np.array(out, dtype=complex), total


def llrs(w, mod, ring, snr):
    """Max-log LLRs in natural units, shape (symbols, m), positive favouring 0."""
    m = tx.bits_per_symbol(mod)
    constellation = points(mod, ring)
    labels = np.arange(len(constellation))
    distance = np.abs(w[:, None] - constellation[None, :]) ** 2
    out = np.zeros((len(w), m))
    for i in range(m):
        one = ((labels >> (m - 1 - i)) & 1) == 1
        out[:, i] = snr * (distance[:, one].min(axis=1) - distance[:, ~one].min(axis=1))
    return out


def codeword_llrs(job, symbols, estimates):
    """Natural LLRs of every codeword of the burst in codeword order, shape (NCW, N).

    Data symbols that the burst lacks give zero LLRs, as the zero beats of a
    truncated burst do.
    """
    mod = job["mod"]
    m = tx.bits_per_symbol(mod)
    z = codes.Z_OF_ZSEL[job["zsel"]]
    n = codes.COLS * z
    w, total = track(job, symbols, estimates)
    snr = min(estimates["snr"], SNR_CEILING)
    serial = np.zeros((total, m))
    if len(w):
        serial[:len(w)] = llrs(w, mod, job["ring"], snr)
    order = np.array(tx.interleave_order(n, m, job["depth"] + 1))
    words = serial.reshape(job["ncw"], n)
    result = np.zeros((job["ncw"], n))
    result[:, order] = words
    return result
