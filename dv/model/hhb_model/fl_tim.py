"""Double-precision pass 2 of hhb_tim, written from the timing chapter.

Every stage keeps the structure, delays and gains of the chapter but none of
its rounding, saturation or word widths, so a difference against the
bit-accurate model is due to the arithmetic and not to the algorithm.
"""

import os
import re
import sys

import numpy as np

GEN_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl", "gen")
if GEN_DIR not in sys.path:
    sys.path.insert(0, GEN_DIR)

import gen_gain_table  # noqa: E402
import gen_tim_tables  # noqa: E402

from . import fx_ctl  # noqa: E402

REPLAY_LEAD = 8
LOOP_DELAY = 8
STEP_LAG = 7
AGC_DELAY = 8
AGC_MEASURE = 8
AGC_START = REPLAY_LEAD + AGC_MEASURE + AGC_DELAY
DETECTOR_START = AGC_START + 2
MF_HALF = 12
PREFILTER_HALF = 2
FIRST_INTERPOLANT = -(MF_HALF + PREFILTER_HALF)
PREFILTER = (4145, -9756, 12719, -9756, 4145)
PREFILTER_LSB = 2.0**-12
FARROW_LSB = 2.0**-13
MF_LSB = 2.0**-13

# bounds of the chapter in real units
V_BOUND = 0.5
INTEGRAL_BOUND = 1374389535 * 2.0**-38
GAIN_MIN = 2.0**-4
GAIN_MAX = (2**20 - 1) * 2.0**-12
KD_SLOPE = 2496.0 / 4096.0

SINC_HALF = 16
SINC_BETA = 9.0


def loop_gains(bnts, damping, target=16384, agc_bnts=0.005):
    """Real loop gains from the register settings, by the control chapter's formulas.

    K1 and K2 include 1/Kd as the calculator sets them, with the correction
    factors of the committed tables. Returns k1, k2 (per unit detector
    output), the AGC coefficient on (T - p) and the detector gain.
    """
    b_code = int(round(bnts * 65536))
    z_code = int(round(damping * 16384))
    b = b_code * 2.0**-16
    z = z_code * 2.0**-14
    theta = b / (z + 1.0 / (4.0 * z))
    den = 1.0 + 2.0 * z * theta + theta * theta
    factor = fx_ctl.timing_correction_table()[gen_gain_table.table_index(b_code, z_code)] * 2.0**-15
    kd = KD_SLOPE * target * 2.0**-16
    k1 = 4.0 * z * theta * factor / (den * kd)
    k2 = 4.0 * theta * theta * factor * factor / (den * kd)

    a_code = int(round(agc_bnts * 65536))
    a = a_code * 2.0**-16
    agc_factor = fx_ctl.agc_correction_table()[gen_gain_table.agc_index(a_code)] * 2.0**-15
    agc_k = agc_factor * 2.0 * a / (1.0 + 2.0 * a) / (target * 2.0**-16)
    return {"k1": k1, "k2": k2, "agc_k": agc_k, "kd": kd,
            "target": target * 2.0**-16, "floor": 16 * 2.0**-24}


def job_gains(job):
    """Real gains of the integer job fields, for a run with the gains of a job."""
    target = job["agc_target"] * 2.0**-16
    return {"k1": job["tim_k1"] * 2.0**-16, "k2": job["tim_k2"] * 2.0**-22,
            "agc_k": job["agc_k"] * 2.0**-14, "kd": KD_SLOPE * target,
            "target": target, "floor": job["agc_floor"] * 2.0**-24}


def committed_table(name):
    """Signed entries of a committed coefficient include, lowest bits first."""
    with open(os.path.join(GEN_DIR, "hhb_tim_%s_coef.vh" % name.lower()), encoding="ascii") as handle:
        text = handle.read()
    body = re.search(r"%s_COEF = \{(.*?)\};" % name, text, re.S).group(1)
    values = []
    for width, digits in re.findall(r"(\d+)'h([0-9a-fA-F]+)", body):
        value = int(digits, 16)
        values.append(value - (1 << int(width)) if value >> (int(width) - 1) else value)
    return values[::-1]


