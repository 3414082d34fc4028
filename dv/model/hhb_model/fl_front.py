"""Floating-point front end with the structure and constants of the bit-accurate one."""

import numpy as np

from . import fx_acq, fx_rsmp, fx_tim

REPLAY_LEAD = 8
LOOP_DELAY = 8
AGC_DELAY = 8
MF_HALF = 12
LAGS = 8
CONFIRM = 4
CONFIRM_MIN = 32
WINDOW_EXTRA = 32


def resample(x, r, hb):
    """Decimating chain of hhb_rsmp without rounding, unity DC gain."""
    x = np.asarray(x, dtype=complex)
    if len(x) == 0:
        return x
    tables = fx_rsmp.tables()
    if r >= 2:
        full = np.convolve(x, fx_rsmp.cic_box(r)) / float(r ** 4)
        count = (len(x) + 4 * r - 4) // r
        v = full[r * np.arange(count) + r - 1]
        q = np.convolve(v, np.array(tables["droop"][r]) / 2.0 ** 14)
    else:
        q = x
        if len(q) % 2:
            q = np.concatenate([q, [0.0]])
    taps = np.array(tables["halfband"]) / 2.0 ** 16
    for _ in range(hb):
        count = (len(q) + 18) // 2
        full = np.concatenate([np.convolve(q, taps), [0.0, 0.0]])
        q = full[2 * np.arange(count) + 1]
    return q


def interpolate(x, q):
    """Farrow interpolants at positions q in samples, float coefficients."""
    coef = np.array(fx_tim.farrow(), dtype=float) / 2.0 ** 16
    q = np.atleast_1d(np.asarray(q, dtype=float))
    base = np.floor(q).astype(np.int64)
    mu = q - base
    out = np.zeros(len(q), complex)
    for tap in range(8):
        index = base - 3 + tap
        inside = (index >= 0) & (index < len(x))
        values = np.where(inside, x[np.clip(index, 0, max(len(x) - 1, 0))], 0.0)
        weight = coef[0][tap] + mu * (coef[1][tap] + mu * (coef[2][tap] + mu * coef[3][tap]))
        out += weight * values
    return out


def matched_filter(z):
    taps = np.array(fx_tim.matched(), dtype=float) / 2.0 ** 17
    return np.convolve(z, taps[::-1], mode="valid")


def pass1(x, rf):
    count = int(np.ceil(len(x) / rf))
    j = np.arange(-MF_HALF, count + MF_HALF)
    return matched_filter(interpolate(x, j * rf))


def search(y, bits, window, threshold):
    """First crossing, confirmed peak and parabolic timing of the differential correlation."""
    length = len(bits)
    if length < 2:
        return None
    signs = np.array([1.0 if bits[i] == bits[i - 1] else -1.0 for i in range(1, length)])
    padded = np.concatenate([np.zeros(2, complex), y])
    diff = padded[2:] * np.conj(padded[:-2])
    power = np.abs(y) ** 2
    last = 2 * window + WINDOW_EXTRA + 2 * (length - 1)
    metric = np.zeros(len(y))
    energy = np.zeros(len(y))
    for n in range(len(y)):
        k = n - 2 * (length - 1 - np.arange(1, length))
        k2 = k - 2
        ok = k >= 0
        metric[n] = abs(np.sum(signs[ok] * diff[k[ok]]))
        energy[n] = np.sum(power[k[ok]]) + np.sum(power[k2[k2 >= 0]])
    for n in range(2 * (length - 1), min(len(y), last + 1)):
        if metric[n] > 0 and 2.0 * metric[n] >= threshold * energy[n]:
            end = min(n + max(2 * (length - 1), CONFIRM_MIN), last) + CONFIRM

            # a burst that ends inside the span is not found
            if end + 1 >= len(y):
                return None
            peak = n + int(np.argmax(metric[n:end + 1]))
            minus = metric[peak - 1] if peak >= 1 else 0.0
            plus = metric[peak + 1]
            den = 2.0 * metric[peak] - minus - plus
            vertex = 0.5 if den <= abs(plus - minus) else 0.5 * abs(plus - minus) / den
            bias = np.array(fx_acq.tables()["bias"]) / 2.0 ** 16
            delta = np.sign(plus - minus) * np.interp(vertex, np.arange(65) / 128.0, bias)
            return {"position": max(0.0, peak - 2 * (length - 1) + delta),
                    "metric": 2.0 * metric[peak] / energy[peak]}
    return None


