#!/usr/bin/env python3
"""Constant tables of hhb_tim: Farrow branch filters, matched filter, detector prefilter, AGC start gain, Gardner slope.

It writes rtl/gen/hhb_tim_farrow_coef.vh, rtl/gen/hhb_tim_mf_coef.vh,
rtl/gen/hhb_tim_prefilter_coef.vh and rtl/gen/hhb_tim_agc_tables.vh. A
bit-accurate model imports farrow_table(), mf_table(), prefilter_table(),
agc_log_table(), agc_exp_table() and gardner_slope().
"""

import functools
import os

import numpy as np
from scipy import optimize

ROLL_OFF = 0.2
FARROW_TAPS = 8
FARROW_HALF = FARROW_TAPS // 2
FARROW_ORDER = 3
FARROW_BAND = 0.3
FARROW_COEF_W = 15
FARROW_COEF_FRAC = 13
MF_HALF = 12
MF_COEF_W = 14
MF_COEF_FRAC = 13
MF_RIDGE = 0.1
PREFILTER_HALF = 2
PREFILTER_COEF_W = 16
PREFILTER_FRAC = 12
PREFILTER_SYMBOLS = 1 << 16
PREFILTER_BLOCK = 256
AGC_LOG_BITS = 4
AGC_LOG_W = 4
AGC_EXP_BITS = 5
AGC_EXP_W = 16


def rrc(t, alpha=ROLL_OFF):
    # unit-energy root-raised-cosine pulse, t in symbols
    t = np.atleast_1d(np.asarray(t, dtype=float))
    out = np.empty_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            out[i] = 1.0 - alpha + 4.0 * alpha / np.pi
        elif abs(abs(x) - 1.0 / (4.0 * alpha)) < 1e-9:
            out[i] = alpha / np.sqrt(2.0) * (
                (1.0 + 2.0 / np.pi) * np.sin(np.pi / (4.0 * alpha))
                + (1.0 - 2.0 / np.pi) * np.cos(np.pi / (4.0 * alpha)))
        else:
            out[i] = (np.sin(np.pi * x * (1.0 - alpha))
                      + 4.0 * alpha * x * np.cos(np.pi * x * (1.0 + alpha))) / (
                          np.pi * x * (1.0 - (4.0 * alpha * x) ** 2))
    return out


