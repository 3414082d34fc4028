"""Bit-accurate front end: hhb_rsmp, hhb_tim, hhb_acq and hhb_trk in sequence."""

from . import fx_acq, fx_rsmp, fx_tim, fx_trk

KIND_DATA, KIND_SOB, KIND_EOB, KIND_SOR = range(4)


def uw_beat(answer):
    found, pos, frac = answer
    return (KIND_DATA, (found << 32) | ((pos & 0xFFFF) << 16) | (frac & 0xFFFF))


def run(jobs, input_stream):
    """Every boundary stream and job list of the front end.

    jobs are the jobs of hhb_ctl and input_stream its SOB, DATA, EOB stream.
    The keys of the result are the names of the top-level monitors: rsmp,
    rsmp_job, mf, tim_job, uw, sym, acq_job, llr, trk_job and trk_res (the
    result records of hhb_trk, frequency in [15:0] and TRUNC in [16]).  The matched
    stream holds every pass-1 output, the longest prefix the RTL can send.
    tim_extra holds the pass-2 loop trace of every burst.
    """
    rsmp_jobs, rsmp_stream = fx_rsmp.run(jobs, input_stream)

    # pass 1 and the search, burst by burst
    answers = []
    for job, (tag, words) in zip(rsmp_jobs, fx_tim.split_bursts(rsmp_stream)):
        if not words:
            answers.append(None)
            continue
        xi, xq = fx_tim.unpack(words)
        yi, yq = fx_tim.pass1(job, xi, xq)
        result = fx_acq.search(job, list(zip(yi.tolist(), yq.tolist())))
        if result is None:
            # samples ran out before an outcome, answered at the EOP
            answers.append((0, 0, 0, 1))
        else:
            answers.append((result["found"], result["pos"] & 0xFFFF,
                            result["frac"]))

    tim_jobs, mf_stream, tim_extra = fx_tim.run(rsmp_jobs, rsmp_stream, answers)
    acq_jobs, sym_stream, acq_answers = fx_acq.run(tim_jobs, mf_stream)
    if acq_answers != [None if a is None else a[:3] for a in answers]:
        raise AssertionError("search answers differ between passes")
    trk_jobs, llr_stream, trk_results = fx_trk.run(acq_jobs, sym_stream, with_results=True)
    return {
        "rsmp": rsmp_stream,
        "rsmp_job": rsmp_jobs,
        "mf": mf_stream,
        "tim_job": tim_jobs,
        "tim_res": fx_tim.result_beats(tim_extra),
        "uw": [uw_beat(answer[:3]) for answer in answers if answer is not None],
        "sym": sym_stream,
        "acq_job": acq_jobs,
        "llr": llr_stream,
        "trk_job": trk_jobs,
        "trk_res": trk_results,
        "tim_extra": tim_extra,
    }
