#!/usr/bin/env python3
"""FER of QPSK rate 1/2 at Z = 128.

The default measures the receiver: sampled bursts go through the bit-accurate
model up to the decoder input and through the RTL decoder on its testbench,
and the same samples go through the floating-point model of the whole chain.
--decoder-only measures the decoder alone on symbol-spaced AWGN LLRs.
"""

import argparse
import concurrent.futures
import glob
import hashlib
import os
import pickle
import re
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402

from hhb_model import (channel, codes, fl_front, fl_ldpc, fl_tim, fl_trk, fx_ctl,  # noqa: E402
                       fx_dil, fx_front, fx_ldpc, top, vectors)
from hhb_model.job import empty_job  # noqa: E402

TARGET_FER = 1e-2
MAX_GAP_DB = 0.3
RATE = 0
ZSEL = 2
Z = 128
MAX_ITER = 16
OFFSET = 1
# one LLR LSB of the demapper is half a natural unit
NATURAL_PER_LSB = 0.5
DECODER_POINTS_DB = (1.25, 1.5, 1.75, 2.0, 2.25)
RECEIVER_POINTS_DB = (5.0, 5.5, 6.0, 6.25, 6.5, 7.0, 8.0)
SEED = 2027
CHUNK = 25
WORKERS = 3
CYCLES_PER_CODEWORD = 20000

# burst conditions of the receiver figure
SYMBOL_RATE = 20e6
FREQ_LIMIT = 0.001
PLL_LOOP = 0x2D3F0148
BURST = {
    "symbol_rate": SYMBOL_RATE, "cic_r": 1, "hb": 1, "step": 1 << 22, "mod": 0, "rate": RATE,
    "zsel": ZSEL, "depth": 3, "uw_len": 127, "search": 31, "ncw": 1, "pilot_np": 32,
    "pilot_lp": 2, "uw_thr": 19661, "lead": 8, "amplitude": 400.0, "ppm": 0.0,
    "start": 200,
}
MARGIN_SAMPLES = 200


def required_esn0(points, fers):
    """Es/N0 at the target FER by interpolation of log10(FER), None when not bracketed."""
    for (p0, f0), (p1, f1) in zip(zip(points, fers), zip(points[1:], fers[1:])):
        if f0 >= TARGET_FER > f1:
            l0 = np.log10(max(f0, 1e-9))
            l1 = np.log10(max(f1, 1e-9))
            return p0 + (np.log10(TARGET_FER) - l0) * (p1 - p0) / (l1 - l0)
    return None


def run_bench(exe, vec_dir, name, codewords, log):
    """Frames and frame errors of the RTL decoder, None when the bench fails."""
    with open(log, "w") as handle:
        subprocess.run(exe + ["+vec=%s" % vec_dir, "+test=%s" % name,
                              "+timeout=%d" % (max(codewords, 1) * CYCLES_PER_CODEWORD)],
                       cwd=run.ROOT, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        text = handle.read()
    match = re.search(r"FER frames (\d+) errors (\d+)", text)
    if "PASS %s" % name not in text or not match:
        return None
    return int(match.group(1)), int(match.group(2))


# receiver

def registers():
    return fx_ctl.registers((("PLL_LOOP", PLL_LOOP),))


def draw_burst(index, esn0):
    """Descriptor, channel burst and information bits of burst index at one Es/N0.

    Every point draws the same symbols, offsets and noise shape for a given
    index, so the points differ in the noise level alone.
    """
    rng = np.random.default_rng([SEED, index])
    spec = dict(BURST, tag=index % 65535 + 1, esn0_db=esn0,
                freq=float(rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)),
                phase=float(rng.uniform(0.0, 2.0 * np.pi)),
                timing=float(rng.uniform(0.0, 1.0)))
    burst = top.descriptors({"bursts": [spec]}, rng)[0]
    air, infos = top.on_air(burst, registers(), rng)
    return burst, air, infos[0]


def fixed_chain(burst, air):
    """hhb_ctl to hhb_dil in the bit-accurate model: input words, job and codeword LLRs."""
    regs = registers()
    words = channel.stream([air], burst["start"] + burst["len"] + MARGIN_SAMPLES)
    cycles, _marks = top.lay_out(words, [])
    pushes = [(0, top.descriptor(dict(burst, start_count=burst["start"])))]
    ctl = fx_ctl.run(cycles, pushes, regs, [])
    front = fx_front.run(ctl["jobs"], ctl["stream"])
    dil_jobs, cw = fx_dil.run(front["trk_job"], front["llr"])
    samples = [data for kind, data in ctl["stream"] if kind == top.KIND_DATA]
    job = dil_jobs[0]
    beats = [data for kind, data in cw if kind == top.KIND_DATA]
    if job["no_uw"] or not beats:
        return ctl["jobs"][0], samples, job, None
    return ctl["jobs"][0], samples, job, beats