def farrow_taps():
    # sample offsets relative to floor(t), oldest first
    return np.arange(-(FARROW_TAPS // 2 - 1), FARROW_TAPS // 2 + 1)


def _farrow_unfold(half):
    # branch p is symmetric about the window centre for even p, antisymmetric for odd p
    full = np.zeros((FARROW_ORDER + 1, FARROW_TAPS), dtype=half.dtype)
    for p in range(FARROW_ORDER + 1):
        full[p, FARROW_HALF:] = half[p]
        full[p, :FARROW_HALF] = ((-1) ** p * half[p])[::-1]
    return full


def _farrow_design():
    offsets = farrow_taps()
    freqs = np.linspace(-FARROW_BAND, FARROW_BAND, 121)
    mus = np.linspace(0.0, 1.0, 65)
    rows = []
    target = []
    for f in freqs:
        phasor = np.exp(2j * np.pi * f * offsets)
        pairs = [phasor[FARROW_HALF:] + (-1) ** p * phasor[FARROW_HALF - 1::-1]
                 for p in range(FARROW_ORDER + 1)]
        for mu in mus:
            rows.append(np.concatenate([(mu - 0.5) ** p * pairs[p] for p in range(FARROW_ORDER + 1)]))
            target.append(np.exp(2j * np.pi * f * mu))
    a = np.array(rows)
    b = np.array(target)
    a_real = np.vstack([a.real, a.imag])
    b_real = np.concatenate([b.real, b.imag])
    weight = np.ones(len(b_real))
    # iteratively reweighted least squares towards the minimax fit
    for _ in range(30):
        coef, *_ = np.linalg.lstsq(a_real * weight[:, None], b_real * weight, rcond=None)
        err = np.abs(a @ coef - b)
        err2 = np.concatenate([err, err])
        weight = weight * np.sqrt(err2 / err2.max()) + 1e-9
        weight /= weight.max()
    return coef.reshape(FARROW_ORDER + 1, FARROW_HALF)


@functools.lru_cache(maxsize=None)
def farrow_half():
    """Integer branch coefficients c[p][4 + i] for i = 0..3, LSB 2^-13, the newer half of each branch."""
    return np.round(_farrow_design() * 2 ** FARROW_COEF_FRAC).astype(np.int64)


def farrow_table():
    """Integer branch coefficients c[p][i], LSB 2^-13, p = power of mu - 1/2, i = tap (oldest first)."""
    return _farrow_unfold(farrow_half())


def farrow_error_db(coef=None):
    """Largest interpolation error over |f| < FARROW_BAND cycles per sample and mu in [0, 1)."""
    if coef is None:
        coef = farrow_table() / 2.0 ** FARROW_COEF_FRAC
    offsets = farrow_taps()
    worst = 0.0
    mus = np.linspace(0.0, 1.0, 257, endpoint=False)
    for f in np.linspace(-FARROW_BAND, FARROW_BAND, 241):
        branch = coef @ np.exp(2j * np.pi * f * offsets)
        resp = sum(branch[p] * (mus - 0.5) ** p for p in range(FARROW_ORDER + 1))
        worst = max(worst, np.abs(resp - np.exp(2j * np.pi * f * mus)).max())
    return 20.0 * np.log10(worst)


def _mf_design():
    taps = np.arange(-MF_HALF, MF_HALF + 1)
    nominal = rrc(taps / 2.0) / 2.0
    lags = np.arange(-40, 41)
    resp = np.array([rrc(taps / 2.0 - k) for k in lags])
    unit = (lags == 0).astype(float)
    # ridge fit of the combined response to a Nyquist pulse, close to the matched taps
    a = np.vstack([resp, np.sqrt(MF_RIDGE) * np.eye(len(taps))])
    b = np.concatenate([unit, np.sqrt(MF_RIDGE) * nominal])
    h, *_ = np.linalg.lstsq(a, b, rcond=None)
    h /= (resp @ h)[lags == 0][0]
    return h


def mf_table():
    """Integer matched-filter taps h[n] for n = -12..12, LSB 2^-13, symmetric."""
    h = _mf_design()
    h = 0.5 * (h + h[::-1])
    return np.round(h * 2 ** MF_COEF_FRAC).astype(np.int64)


def mf_isi_db(taps=None):
    if taps is None:
        taps = mf_table() / 2.0 ** MF_COEF_FRAC
    offsets = np.arange(-MF_HALF, MF_HALF + 1)
    lags = np.arange(-40, 41)
    resp = np.array([np.sum(taps * rrc(offsets / 2.0 - k)) for k in lags])
    peak = resp[lags == 0][0]
    return 10.0 * np.log10((np.sum(resp ** 2) - peak ** 2) / peak ** 2), peak


def agc_log_table():
    """M[f] = round(16 log2(1 + f / 16)), the fraction of the AGC power logarithm."""
    size = 1 << AGC_LOG_BITS
    return [int(round(size * np.log2(1.0 + f / size))) for f in range(size)]


def agc_exp_table():
    """E[r] = round(2^(15 + r / 32)), the mantissa of the AGC start gain."""
    size = 1 << AGC_EXP_BITS
    return [int(round(2.0 ** (AGC_EXP_W - 1 + r / size))) for r in range(size)]


def _mf_pulse(t):
    """Matched-filter output for one unit symbol at time t in symbols."""
    taps = mf_table() / 2.0 ** MF_COEF_FRAC
    offsets = np.arange(-MF_HALF, MF_HALF + 1)
    return np.array([np.sum(taps * rrc(offsets / 2.0 + x)) for x in np.atleast_1d(t)])


def _prefiltered_pulse(t, prefilter):
    """Pulse at the detector input, prefilter taps at half-symbol spacing."""
    half = (len(prefilter) - 1) // 2
    t = np.atleast_1d(np.asarray(t, dtype=float))
    return sum(c * _mf_pulse(t + (i - half) / 2.0) for i, c in enumerate(prefilter))


def _slope(prefilter):
    lags = np.arange(-30, 31)

    def mean_error(late):
        pulse = _prefiltered_pulse(np.concatenate([late - 1 - lags, late - lags, late - 0.5 - lags]),
                                   prefilter).reshape(3, -1)
        return np.sum((pulse[0] - pulse[1]) * pulse[2])

    step = 1e-3
    return -(mean_error(step) - mean_error(-step)) / (2 * step)


def gardner_slope():
    """Mean detector output per symbol of early timing, per unit on-time power."""
    return _slope([1.0])


def _self_noise(prefilter):
    """Detector self-noise density at zero frequency over the squared slope, QPSK, no noise."""
    rng = np.random.default_rng(1)
    count = PREFILTER_SYMBOLS
    symbols = (rng.choice([-1.0, 1.0], count) + 1j * rng.choice([-1.0, 1.0], count)) / np.sqrt(2.0)
    upsampled = np.zeros(2 * count, complex)
    upsampled[0::2] = symbols
    span = np.arange(-60, 61)
    y = np.convolve(upsampled, _prefiltered_pulse(span / 2.0, prefilter), mode="same")
    ontime = y[0::2]
    middle = y[1::2]
    error = np.real((ontime[:-1] - ontime[1:]) * np.conj(middle[:-1]))[64:-64]
    blocks = error[:len(error) // PREFILTER_BLOCK * PREFILTER_BLOCK].reshape(-1, PREFILTER_BLOCK)
    return np.var(blocks.mean(axis=1)) * PREFILTER_BLOCK / _slope(prefilter) ** 2


@functools.lru_cache(maxsize=None)
def prefilter_table():
    """Detector prefilter taps for offsets -2..2 half symbols, LSB 2^-12, symmetric.

    The shape minimizes the self-noise of the Gardner detector at zero
    frequency, and the scale gives the detector the slope of the
    unfiltered one, so the loop gains need no change.
    """
    def cost(outer):
        shape = np.concatenate([outer[::-1], [1.0], outer])
        return np.log(_self_noise(shape))

    best = optimize.minimize(cost, [-0.8, 0.3], method="Nelder-Mead",
                             options={"xatol": 1e-4, "fatol": 1e-5, "maxiter": 400})
    shape = np.concatenate([best.x[::-1], [1.0], best.x])
    shape *= np.sqrt(gardner_slope() / _slope(shape))
    return tuple(int(c) for c in np.round(shape * 2 ** PREFILTER_FRAC))


def prefilter_slope():
    """Slope of the prefiltered detector with the quantized taps."""
    return _slope(np.array(prefilter_table()) / 2.0 ** PREFILTER_FRAC)


def _hex(value, width):
    return "%d'h%0*x" % (width, (width + 3) // 4, int(value) & ((1 << width) - 1))


def write_prefilter(folder):
    taps = prefilter_table()
    half = [_hex(taps[PREFILTER_HALF + i], PREFILTER_COEF_W) for i in range(PREFILTER_HALF + 1)]
    lines = [
        "// generated by rtl/gen/gen_tim_tables.py, do not edit",
        "// tap at distance i from the centre at bits [i * PREFILTER_COEF_W +: PREFILTER_COEF_W]",
        "localparam integer PREFILTER_HALF = %d;" % PREFILTER_HALF,
        "localparam integer PREFILTER_COEF_W = %d;" % PREFILTER_COEF_W,
        "localparam [%d:0] PREFILTER_COEF = {" % (len(half) * PREFILTER_COEF_W - 1),
        ",\n".join("    " + x for x in reversed(half)),
        "};",
    ]
    with open(os.path.join(folder, "hhb_tim_prefilter_coef.vh"), "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")


def write_tables(folder):
    farrow = farrow_half()
    mf = mf_table()
    head = "// generated by rtl/gen/gen_tim_tables.py, do not edit"
    flat = []
    for p in range(FARROW_ORDER + 1):
        for i in range(FARROW_HALF):
            flat.append(_hex(farrow[p][i], FARROW_COEF_W))
    lines = [
        head,
        "// branch p, tap 4 + i at bits [(p * FARROW_HALF + i) * FARROW_COEF_W +: FARROW_COEF_W],",
        "// tap 3 - i is the same for even p and negated for odd p",
        "localparam integer FARROW_HALF = %d;" % FARROW_HALF,
        "localparam integer FARROW_COEF_W = %d;" % FARROW_COEF_W,
        "localparam [%d:0] FARROW_COEF = {" % (len(flat) * FARROW_COEF_W - 1),
        ",\n".join("    " + x for x in reversed(flat)),
        "};",
    ]
    with open(os.path.join(folder, "hhb_tim_farrow_coef.vh"), "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    half = [_hex(mf[MF_HALF + i], MF_COEF_W) for i in range(MF_HALF + 1)]
    lines = [
        head,
        "// tap at distance i from the centre at bits [i * MF_COEF_W +: MF_COEF_W]",
        "localparam integer MF_HALF = %d;" % MF_HALF,
        "localparam integer MF_COEF_W = %d;" % MF_COEF_W,
        "localparam [%d:0] MF_COEF = {" % (len(half) * MF_COEF_W - 1),
        ",\n".join("    " + x for x in reversed(half)),
        "};",
    ]
    with open(os.path.join(folder, "hhb_tim_mf_coef.vh"), "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    write_prefilter(folder)
    log = [_hex(m, AGC_LOG_W) for m in agc_log_table()]
    exp = [_hex(e, AGC_EXP_W) for e in agc_exp_table()]
    lines = [
        head,
        "// entry f at bits [f * AGC_LOG_W +: AGC_LOG_W], entry r at bits [r * AGC_EXP_W +: AGC_EXP_W]",
        "localparam integer AGC_LOG_W = %d;" % AGC_LOG_W,
        "localparam integer AGC_EXP_W = %d;" % AGC_EXP_W,
        "localparam [%d:0] AGC_LOG = {" % (len(log) * AGC_LOG_W - 1),
        ",\n".join("    " + x for x in reversed(log)),
        "};",
        "localparam [%d:0] AGC_EXP = {" % (len(exp) * AGC_EXP_W - 1),
        ",\n".join("    " + x for x in reversed(exp)),
        "};",
    ]
    with open(os.path.join(folder, "hhb_tim_agc_tables.vh"), "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    write_tables(here)
    farrow = farrow_table()
    print("farrow max |c| %.4f, error %.2f dB" % (np.abs(farrow).max() / 2.0 ** FARROW_COEF_FRAC,
                                                 farrow_error_db()))
    print("farrow branch bound", np.abs(farrow).sum(axis=1) / 2.0 ** FARROW_COEF_FRAC)
    print("farrow branches")
    print(farrow)
    isi, peak = mf_isi_db()
    print("mf isi %.2f dB, peak %.7f" % (isi, peak))
    print("mf taps", mf_table()[MF_HALF:])
    print("agc log", agc_log_table())
    print("agc exp", agc_exp_table())
    print("gardner slope %.5f" % gardner_slope())
    print("prefilter taps", prefilter_table(), "slope %.5f" % prefilter_slope())


if __name__ == "__main__":
    main()
