"""Channelizer model: MF-TDMA bursts as 80 Msps 12-bit complex samples."""

import numpy as np

SAMPLE_RATE = 80e6
ROLL_OFF = 0.2
SAMPLE_BITS = 12
FULL_SCALE = (1 << (SAMPLE_BITS - 1)) - 1

# half span in symbols; the energy outside +/-24 symbols is below -50 dB
PULSE_SPAN = 24

# The noise of a burst is drawn over the pulse span and cut to this many symbols
# either side of the burst, inside the lead and tail of its slot. The pulse
# tails of a slow burst reach thousands of samples into the slot of a burst
# sent back to back, and its noise there buries that burst.
NOISE_GUARD = 8

CHUNK = 1 << 16


def rrc(t, beta=ROLL_OFF):
    """Root-raised-cosine pulse at t in symbol periods, unit energy per symbol."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-12
    pole = np.abs(np.abs(4.0 * beta * t) - 1.0) < 1e-9
    rest = ~(zero | pole)
    x = t[rest]
    out[rest] = (np.sin(np.pi * x * (1.0 - beta))
                 + 4.0 * beta * x * np.cos(np.pi * x * (1.0 + beta))) \
        / (np.pi * x * (1.0 - (4.0 * beta * x) ** 2))
    out[zero] = 1.0 - beta + 4.0 * beta / np.pi
    out[pole] = beta / np.sqrt(2.0) * (
        (1.0 + 2.0 / np.pi) * np.sin(np.pi / (4.0 * beta))
        + (1.0 - 2.0 / np.pi) * np.cos(np.pi / (4.0 * beta)))
    return out


class Burst:
    """One burst on air.

    symbols     complex symbols, unit mean energy for the usual constellations
    rate        nominal symbol rate in symbols per second
    start       sample index of the centre of symbol 0 before the timing phase
    amplitude   RMS of the noiseless signal in LSBs for unit-energy symbols
    freq        carrier offset in cycles per symbol
    phase       carrier phase at symbol 0 in radians
    ppm         transmit clock offset, positive when the symbols come faster
    timing      delay of every symbol in symbol periods
    esn0_db     Es/N0 in dB over the burst span, None for no noise
    seed        noise seed
    full_scale  scale the burst so that its RMS is full scale and peaks clip
    step_symbol symbol time from which the carrier steps, None for no step
    phase_step  carrier phase step in radians at step_symbol
    freq_step   carrier frequency step in cycles per symbol at step_symbol
    noise_span  first and one-past-last sample of the noise, None for 8 symbols
                around the burst
    rate_step_symbol  symbol from which the clock offset changes, None for none
    rate_step_ppm     clock offset from rate_step_symbol on
    """

    def __init__(self, symbols, rate, start, amplitude=512.0, freq=0.0,
                 phase=0.0, ppm=0.0, timing=0.0, esn0_db=None, seed=1,
                 full_scale=False, step_symbol=None, phase_step=0.0,
                 freq_step=0.0, noise_span=None, rate_step_symbol=None,
                 rate_step_ppm=0.0):
        self.symbols = np.asarray(symbols, dtype=complex)
        self.rate = float(rate)
        self.start = int(start)
        self.amplitude = float(amplitude)
        self.freq = float(freq)
        self.phase = float(phase)
        self.ppm = float(ppm)
        self.timing = float(timing)
        self.esn0_db = esn0_db
        self.seed = seed
        self.full_scale = full_scale
        self.step_symbol = step_symbol
        self.phase_step = float(phase_step)
        self.freq_step = float(freq_step)
        self.noise_span = noise_span
        self.rate_step_symbol = rate_step_symbol
        self.rate_step_ppm = float(rate_step_ppm)

    def samples_per_symbol(self):
        """Actual input samples per transmitted symbol."""
        return SAMPLE_RATE / (self.rate * (1.0 + 1e-6 * self.ppm))

    def symbol_time(self, k):
        """Input sample position of the centre of symbol k."""
        return self.start + (np.asarray(k) + self.timing) * \
            self.samples_per_symbol()

    def span(self):
        """First and one-past-last sample that carry the burst."""
        first = int(np.floor(self.symbol_time(-PULSE_SPAN)))
        last = int(np.ceil(self.symbol_time(len(self.symbols) - 1 +
                                             PULSE_SPAN))) + 1
        return first, last

    def noise_window(self):
        """First and one-past-last sample that carry the burst's noise."""
        if self.noise_span is not None:
            return self.noise_span
        first = int(np.floor(self.symbol_time(-NOISE_GUARD)))
        last = int(np.ceil(self.symbol_time(len(self.symbols) - 1 +
                                             NOISE_GUARD))) + 1
        return first, last


