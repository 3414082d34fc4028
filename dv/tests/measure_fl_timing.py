#!/usr/bin/env python3
"""Timing-loop BnTs of the double-precision timing recovery beside the bit-accurate model.

Both run on the same resampler output of the rate-step bursts of
measure_timing.py, and both are read by its fit. The bit-accurate model
matches the hhb_tim RTL bit for bit, so its figure is the RTL's.
"""

import argparse
import concurrent.futures
import os
import sys
import time

import numpy as np
from scipy import signal

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "rtl", "gen"))

import gen_gain_table  # noqa: E402
import measure_timing  # noqa: E402
import unit_front  # noqa: E402
from hhb_model import channel, fl_tim, fx_tim, measure  # noqa: E402

FIT_DELAY = fx_tim.LOOP_DELAY + fx_tim.STEP_LAG - 1
# symbols ahead of the step that give the settled error of a trace
SETTLED_SPAN = 128
# moving average over the pattern jitter that a pair leaves
SMOOTH = 32
# a pair rings when its smoothed trace leaves the model's step response by this share of the model peak
RING_LIMIT = 0.5


def model_error(k1, k2, step, count):
    """Timing error of the linearized loop of the control chapter after a rate step."""
    numerator, denominator = gen_gain_table.timing_polynomials(k1, k2)
    size = max(len(numerator), len(denominator))
    numerator = np.pad(numerator, (0, size - len(numerator)))
    denominator = np.pad(denominator, (0, size - len(denominator)))
    return signal.lfilter(denominator - numerator, denominator, step * np.arange(count, dtype=float))


def burst_terms(burst, replay, symbols):
    """Signed timing-error numerator and denominator of one burst, from its first symbol."""
    start = burst["lead"] - fx_tim.REPLAY_LEAD
    reference = symbols[start:] if start >= 0 else \
        np.concatenate([np.zeros(-start, complex), symbols])
    count = min(len(replay), len(reference)) - 8
    numerator, denominator = measure.timing_error(replay[:count], reference[:count], lag=0)
    sign = 1 if burst["step_ppm"] > 0 else -1
    return sign * numerator, denominator, burst["step_symbol"] - start


def smooth(values):
    return np.convolve(values, np.ones(SMOOTH) / SMOOTH, mode="valid")


def position_error(burst, positions, decimation):
    """Signed timing error of the on-time interpolants against the channel's symbol centres.

    The front-end delay is unknown, so the error is taken relative to its
    mean over the symbols ahead of the step.
    """
    first = burst["lead"] - fx_tim.REPLAY_LEAD
    sent = np.arange(len(positions)) + first
    period = channel.SAMPLE_RATE / (burst["rate"] * (1.0 + 1e-6 * burst["ppm"]))
    after = channel.SAMPLE_RATE / (burst["rate"] * (1.0 + 1e-6 * burst["step_ppm"]))
    step = burst["step_symbol"]
    centres = np.where(sent < step, (sent + burst["timing"]) * period,
                       (step + burst["timing"]) * period + (sent - step) * after)
    error = (positions * decimation - centres) / period
    error -= np.mean(error[step - first - SETTLED_SPAN:step - first])
    return error if burst["step_ppm"] > 0 else -error


def figures(case, replays, sent, gains, positions=None):
    """BnTs over every pair, and per pair its own BnTs, peak and departure from the model.

    With the interpolant positions given, each pair also gets the largest
    difference between its data-aided trace and the trace of the positions.
    """
    step_rate = measure_timing.STEP_PPM * 1e-6
    errors = []
    pairs = []
    terms = [burst_terms(b, r, s) for b, r, (_, s) in zip(case["bursts"], replays, sent)]
    for first in range(0, len(terms), 2):
        (num_a, den_a, step), (num_b, den_b, _) = terms[first], terms[first + 1]
        length = min(len(num_a), len(num_b))
        numerator = num_a[:length] + num_b[:length]
        denominator = den_a[:length] + den_b[:length]
        errors += [(num_a[step:], den_a[step:]), (num_b[step:], den_b[step:])]
        settled = slice(step - SETTLED_SPAN, step)
        after = smooth(numerator[step:]) / smooth(denominator[step:]) \
            - np.sum(numerator[settled]) / np.sum(denominator[settled])
        check = None
        if positions is not None:
            true = (positions[first][:length] + positions[first + 1][:length]) / 2.0
            check = np.max(np.abs(smooth(true[step:]) - after))
        expected = smooth(model_error(gains["k1"] * gains["kd"], gains["k2"] * gains["kd"],
                                      step_rate, length - step))
        peak = np.max(np.abs(expected))
        pair_bnts, _, _, _ = measure.measure_bnts([(num_a[step:], den_a[step:]),
                                                   (num_b[step:], den_b[step:])],
                                                  step_rate, delays=[FIT_DELAY])
        pairs.append({"bnts": pair_bnts, "peak": np.max(after) / peak,
                      "departure": np.max(np.abs(after - expected)) / peak,
                      "check": None if check is None else check / peak})
    bnts, _, _, _ = measure.measure_bnts(errors, step_rate, delays=[FIT_DELAY])
    return bnts, pairs


