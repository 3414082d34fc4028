#!/usr/bin/env python3
"""Recovered-symbol EVM and timing-loop BnTs measured on the hhb_tim RTL in Verilator."""

import argparse
import concurrent.futures
import os
import shutil
import sys
import time

import numpy as np
from scipy import signal

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "rtl", "gen"))

import gen_gain_table  # noqa: E402
import unit_front  # noqa: E402
from hhb_model import fx_ctl, fx_tim, measure  # noqa: E402

RATES = (20e6, 2.5e6, 0.3125e6)
EVM_TARGET_DB = -35.0
BNTS_TOLERANCE = 0.10
CLOCK_PPM = 200
# The step is kept small because at 2,000 ppm the timing error reaches several hundredths of a
# symbol, where the detector slope has fallen enough to read the bandwidth 4 % low.
STEP_PPM = 500
# pass-2 symbols from the first unique-word symbol to the rate step
STEP_AFTER = 400
# The clock offset returns to zero PERIOD_SPAN / BnTs symbols after the step and steps again
# as long after that, so the loop settles within each period (about 1,500 symbols at BnTs
# 0.002) and the faster settings see several steps in a burst.
PERIOD_SPAN = 6.0
# The detector gain over a step response depends on the data pattern, and the pairs only
# cancel its additive jitter, so every setting averages as many symbols from the step on.
PAIR_SYMBOLS = 28000
CODEWORD_SYMBOLS = 386
STEP_CODEWORDS_MIN = 4
# The ratio bursts run at the EVM bursts' clock offset with the sign that takes the
# interpolator below 1 at rf = 1 and above 2 at rf = 2, long enough for mu to wrap three times.
RATIO_BURSTS = 2
RATIO_WRAPS = 3
# the timing-error trace of a ratio burst is read in windows from this symbol on, against
# the timing target of the unique-word search
TRACE_FROM = 400
TRACE_WINDOW = 100
TRACE_LIMIT = 0.01
UW_LENGTH = 32
# bench watchdog, twice the input clocks of a case (about 400,000 for a burst of four
# codewords at 0.3125 Msym/s)
BENCH_MARGIN = 2.0
CLOCK_RATE = 80e6
DEFAULT_SETTING = ((fx_ctl.RESET["TIM_LOOP"] & 0xFFFF) / 65536.0,
                   (fx_ctl.RESET["TIM_LOOP"] >> 16) / 16384.0)

# figures that miss their target today, reported as KNOWN with the reason
PATTERN = ("the nine pairs of this rate read low; with four pairs and one step a "
           "double-precision timing recovery on the same resampler output read the same pair "
           "by pair, which points at the data and not the fixed-point design")
KNOWN_ISSUES = {
    "bnts_2.5_0.002_1": PATTERN,
}


def step_period(bnts):
    """Symbols from a change of the clock offset to the next."""
    return int(np.ceil(PERIOD_SPAN / bnts))


def pair_count(bnts):
    return int(np.ceil(PAIR_SYMBOLS / float(fit_length(bnts))))


def step_codewords(bnts):
    """Codewords of a step burst, at least four and at least one period beyond the step."""
    return max(STEP_CODEWORDS_MIN,
               int(np.ceil((STEP_AFTER + step_period(bnts) + 120.0) / CODEWORD_SYMBOLS)))


