#!/usr/bin/env python3
"""Delay-correction tables of the loop gain calculator in hhb_ctl.

Writes rtl/gen/hhb_ctl_gain_table.vh with the tables and the gains of the
reset settings, which the gain registers take at rst_n. The reference model
reads the same include, dv/tests/check_tables.py compares it with a fresh run,
and the reset gains come from the model applied to the fresh tables.
"""

import functools
import os
import sys

import numpy as np
from numpy.polynomial import polynomial as poly
from scipy import optimize

import gen_tim_tables

# the step into the on-time interpolant of symbol s carries the PI output of symbol s - TIM_STEP_DELAY
TIM_STEP_DELAY = 15
# the error of symbol k first moves the PLL estimate of symbol k + 1 + delay
PLL_LOOP_DELAY = 1
# the AGC change of symbol s first moves the gain of symbol s + 1 + AGC_LOOP_DELAY
AGC_LOOP_DELAY = 8
ENTRIES = 32
# kd of the timing loop is T 2496 2^-28, so the table holds the slope the calculator assumes
TIM_KD_SLOPE = 2496.0 / 4096.0
SYMBOL_SPAN = 60
SLOPE_STEP = 1e-5
INDEX_SHIFT = 7
BNTS_LSB = 2.0**-16
DAMPING_ENTRIES = 8
DAMPING_SHIFT = 10
DAMPING_FIRST = 8
DAMPING_LSB = 2.0**-14
FACTOR_FRAC = 15
POINTS = 1 << 15
LOWEST_FACTOR = 1.0 / 64.0
MODEL_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "dv", "model")
TABLE_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "hhb_ctl_gain_table.vh")


def nominal_gains(bnts, damping):
    """Zero-delay loop gains K1 Kd and K2 Kd of the second-order loop."""
    theta = bnts / (damping + 1.0 / (4.0 * damping))
    den = 1.0 + 2.0 * damping * theta + theta * theta
    return 4.0 * damping * theta / den, 4.0 * theta * theta / den


def _bandwidth(numerator, denominator):
    """Integral of the squared response from 0 to half the symbol rate, on the freqz grid by FFT."""
    response = (np.fft.rfft(numerator, 2 * POINTS)[:POINTS]
                / np.fft.rfft(denominator, 2 * POINTS)[:POINTS])
    return np.trapezoid(np.abs(response) ** 2, dx=0.5 / POINTS)


def noise_bandwidth(k1, k2, delay):
    """One-sided noise bandwidth of the PI loop whose error is used delay symbols late."""
    numerator = np.array([1.0, -2.0, 1.0])
    denominator = np.zeros(max(3, delay + 3))
    denominator[:3] = numerator
    denominator[delay + 1] += k1 + k2
    denominator[delay + 2] -= k1
    if np.any(np.abs(np.roots(denominator)) >= 1.0):
        return np.inf
    closed = denominator.copy()
    closed[:3] -= numerator
    return _bandwidth(closed, denominator)


def _solve(bandwidth, bnts, damping):
    """Factor c that gives the loop with gains c K1 and c^2 K2 the programmed bandwidth.

    Scaling K2 by the square keeps K1 / sqrt(K2), and with it the damping, as programmed.
    """
    k1, k2 = nominal_gains(bnts, damping)

    def excess(factor):
        return bandwidth(factor * k1, factor * factor * k2) - bnts

    if excess(LOWEST_FACTOR) > 0.0:
        return LOWEST_FACTOR
    if excess(1.0) <= 0.0:
        return 1.0
    return optimize.brentq(excess, LOWEST_FACTOR, 1.0, xtol=1e-9)


def correction(bnts, delay, damping):
    """Correction factor of a PI loop whose error is used delay symbols late."""
    return _solve(lambda k1, k2: noise_bandwidth(k1, k2, delay), bnts, damping)