def burst_waveform(burst, first, last):
    """Noiseless complex waveform of one burst over samples [first, last)."""
    sps = burst.samples_per_symbol()
    count = len(burst.symbols)
    scale = FULL_SCALE if burst.full_scale else burst.amplitude
    padded = np.concatenate([np.zeros(PULSE_SPAN + 1, complex),
                             burst.symbols,
                             np.zeros(PULSE_SPAN + 1, complex)])
    taps = np.arange(-PULSE_SPAN, PULSE_SPAN + 1)
    out = np.zeros(last - first, complex)
    for base in range(first, last, CHUNK):
        n = np.arange(base, min(base + CHUNK, last))
        u = (n - burst.start) / sps - burst.timing
        if burst.rate_step_symbol is not None:
            step_time = burst.symbol_time(burst.rate_step_symbol)
            after = SAMPLE_RATE / (burst.rate * (1.0 + 1e-6 * burst.rate_step_ppm))
            u = np.where(n < step_time, u, burst.rate_step_symbol + (n - step_time) / after)
        centre = np.floor(u).astype(np.int64)
        k = centre[:, None] + taps[None, :]
        pulse = rrc(u[:, None] - k)
        valid = (k >= 0) & (k < count)
        index = np.clip(k, -PULSE_SPAN - 1, count + PULSE_SPAN) + \
            PULSE_SPAN + 1
        values = np.where(valid, padded[index], 0.0)
        signal = np.sum(values * pulse, axis=1)
        angle = 2.0 * np.pi * burst.freq * u + burst.phase
        if burst.step_symbol is not None:
            after = np.maximum(u - burst.step_symbol, 0.0)
            angle += np.where(u >= burst.step_symbol, burst.phase_step, 0.0)
            angle += 2.0 * np.pi * burst.freq_step * after
        rotation = np.exp(1j * angle)
        out[base - first:base - first + len(n)] = scale * signal * rotation
    return out


def burst_noise(burst, length):
    """Complex Gaussian noise for the burst's Es/N0 over the 80 MHz band."""
    if burst.esn0_db is None:
        return np.zeros(length, complex)
    scale = FULL_SCALE if burst.full_scale else burst.amplitude
    esn0 = 10.0 ** (burst.esn0_db / 10.0)
    sigma2 = scale * scale * (SAMPLE_RATE / burst.rate) / esn0
    rng = np.random.default_rng(burst.seed)
    return np.sqrt(sigma2 / 2.0) * (rng.standard_normal(length)
                                    + 1j * rng.standard_normal(length))


def quantize(x):
    """Round to nearest, ties away from zero, and saturate to 12 bits."""
    values = np.sign(x) * np.floor(np.abs(x) + 0.5)
    return np.clip(values, -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)


def render(bursts, length, noise_rms=0.0, seed=0):
    """Sum the bursts over [0, length) and return 12-bit I and Q arrays."""
    total = np.zeros(length, complex)
    for burst in bursts:
        first, last = burst.span()
        low = max(first, 0)
        high = min(last, length)
        if low >= high:
            continue
        wave = burst_waveform(burst, low, high)
        noise = burst_noise(burst, high - low)
        first, last = burst.noise_window()
        noise[:max(first - low, 0)] = 0.0
        noise[max(last - low, 0):] = 0.0
        total[low:high] += wave + noise
    if noise_rms > 0.0:
        rng = np.random.default_rng(seed)
        total += noise_rms / np.sqrt(2.0) * (rng.standard_normal(length)
                                             + 1j * rng.standard_normal(length))
    return quantize(total.real), quantize(total.imag)


def pack_iq(i_values, q_values):
    """32-bit words, I in [15:0] and Q in [31:16], each sign-extended."""
    i_bits = np.asarray(i_values, dtype=np.int64) & 0xFFFF
    q_bits = np.asarray(q_values, dtype=np.int64) & 0xFFFF
    return [int(word) for word in (q_bits << 16) | i_bits]


def unpack_iq(word, bits=16):
    """Signed I and Q of one 32-bit word."""
    mask = (1 << bits) - 1
    i_value = word & mask
    q_value = (word >> 16) & mask
    if i_value >> (bits - 1):
        i_value -= 1 << bits
    if q_value >> (bits - 1):
        q_value -= 1 << bits
    return i_value, q_value


def stream(bursts, length, noise_rms=0.0, seed=0):
    """Input samples as packed 32-bit words, one per 80 MHz clock."""
    i_values, q_values = render(bursts, length, noise_rms, seed)
    return pack_iq(i_values, q_values)


def carrier_phase(burst, k):
    """Carrier phase in radians at the centre of symbol k."""
    k = np.asarray(k, dtype=float)
    angle = 2.0 * np.pi * burst.freq * k + burst.phase
    if burst.step_symbol is not None:
        angle = angle + np.where(k >= burst.step_symbol, burst.phase_step, 0.0)
        angle = angle + 2.0 * np.pi * burst.freq_step * np.maximum(k - burst.step_symbol, 0.0)
    return angle


def matched_gain(freq, beta=ROLL_OFF):
    """On-time gain of the matched filter for a pulse offset by freq cycles per symbol."""
    t = np.linspace(-PULSE_SPAN, PULSE_SPAN, 96 * PULSE_SPAN + 1)
    pulse = rrc(t, beta)
    return float(np.sum(pulse * pulse * np.cos(2.0 * np.pi * freq * t)) * (t[1] - t[0]))


def transmitted(burst):
    """Reference symbols for EVM, as sent before the channel."""
    return burst.symbols.copy()