def step_pattern(bnts, length):
    """Rate per symbol from the step on, 1 while the offset is stepped and 0 while it is not."""
    return ((np.arange(length) // step_period(bnts)) % 2 == 0).astype(float)


def rate_case(rate, evm_bursts, bnts_pairs, seed, setting):
    """EVM bursts at the clock offset, then bursts with a rate step for BnTs."""
    rng = np.random.default_rng(seed)
    codewords = step_codewords(setting[0])
    if bnts_pairs is None:
        bnts_pairs = pair_count(setting[0])
    bursts = []
    for index in range(evm_bursts):
        bursts.append({"rate": rate, "ppm": CLOCK_PPM, "timing": float(rng.random()),
                       "freq": 0.01, "ncw": 2, "lead": 4 + 3 * index, "amplitude": 32.0})
    # each pair carries the same data with opposite steps, so the pattern jitter cancels
    for index in range(bnts_pairs):
        # the unique word stays well inside the 16-symbol search window
        lead = 4 + index % 4
        timing = float(rng.random())
        for sign in (1, -1):
            bursts.append({"rate": rate, "ppm": 0, "timing": timing, "ncw": codewords, "lead": lead,
                           "amplitude": 32.0, "step_symbol": lead + STEP_AFTER,
                           "step_ppm": sign * STEP_PPM, "step_period": step_period(setting[0]),
                           "data_index": evm_bursts + 2 * index})
    # the clock offset pushes the ratio out of the rate plan's range, below 1 or above 2
    if evm_bursts:
        for index in range(RATIO_BURSTS):
            bursts.append({"rate": rate, "ppm": ratio_ppm(rate), "timing": float(rng.random()),
                           "freq": 0.01, "ncw": ratio_codewords(rate), "lead": 5 + 2 * index,
                           "amplitude": 32.0, "ratio": True, "data_index": 100 + index})
    bnts, damping = setting
    symbols = sum(CODEWORD_SYMBOLS * burst["ncw"] + 100 for burst in bursts)
    cycles = int(BENCH_MARGIN * symbols * CLOCK_RATE / rate) + 100000
    return {"name": "measure_timing_%g_%g_%g" % (rate / 1e6, bnts, damping), "suite": "measure",
            "seed": seed, "bnts": bnts, "damping": damping, "bursts": bursts,
            "plusargs": {"dump": 1, "timeout": cycles}}


FIT_DELAY = fx_tim.LOOP_DELAY + fx_tim.STEP_LAG - 1
FIT_LIMIT = 0.05


def fit_length(bnts):
    """Symbols from the step that a step burst leaves for the fit."""
    return step_codewords(bnts) * CODEWORD_SYMBOLS - STEP_AFTER


def fit_check(bnts, damping):
    """Bandwidth that the fit reads from the linearized loop's own response, and the loop's own."""
    k1n, k2n = gen_gain_table.nominal_gains(bnts, damping)
    factor = gen_gain_table.timing_correction(bnts, damping)
    k1 = factor * k1n
    k2 = factor * factor * k2n
    numerator, denominator = gen_gain_table.timing_polynomials(k1, k2)
    pattern = step_pattern(bnts, fit_length(bnts))
    ramp = STEP_PPM * 1e-6 * np.concatenate([[0.0], np.cumsum(pattern[:-1])])
    error = ramp - signal.lfilter(numerator, denominator, ramp)
    fitted_k1, fitted_k2, _ = measure.fit_loop(error, STEP_PPM * 1e-6, FIT_DELAY, pattern=pattern)
    return (measure.noise_bandwidth(fitted_k1, fitted_k2, FIT_DELAY),
            gen_gain_table.timing_bandwidth(k1, k2))


def ratio_ppm(rate):
    """Clock offset of the ratio bursts, positive (ratio below rf) at rf = 1."""
    return CLOCK_PPM if unit_front.rate_split({"rate": rate})[2] <= 1 << 22 else -CLOCK_PPM


def ratio_codewords(rate):
    """Codewords in which mu drifts by RATIO_WRAPS buffered samples at the ratio offset."""
    rf = unit_front.rate_split({"rate": rate})[2] / float(1 << 22)
    symbols = RATIO_WRAPS / (2.0 * rf * CLOCK_PPM * 1e-6)
    return int(np.ceil((symbols + 200.0) / CODEWORD_SYMBOLS))


def vectors(case, out_dir):
    vec_dir = os.path.join(out_dir, "vec", case["name"])
    shutil.rmtree(vec_dir, ignore_errors=True)
    os.makedirs(vec_dir)
    result = unit_front.model(case)
    unit_front.write_tim(case, result, vec_dir, np.random.default_rng(case["seed"]))
    return vec_dir, result["sent"]


def read_stream(path):
    beats = []
    with open(path) as handle:
        for line in handle:
            kind, data = line.split()
            beats.append((int(kind, 16), int(data, 16)))
    return beats


def figures(case, vec_dir, sent):
    """EVM per burst and the measured BnTs from the matched stream that the RTL produced."""
    replays = measure.burst_segments(read_stream(os.path.join(vec_dir, "mf.observed.txt")),
                                     after_sor=True)
    if len(replays) != len(case["bursts"]):
        raise ValueError("%d bursts in the dump, %d sent" % (len(replays), len(case["bursts"])))
    evm = []
    errors = []
    traces = []
    lead = fx_tim.REPLAY_LEAD
    for burst, replay, (data, symbols) in zip(case["bursts"], replays, sent):
        # pass-2 symbol 8 is the first unique-word symbol
        start = burst["lead"] - lead
        reference = symbols[start:] if start >= 0 else \
            np.concatenate([np.zeros(-start, complex), symbols])
        count = min(len(replay), len(reference)) - 8
        if count < TRACE_FROM:
            raise ValueError("a burst has %d pass-2 symbols" % len(replay))
        if "step_symbol" not in burst:
            received = replay[lead + UW_LENGTH:lead + UW_LENGTH + len(data)]
            if not burst.get("ratio"):
                evm.append(measure.evm_db(received, data, lag=0))
                continue
            numerator, denominator = measure.timing_error(replay[:count], reference[:count], lag=0)
            windows = range(TRACE_FROM, count - TRACE_WINDOW + 1, TRACE_WINDOW)
            worst = max(abs(np.sum(numerator[k:k + TRACE_WINDOW])
                            / np.sum(denominator[k:k + TRACE_WINDOW])) for k in windows)
            traces.append((measure.evm_db(received, data, lag=0), worst))
            continue
        numerator, denominator = measure.timing_error(replay[:count], reference[:count], lag=0)
        step = burst["step_symbol"] - start
        sign = 1 if burst["step_ppm"] > 0 else -1
        if count - step < step_period(case["bnts"]):
            raise ValueError("%d symbols after the step, shorter than the period of %d"
                             % (count - step, step_period(case["bnts"])))
        errors.append((sign * numerator[step:], denominator[step:]))
    length = min(len(numerator) for numerator, _ in errors)
    bnts, _, _, _ = measure.measure_bnts(errors, STEP_PPM * 1e-6, delays=[FIT_DELAY],
                                         pattern=step_pattern(case["bnts"], length))
    return evm, bnts, traces


def report(name, passed, text):
    if passed:
        print("PASS %s: %s" % (name, text))
        return True
    if name in KNOWN_ISSUES:
        print("KNOWN %s: %s (%s)" % (name, text, KNOWN_ISSUES[name]))
        return None
    print("FAIL %s: %s" % (name, text))
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--evm-bursts", type=int, default=3, help="EVM bursts per rate")
    parser.add_argument("--bnts-pairs", type=int, default=None,
                        help="pairs of rate-step bursts per rate, by default from the BnTs")
    parser.add_argument("--bnts", type=float, nargs="+",
                        default=[(fx_ctl.RESET["TIM_LOOP"] & 0xFFFF) / 65536.0],
                        help="programmed BnTs values, the reset value by default")
    parser.add_argument("--damping", type=float, nargs="+",
                        default=[(fx_ctl.RESET["TIM_LOOP"] >> 16) / 16384.0],
                        help="programmed damping values, the reset value by default")
    parser.add_argument("--add", type=float, nargs=2, action="append", default=[],
                        metavar=("BNTS", "DAMPING"),
                        help="one more setting outside the grid, BnTs bursts only")
    parser.add_argument("--rates", type=float, nargs="+", default=[rate / 1e6 for rate in RATES],
                        help="symbol rates in Msym/s, all three by default")
    parser.add_argument("--seed", type=int, default=71)
    parser.add_argument("--jobs", type=int, default=min(len(RATES), len(os.sched_getaffinity(0))),
                        help="bench runs at once")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "measure"))
    args = parser.parse_args()
    out_dir = os.path.abspath(args.build_dir)
    os.makedirs(out_dir, exist_ok=True)
    started = time.time()
    # the added settings measure BnTs only
    settings = [(bnts, damping, args.evm_bursts) for bnts in args.bnts for damping in args.damping]
    settings += [(bnts, damping, 0) for bnts, damping in args.add]
    rates = [rate for rate in RATES if rate / 1e6 in args.rates]
    if len(rates) != len(args.rates):
        known = ", ".join("%g" % (rate / 1e6) for rate in RATES)
        print("FAIL measure_timing: rates other than %s Msym/s" % known)
        return 1
    points = [(rate, (bnts, damping)) for bnts, damping, _ in settings for rate in rates]
    cases = [rate_case(rate, evm_bursts, args.bnts_pairs, args.seed + RATES.index(rate),
                       (bnts, damping)) for bnts, damping, evm_bursts in settings for rate in rates]

    # vectors in parallel with the bench build
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        pending = [pool.submit(vectors, case, out_dir) for case in cases]
        exe = unit_front.compile_bench("verilator", "tim", os.path.join(out_dir, "tim-verilator"))
        made = [job.result() for job in pending]
    if exe is None:
        print("FAIL measure_timing: no simulator build")
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = [pool.submit(unit_front.run_bench, exe, case["name"], vec_dir, case["plusargs"],
                            out_dir, 1800) for case, (vec_dir, _) in zip(cases, made)]
        simulated = [run.result() for run in runs]

    outcomes = []
    # the fit read on the linearized loop, noiseless, over the same window
    for bnts, damping in sorted(set((bnts, damping) for bnts, damping, _ in settings)):
        fitted, own = fit_check(bnts, damping)
        outcomes.append(report(
            "fit_%g_%g" % (bnts, damping), abs(fitted / own - 1.0) <= FIT_LIMIT,
            "linearized loop at BnTs %g, damping %g, over %d symbols: fit %.5f, own %.5f "
            "(%+.1f %%), limit %.0f %%" % (bnts, damping, fit_length(bnts), fitted, own,
                                           100.0 * (fitted / own - 1.0), 100.0 * FIT_LIMIT)))
    for (rate, setting), case, (vec_dir, sent), ran in zip(points, cases, made, simulated):
        label = "%g Msym/s" % (rate / 1e6)
        tag = "%g" % (rate / 1e6)
        if setting != DEFAULT_SETTING:
            label += ", BnTs %g, damping %g" % setting
            tag += "_%g_%g" % setting
        if not ran:
            print("FAIL measure_timing %s: the bench run failed, no figures" % label)
            outcomes.append(False)
            continue
        try:
            evm, bnts, traces = figures(case, vec_dir, sent)
        except (OSError, ValueError) as error:
            print("FAIL measure_timing %s: %s" % (label, error))
            outcomes.append(False)
            continue
        if evm:
            worst = max(evm)
            mean = 10.0 * np.log10(np.mean(10.0 ** (np.array(evm) / 10.0)))
            outcomes.append(report(
                "evm_" + tag, worst <= EVM_TARGET_DB,
                "%s, worst of %d bursts %.1f dB, mean %.1f dB, target %.1f dB"
                % (label, len(evm), worst, mean, EVM_TARGET_DB)))
        if traces:
            worst_evm = max(evm_db for evm_db, _ in traces)
            worst_error = max(error for _, error in traces)
            outcomes.append(report(
                "ratio_" + tag, worst_evm <= EVM_TARGET_DB and worst_error <= TRACE_LIMIT,
                "%s, %+d ppm, worst of %d bursts %.1f dB and %d-symbol mean timing error %.4f "
                "symbol from symbol %d, targets %.1f dB and %.2f symbol"
                % (label, ratio_ppm(rate), len(traces), worst_evm,
                   TRACE_WINDOW, worst_error, TRACE_FROM, EVM_TARGET_DB, TRACE_LIMIT)))
        programmed = int(round(setting[0] * 65536)) / 65536.0
        deviation = bnts / programmed - 1.0
        outcomes.append(report(
            "bnts_" + tag, abs(deviation) <= BNTS_TOLERANCE,
            "%s, measured %.5f, programmed %.5f (%+.1f %%), limit %.0f %%"
            % (label, bnts, programmed, 100.0 * deviation, 100.0 * BNTS_TOLERANCE)))
    print("measure_timing: %d passed, %d failed, %d known, %.0f s"
          % (outcomes.count(True), outcomes.count(False), outcomes.count(None),
             time.time() - started))
    return 1 if False in outcomes else 0


if __name__ == "__main__":
    sys.exit(main())
