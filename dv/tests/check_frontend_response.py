#!/usr/bin/env python3
"""Front-end EVM contribution from in-band ripple and aliasing, per R, HB and rf."""

import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "rtl", "gen"))

import gen_rsmp_tables  # noqa: E402

LIMIT_DB = -50.0
ROLL_OFF = 0.2
RF_POINTS = (1.0, 1.5, 2.0)
GRID = 1201


def fir_response(taps, f):
    """Zero-phase response of a symmetric FIR at f cycles per sample."""
    taps = np.asarray(taps, dtype=float)
    n = np.arange(len(taps)) - (len(taps) - 1) / 2.0
    return np.real(np.exp(-2j * np.pi * np.outer(f, n)) @ taps)


def chain_response(tables, ratio, halfbands, f):
    """Whole chain at f cycles per input sample, quantized coefficients."""
    f = np.asarray(f, dtype=float)
    h = np.ones_like(f)
    if ratio > 1:
        h = h * gen_rsmp_tables.cic_response(f, ratio)
        h = h * tables["gain"][ratio] * ratio**4 / 2.0 ** (tables["shift"][ratio] + 14)
        h = h * fir_response(tables["droop"][ratio], f * ratio) / 2.0**14
    for stage in range(halfbands):
        h = h * fir_response(tables["halfband"], f * ratio * 2**stage) / 2.0**16
    return h


def spectrum(f, symbol_rate):
    """Raised-cosine power spectrum of the RRC signal, peak one."""
    x = np.abs(f) / symbol_rate
    low = 0.5 * (1.0 - ROLL_OFF)
    high = 0.5 * (1.0 + ROLL_OFF)
    s = np.where(x <= low, 1.0, 0.5 * (1.0 + np.cos(np.pi / ROLL_OFF * (x - low))))
    return np.where(x <= high, s, 0.0)


def evm_db(tables, ratio, halfbands, rf):
    """Ripple and alias power relative to the signal, in dB."""
    decimation = ratio * 2**halfbands
    output_rate = 1.0 / decimation
    symbol_rate = output_rate / (2.0 * rf)
    f = np.linspace(-0.6 * symbol_rate, 0.6 * symbol_rate, GRID)
    weight = spectrum(f, symbol_rate)
    dc = chain_response(tables, ratio, halfbands, np.array([0.0]))[0]
    h = chain_response(tables, ratio, halfbands, f) / dc
    ripple = np.sum(weight * (h - 1.0) ** 2) / np.sum(weight)
    alias = 0.0
    for k in range(1, decimation):
        folded = (f + k * output_rate + 0.5) % 1.0 - 0.5
        alias += np.sum(weight * (chain_response(tables, ratio, halfbands, folded) / dc) ** 2)
    alias /= np.sum(weight)
    return 10.0 * np.log10(ripple + 1e-30), 10.0 * np.log10(alias + 1e-30)


def main():
    tables = gen_rsmp_tables.rsmp_tables()
    misses = 0
    for ratio in range(1, gen_rsmp_tables.R_MAX + 1):
        for halfbands in range(3):
            if ratio * 2**halfbands < 2:
                continue
            for rf in RF_POINTS:
                ripple, alias = evm_db(tables, ratio, halfbands, rf)
                total = 10.0 * np.log10(10.0 ** (ripple / 10.0) + 10.0 ** (alias / 10.0))
                required = halfbands >= 1
                passed = total < LIMIT_DB
                if required and not passed:
                    misses += 1
                verdict = ("pass" if passed else "FAIL") if required else "report"
                print(
                    f"R={ratio:2d} HB={halfbands} rf={rf:.1f} ripple {ripple:7.1f} dB "
                    f"alias {alias:7.1f} dB total {total:7.1f} dB {verdict}"
                )
    print(f"{misses} misses")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