def ratio_figures(runs):
    """Largest interpolant ratio and the count of 5-sample on-time advances after the step."""
    ratio = 0.0
    jumps = 0
    for burst, run in runs:
        start = burst["step_symbol"] - (burst["lead"] - fx_tim.REPLAY_LEAD)
        ratio = max(ratio, np.max(np.diff(run["position"][start:])) / 2.0)
        jumps += int(np.sum(run["advance"][start:] >= 5))
    return ratio, jumps


def point(rate, bnts, damping, pairs, seed, interpolator, matched):
    """Every figure of one rate and setting."""
    index = measure_timing.RATES.index(rate)
    case = measure_timing.rate_case(rate, 0, pairs, seed + index, (bnts, damping))
    result = unit_front.model(case)
    bursts = fx_tim.split_bursts(result["rsmp"])
    runs = []
    for burst, job, (_, words), answer in zip(case["bursts"], result["rsmp_jobs"], bursts,
                                              result["answers"]):
        run = fl_tim.run_burst(job, words, answer, interpolator=interpolator, matched=matched)
        if run is None:
            raise ValueError("burst %s not found" % job["tag"])
        runs.append((burst, run))
    gains = fl_tim.job_gains(result["rsmp_jobs"][0])
    job = result["rsmp_jobs"][0]
    positions = [position_error(burst, run["position"], job["cic_r"] << job["hb"])
                 for burst, run in runs]
    floating = figures(case, [run["symbols"] for _, run in runs], result["sent"], gains,
                       positions)
    fixed = figures(case, measure.burst_segments(result["mf"], after_sor=True),
                    result["sent"], gains)
    return floating, fixed, ratio_figures(runs)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rates", type=float, nargs="+", default=[0.3125, 20.0],
                        help="symbol rates in Msym/s, from those of measure_timing.py")
    parser.add_argument("--bnts", type=float, nargs="+", default=[0.002, 0.01, 0.02])
    parser.add_argument("--damping", type=float, nargs="+", default=[0.5, 0.707, 1.0])
    parser.add_argument("--bnts-pairs", type=int, default=4,
                        help="pairs of rate-step bursts per point")
    parser.add_argument("--seed", type=int, default=71,
                        help="seed of measure_timing.py, which adds the rate's index")
    parser.add_argument("--interpolator", choices=("farrow", "sinc"), default="farrow",
                        help="committed Farrow branches or a windowed sinc")
    parser.add_argument("--matched", choices=("table", "rrc"), default="table",
                        help="committed matched-filter taps or the halved RRC")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    started = time.time()
    points = [(rate * 1e6, bnts, damping) for rate in args.rates for bnts in args.bnts
              for damping in args.damping]
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(point, rate, bnts, damping, args.bnts_pairs, args.seed,
                            args.interpolator, args.matched) for rate, bnts, damping in points]
        results = []
        for job in jobs:
            try:
                results.append(job.result())
            except Exception as error:
                results.append(error)

    print("timing-loop BnTs, %s interpolator, %s matched filter, rate steps of +/-%d ppm, "
          "%d pairs per point" % (args.interpolator, args.matched, measure_timing.STEP_PPM,
                                  args.bnts_pairs))
    print("pair columns: BnTs error, smoothed peak over the model's, largest departure from the "
          "model over its peak; a pair rings beyond a departure of %.1f" % RING_LIMIT)
    print("position check: largest difference between the floating-point data-aided trace and "
          "the trace of the interpolant positions against the channel, over the model's peak")
    failed = 0
    for (rate, bnts, damping), result in zip(points, results):
        label = "%g Msym/s, BnTs %g, damping %g" % (rate / 1e6, bnts, damping)
        if isinstance(result, Exception):
            print("FAIL %s: %s: %s" % (label, type(result).__name__, result))
            failed += 1
            continue
        programmed = int(round(bnts * 65536)) / 65536.0
        (float_bnts, float_pairs), (fixed_bnts, fixed_pairs), (ratio, jumps) = result
        print("%s: floating point %+.1f %%, bit-accurate %+.1f %%, largest ratio %.5f, "
              "%d advances of 5 samples"
              % (label, 100.0 * (float_bnts / programmed - 1.0),
                 100.0 * (fixed_bnts / programmed - 1.0), ratio, jumps))
        for index, (flt, fxd) in enumerate(zip(float_pairs, fixed_pairs)):
            print("  pair %d  floating %+7.1f %% %5.2f %5.2f%-6s  bit-accurate %+7.1f %% %5.2f "
                  "%5.2f%-6s  position check %.2f"
                  % (index, 100.0 * (flt["bnts"] / programmed - 1.0), flt["peak"],
                     flt["departure"], " rings" if flt["departure"] > RING_LIMIT else "",
                     100.0 * (fxd["bnts"] / programmed - 1.0), fxd["peak"], fxd["departure"],
                     " rings" if fxd["departure"] > RING_LIMIT else "", flt["check"]))
    print("measure_fl_timing: %d points, %d failed, %.0f s"
          % (len(points), failed, time.time() - started))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
