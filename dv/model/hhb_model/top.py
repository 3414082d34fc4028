"""Top-level test vectors: transmitter, channel, and the model of every unit in order."""

import os

import numpy as np

from . import channel, codes, fx_ctl, fx_dil, fx_ldpc, fx_out, tx
from .vectors import write_jobs, write_stream

OP_WRITE, OP_READ, OP_IDLE, OP_POLL, OP_AT_SAMPLE, OP_GO = range(6)
FULL_MASK = 0xFFFFFFFF
ID_VALUE = 0x48420100
PUSH_LATENCY = 24
SAMPLE_RATE = 80e6
TAIL_SYMBOLS = 8
GAIN_CYCLES = 200
KIND_DATA, KIND_SOB, KIND_EOB, KIND_SOR, KIND_CWE, KIND_EOP = range(6)
LEAD_SYMBOLS = 4

BURST_DEFAULTS = {
    "symbol_rate": 2.5e6, "cic_r": 4, "hb": 2, "step": 1 << 22, "mod": 0, "rate": 0,
    "zsel": 2, "depth": 3, "uw_len": 63, "search": 31, "ncw": 1, "pilot_np": 256,
    "pilot_lp": 4, "lead": 8, "amplitude": 400.0, "freq": 0.0, "phase": 0.0, "ppm": 0.0,
    "timing": 0.0, "esn0_db": None, "push_at": None,
}


class Apb:
    """APB command file of the testbench."""

    def __init__(self):
        self.lines = []

    def write(self, name_or_addr, value, error=0):
        addr = fx_ctl.ADDR.get(name_or_addr, name_or_addr)
        self.lines.append((OP_WRITE, addr, value, 0, error))

    def read(self, name_or_addr, value, mask=FULL_MASK, error=0):
        addr = fx_ctl.ADDR.get(name_or_addr, name_or_addr)
        self.lines.append((OP_READ, addr, value, mask, error))

    def poll(self, name, value, mask):
        self.lines.append((OP_POLL, fx_ctl.ADDR[name], value, mask, 0))

    def idle(self, cycles):
        self.lines.append((OP_IDLE, cycles, 0, 0, 0))

    def at_sample(self, index):
        self.lines.append((OP_AT_SAMPLE, index, 0, 0, 0))

    def go(self):
        self.lines.append((OP_GO, 0, 0, 0, 0))

    def save(self, path):
        with open(path, "w") as handle:
            for line in self.lines:
                handle.write("%x %x %x %x %x\n" % line)


def descriptors(case, rng):
    """Descriptor fields and channel burst of every burst of the case, in push order."""
    result = []
    for index, spec in enumerate(case["bursts"]):
        burst = dict(BURST_DEFAULTS)
        burst.update(spec)
        burst.setdefault("tag", index + 1)
        if "uw" not in spec:
            burst["uw"] = int(rng.integers(0, 1 << 62)) << 64 | int(rng.integers(0, 1 << 62))
        elif isinstance(spec["uw"], str):
            burst["uw"] = int(spec["uw"], 16)
        burst["uw"] &= (1 << (burst["uw_len"] + 1)) - 1
        result.append(burst)
    return result


def on_air(burst, regs, rng):
    """Channel burst and symbol count of one descriptor."""
    job = fx_ctl.make_job(burst, regs, False)
    z = codes.Z_OF_ZSEL[burst["zsel"]]
    infos = tx.random_info(rng, burst["rate"], z, burst["ncw"])
    symbols = tx.frame(job, tx.data_symbols(job, infos))
    sps = SAMPLE_RATE / burst["symbol_rate"]
    centre = burst["start"] + burst["lead"] * sps
    air = channel.Burst(symbols, burst["symbol_rate"], int(round(centre)),
                        amplitude=burst["amplitude"], freq=burst["freq"],
                        phase=burst["phase"], ppm=burst["ppm"], timing=burst["timing"],
                        esn0_db=burst["esn0_db"], seed=int(rng.integers(1, 1 << 30)))
    if "len" not in burst:
        burst["len"] = int(np.ceil((burst["lead"] + len(symbols) + TAIL_SYMBOLS) * sps))
    return air, infos