def farrow_branches():
    """Branch filters c[p][i] for samples m - 3 + i, in real units."""
    newer = np.array(committed_table("FARROW"), dtype=float).reshape(4, 4) * FARROW_LSB
    return np.array([np.concatenate([(-1) ** p * newer[p][::-1], newer[p]]) for p in range(4)])


class FarrowInterpolator:
    """Cubic Farrow on the committed branch filters, evaluated without rounding."""

    half = 4

    def __init__(self):
        self.branches = farrow_branches()

    def __call__(self, window, mu):
        values = self.branches @ window
        t = mu - 0.5
        return values[0] + t * (values[1] + t * (values[2] + t * values[3]))


class SincInterpolator:
    """Kaiser-windowed sinc evaluated at the exact fractional position."""

    half = SINC_HALF

    def __init__(self):
        self.offsets = np.arange(-SINC_HALF + 1, SINC_HALF + 1)

    def __call__(self, window, mu):
        t = self.offsets - mu
        taper = np.i0(SINC_BETA * np.sqrt(np.maximum(1.0 - (t / SINC_HALF) ** 2, 0.0)))
        return (np.sinc(t) * taper / np.i0(SINC_BETA)) @ window


def matched_taps(kind="table"):
    """Matched-filter taps for n = -12..12, committed or the plain halved RRC."""
    if kind == "table":
        half = np.array(committed_table("MF"), dtype=float) * MF_LSB
        return np.concatenate([half[:0:-1], half])
    n = np.arange(-MF_HALF, MF_HALF + 1)
    return gen_tim_tables.rrc(n / 2.0) / 2.0


def replay_start(step, pos, frac):
    """Position of interpolant -14 in buffered samples, from the unique-word answer."""
    rf = step * 2.0**-22
    uw_time = (pos + frac * 2.0**-16) * rf
    return uw_time + FIRST_INTERPOLANT * rf - 2 * REPLAY_LEAD * rf


