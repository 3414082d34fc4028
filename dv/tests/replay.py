#!/usr/bin/env python3
"""Recompute each back-end unit's output from the input that the design gave it.

Run after a top-level test with +dump=1, which leaves <stream>.observed.txt
beside the expected files. A unit whose output differs from the model's answer
to its own observed input is the first one at fault.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from hhb_model import fx_dil, fx_ldpc, fx_out  # noqa: E402
from hhb_model.job import pack_job, unpack_job  # noqa: E402

EOB = 2


def read(folder, name):
    path = os.path.join(folder, name + ".observed.txt")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return [(int(k, 16), int(d, 16)) for k, d in (line.split() for line in handle)]


def compare(name, expected, observed):
    for index, (want, got) in enumerate(zip(expected, observed)):
        if want != got:
            print("%s: first difference at beat %d, model %x %x, design %x %x"
                  % (name, index, want[0], want[1], got[0], got[1]))
            return False
    if len(expected) != len(observed):
        print("%s: model %d beats, design %d" % (name, len(expected), len(observed)))
        return False
    print("%s: %d beats agree" % (name, len(observed)))
    return True


def jobs_of(beats, stream, link):
    """Jobs of the bursts that the stream holds up to its last EOB, and that stream."""
    ends = [i for i, (kind, _data) in enumerate(stream) if kind == EOB]
    count = len(ends)
    stream = stream[:ends[-1] + 1] if ends else []
    return [unpack_job(data, link) for _kind, data in beats[:count]], stream


def check(name, function):
    try:
        return function()
    except (ValueError, IndexError, KeyError, AssertionError) as error:
        print("%s: model stopped, %s" % (name, error))
        return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="vector folder of the test")
    parser.add_argument("--build", choices=("hub", "soft"), default="hub")
    args = parser.parse_args()
    get = lambda name: read(args.folder, name) or []

    def dil():
        jobs, llr = jobs_of(get("trk_job"), get("llr"), "trk")
        jobs, cw = fx_dil.run(jobs, llr)
        return (compare("cw", cw, get("cw")[:len(cw)])
                & compare("dil_job", [(0, pack_job(j, "dil")) for j in jobs], get("dil_job")[:len(jobs)]))

    def ldpc():
        jobs, cw = jobs_of(get("dil_job"), get("cw"), "dil")
        jobs, dec = fx_ldpc.run(jobs, cw)
        return (compare("dec", dec, get("dec")[:len(dec)])
                & compare("dec_job", [(0, pack_job(j, "dec")) for j in jobs], get("dec_job")[:len(jobs)]))

    def out():
        hub = args.build == "hub"
        jobs, data = jobs_of(get("dec_job" if hub else "dil_job"), get("dec" if hub else "cw"),
                            "dec" if hub else "dil")
        build = fx_out.BUILD_HUB if hub else fx_out.BUILD_SOFT
        tim = [data for _, data in get("tim_res")][:len(jobs)]
        trk = [data for _, data in get("trk_res")][:len(jobs)]
        words = fx_out.monitor_beats(fx_out.run(jobs, data, build, tim, trk))
        return compare("out", words, get("out")[:len(words)])

    ok = check("dil", dil)
    if args.build == "hub":
        ok &= check("ldpc", ldpc)
    ok &= check("out", out)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
