"""Deinterleaver: LLR symbols to codewords of 24 beats of Z lanes."""

import numpy as np

from . import codes, tx

KIND_DATA, KIND_SOB, KIND_EOB = range(3)
LLR_W = 6
LLR_MASK = (1 << LLR_W) - 1


def codeword_index(n, m, depth):
    """Codeword bit of every serial position p = s m + i."""
    order = np.array(tx.interleave_order(n, m, depth))
    return order


def run(jobs, stream_in):
    """Return (jobs_out, codeword stream), the jobs unchanged."""
    stream = []
    queue = list(jobs)
    job = None
    for kind, data in stream_in:
        if kind == KIND_SOB:
            job = queue.pop(0)
            if data & 0xFFFF != job["tag"]:
                raise ValueError("SOB tag %d against job tag %d" % (data & 0xFFFF, job["tag"]))
            m = tx.bits_per_symbol(job["mod"])
            z = codes.Z_OF_ZSEL[job["zsel"]]
            n = codes.COLS * z
            order = codeword_index(n, m, job["depth"] + 1)
            symbols = n // m
            held = []
            stream.append((KIND_SOB, data & 0xFFFF))
        elif kind == KIND_EOB:
            stream.append((KIND_EOB, data & 0xFFFF))
            job = None
        else:
            held.append(data)
            if len(held) == symbols:
                llr = np.zeros(n, dtype=np.int64)
                serial = [(beat >> (LLR_W * i)) & LLR_MASK for beat in held for i in range(m)]
                llr[order] = serial
                for col in range(codes.COLS):
                    word = 0
                    for lane in range(z):
                        word |= int(llr[col * z + lane]) << (LLR_W * lane)
                    stream.append((KIND_DATA, word))
                held = []
    return [dict(j) for j in jobs], stream