def float_chain(job, samples):
    """Floating-point chain on the same input words: natural codeword LLRs, None without a UW."""
    pairs = [channel.unpack_iq(word) for word in samples]
    x = fl_front.resample(np.array([complex(i, q) for i, q in pairs]) * 16.0,
                          job["cic_r"], job["hb"])
    rf = job["step"] * 2.0 ** -22
    bits = [(job["uw"] >> k) & 1 for k in range(job["uw_len"] + 1)]
    found = fl_front.search(fl_front.pass1(x, rf), bits, job["search"] + 1,
                            job["uw_thr"] * 2.0 ** -16)
    if found is None:
        return None
    start = (found["position"] + fl_tim.FIRST_INTERPOLANT - 2 * fl_tim.REPLAY_LEAD) * rf
    timing = fl_tim.pass2(x * 2.0 ** -15, job["step"], start, fl_tim.job_gains(job))
    symbols = timing["symbols"]
    length = len(bits)
    uw = symbols[fl_tim.REPLAY_LEAD:fl_tim.REPLAY_LEAD + length]
    if len(uw) < length:
        uw = np.concatenate([uw, np.zeros(length - len(uw), complex)])
    estimates = fl_front.estimate(uw, bits)
    if not estimates["amp"] > 0.0:
        return None
    return fl_trk.codeword_llrs(job, symbols[fl_tim.REPLAY_LEAD + length:], estimates)[0]


def run_chunk(path, esn0, first, count):
    """Both chains on bursts first to first + count - 1, saved to path."""
    start = time.time()
    records = []
    soft = []
    sent = []
    for index in range(first, first + count):
        burst, air, info = draw_burst(index, esn0)
        word = codes.encode(info, RATE, Z)
        ctl_job, samples, dil_job, beats = fixed_chain(burst, air)
        natural = float_chain(ctl_job, samples)
        records.append({"index": index, "info": info, "job": dil_job, "beats": beats,
                        "float_found": natural is not None})
        soft.append(np.zeros(len(word)) if natural is None else natural)
        sent.append(word)
    hard, _iterations, _passed = fl_ldpc.decode(np.array(soft), RATE, Z, MAX_ITER,
                                                offset=OFFSET * NATURAL_PER_LSB)
    for record, decided, word in zip(records, hard, sent):
        record["float_error"] = (not record["float_found"]) or bool((decided != word).any())
    result = {"records": records, "seconds": time.time() - start}
    with open(path + ".tmp", "wb") as handle:
        pickle.dump(result, handle)
    os.replace(path + ".tmp", path)
    return path


def chunk_path(point_dir, first):
    return os.path.join(point_dir, "chunk_%06d.pkl" % first)


def model_digest():
    """Digest of the model sources and this script, which the saved chunks depend on."""
    paths = sorted(glob.glob(os.path.join(run.ROOT, "dv", "model", "hhb_model", "*.py")))
    digest = hashlib.sha256()
    for path in paths + [os.path.abspath(__file__)]:
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()[:12]


MODEL_DIGEST = model_digest()


def point_dir_of(out_dir, esn0):
    # a chunk saved by other model sources is never read back
    return os.path.join(out_dir, "receiver_%s_%.2f" % (MODEL_DIGEST, esn0))


def load_records(point_dir, bursts):
    records = []
    seconds = 0.0
    for first in range(0, bursts, CHUNK):
        with open(chunk_path(point_dir, first), "rb") as handle:
            chunk = pickle.load(handle)
        records += chunk["records"][:bursts - first]
        seconds += chunk["seconds"] * min(CHUNK, bursts - first) / len(chunk["records"])
    return records, seconds


def beat_llrs(beats):
    lanes = np.array([(beat >> (vectors.LLR_W * lane)) & vectors.LLR_MASK
                      for beat in beats for lane in range(Z)])
    return np.where(lanes >= 1 << (vectors.LLR_W - 1), lanes - (1 << vectors.LLR_W), lanes)


def float_decoder_errors(records):
    """Frame errors of the floating-point decoder on the receiver's own 6-bit LLRs."""
    found = [record for record in records if record["beats"] is not None]
    if not found:
        return len(records)
    soft = np.array([beat_llrs(record["beats"]) * NATURAL_PER_LSB for record in found])
    sent = np.array([codes.encode(record["info"], RATE, Z) for record in found])
    hard, _iterations, _passed = fl_ldpc.decode(soft, RATE, Z, MAX_ITER,
                                                offset=OFFSET * NATURAL_PER_LSB)
    return int((hard != sent).any(axis=1).sum()) + len(records) - len(found)