def build(case, build_id):
    """Every boundary stream of the case, keyed by monitor name, and the APB commands."""
    from . import fx_front

    rng = np.random.default_rng(case.get("seed", 1))
    regs = fx_ctl.registers({k: int(v) for k, v in case.get("registers", {}).items()})
    bursts = descriptors(case, rng)
    air = []
    for index, burst in enumerate(bursts):
        if "start" not in burst:
            # back to back: the burst starts where the previous one ends
            burst["start"] = bursts[index - 1]["start"] + bursts[index - 1]["len"]
        signal, _infos = on_air(burst, regs, rng)
        air.append(signal)
        # the descriptor START counts samples from 1
        burst["start_count"] = burst["start"] + 1
    length = case.get("samples") or max(b["start"] + b["len"] for b in bursts) + 2000
    words = channel.stream(air, length, case.get("noise_rms", 0.0), case.get("seed", 1))
    cycles = [(1, 0, word) for word in words]

    pushes = []
    apb = Apb()
    apb.read("ID", ID_VALUE | build_id)
    for name, value in sorted(case.get("registers", {}).items()):
        apb.write(name, int(value))
    # the gain calculation ends within 200 cycles of its start
    apb.idle(GAIN_CYCLES)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    gains = fx_ctl.gains(regs)
    for name in ("TIM_K1", "TIM_K2", "AGC_K", "PLL_K1", "PLL_K2"):
        apb.read(name, gains[name.lower()])
    early = [b for b in bursts if b["push_at"] is None]
    late = sorted((b for b in bursts if b["push_at"] is not None), key=lambda b: b["push_at"])
    for burst in early + late:
        if burst is (late[0] if late else None):
            apb.go()
        desc = dict(burst)
        desc["start"] = burst["start_count"]
        first = 0
        if burst["push_at"] is not None:
            apb.at_sample(burst["push_at"])
            first = burst["push_at"] + PUSH_LATENCY
        for word_index, word in enumerate(fx_ctl.descriptor_words(desc)):
            apb.write(fx_ctl.ADDR["DESC0"] + 4 * word_index, word)
        apb.write("PUSH", 0)
        pushes.append((first, desc))
    if not late:
        apb.go()

    ctl_jobs, in_stream, in_beats, left = fx_ctl.run(cycles, pushes, regs)
    if left:
        raise ValueError("descriptors left in the queue: %s" % [d["tag"] for d in left])
    front = fx_front.run(ctl_jobs, in_stream)
    dil_jobs, cw = fx_dil.run(front["trk_job"], front["llr"])
    streams = {"in": in_beats, "rsmp": front["rsmp"], "uw": front["uw"],
               "sym": front["sym"], "llr": front["llr"], "cw": cw,
               "tim_res": front["tim_res"], "trk_res": front["trk_res"]}
    tim_records = [data for _kind, data in front["tim_res"]]
    trk_records = [data for _kind, data in front["trk_res"]]
    jobs = {"ctl_job": ctl_jobs, "rsmp_job": front["rsmp_job"], "tim_job": front["tim_job"],
            "acq_job": front["acq_job"], "trk_job": front["trk_job"], "dil_job": dil_jobs}
    if build_id == fx_out.BUILD_HUB:
        dec_jobs, dec = fx_ldpc.run(dil_jobs, cw)
        streams["dec"] = dec
        jobs["dec_job"] = dec_jobs
        final = dec_jobs
        out = fx_out.run(dec_jobs, dec, build_id, tim_records, trk_records)
    else:
        final = dil_jobs
        out = fx_out.run(dil_jobs, cw, build_id, tim_records, trk_records)
    streams["out"] = fx_out.monitor_beats(out)

    # counters once every burst has left, STATUS being stale until the last burst has started
    apb.at_sample(max(b["start"] + b["len"] for b in bursts))
    apb.poll("STATUS", fx_ctl.STATUS_IDLE, fx_ctl.STATUS_IDLE)
    apb.read("CNT_BURSTS", len(final))
    apb.read("CNT_LATE", sum(j["late"] for j in final))
    apb.read("CNT_NO_UW", sum(j["no_uw"] for j in final))
    apb.read("CNT_CW_FAIL", sum(j["cw_fail"] for j in final))
    apb.read("CNT_OVF", 0)
    return streams, matched_beats(front["mf"]), jobs, apb, cycles


def matched_beats(stream):
    """Matched-stream beats with the optional flag of each.

    hhb_tim forwards pass-1 samples only until the answer of hhb_acq arrives,
    and an EOP only when its samples run out first, so the pass-1 DATA beats
    are optional, and so is an EOP that the model does not require.
    """
    beats = []
    pass1 = False
    samples = 0
    for kind, data in stream:
        if kind == KIND_SOB:
            pass1 = True
            samples = 0
        elif kind == KIND_DATA and pass1:
            samples += 1
        elif pass1:
            if kind != KIND_EOP and samples:
                beats.append((KIND_EOP, data & 0xFFFF, 1))
            pass1 = False
        beats.append((kind, data, int(pass1 and kind == KIND_DATA)))
    return beats


def write(case, out_dir, build_id=1):
    streams, matched, jobs, apb, cycles = build(case, build_id)
    os.makedirs(out_dir, exist_ok=True)
    for name, beats in streams.items():
        write_stream(os.path.join(out_dir, name + ".txt"), beats)
    with open(os.path.join(out_dir, "mf.txt"), "w") as handle:
        for beat in matched:
            handle.write("%x %x %x\n" % beat)
    for name, values in jobs.items():
        write_jobs(os.path.join(out_dir, name + ".txt"), values)
    apb.save(os.path.join(out_dir, "apb.txt"))
    with open(os.path.join(out_dir, "samples.txt"), "w") as handle:
        for valid, sync, word in cycles:
            handle.write("%x %x %x\n" % (valid, sync, word))
    return streams, jobs
