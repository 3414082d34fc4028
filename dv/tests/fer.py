#!/usr/bin/env python3
"""FER of QPSK rate 1/2 at Z = 128 on the decoder testbench against the floating-point decoder."""

import argparse
import os
import re
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402

from hhb_model import fl_ldpc, vectors  # noqa: E402

TARGET_FER = 1e-2
MAX_GAP_DB = 0.3
POINTS_DB = (1.25, 1.5, 1.75, 2.0, 2.25)
RATE = 0
ZSEL = 2
Z = 128
MAX_ITER = 16
OFFSET = 1
# one LLR LSB of the demapper is half a natural unit
NATURAL_PER_LSB = 0.5


def required_esn0(points, fers):
    """Es/N0 at the target FER by interpolation of log10(FER), None when not bracketed."""
    for (p0, f0), (p1, f1) in zip(zip(points, fers), zip(points[1:], fers[1:])):
        if f0 >= TARGET_FER > f1:
            l0 = np.log10(max(f0, 1e-9))
            l1 = np.log10(max(f1, 1e-9))
            return p0 + (np.log10(TARGET_FER) - l0) * (p1 - p0) / (l1 - l0)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--points", default=",".join(str(p) for p in POINTS_DB))
    parser.add_argument("--build-dir", default=os.path.join(run.ROOT, "build", "fer"))
    args = parser.parse_args()
    out_dir = os.path.abspath(args.build_dir)
    points = [float(p) for p in args.points.split(",")]

    exe = run.compile_bench("verilator", 1, "ldpc", os.path.join(out_dir, "ldpc-verilator-hub"))
    if exe is None:
        print("FAIL fer: no decoder testbench build")
        return 1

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
        with open(log, "w") as handle:
            subprocess.run(exe + ["+vec=%s" % vec_dir, "+test=%s" % case["name"],
                                  "+timeout=%d" % (args.bursts * 20000)],
                           cwd=run.ROOT, stdout=handle, stderr=subprocess.STDOUT)
        with open(log) as handle:
            text = handle.read()
        match = re.search(r"FER frames (\d+) errors (\d+)", text)
        if "PASS %s" % case["name"] not in text or not match:
            print("FAIL %s: decoder testbench, see %s" % (case["name"], log))
            failed = True
            rtl_fer.append(1.0)
            continue
        frames, errors = int(match.group(1)), int(match.group(2))
        rtl_fer.append(errors / max(frames, 1))
        print("Es/N0 %.2f dB: RTL FER %.4f (%d of %d), floating-point FER %.4f, "
              "model failed codewords %d" % (esn0, rtl_fer[-1], errors, frames, float_fer[-1],
                                             sum(j["cw_fail"] for j in jobs_out)))

    rtl_req = required_esn0(points, rtl_fer)
    float_req = required_esn0(points, float_fer)
    if rtl_req is None or float_req is None:
        print("FAIL fer: FER %g not bracketed by the points" % TARGET_FER)
        return 1
    gap = rtl_req - float_req
    print("required Es/N0 at FER %g: RTL %.2f dB, floating point %.2f dB, gap %.2f dB" % (
        TARGET_FER, rtl_req, float_req, gap))
    ok = not failed and gap <= MAX_GAP_DB
    print("%s fer" % ("PASS" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