def decode_point(exe, out_dir, esn0, bursts):
    """RTL decoder on the receiver's codewords of one point, with the floating-point counts."""
    point_dir = point_dir_of(out_dir, esn0)
    records, seconds = load_records(point_dir, bursts)

    jobs = []
    stream = []
    info = []
    for record in records:
        if record["beats"] is None:
            continue
        job = dict(empty_job(), **record["job"])
        jobs.append(job)
        stream.append((vectors.KIND_SOB, job["tag"]))
        stream += [(vectors.KIND_DATA, beat) for beat in record["beats"]]
        stream.append((vectors.KIND_EOB, job["tag"]))
        info += vectors.info_beats(record["info"], Z)
    vec_dir = os.path.join(point_dir, "vec_%d" % bursts)
    os.makedirs(vec_dir, exist_ok=True)
    jobs_out, decoded = fx_ldpc.run(jobs, stream)
    vectors.write_stream(os.path.join(vec_dir, "cw.txt"), stream)
    vectors.write_jobs(os.path.join(vec_dir, "dil_job.txt"), jobs, "dil")
    vectors.write_stream(os.path.join(vec_dir, "dec.txt"), decoded)
    vectors.write_jobs(os.path.join(vec_dir, "dec_job.txt"), jobs_out, "dec")
    with open(os.path.join(vec_dir, "info.txt"), "w") as handle:
        for word in info:
            handle.write("%x\n" % word)

    name = "fer_receiver_%.2f" % esn0
    log = os.path.join(point_dir, "%s_%d.log" % (name, bursts))
    counts = run_bench(exe, vec_dir, name, len(jobs), log)
    if counts is None or counts[0] != len(jobs):
        return {"failed": True, "log": log}
    no_uw = sum(1 for record in records if record["beats"] is None)
    summary = {
        "esn0": esn0, "bursts": len(records), "no_uw": no_uw, "decoded": counts[0],
        "rtl_errors": counts[1], "receiver_errors": counts[1] + no_uw,
        "float_errors": sum(1 for record in records if record["float_error"]),
        "float_no_uw": sum(1 for record in records if not record["float_found"]),
        "float_decoder_errors": float_decoder_errors(records),
        "model_seconds": seconds, "failed": False,
    }
    return summary


def receiver(args, exe, out_dir, points):
    print("receiver FER, %d bursts per point, %g Msym/s, UW %d symbols at threshold %.2f, "
          "%d pilots per %d data symbols, carrier offset within %g cycles per symbol, "
          "PLL_LOOP 0x%08X" % (args.bursts, SYMBOL_RATE / 1e6, BURST["uw_len"] + 1,
                               BURST["uw_thr"] / 65536.0, BURST["pilot_lp"], BURST["pilot_np"],
                               FREQ_LIMIT, PLL_LOOP))
    start = time.time()
    tasks = []
    for esn0 in points:
        point_dir = point_dir_of(out_dir, esn0)
        os.makedirs(point_dir, exist_ok=True)
        for first in range(0, args.bursts, CHUNK):
            path = chunk_path(point_dir, first)
            if not os.path.exists(path):
                tasks.append((path, esn0, first, min(CHUNK, args.bursts - first)))
    # chunk by chunk across the points, so a stopped run leaves every point about as long
    tasks.sort(key=lambda task: (task[2], task[1]))
    if tasks:
        with concurrent.futures.ProcessPoolExecutor(max_workers=args.workers) as pool:
            futures = [pool.submit(run_chunk, *task) for task in tasks]
            for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
                future.result()
                if done % 10 == 0 or done == len(futures):
                    print("  %d of %d chunks, %.0f s" % (done, len(futures), time.time() - start),
                          flush=True)

    rx_fer = []
    float_fer = []
    failed = False
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.workers) as pool:
        summaries = list(pool.map(decode_point, [exe] * len(points), [out_dir] * len(points),
                                  points, [args.bursts] * len(points)))
    for esn0, summary in zip(points, summaries):
        if summary["failed"]:
            print("FAIL fer_receiver_%.2f: decoder testbench, see %s" % (esn0, summary["log"]))
            failed = True
            rx_fer.append(1.0)
            float_fer.append(1.0)
            continue
        rx_fer.append(summary["receiver_errors"] / summary["bursts"])
        float_fer.append(summary["float_errors"] / summary["bursts"])
        print("Es/N0 %.2f dB, %d bursts: receiver FER %.4f (%d, of which %d without a unique "
              "word), floating-point chain FER %.4f (%d, of which %d without a unique word), "
              "floating-point decoder on the receiver's LLRs %d errors, model %.2f s per burst" % (
                  esn0, summary["bursts"], rx_fer[-1], summary["receiver_errors"],
                  summary["no_uw"], float_fer[-1], summary["float_errors"],
                  summary["float_no_uw"], summary["float_decoder_errors"],
                  summary["model_seconds"] / summary["bursts"]))
    print("run time %.0f s" % (time.time() - start))
    rx_req = required_esn0(points, rx_fer)
    float_req = required_esn0(points, float_fer)
    print("required Es/N0 at FER %g over %d bursts per point: receiver %s, floating-point "
          "chain %s" % (TARGET_FER, args.bursts,
                        "not bracketed" if rx_req is None else "%.2f dB" % rx_req,
                        "not bracketed" if float_req is None else "%.2f dB" % float_req))
    if rx_req is None:
        lowest = int(np.argmin(rx_fer))
        print("receiver FER stays above %g at every point, lowest %.4f at %.2f dB" % (
            TARGET_FER, rx_fer[lowest], points[lowest]))
    if rx_req is None or float_req is None:
        print("FAIL fer: FER %g not bracketed by the points" % TARGET_FER)
        return 1
    gap = rx_req - float_req
    print("receiver gap %.2f dB, limit %.2f dB" % (gap, MAX_GAP_DB))
    ok = not failed and gap <= MAX_GAP_DB
    print("%s fer" % ("PASS" if ok else "FAIL"))
    return 0 if ok else 1