@functools.lru_cache(maxsize=None)
def detector_weights():
    """Mean Gardner output per late shift of single interpolants, over kd.

    Returns the offset of the first weight from the on-time interpolant 2 s of
    the detector output e_s and the weights, for unit-power
    symbols through the matched filter and prefilter. The weights sum to the slope
    of the prefiltered detector over TIM_KD_SLOPE.
    """
    sys.path.insert(0, MODEL_DIR)
    from hhb_model import fx_tim

    taps = np.convolve(np.array(fx_tim.prefilter()) / 2.0**gen_tim_tables.PREFILTER_FRAC,
                       np.array(gen_tim_tables.mf_table()) / 2.0**gen_tim_tables.MF_COEF_FRAC)
    half = (len(taps) - 1) // 2
    padded = np.concatenate([np.zeros(3), taps, np.zeros(3)])

    def tap(m):
        return padded[m + half + 3]

    symbols = np.arange(-SYMBOL_SPAN, SYMBOL_SPAN + 1)

    def pulse(t):
        return sum(tap(m) * gen_tim_tables.rrc(t + m / 2.0) for m in range(-half, half + 1))

    before = pulse(-1.0 - symbols)
    middle = pulse(-0.5 - symbols)
    after = pulse(0.0 - symbols)
    weights = []
    for m in range(-half - 2, half + 1):
        slope = (gen_tim_tables.rrc(m / 2.0 - symbols + SLOPE_STEP)
                 - gen_tim_tables.rrc(m / 2.0 - symbols - SLOPE_STEP)) / (2.0 * SLOPE_STEP)
        derivative = (np.sum((tap(m + 2) - tap(m)) * slope * middle)
                      + tap(m + 1) * np.sum((before - after) * slope))
        weights.append(-derivative / TIM_KD_SLOPE)
    return -half - 2, np.array(weights)