def pass2(x, step, start, gains, interpolator="farrow", matched="table"):
    """Timing recovery of one burst in double precision.

    x holds the burst's buffered samples as complex values (Q1.15 read as
    fractions), step the job's STEP, start the position of interpolant -14
    (see replay_start) and gains a dict of loop_gains or job_gains.
    interpolator is "farrow" for the committed branch filters or "sinc" for
    an ideal one, matched is "table" for the committed taps or "rrc".

    Returns a dict of per-symbol arrays: symbols (unscaled on-time matched
    outputs, the forwarded stream), error (detector output), v (PI output),
    integral, position (on-time position in buffered samples), base and mu
    (window base and fractional interval of the on-time interpolant),
    advance (base change from the previous on-time interpolant) and gain,
    and the rate offset.  error, v and integral hold one value fewer than
    symbols, because the last symbol's detector output is never formed.
    """
    x = np.asarray(x, dtype=complex)
    length = len(x)
    rf = step * 2.0**-22
    interp = FarrowInterpolator() if interpolator == "farrow" else SincInterpolator()
    offsets = np.arange(-interp.half + 1, interp.half + 1)
    h = matched_taps(matched)
    pre = np.array(PREFILTER, dtype=float) * PREFILTER_LSB
    k1, k2 = gains["k1"], gains["k2"]
    agc_k, target, floor = gains["agc_k"], gains["target"], gains["floor"]

    # z and q hold interpolant j at index j + 14, y, u and f at j + 2, the rest symbol s at s
    z = []
    q = []
    y = []
    u = []
    f = []
    gain = []
    change = []
    errors = []
    outputs = []
    integrals = []
    level = 0.0
    start_gain = GAIN_MAX
    integral = 0.0
    last = None
    j = FIRST_INTERPOLANT
    position = start
    while last is None or j <= 2 * last + MF_HALF:
        # interpolant
        s = j // 2
        if j > FIRST_INTERPOLANT:
            late = s - LOOP_DELAY - STEP_LAG
            position += rf * (1.0 + (outputs[late] if late >= 0 else 0.0))
        q.append(position)
        base = int(np.floor(position))
        index = base + offsets
        inside = (index >= 0) & (index < length)
        window = np.where(inside, x[np.clip(index, 0, max(length - 1, 0))], 0.0)
        z.append(interp(window, position - base))
        if last is None and j % 2 == 0 and s >= REPLAY_LEAD and base >= length:
            last = s - 1

        # matched filter
        n = j - MF_HALF
        if n < -PREFILTER_HALF:
            j += 1
            continue
        y.append(h @ np.array(z[n - MF_HALF - FIRST_INTERPOLANT:n + MF_HALF - FIRST_INTERPOLANT + 1]))
        value = y[-1]
        t = n // 2

        # AGC
        if n % 2 == 0 and t >= 0:
            if REPLAY_LEAD <= t < REPLAY_LEAD + AGC_MEASURE:
                level += abs(value) ** 2
                if t == REPLAY_LEAD + AGC_MEASURE - 1:
                    mean = level / AGC_MEASURE
                    start_gain = GAIN_MAX if mean == 0.0 else \
                        min(max(np.sqrt(target / mean), GAIN_MIN), GAIN_MAX)
            if t < AGC_START:
                gain.append(0.0)
            elif t <= AGC_START + AGC_DELAY:
                gain.append(start_gain)
            else:
                gain.append(min(max(gain[t - 1] + change[t - 1 - AGC_DELAY], GAIN_MIN), GAIN_MAX))
            scaled = value * gain[t]
            hold = abs(value) ** 2 < floor or t < AGC_START
            change.append(0.0 if hold else gain[t] * agc_k * (target - abs(scaled) ** 2))
        else:
            scaled = value * (gain[t] if t >= 0 else 0.0)
        u.append(scaled)

        # prefilter, u_j = 0 before j = -2
        m = n - PREFILTER_HALF
        if m >= -PREFILTER_HALF:
            taps = u[max(m, 0):m + 2 * PREFILTER_HALF + 1]
            f.append(pre[len(pre) - len(taps):] @ np.array(taps))

        # Gardner detector and PI loop
        if m >= 0 and m % 2 == 0:
            symbol = m // 2
            a, mid, b = f[m - 2 + PREFILTER_HALF:m + 1 + PREFILTER_HALF]
            error = np.real((a - b) * np.conj(mid)) if symbol >= DETECTOR_START else 0.0
            errors.append(error)
            outputs.append(min(max(k1 * error + integral, -V_BOUND), V_BOUND))
            integral = min(max(integral + k2 * error, -INTEGRAL_BOUND), INTEGRAL_BOUND)
            integrals.append(integral)
        j += 1

    count = last + 1
    symbols = np.array(y[PREFILTER_HALF:PREFILTER_HALF + 2 * count:2])
    positions = np.array(q[-FIRST_INTERPOLANT:-FIRST_INTERPOLANT + 2 * count:2])
    bases = np.floor(positions).astype(np.int64)
    return {
        "symbols": symbols,
        "error": np.array(errors[:count - 1]),
        "v": np.array(outputs[:count - 1]),
        "integral": np.array(integrals[:count - 1]),
        "position": positions,
        "base": bases,
        "mu": positions - bases,
        "advance": np.diff(bases, prepend=bases[0]),
        "gain": np.array(gain[:count]),
        "rate": integrals[count - 2] if count >= 2 else 0.0,
    }


def run_burst(job, words, answer, gains=None, **options):
    """Pass 2 of one buffered burst from the resampler stream, with hhb_acq's answer.

    words are the burst's DATA words out of hhb_rsmp, answer (found, pos,
    frac) as the unit receives it. The gains are the job's unless given.
    """
    from . import fx_tim

    if not answer or not answer[0]:
        return None
    xi, xq = fx_tim.unpack(words)
    x = (np.asarray(xi, dtype=float) + 1j * np.asarray(xq, dtype=float)) * 2.0**-15
    start = replay_start(job["step"], answer[1], answer[2])
    return pass2(x, job["step"], start, gains or job_gains(job), **options)