# decoder alone

def decoder_alone(args, exe, out_dir, points):
    print("decoder alone: LLRs of symbol-spaced AWGN with ideal synchronization, "
          "not the receiver figure")
    rtl_fer = []
    float_fer = []
    failed = False
    for index, esn0 in enumerate(points):
        case = {"name": "fer_%.2f" % esn0, "bench": "ldpc", "seed": 1000 + index,
                "bursts": [{"tag": (n % 65535) + 1, "rate": RATE, "zsel": ZSEL, "ncw": 1,
                            "esn0_db": esn0, "max_iter": MAX_ITER, "offset": OFFSET}
                           for n in range(args.bursts)]}
        vec_dir = os.path.join(out_dir, "vec", case["name"])
        jobs_out, _decoded = vectors.write_ldpc(case, vec_dir)
        _jobs, _stream, _info, natural = vectors.ldpc_case(case)
        soft = np.array([n[0] for n in natural])
        sent = np.array([n[1] for n in natural])
        hard, _iterations, _passed = fl_ldpc.decode(soft, RATE, Z, MAX_ITER,
                                                    offset=OFFSET * NATURAL_PER_LSB)
        float_fer.append(float(np.mean((hard != sent).any(axis=1))))

        log = os.path.join(out_dir, "%s.log" % case["name"])
        counts = run_bench(exe, vec_dir, case["name"], args.bursts, log)
        if counts is None:
            print("FAIL %s: decoder testbench, see %s" % (case["name"], log))
            failed = True
            rtl_fer.append(1.0)
            continue
        frames, errors = counts
        rtl_fer.append(errors / max(frames, 1))
        print("decoder alone, Es/N0 %.2f dB: RTL FER %.4f (%d of %d), floating-point FER %.4f, "
              "model failed codewords %d" % (esn0, rtl_fer[-1], errors, frames, float_fer[-1],
                                             sum(j["cw_fail"] for j in jobs_out)))

    rtl_req = required_esn0(points, rtl_fer)
    float_req = required_esn0(points, float_fer)
    if rtl_req is None or float_req is None:
        print("FAIL fer: FER %g not bracketed by the points" % TARGET_FER)
        return 1
    gap = rtl_req - float_req
    print("decoder alone, required Es/N0 at FER %g: RTL %.2f dB, floating point %.2f dB, "
          "gap %.2f dB" % (TARGET_FER, rtl_req, float_req, gap))
    ok = not failed and gap <= MAX_GAP_DB
    print("%s fer_decoder" % ("PASS" if ok else "FAIL"))
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--decoder-only", action="store_true",
                        help="the decoder alone on symbol-spaced AWGN LLRs")
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--points")
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--build-dir", default=os.path.join(run.ROOT, "build", "fer"))
    args = parser.parse_args()
    out_dir = os.path.abspath(args.build_dir)
    defaults = DECODER_POINTS_DB if args.decoder_only else RECEIVER_POINTS_DB
    points = [float(p) for p in args.points.split(",")] if args.points else list(defaults)
    exe = run.compile_bench("verilator", 1, "ldpc", os.path.join(out_dir, "ldpc-verilator-hub"))
    if exe is None:
        print("FAIL fer: no decoder testbench build")
        return 1
    if args.decoder_only:
        return decoder_alone(args, exe, out_dir, points)
    return receiver(args, exe, out_dir, points)


if __name__ == "__main__":
    sys.exit(main())