def timing_polynomials(k1, k2):
    """Closed-loop transfer from input timing to on-time position, polynomials in z^-1.

    The PI output is v_s = k1 e_s + I_(s-1) with I_s = I_(s-1) + k2 e_s and e over kd.
    Each interpolant step is half a symbol times 1 + v, and the steps into
    interpolants 2 s and 2 s + 1 both carry v_(s - TIM_STEP_DELAY), so the on-time
    position of symbol s moves by half of v_(s - 15) and half of v_(s - 16).
    """
    first, weights = detector_weights()
    lead = -(first // 2)
    ontime = np.zeros(lead - first // 2 + 1)
    midpoint = np.zeros(len(ontime))
    for offset, weight in enumerate(weights, first):
        power = lead - offset // 2
        if offset % 2 == 0:
            ontime[power] += weight
        else:
            midpoint[power] += weight
    delay = np.zeros(TIM_STEP_DELAY - lead + 1)
    delay[-1] = 0.5
    gain = poly.polymul([k1, k2 - k1], delay)
    ontime_move = poly.polymul(ontime + midpoint, [1.0, 1.0])
    midpoint_move = poly.polymul(midpoint, [1.0, -1.0])
    numerator = poly.polymul(gain, ontime_move)
    denominator = poly.polyadd([1.0, -2.0, 1.0],
                               poly.polymul(gain, poly.polyadd(ontime_move, midpoint_move)))
    return numerator, denominator


def timing_bandwidth(k1, k2):
    """One-sided noise bandwidth of the timing loop, inf when unstable."""
    numerator, denominator = timing_polynomials(k1, k2)
    if np.any(np.abs(np.roots(denominator)) >= 1.0):
        return np.inf
    return _bandwidth(numerator, denominator)


def timing_correction(bnts, damping):
    """Correction factor of the timing loop."""
    return _solve(timing_bandwidth, bnts, damping)


def agc_noise_bandwidth(alpha, delay):
    """One-sided noise bandwidth of the first-order loop x[s] = x[s-1] - alpha x[s-1-delay]."""
    denominator = np.zeros(delay + 3)
    denominator[0] = 1.0
    denominator[1] = -1.0
    denominator[delay + 1] += alpha
    if np.any(np.abs(np.roots(denominator)) >= 1.0):
        return np.inf
    numerator = np.zeros(delay + 3)
    numerator[delay + 1] = alpha
    return _bandwidth(numerator, denominator)


def agc_correction(bnts, delay):
    """Factor on the zero-delay AGC gain that gives the programmed bandwidth with the delay."""
    alpha = 4.0 * bnts / (1.0 + 2.0 * bnts)

    def excess(factor):
        return agc_noise_bandwidth(factor * alpha, delay) - bnts

    if excess(LOWEST_FACTOR) > 0.0:
        return LOWEST_FACTOR
    if excess(1.0) <= 0.0:
        return 1.0
    return optimize.brentq(excess, LOWEST_FACTOR, 1.0, xtol=1e-9)


def agc_index(bnts_code):
    """Entry of the AGC table for the register code of BnTs."""
    return min(bnts_code >> INDEX_SHIFT, ENTRIES - 1)


def agc_correction_table(delay):
    """Entries, unsigned with LSB 2^-15, at the centres of the BnTs bins."""
    table = []
    for index in range(ENTRIES):
        bnts = ((index << INDEX_SHIFT) + (1 << (INDEX_SHIFT - 1))) * BNTS_LSB
        table.append(int(round(agc_correction(bnts, delay) * (1 << FACTOR_FRAC))))
    return table


def table_index(bnts_code, damping_code):
    """Entry of the table for the register codes of BnTs and damping."""
    row = min(max(damping_code >> DAMPING_SHIFT, DAMPING_FIRST), DAMPING_FIRST + DAMPING_ENTRIES - 1)
    return (row - DAMPING_FIRST) * ENTRIES + min(bnts_code >> INDEX_SHIFT, ENTRIES - 1)


def _table(factor):
    """Entries, unsigned with LSB 2^-15, at the centres of the BnTs and damping bins."""
    table = []
    for row in range(DAMPING_ENTRIES):
        code = ((row + DAMPING_FIRST) << DAMPING_SHIFT) + (1 << (DAMPING_SHIFT - 1))
        damping = code * DAMPING_LSB
        for index in range(ENTRIES):
            bnts = ((index << INDEX_SHIFT) + (1 << (INDEX_SHIFT - 1))) * BNTS_LSB
            table.append(min(int(round(factor(bnts, damping) * (1 << FACTOR_FRAC))), 0xFFFF))
    return table


def correction_table(delay):
    """Table of the PI loop whose error is used delay symbols late."""
    return _table(lambda bnts, damping: correction(bnts, delay, damping))


def timing_correction_table():
    """Table of the timing loop."""
    return _table(timing_correction)


def table_text():
    """Text of the generated include, with the reset gains taken from the fresh tables."""
    tables = {
        "TIM": timing_correction_table(),
        "PLL": correction_table(PLL_LOOP_DELAY),
        "AGC": agc_correction_table(AGC_LOOP_DELAY),
    }
    lines = [
        "// generated by rtl/gen/gen_gain_table.py, do not edit",
        "// loop delay correction factors, unsigned, LSB 2^-15",
        "// entry 32 row + column, column min(BnTs >> 7, 31), row min(max(damping >> 10, 8), 15) - 8",
        "",
    ]
    for name in ("TIM", "PLL"):
        table = tables[name]
        lines.append(f"localparam [{len(table) * 16 - 1}:0] {name}_CORRECTION = {{")
        lines.append(",\n".join(f"    16'd{value}" for value in reversed(table)))
        lines.append("};")
        lines.append("")
    table = tables["AGC"]
    lines.append("// AGC entry min(BnTs >> 7, 31)")
    lines.append(f"localparam [{len(table) * 16 - 1}:0] AGC_CORRECTION = {{")
    lines.append(",\n".join(f"    16'd{value}" for value in reversed(table)))
    lines.append("};")
    lines.append("")

    # the gain registers reset to these, so a job offered before the first calculation ends has them
    sys.path.insert(0, MODEL_DIR)
    from hhb_model import fx_ctl

    reset_gains = fx_ctl.gains(fx_ctl.registers(), tables=tables)
    lines.append("// gains of the reset register values")
    for name in ("tim_k1", "tim_k2", "agc_k", "pll_k1", "pll_k2"):
        lines.append(f"localparam [15:0] RESET_{name.upper()} = 16'd{reset_gains[name]};")
    lines.append("")
    return "\n".join(lines)


def main():
    with open(TABLE_FILE, "w", encoding="ascii") as handle:
        handle.write(table_text())


if __name__ == "__main__":
    main()
