#!/usr/bin/env python3
"""PLL noise bandwidth from frequency-step responses of the bit-accurate tracking model."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from hhb_model import fx_ctl, fx_trk, measure  # noqa: E402

BNTS_TOLERANCE = 0.10
# cycles per symbol, small enough that no QPSK decision is wrong
STEP = 0.001
# a symbol of magnitude 1.0 at 2^12 gives the detector weight 4096, so the gains act unscaled
UNIT = 4096
CODEWORDS = 4
SETTINGS = ((0.01, 0.707), (0.05, 0.707))


def step_errors(k1, k2, rng):
    """Phase error of every symbol after a frequency step at symbol 0, in cycles."""
    count = CODEWORDS * fx_trk.symbols_per_codeword(0, 0)
    bits = rng.integers(0, 4, count)
    reference = np.exp(2j * np.pi * (bits / 4.0 + 0.125))
    start = float(rng.random())
    phase = start + STEP * np.arange(count)
    received = UNIT * reference * np.exp(2j * np.pi * phase)
    symbols = [(int(round(value.real)), int(round(value.imag))) for value in received]
    job = {"mod": 0, "zsel": 0, "ncw": CODEWORDS, "pilot_np": 0, "pilot_lp": 0,
           "pll_k1": k1, "pll_k2": k2, "freq_coarse": 0, "inv_amp": UNIT,
           "ring": fx_ctl.RESET["APSK_RING"] & 0xFFFF,
           "phase": int(round(start * 65536)) & 0xFFFF}
    out_i, out_q, _, _ = fx_trk.track(job, symbols)
    derotated = np.array(out_i) + 1j * np.array(out_q)
    return np.angle(derotated * np.conj(reference)) / (2.0 * np.pi)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=8, help="step responses per setting")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    failed = 0
    for bnts, damping in SETTINGS:
        code = int(round(damping * 16384)) << 16 | int(round(bnts * 65536))
        gains = fx_ctl.gains(fx_ctl.registers({"PLL_LOOP": code}))
        rng = np.random.default_rng(args.seed)
        errors = []
        for _ in range(args.bursts):
            error = step_errors(gains["pll_k1"], gains["pll_k2"], rng)
            errors.append((error, np.ones(len(error))))
        measured, _, _, _ = measure.measure_bnts(
            errors, STEP, delays=[fx_ctl.gen_gain_table.PLL_LOOP_DELAY])
        programmed = (code & 0xFFFF) / 65536.0
        deviation = measured / programmed - 1.0
        passed = abs(deviation) <= BNTS_TOLERANCE
        failed += not passed
        print("%s pll_bnts_%g_%g: PLL_K1 %d, PLL_K2 %d, measured %.5f, programmed %.5f "
              "(%+.1f %%), limit %.0f %%"
              % ("PASS" if passed else "FAIL", bnts, damping, gains["pll_k1"], gains["pll_k2"],
                 measured, programmed, 100.0 * deviation, 100.0 * BNTS_TOLERANCE))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
