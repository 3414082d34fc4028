"""Vector files of every boundary, generated from a case description."""

import os

import numpy as np

from . import codes, demap, fx_ldpc, tx
from .job import empty_job, pack_job

KIND_DATA, KIND_SOB, KIND_EOB, KIND_SOR, KIND_CWE = range(5)
LLR_W = 6
LLR_MASK = (1 << LLR_W) - 1
UNIT = 1 << 12
SNR_ONE = 1 << 8


def write_stream(path, beats):
    with open(path, "w") as handle:
        for kind, data in beats:
            handle.write("%x %x\n" % (kind, data))


def write_jobs(path, jobs):
    write_stream(path, [(KIND_DATA, pack_job(job)) for job in jobs])


def pack_lanes(values, width):
    word = 0
    mask = (1 << width) - 1
    for lane, value in enumerate(values):
        word |= (int(value) & mask) << (width * lane)
    return word


def codeword_beats(llr, z):
    """24 codeword-stream beats of one codeword's LLRs."""
    return [(KIND_DATA, pack_lanes(llr[col * z:(col + 1) * z], LLR_W))
            for col in range(codes.COLS)]


def info_beats(info, z):
    return [pack_lanes(info[col * z:(col + 1) * z], 1) for col in range(len(info) // z)]


def awgn_llrs(rng, words, esn0_db):
    """QPSK over AWGN through the demapper arithmetic, codeword bits 2k and 2k+1 on symbol k."""
    points = tx.constellation(0)
    esn0 = 10.0 ** (esn0_db / 10.0)
    bits = np.asarray(words).reshape(-1, 2)
    symbols = points[bits[:, 0] * 2 + bits[:, 1]]
    noise = np.sqrt(0.5 / esn0) * (rng.standard_normal(symbols.size)
                                   + 1j * rng.standard_normal(symbols.size))
    received = symbols + noise
    w_i = np.clip(np.round(received.real * UNIT), -32768, 32767)
    w_q = np.clip(np.round(received.imag * UNIT), -32768, 32767)
    snr = min(int(round(esn0 * SNR_ONE)), 65535)
    fixed = demap.llrs(w_i, w_q, 0, 0, snr).reshape(np.shape(words))
    # natural max-log LLRs of the unquantized channel, for the floating-point decoder
    natural = np.stack([2.0 * np.sqrt(2.0) * received.real * esn0,
                        2.0 * np.sqrt(2.0) * received.imag * esn0], axis=1)
    return fixed, natural.reshape(np.shape(words))


def ldpc_case(case, seed_offset=0):
    """Jobs, codeword stream, transmitted information beats and float LLRs of a decoder case."""
    rng = np.random.default_rng(case.get("seed", 1) + seed_offset)
    jobs = []
    stream = []
    info = []
    natural = []
    for index, burst in enumerate(case["bursts"]):
        job = empty_job()
        job["tag"] = burst.get("tag", index + 1)
        job["rate"] = burst.get("rate", 0)
        job["zsel"] = burst.get("zsel", 2)
        job["ncw"] = burst.get("ncw", 1)
        job["max_iter"] = burst.get("max_iter", 16)
        job["offset"] = burst.get("offset", 1)
        z = codes.Z_OF_ZSEL[job["zsel"]]
        jobs.append(job)
        stream.append((KIND_SOB, job["tag"]))
        for _word in range(burst.get("codewords", job["ncw"])):
            bits = tx.random_info(rng, job["rate"], z, 1)[0]
            word = codes.encode(bits, job["rate"], z)
            if burst.get("esn0_db") is None:
                fixed = np.where(word, -burst.get("llr", 31), burst.get("llr", 31))
                soft = fixed * 0.5
            else:
                fixed, soft = awgn_llrs(rng, word, burst["esn0_db"])
            stream.extend(codeword_beats(fixed, z))
            info.extend(info_beats(bits, z))
            natural.append((soft, word, job))
        stream.append((KIND_EOB, job["tag"]))
    return jobs, stream, info, natural


def write_ldpc(case, out_dir):
    jobs, stream, info, _natural = ldpc_case(case)
    jobs_out, decoded = fx_ldpc.run(jobs, stream)
    os.makedirs(out_dir, exist_ok=True)
    write_stream(os.path.join(out_dir, "cw.txt"), stream)
    write_jobs(os.path.join(out_dir, "dil_job.txt"), jobs)
    write_stream(os.path.join(out_dir, "dec.txt"), decoded)
    write_jobs(os.path.join(out_dir, "dec_job.txt"), jobs_out)
    with open(os.path.join(out_dir, "info.txt"), "w") as handle:
        for word in info:
            handle.write("%x\n" % word)
    return jobs_out, decoded


def write(case, out_dir, build=1):
    bench = case.get("bench", "top")
    if bench == "ldpc":
        return write_ldpc(case, out_dir)
    from . import top
    return top.write(case, out_dir, build)
