"""Bit-accurate model of hhb_rsmp: CIC, fine gain, droop FIR and halfbands."""

import functools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "..", "..", "rtl", "gen"))
import gen_rsmp_tables  # noqa: E402

KIND_DATA, KIND_SOB, KIND_EOB = range(3)
HB_TAPS = 19
DROOP_TAPS = 7


@functools.lru_cache(maxsize=None)
def tables():
    return gen_rsmp_tables.rsmp_tables()


def sat16(x):
    return np.clip(x, -32768, 32767)


def extend12(values):
    """Low 12 bits of each value as a two's complement integer."""
    values = np.asarray(values, dtype=np.int64) & 0xFFF
    return values - ((values & 0x800) << 1)


def cic_box(r):
    """Boxcar of R ones convolved with itself four times."""
    box = np.ones(r, dtype=np.int64)
    out = box
    for _ in range(3):
        out = np.convolve(out, box)
    return out


def halfband(q):
    """One halfband stage over a zero-extended sequence."""
    taps = np.array(tables()["halfband"], dtype=np.int64)
    count = (len(q) + HB_TAPS - 1) // 2
    full = np.convolve(q, taps)
    # output i has input 2i + 1 as its newest sample
    index = 2 * np.arange(count) + 1
    padded = np.concatenate([full, np.zeros(2, dtype=np.int64)])
    return sat16((padded[index] + (1 << 15)) >> 16)


def component(x, r, hb):
    """Output of the chain for one component of one burst."""
    x = np.asarray(x, dtype=np.int64)
    length = len(x)
    if length == 0:
        return np.zeros(0, dtype=np.int64)
    if r >= 2:
        table = tables()
        count = (length + 4 * r - 4) // r
        full = np.convolve(x, cic_box(r))
        c = full[r * np.arange(count) + r - 1]
        w = c >> (table["shift"][r] - 4)
        v = sat16((table["gain"][r] * w + (1 << 13)) >> 14)
        droop = np.array(table["droop"][r], dtype=np.int64)
        q = sat16((np.convolve(v, droop) + (1 << 13)) >> 14)
    else:
        q = 16 * x
        if length % 2:
            q = np.concatenate([q, np.zeros(1, dtype=np.int64)])
    if hb >= 1:
        q = halfband(q)
    if hb >= 2:
        q = halfband(q)
    return q


def resample(raw, r, hb):
    """Resampled I and Q of one burst from its raw 32-bit input words."""
    raw = np.asarray(raw, dtype=np.int64)
    i_out = component(extend12(raw), r, hb)
    q_out = component(extend12(raw >> 16), r, hb)
    return i_out, q_out


def pack(i_values, q_values):
    return [int(((q & 0xFFFF) << 16) | (i & 0xFFFF))
            for i, q in zip(i_values, q_values)]


def split_bursts(stream):
    """Samples of every burst of an SOB, DATA, EOB stream, with the tags."""
    bursts = []
    current = None
    for kind, data in stream:
        if kind == KIND_SOB:
            current = (data & 0xFFFF, [])
        elif kind == KIND_EOB:
            bursts.append(current)
            current = None
        elif kind == KIND_DATA and current is not None:
            current[1].append(data)
    return bursts


def run(jobs, stream_in):
    """Jobs and resampled stream of every burst, in order."""
    bursts = split_bursts(stream_in)
    if len(bursts) != len(jobs):
        raise ValueError("jobs and bursts differ in number")
    stream_out = []
    jobs_out = []
    for job, (tag, raw) in zip(jobs, bursts):
        if tag != job["tag"]:
            raise ValueError("burst tag %d against job tag %d" % (tag, job["tag"]))
        stream_out.append((KIND_SOB, job["tag"]))
        if raw and not job["late"]:
            i_out, q_out = resample(raw, job["cic_r"], job["hb"])
            stream_out.extend((KIND_DATA, word) for word in pack(i_out, q_out))
        stream_out.append((KIND_EOB, job["tag"]))
        jobs_out.append(dict(job))
    return jobs_out, stream_out
