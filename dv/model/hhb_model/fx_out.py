"""Output unit: m_axis words of every burst, data then the status record."""

from . import codes

KIND_DATA, KIND_SOB, KIND_EOB, KIND_SOR, KIND_CWE = range(5)
BUILD_HUB, BUILD_SOFT = 1, 0
LLR_W = 6
LLR_MASK = (1 << LLR_W) - 1
LLRS_PER_WORD = 5
CW_BEATS = codes.COLS
STATUS_USER = 1 << 16


def status_words(job, codewords_sent, tim_record, trk_record, abort=False):
    """The six status words of one burst.

    TRUNC, the tracked frequency and the rate offset come from the result
    records of hhb_trk and hhb_tim, never from the job fields of the same names.
    """
    u16 = lambda v: v & 0xFFFF
    trunc = (trk_record >> 16) & 1
    ovf = job["ovf"] | ((tim_record >> 16) & 1)
    return [
        job["tag"] | job["late"] << 16 | job["no_uw"] << 17 | trunc << 18
        | ovf << 19 | int(abort) << 20 | min(codewords_sent, 255) << 24,
        u16(job["uw_metric"]) | u16(job["uw_pos"]) << 16,
        u16(job["freq_coarse"]) | u16(trk_record) << 16,
        u16(tim_record) | u16(job["uw_frac"]) << 16,
        u16(job["snr"]) | u16(job["amp"]) << 16,
        (job["cw_fail"] & 0xFF) | job["iter_max"] << 8 | u16(job["iter_total"]) << 16,
    ]


def _bursts(stream):
    """Split a stream into the data beats of each burst, in order."""
    bursts = []
    current = None
    for kind, data in stream:
        if kind == KIND_SOB:
            current = []
        elif kind == KIND_EOB:
            bursts.append((data & 0xFFFF, current))
            current = None
        elif current is None:
            raise ValueError("beat outside a burst")
        else:
            current.append((kind, data))
    return bursts


def _hub_words(beats, z):
    """Information bits of every codeword, 32 per word, and the codeword count."""
    words = []
    bits = []
    count = 0
    for kind, data in beats:
        if kind == KIND_CWE:
            for start in range(0, len(bits), 32):
                words.append(sum(bit << i for i, bit in enumerate(bits[start:start + 32])))
            bits = []
            count += 1
        else:
            bits.extend((data >> lane) & 1 for lane in range(z))
    return words, count


def _soft_words(beats, z):
    """LLRs of every codeword, five per word, zero padded per codeword."""
    words = []
    count = 0
    for first in range(0, len(beats), CW_BEATS):
        llrs = []
        for _kind, data in beats[first:first + CW_BEATS]:
            llrs.extend((data >> (LLR_W * lane)) & LLR_MASK for lane in range(z))
        for start in range(0, len(llrs), LLRS_PER_WORD):
            group = llrs[start:start + LLRS_PER_WORD]
            words.append(sum(value << (LLR_W * i) for i, value in enumerate(group)))
        # a partial codeword left at the end of the burst is sent but not counted
        count += len(beats[first:first + CW_BEATS]) == CW_BEATS
    return words, count


def run(jobs, stream_in, build, tim_records, trk_records):
    """Return the m_axis beats as (tdata, tlast, tuser) tuples.

    tim_records and trk_records hold the data of the result records of every
    burst, in burst order.
    """
    bursts = _bursts(stream_in)
    if not len(bursts) == len(jobs) == len(tim_records) == len(trk_records):
        raise ValueError("%d bursts, %d jobs, %d timing and %d tracking records"
                         % (len(bursts), len(jobs), len(tim_records), len(trk_records)))
    beats = []
    for job, (tag, data), tim_record, trk_record in zip(jobs, bursts, tim_records, trk_records):
        if tag != job["tag"]:
            raise ValueError("burst tag %d against job tag %d" % (tag, job["tag"]))
        z = codes.Z_OF_ZSEL[job["zsel"]]
        if build == BUILD_HUB:
            words, sent = _hub_words(data, z)
        else:
            words, sent = _soft_words(data, z)
        for word in words:
            beats.append((word, 0, job["tag"]))
        status = status_words(job, sent, tim_record, trk_record)
        for index, word in enumerate(status):
            beats.append((word, int(index == len(status) - 1), STATUS_USER | job["tag"]))
    return beats


def monitor_beats(beats):
    """The m_axis beats in the testbench monitor format {tuser, tlast, tdata}."""
    return [(KIND_DATA, user << 33 | last << 32 | data) for data, last, user in beats]
