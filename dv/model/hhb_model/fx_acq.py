"""Bit-accurate model of hhb_acq: unique-word search and burst estimates."""

import functools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "..", "..", "rtl", "gen"))
import gen_acq_tables  # noqa: E402

KIND_DATA, KIND_SOB, KIND_EOB, KIND_SOR, KIND_CWE, KIND_EOP = range(6)
REPLAY_LEAD = 8
CONFIRM = 4
SPAN_MIN = 32
WINDOW_EXTRA = 32
GAIN_FIX = 39797
LAGS = 8
DIV_MAX = 65535
ANGLE_BITS = 24


@functools.lru_cache(maxsize=None)
def tables():
    return {
        "sinq": gen_acq_tables.sine_quarter(),
        "atan": gen_acq_tables.atan_table(),
        "bias": gen_acq_tables.bias_table(),
        "amp": gen_acq_tables.amp_scale_table(),
        "freq": gen_acq_tables.freq_scale_table(),
    }


def divide(a, b):
    """Restoring divider: min(65535, floor(a / b)) for a, b >= 0."""
    if b == 0:
        return DIV_MAX
    return min(DIV_MAX, a // b)


def cordic(x, y, steps):
    """Vectoring CORDIC with two guard bits, returns (magnitude, angle)."""
    atan = tables()["atan"]
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 23
    x <<= 2
    y <<= 2
    for i in range(steps):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + atan[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - atan[i]
    z &= (1 << ANGLE_BITS) - 1
    if z >> (ANGLE_BITS - 1):
        z -= 1 << ANGLE_BITS
    return x >> 2, z


def gainfix(magnitude):
    return (magnitude * GAIN_FIX + (1 << 15)) >> 16


def sine(t):
    table = tables()["sinq"]
    half = t >> 8
    a = t & 255
    if half == 0:
        return table[a]
    if half == 1:
        return table[256 - a]
    if half == 2:
        return -table[a]
    return -table[256 - a]


def signed16(word):
    word &= 0xFFFF
    return word - ((word & 0x8000) << 1)


def uw_bits(job):
    length = job["uw_len"] + 1
    return [(job["uw"] >> k) & 1 for k in range(length)]


# pass 1


def search(job, samples):
    """Search outcome of one burst over its pass-1 samples (I, Q) pairs.

    Returns None when the samples end before an outcome, otherwise a dict
    with found, pos, frac and metric.
    """
    bits = uw_bits(job)
    length = len(bits)
    window = job["search"] + 1
    threshold = job["uw_thr"]
    count = len(samples)
    if length == 1:
        last_sample = 2 * window + WINDOW_EXTRA + 2 * (length - 1)
        if count > last_sample:
            return {"found": 0, "pos": 0, "frac": 0, "metric": 0,
                    "needed": last_sample + 1}
        return None
    signs = [1 if bits[i] == bits[i - 1] else -1 for i in range(1, length)]

    def sample(n):
        return samples[n] if 0 <= n < count else (0, 0)

    diff = []
    power = []
    for n in range(count):
        i_now, q_now = samples[n]
        i_old, q_old = sample(n - 2)
        dr = i_now * i_old + q_now * q_old
        di = q_now * i_old - i_now * q_old
        diff.append(((dr + (1 << 7)) >> 8, (di + (1 << 7)) >> 8))
        power.append((i_now * i_now + q_now * q_now + (1 << 7)) >> 8)

    metric_cache = {}

    def metric(n):
        if n < 0:
            return 0, 0
        if n not in metric_cache:
            c_re = 0
            c_im = 0
            energy = 0
            for i in range(1, length):
                k = n - 2 * (length - 1 - i)
                if k >= 0:
                    c_re += signs[i - 1] * diff[k][0]
                    c_im += signs[i - 1] * diff[k][1]
                    energy += power[k]
                k2 = n - 2 * (length - i)
                if k2 >= 0:
                    energy += power[k2]
            magnitude, _ = cordic(c_re, c_im, 16)
            metric_cache[n] = (gainfix(magnitude), energy)
        return metric_cache[n]

    last_candidate = 2 * window + WINDOW_EXTRA + 2 * (length - 1)
    for n in range(min(count, last_candidate + 1)):
        if n - 2 * (length - 1) < 0:
            continue
        value, energy = metric(n)
        if value > 0 and (value << 17) >= threshold * energy:
            span = max(2 * (length - 1), SPAN_MIN)
            span_end = min(n + span, last_candidate) + CONFIRM
            if span_end + 1 >= count:
                return None
            peak = n
            best = value
            for k in range(n + 1, span_end + 1):
                if metric(k)[0] > best:
                    best = metric(k)[0]
                    peak = k
            result = _found(peak, metric, length)
            result["needed"] = span_end + 2
            return result
    if count > last_candidate:
        return {"found": 0, "pos": 0, "frac": 0, "metric": 0,
                "needed": last_candidate + 1}
    return None


def _found(peak, metric, length):
    m0, energy = metric(peak)
    minus = metric(peak - 1)[0]
    plus = metric(peak + 1)[0]
    num = plus - minus
    den = 2 * m0 - minus - plus
    if num == 0:
        q = 0
    elif den <= abs(num):
        q = 32768
    else:
        q = divide(abs(num) << 15, den)
    bias = tables()["bias"]
    k = q >> 9
    f = q & 511
    k1 = min(k + 1, 64)
    corr = bias[k] + (((bias[k1] - bias[k]) * f) >> 9)
    base = peak - 2 * (length - 1)
    if num >= 0 or corr == 0:
        pos, frac = base, corr
    elif base == 0:
        pos, frac = 0, 0
    else:
        pos, frac = base - 1, 65536 - corr
    uw_metric = DIV_MAX if energy == 0 else divide(m0 << 17, energy)
    return {"found": 1, "pos": pos, "frac": frac, "metric": uw_metric,
            "peak": peak}


# pass 2


def estimate(job, uw_symbols):
    """Frequency, phase, amplitude and SNR from the L unique-word symbols."""
    bits = uw_bits(job)
    length = len(bits)
    r = []
    for k in range(length):
        i_value, q_value = uw_symbols[k] if k < len(uw_symbols) else (0, 0)
        sign = 1 - 2 * bits[k]
        r.append((sign * (i_value + q_value), sign * (q_value - i_value)))

    lags = min(LAGS, length - 1)
    if lags == 0:
        freq = 0
    else:
        s_re = 0
        s_im = 0
        for k in range(1, length):
            # lags m and N+1-m pair with the same number of symbols
            taps = range(max(1, lags + 1 - k), min(lags, k) + 1)
            if not taps:
                continue
            b_re = sum(r[k - m][0] for m in taps)
            b_im = sum(r[k - m][1] for m in taps)
            gr = r[k][0] * b_re + r[k][1] * b_im
            gi = r[k][1] * b_re - r[k][0] * b_im
            s_re += (gr + (1 << 7)) >> 8
            s_im += (gi + (1 << 7)) >> 8
        _, angle = cordic(s_re, s_im, 20)
        scale = tables()["freq"][lags - 1]
        freq = min(max((angle * scale + (1 << 30)) >> 31, -32768), 32767)

    y_re = 0
    y_im = 0
    energy = 0
    for k in range(length):
        t = ((((k * freq) % (1 << 16)) + 32) >> 6) % 1024
        c = sine((t + 256) % 1024)
        s = sine(t)
        re, im = r[k]
        y_re += (re * c + im * s + (1 << 14)) >> 15
        y_im += (im * c - re * s + (1 << 14)) >> 15
        energy += re * re + im * im

    magnitude, theta = cordic(y_re, y_im, 20)
    ym = gainfix(magnitude)
    p24 = (theta + 256 * length * freq) % (1 << 24)
    phase = signed16(((p24 + 128) >> 8) % (1 << 16))
    a8 = (ym * tables()["amp"][length - 1] + (1 << 15)) >> 16
    amp = min(DIV_MAX, (a8 + 128) >> 8)
    inv_amp = DIV_MAX if a8 == 0 else divide((1 << 33) + a8, 2 * a8)
    ysq = ym * ym
    variance = length * energy - ysq
    snr = DIV_MAX if variance <= 0 else divide(ysq << 8, variance)
    return {"freq_coarse": freq, "phase": phase, "amp": amp,
            "inv_amp": inv_amp, "snr": snr}


# per-burst sequencing


def split_bursts(stream):
    """Per burst: tag, pass-1 samples, whether SOR came, pass-2 samples."""
    bursts = []
    current = None
    for kind, data in stream:
        if kind == KIND_SOB:
            current = {"tag": data & 0xFFFF, "pass1": [], "sor": False,
                       "pass2": []}
        elif kind == KIND_SOR:
            current["sor"] = True
        elif kind == KIND_EOB:
            bursts.append(current)
            current = None
        elif kind == KIND_DATA and current is not None:
            value = (signed16(data), signed16(data >> 16))
            current["pass2" if current["sor"] else "pass1"].append(value)
    return bursts


def _frac_field(frac):
    """UW_FRAC as the job model's signed 16-bit field."""
    return frac - 65536 if frac >= 32768 else frac


def process(job, burst):
    """Answer, output job and symbol values of one burst."""
    out = dict(job)
    symbols = []
    empty = not burst["pass1"] and not burst["sor"]
    if empty:
        return None, out, symbols
    result = search(job, burst["pass1"])
    # a burst whose samples end before an outcome is answered not found
    answer = (0, 0, 0)
    if result is not None:
        answer = (result["found"], result["pos"] & 0xFFFF, result["frac"])
    if result is None or not result["found"]:
        for name in ("uw_metric", "uw_pos", "uw_frac"):
            out[name] = 0
        out["no_uw"] = 1
        return answer, out, symbols
    out["uw_metric"] = result["metric"]
    out["uw_pos"] = result["pos"] & 0xFFFF
    out["uw_frac"] = _frac_field(result["frac"])
    if not burst["sor"]:
        out["no_uw"] = 1
        return answer, out, symbols
    out["no_uw"] = 0
    length = job["uw_len"] + 1
    replay = burst["pass2"]
    uw = replay[REPLAY_LEAD:REPLAY_LEAD + length]
    out.update(estimate(job, uw))
    symbols = replay[REPLAY_LEAD + length:]
    return answer, out, symbols


def run(jobs, stream_in):
    """Answers, jobs and symbol stream of every burst.

    Returns (jobs_out, stream_out, answers) with answers as (found, pos,
    frac) or None per burst.
    """
    bursts = split_bursts(stream_in)
    jobs_out = []
    stream_out = []
    answers = []
    for job, burst in zip(jobs, bursts):
        answer, out, symbols = process(job, burst)
        answers.append(answer)
        jobs_out.append(out)
        stream_out.append((KIND_SOB, job["tag"]))
        stream_out.extend((KIND_DATA, ((q & 0xFFFF) << 16) | (i & 0xFFFF))
                          for i, q in symbols)
        stream_out.append((KIND_EOB, job["tag"]))
    return jobs_out, stream_out, answers