def pass2(x, rf, tau, job):
    """Replay with the AGC and Gardner loop, in the LSB units of the matched stream."""
    k1 = job["tim_k1"] * 2.0 ** -16
    k2 = job["tim_k2"] * 2.0 ** -22
    k_agc = job["agc_k"] * 2.0 ** -30
    target = float(job["agc_target"])
    q = tau * rf - rf * (2 * REPLAY_LEAD + 14)
    z = []
    y = {}
    u = {}
    v = {}
    gain = 32.0
    gains = {}
    changes = {}
    integral = 0.0
    j = -MF_HALF - 2
    symbols = []
    last = None
    taps = np.array(fx_tim.matched(), dtype=float) / 2.0 ** 17
    while True:
        z.append(interpolate(x, [q])[0])
        centre = j - MF_HALF
        if centre >= -2:
            y[centre] = np.dot(taps, np.array(z[-2 * MF_HALF - 1:]))
            s = centre >> 1
            if s not in gains:
                if s > AGC_DELAY:
                    gain = min(max(gain + changes[s - 1 - AGC_DELAY], 2.0 ** -4), 256.0)
                gains[s] = gain
            u[centre] = y[centre] * gains[s]
        if centre >= 0 and centre % 2 == 0:
            s = centre >> 1
            power = abs(u[centre]) ** 2 / 2.0 ** 14
            changes[s] = gains[s] * k_agc * (target - power)
            e = np.real((u[centre - 2] - u[centre]) * np.conj(u[centre - 1])) * 2.0 ** -30
            v[s] = k1 * e + integral
            integral = min(max(integral + k2 * e, -0.005), 0.005)
        if last is None and j >= 0 and j % 2 == 0:
            s = j >> 1
            if s >= REPLAY_LEAD and int(np.floor(q)) >= len(x):
                last = s - 1
        if last is not None and centre >= 2 * last:
            break
        s = j >> 1
        step = rf if s < LOOP_DELAY else rf * (1.0 + v[s - LOOP_DELAY])
        q += step
        j += 1
    for s in range(last + 1):
        symbols.append(y[2 * s])
    return np.array(symbols)


def estimate(uw, bits):
    """Luise-Reggiannini frequency, phase, amplitude and SNR of the UW symbols."""
    length = len(bits)
    ref = np.array([(1 - 2 * b) * (1 + 1j) / np.sqrt(2) for b in bits])
    r = np.zeros(length, complex)
    r[:len(uw)] = uw[:length]
    r = r * np.conj(ref)
    lags = min(LAGS, length - 1)
    freq = 0.0

    # lags m and N + 1 - m sum over the same symbols, from max(m, N + 1 - m)
    if lags:
        total = 0.0
        for m in range(1, lags + 1):
            first = max(m, lags + 1 - m)
            total += np.sum(r[first:] * np.conj(r[first - m:length - m]))
        freq = np.angle(total) / (np.pi * (lags + 1))
    k = np.arange(length)
    y = np.sum(r * np.exp(-2j * np.pi * freq * k))
    amp = abs(y) / length
    sigma2 = np.mean(np.abs(r) ** 2) - amp * amp
    phase = np.angle(y) + 2 * np.pi * freq * length
    return {"freq": freq, "phase": phase, "amp": amp,
            "snr": np.inf if sigma2 <= 0 else amp * amp / sigma2}


def run_burst(job, samples):
    """Front end of one burst from its complex input samples (12-bit scale).

    Returns the pass-1 search result, the raw symbols that follow the unique
    word, the estimates, and the symbols derotated by the estimates alone.
    """
    x = resample(np.asarray(samples, complex) * 16.0, job["cic_r"], job["hb"])
    rf = job["step"] / 2.0 ** 22
    y = pass1(x, rf)
    bits = [(job["uw"] >> k) & 1 for k in range(job["uw_len"] + 1)]
    found = search(y, bits, job["search"] + 1, job["uw_thr"] / 2.0 ** 16)
    if found is None:
        return {"found": None}
    symbols = pass2(x, rf, found["position"], job)
    length = len(bits)
    uw = symbols[REPLAY_LEAD:REPLAY_LEAD + length]
    est = estimate(uw, bits)
    data = symbols[REPLAY_LEAD + length:]
    n = np.arange(len(data))
    derotated = data * np.exp(-1j * (est["phase"] + 2 * np.pi * est["freq"] * n)) / est["amp"]
    return {"found": found, "symbols": data, "estimates": est, "derotated": derotated}
