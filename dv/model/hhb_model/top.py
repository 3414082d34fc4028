"""Top-level test vectors: transmitter, channel, and the model of every unit in order."""

import os

import numpy as np

from . import channel, codes, fx_ctl, fx_dil, fx_ldpc, fx_out, tx
from .job import pack_job

(OP_WRITE, OP_READ, OP_IDLE, OP_POLL, OP_AT_SAMPLE, OP_GO, OP_AT_LINE, OP_WRITE_STROBE,
 OP_IRQ, OP_AT_STATUS, OP_PPROT, OP_READ_NONZERO, OP_TALLY, OP_TALLY_CHECK) = range(14)
FULL_MASK = 0xFFFFFFFF
ID_VALUE = 0x48420100
PUSH_LATENCY = 24
SAMPLE_RATE = 80e6
TAIL_SYMBOLS = 8
GAIN_CYCLES = 420
# the new gains are seen at most 380 cycles after the start, and STATUS is one cycle late
GAIN_DONE = 386
KIND_DATA, KIND_SOB, KIND_EOB, KIND_SOR, KIND_CWE, KIND_EOP = range(6)
LEAD_SYMBOLS = 4

BURST_DEFAULTS = {
    "symbol_rate": 2.5e6, "cic_r": 4, "hb": 2, "step": 1 << 22, "mod": 0, "rate": 0,
    "zsel": 2, "depth": 3, "uw_len": 63, "search": 31, "ncw": 1, "pilot_np": 256,
    "pilot_lp": 4, "uw_thr": 0, "lead": 8, "amplitude": 400.0, "freq": 0.0, "phase": 0.0,
    "ppm": 0.0, "timing": 0.0, "esn0_db": None, "push_at": None, "wrong_bits": 0.0,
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

    def at_line(self, line):
        self.lines.append((OP_AT_LINE, line, 0, 0, 0))

    def write_strobe(self, name_or_addr, value, strobe, error=0):
        addr = fx_ctl.ADDR.get(name_or_addr, name_or_addr)
        self.lines.append((OP_WRITE_STROBE, addr, value, strobe, error))

    def irq(self, level):
        self.lines.append((OP_IRQ, 0, level, 0, 0))

    def at_status(self, cycles):
        self.lines.append((OP_AT_STATUS, cycles, 0, 0, 0))

    def pprot(self, value):
        self.lines.append((OP_PPROT, 0, value, 0, 0))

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
    symbols = tx.frame(job, tx.data_symbols(job, infos, burst["wrong_bits"], rng))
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
    """Every boundary stream of the case, keyed by monitor name, and the APB commands.

    Each stream is a list of (kind, data, flags) lines for the monitors, flags
    bit 0 marking a beat that may be left out and bit 1 a beat of a burst cut
    by a reset, with a KIND_GROUP line ahead of each such burst.
    """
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
    length = case.get("samples") or max(b["start"] + b["len"] for b in bursts) + 2000
    words = channel.stream(air, length, case.get("noise_rms", 0.0), case.get("seed", 1))
    cycles, marks = lay_out(words, case.get("events", []))
    counts = fx_ctl.counts(cycles, regs)
    line_of_sample = [line for line, cycle in enumerate(cycles) if cycle[0]]
    samples_before = np.cumsum([0] + [cycle[0] for cycle in cycles])
    for burst in bursts:
        # START is the count of the burst's first sample unless the case gives it
        if "start_value" in burst:
            burst["start_count"] = int(burst["start_value"]) & fx_ctl.COUNTER_MASK
        else:
            burst["start_count"] = counts[line_of_sample[burst["start"]]]
    soft_resets = [mark["line"] + SOFT_RESET_DELAY + again for mark in marks
                   if mark["type"] == "soft_reset" for again in [0] + again_lines(mark)]
    soft_resets += [mark["after"] + SOFT_RESET_DELAY for mark in marks
                    if mark["type"] == "rst_n" and mark.get("soft_after")]

    pushes = []
    apb = Apb()
    early = [b for b in bursts if b["push_at"] is None and b.get("push_in") is None
             and "push_with" not in b]

    # pushes in the first cycles after rst_n, offered while the first gain calculation runs
    if case.get("push_after_reset"):
        if case.get("registers") or case.get("queue_full"):
            raise ValueError("push_after_reset takes the reset registers and no full queue")
        for burst in early:
            push(apb, burst)
            pushes.append((0, descriptor(burst)))
        apb.go()
        read_gains(apb, regs)
        early = []

    apb.read("ID", ID_VALUE | build_id)
    for name, value in sorted(case.get("registers", {}).items()):
        apb.write(name, int(value))
    # wait for the calculation started by rst_n and the writes
    apb.idle(GAIN_CYCLES)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    read_gains(apb, regs)
    if case.get("register_checks"):
        register_checks(apb, regs)
    case_steps(apb, case.get("apb_before", []), regs, build_id)

    timed = []
    if case.get("queue_full"):
        fill_queue(apb, early, pushes)
    else:
        for burst in early:
            push(apb, burst)
            pushes.append((0, descriptor(burst)))
    by_tag = {burst["tag"]: burst for burst in bursts}
    for burst in bursts:
        if burst["push_at"] is not None:
            timed.append((burst["push_at"], 0, len(timed), ("push", burst)))
        if "push_with" in burst:
            # staged ahead, PUSH accessed push_offset lines after the start line of another burst
            other = by_tag[burst["push_with"]]
            line = line_of_sample[other["start"]] + burst.get("push_offset", 0)
            sample = other["start"] - STAGE_AHEAD
            timed.append((sample, 0, len(timed), ("line", (burst, line, sample))))
    for mark in marks:
        timed.append((mark["sample"], 1, len(timed), ("event", mark)))
    schedule = GainSchedule(case, regs, line_of_sample)
    for step in case.get("gain_steps", []):
        timed.append((step["at"], 0, len(timed), ("gain", step)))
    for step in case.get("apb_timed", []):
        timed.append((step["at"], 0, len(timed), ("steps", step)))
    timed.sort(key=lambda item: item[:3])
    if not case.get("push_after_reset"):
        apb.go()
    for _sample, _order, _index, (what, item) in timed:
        if what == "push":
            apb.at_sample(item["push_at"])
            push(apb, item)
            pushes.append((item["push_at"] + PUSH_LATENCY, descriptor(item)))
        elif what == "line":
            burst, line, sample = item
            apb.at_sample(sample)
            push(apb, burst, staged_only=True)
            apb.at_line(line - 1)
            apb.write("PUSH", 0)
            pushes.append((int(samples_before[line + 1]), descriptor(burst)))
        elif what == "gain":
            schedule.commands(apb, item)
        elif what == "steps":
            apb.at_sample(item["at"])
            case_steps(apb, item["steps"], regs, build_id,
                       timing={"counts": counts, "line_of_sample": line_of_sample})
        else:
            event_commands(apb, item, regs, case, bursts, pushes, samples_before, counts)

    ctl = fx_ctl.run(cycles, pushes, regs, soft_resets,
                     regs_at=schedule.regs_at if schedule.starts else None)
    if ctl["left"]:
        raise ValueError("descriptors left in the queue: %s" % [d["tag"] for d in ctl["left"]])
    # an event can give a horizon of its own, so a burst between two resets is compared in full
    horizon = case.get("cut_horizon", CUT_HORIZON)
    reset_spans = [(mark["line"] - mark.get("horizon", horizon), mark["line"]) for mark in marks
                   if mark["type"] in ("soft_reset", "rst_n")]
    cut = set(ctl["cut"])
    for index, cycle in enumerate(ctl["offer_cycles"]):
        if any(first <= cycle < line for first, line in reset_spans):
            cut.add(index)
    cut_tags = {ctl["jobs"][index]["tag"] for index in cut}
    if len({job["tag"] for job in ctl["jobs"]}) != len(ctl["jobs"]) and cut_tags:
        raise ValueError("a case with resets needs a tag of its own for every burst")

    streams = {name: [] for name in STREAM_NAMES}
    streams["in"] = [(kind, data, 0) for kind, data in ctl["beats"]]
    streams["ctl_job"] = job_lines(ctl["jobs"], set(), "ctl")
    finals = []
    for epoch in sorted(set(ctl["epochs"])):
        members = [i for i, e in enumerate(ctl["epochs"]) if e == epoch]
        jobs = [ctl["jobs"][i] for i in members]
        tags = {job["tag"] for job in jobs}
        stream = epoch_stream(ctl["stream"], tags)
        final = downstream(jobs, stream, build_id, streams, cut_tags,
                           set(case.get(OVF_WINDOW_KEY, [])))
        finals.append(final)
    # rst_n and the commands after a soft reset clear the counters, so they count the last epoch
    final = finals[-1] if ctl["epochs"] and ctl["epochs"][-1] == ctl["resets"] else []
    if build_id != fx_out.BUILD_HUB:
        streams.pop("dec")
        streams.pop("dec_job")

    # counters once every burst has left, STATUS being stale until the last burst has started
    apb.at_sample(max(b["start"] + b["len"] for b in bursts))
    apb.poll("STATUS", fx_ctl.STATUS_IDLE, fx_ctl.STATUS_IDLE)
    # a case whose steps clear the counters while bursts are sent reads them itself
    cleared = case.get("counters_cleared", False)
    if not cleared:
        apb.read("CNT_BURSTS", len(final))
    if case.get(OVF_WINDOW_KEY):
        # the flags of the bursts in the window are judged on m_axis, and the sticky OVF is set
        # unless the case leaves open whether a sample is dropped
        if case.get("ovf_event", True):
            apb.read("EVENTS", event_mask("OVF"), event_mask("OVF"))
        # the records of the window are not modelled, so the steps that read them are refused
        case_steps(apb, case.get("apb_after", []), regs, build_id)
        return streams, apb, cycles
    if not cleared:
        apb.read("CNT_LATE", sum(j["late"] for j in final))
        apb.read("CNT_NO_UW", sum(j["no_uw"] for j in final))
        apb.read("CNT_CW_FAIL", sum(j["cw_fail"] for j in final))
    apb.read("CNT_OVF", 0)
    apb.read("EVENTS", 0, event_mask("OVF"))
    if case.get("register_checks"):
        counter_checks(apb, final)
    if case.get("apb_after"):
        case_steps(apb, case["apb_after"], regs, build_id,
                   {"samples": len(words), "count": counts[-1] if counts else 0,
                    "records": status_records(streams["out"])})
    return streams, apb, cycles


def status_records(lines):
    """Words 0 and 5 of every status record on m_axis."""
    records = []
    words = []
    for _kind, data, _flags in lines:
        if data >> 33 & fx_out.STATUS_USER:
            words.append(data & FULL_MASK)
            if data >> 32 & 1:
                if len(words) != 6:
                    raise ValueError("a status record of %d words" % len(words))
                records.append((words[0], words[5]))
                words = []
    return records


def record_events(records):
    """EVENTS that the status records set, as the control chapter gives them."""
    events = 0
    for word0, word5 in records:
        events |= event_mask("STATUS_SENT")
        for bit, name in ((16, "LATE"), (17, "NO_UW"), (18, "TRUNC")):
            if word0 >> bit & 1:
                events |= event_mask(name)
        if word5 & 0xFF:
            events |= event_mask("CW_FAIL")
    return events


def all_events():
    return (1 << len(fx_ctl.EVENT_BITS)) - 1


def step_value(value, build_id):
    """An integer, a hexadecimal string, or ID for the ID register of the build."""
    if value == "ID":
        return ID_VALUE | build_id
    if isinstance(value, str):
        return int(value, 16)
    return int(value)


def step_address(reg):
    if isinstance(reg, str) and reg in fx_ctl.ADDR:
        return fx_ctl.ADDR[reg]
    return step_value(reg, 0)


def case_steps(apb, steps, regs, build_id, end=None, timing=None):
    """APB commands listed by a case, each a list of an operation and its arguments.

    ``write`` reg value [err], ``strobe`` reg value strobes [err] and ``read``
    reg value [mask [err]] are single accesses. ``nonzero`` reg [mask] expects a
    bit of the mask set, ``tally`` reg mask counts the reads with a bit of the
    mask set, and ``tally_check`` minimum fails when fewer were counted.
    ``poll`` reg value mask, ``idle`` cycles, ``irq`` level, ``pprot`` value
    (for the accesses that follow) and ``at_sample`` index act as in the
    command file. ``at_status`` cycles places the next access that many cycles
    after the first offer of the next status record. ``gains`` [registers]
    waits for GAIN_BUSY low and reads the five gains of the case's registers
    with the given ones changed. ``unmapped`` value reads and writes every word
    address outside the map, each with PSLVERR.

    In timed steps only, ``count_at`` sample reads COUNT_LO with its setup in
    the line of the sample, then COUNT_HI. After the bursts only, ``count_end``
    waits for the last sample and reads the counter the model gives for it,
    ``events`` [bits] reads EVENTS as the model's status records set it with the
    given bits added, ``irq_each`` [bits] enables each event alone and then
    clears each set event alone, reading ``irq`` one cycle after each write, and
    ``counters`` reads the counters of the status records and clears each by a
    write with another strobe.

    A register is a name of the map, an address in hexadecimal or an integer,
    and a value an integer, a hexadecimal string or ``ID``.
    """
    for step in steps:
        op, args = step[0], list(step[1:])
        if op == "write":
            apb.write(step_address(args[0]), step_value(args[1], build_id),
                      error=int(args[2]) if len(args) > 2 else 0)
        elif op == "strobe":
            apb.write_strobe(step_address(args[0]), step_value(args[1], build_id),
                             step_value(args[2], 0), error=int(args[3]) if len(args) > 3 else 0)
        elif op == "read":
            mask = step_value(args[2], 0) if len(args) > 2 else FULL_MASK
            apb.read(step_address(args[0]), step_value(args[1], build_id) & mask, mask,
                     error=int(args[3]) if len(args) > 3 else 0)
        elif op == "nonzero":
            apb.lines.append((OP_READ_NONZERO, step_address(args[0]), 0,
                              step_value(args[1], 0) if len(args) > 1 else FULL_MASK, 0))
        elif op == "tally":
            apb.lines.append((OP_TALLY, step_address(args[0]), 0, step_value(args[1], 0), 0))
        elif op == "tally_check":
            apb.lines.append((OP_TALLY_CHECK, int(args[0]), 0, 0, 0))
        elif op == "poll":
            mask = step_value(args[2], 0)
            apb.lines.append((OP_POLL, step_address(args[0]), step_value(args[1], build_id) & mask,
                              mask, 0))
        elif op == "idle":
            apb.idle(int(args[0]))
        elif op == "at_status":
            apb.at_status(int(args[0]))
        elif op == "irq":
            apb.irq(int(args[0]))
        elif op == "pprot":
            apb.pprot(int(args[0]))
        elif op == "at_sample":
            apb.at_sample(int(args[0]))
        elif op == "gains":
            changed = dict(regs)
            changed.update({name: step_value(value, 0)
                            for name, value in (args[0] if args else {}).items()})
            apb.idle(GAIN_DONE)
            apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
            read_gains(apb, changed)
        elif op == "count_at":
            # the setup cycle in the line of the sample, so the counter of the line before
            if timing is None:
                raise ValueError("count_at is taken only in apb_timed")
            line = timing["line_of_sample"][int(args[0])]
            value = timing["counts"][line - 1]
            apb.at_line(line)
            apb.read("COUNT_LO", value & FULL_MASK)
            apb.read("COUNT_HI", value >> 32)
        elif op == "unmapped":
            for addr in range(0, 1 << 12, 4):
                if addr not in fx_ctl.ADDR.values():
                    apb.read(addr, 0, 0, error=1)
                    apb.write(addr, step_value(args[0], 0), error=1)
        elif op in ("count_end", "events", "irq_each", "counters") and end is None:
            raise ValueError("%s is taken only after the bursts" % op)
        elif op == "count_end":
            apb.at_sample(end["samples"])
            apb.idle(8)
            apb.read("COUNT_LO", end["count"] & FULL_MASK)
            apb.read("COUNT_HI", end["count"] >> 32)
        elif op == "events":
            # the events of the status records and those the case adds
            extra = step_value(args[0], 0) if args else 0
            apb.read("EVENTS", record_events(end["records"]) | extra, all_events())
        elif op == "irq_each":
            # each enable alone, then each set event cleared alone
            events = record_events(end["records"]) | (step_value(args[0], 0) if args else 0)
            for bit in range(len(fx_ctl.EVENT_BITS)):
                apb.write("IRQ_ENABLE", 1 << bit)
                apb.idle(1)
                apb.irq(events >> bit & 1)
            apb.write("IRQ_ENABLE", all_events())
            for bit in range(len(fx_ctl.EVENT_BITS)):
                if events >> bit & 1:
                    apb.write("EVENTS", 1 << bit)
                    events &= ~(1 << bit)
                    apb.read("EVENTS", events, all_events())
                    apb.idle(1)
                    apb.irq(int(events != 0))
            apb.write("IRQ_ENABLE", 0)
        elif op == "counters":
            # the counters of the status records, each cleared by a write with other strobes
            records = end["records"]
            values = {
                "CNT_BURSTS": len(records),
                "CNT_LATE": sum(word0 >> 16 & 1 for word0, _w in records),
                "CNT_NO_UW": sum(word0 >> 17 & 1 for word0, _w in records),
                "CNT_CW_FAIL": sum(word5 & 0xFF for _w, word5 in records),
                "CNT_OVF": 0,
            }
            for strobe, (name, value) in enumerate(sorted(values.items())):
                apb.read(name, value)
                apb.write_strobe(name, 0xA5A5A5A5, 1 << strobe >> 1)
                apb.read(name, 0)
        else:
            raise ValueError("unknown APB step %s" % op)


STREAM_NAMES = ("in", "ctl_job", "rsmp", "rsmp_job", "mf", "tim_job", "uw", "tim_res", "sym",
                "acq_job", "llr", "trk_job", "trk_res", "cw", "dil_job", "dec", "dec_job", "out")
KIND_GROUP = 7
FLAG_CUT = 2
FLAG_FREE = 4
# tags of the bursts around a long m_axis hold, whose words on m_axis may differ from the model
# because samples were dropped at the burst buffer
OVF_WINDOW_KEY = "ovf_window"
CUT_HORIZON = 20000
GUARD = 4
SOFT_RESET_DELAY = 2
STAGE_AHEAD = 100
SOFT_RESET_DROPPED = 56
RESET_CYCLES = 40
RESET_DROPPED = 28
# samples from the end of rst_n to the start of a burst pushed then: started before the STATUS
# read up to the first, still queued at the read from the second
STAGED_STARTED = 200
STAGED_WAITING = 1000
# the last line after a soft reset write in which an rst_n pulse may start
RST_N_AT_LAST = SOFT_RESET_DELAY + fx_ctl.SOFT_RESET_CYCLES + GUARD


class GainSchedule:
    """Loop writes at given samples, and the registers each cycle's job takes.

    A write accessed in line a starts a calculation in line a + 1, which shows
    its gains at most GAIN_WINDOW cycles later. A write in that time abandons
    it, so it never shows. A cycle in which a calculation that completes may or
    may not have shown its gains is refused, because the specification gives
    only the upper bound. The other registers of a job follow the write at
    once, but the steps write only the loop registers.
    """

    WINDOW = 380
    MARGIN = 10
    READ_SPAN = 24
    LOOP_NAMES = ("TIM_LOOP", "PLL_LOOP", "AGC_LOOP", "AGC_LEVEL")

    def __init__(self, case, regs, line_of_sample):
        self.initial = dict(regs)
        self.line_of_sample = line_of_sample
        self.starts = []
        current = dict(regs)
        for step in sorted(case.get("gain_steps", []), key=lambda item: item["at"]):
            for name, value in step.get("write", {}).items():
                if name not in self.LOOP_NAMES:
                    raise ValueError("gain step writes %s, not a loop register" % name)
                current = dict(current, **{name: int(value)})
                self.starts.append((self.access_line(step) + 1, dict(current)))
        for (start, _regs), (later, _later) in zip(self.starts, self.starts[1:]):
            if start + self.WINDOW - self.MARGIN <= later <= start + self.WINDOW + self.MARGIN:
                raise ValueError("loop write at line %d meets the end of the calculation of "
                                 "line %d" % (later - 1, start))

    def access_line(self, step):
        return self.line_of_sample[step["at"]]

    def completes(self, index):
        start = self.starts[index][0]
        return index + 1 == len(self.starts) or self.starts[index + 1][0] > start + self.WINDOW

    def state(self, cycle):
        """Registers behind the gain registers in a cycle, and whether a calculation runs."""
        shown = self.initial
        busy = False
        for index, (start, regs) in enumerate(self.starts):
            if cycle < start:
                break
            end = start + self.WINDOW if self.completes(index) else self.starts[index + 1][0]
            if self.completes(index) and end - self.MARGIN <= cycle <= end + self.MARGIN:
                raise ValueError("cycle %d lies where the calculation of line %d may end"
                                 % (cycle, start))
            busy = cycle < end
            if self.completes(index) and cycle > end:
                shown = regs
        return shown, busy

    def regs_at(self, cycle):
        return self.state(cycle)[0]

    def commands(self, apb, step):
        """The write of a step, or a read of STATUS and the five gains."""
        line = self.access_line(step)
        apb.at_line(line - 1)
        for name, value in step.get("write", {}).items():
            apb.write(name, int(value))
        if step.get("read"):
            shown, busy = self.state(line)
            if self.state(line + self.READ_SPAN) != (shown, busy):
                raise ValueError("gain read at line %d spans a change of the gains" % line)
            apb.read("STATUS", fx_ctl.STATUS_GAIN_BUSY if busy else 0, fx_ctl.STATUS_GAIN_BUSY)
            read_gains(apb, shown)


def event_mask(*names):
    return sum(1 << fx_ctl.EVENT_BITS[name] for name in names)


def descriptor(burst):
    desc = dict(burst)
    desc["start"] = burst["start_count"]
    return desc


def push(apb, burst, staged_only=False):
    for word_index, word in enumerate(fx_ctl.descriptor_words(descriptor(burst))):
        apb.write(fx_ctl.ADDR["DESC0"] + 4 * word_index, word)
    if not staged_only:
        apb.write("PUSH", 0)


def read_gains(apb, regs):
    gains = fx_ctl.gains(regs)
    for name in ("TIM_K1", "TIM_K2", "AGC_K", "PLL_K1", "PLL_K2"):
        apb.read(name, gains[name.lower()])


def lay_out(words, events):
    """Cycles of the sample file with the lines of every event, and where each event sits.

    Guard lines without a sample surround every event, so that the samples on
    either side of it do not depend on the exact cycle in which the event acts.
    """
    cycles = []
    marks = []
    position = [0]

    def idle(count, control=0):
        cycles.extend([(0, 0, 0, control)] * count)

    def feed(upto, control=0):
        while position[0] < min(upto, len(words)):
            cycles.append((1, 0, words[position[0]], control))
            position[0] += 1

    for spec in sorted(events, key=lambda e: e["at"]):
        feed(spec["at"])
        mark = dict(spec)
        idle(GUARD)
        mark["line"] = len(cycles)
        if spec["type"] == "sync":
            cycles.append((0, 1, 0, 0))
            idle(GUARD)
        elif spec["type"] == "count":
            idle(2 * GUARD)
        elif spec["type"] == "soft_reset" and "after_status" in spec:
            # the write waits for status word 0 on m_axis, somewhere in a span without samples
            if spec.get("again") or spec["after_status"] < 1:
                raise ValueError("a soft reset after status word 0 takes one write, one cycle on")
            # a few samples after the span, so the push after it is seen after the flush
            idle(spec["span"])
            feed(spec["at"] + GUARD)
            mark["after"] = len(cycles)
            idle(GUARD)
        elif spec["type"] == "soft_reset" and "rst_n_at" in spec:
            # rst_n pulsed inside the soft reset or just after it, with no sample near either
            if spec.get("again") or not SOFT_RESET_DELAY <= spec["rst_n_at"] <= RST_N_AT_LAST:
                raise ValueError("rst_n after a soft reset write takes one write and falls "
                                 "from its first cycle to %d lines after it" % RST_N_AT_LAST)
            idle(spec["rst_n_at"])
            idle(spec.get("rst_n_cycles", 1), 1)
            mark["after"] = len(cycles)
            idle(max(mark["line"] + SOFT_RESET_DELAY + fx_ctl.SOFT_RESET_CYCLES + GUARD + 1,
                     len(cycles) + 2 * GUARD) - len(cycles))
        elif spec["type"] == "soft_reset":
            # soft_rst is high from two cycles after the setup of the CTRL write, for 64 cycles
            # every later write "again" lines after the first restarts the 64 cycles, and with a
            # list of writes the samples run on to the last of them
            last = (again_lines(spec) or [0])[-1]
            run_on = last if isinstance(spec.get("again"), list) else 0
            idle(6)
            feed(spec["at"] + SOFT_RESET_DROPPED + run_on)
            idle(mark["line"] + SOFT_RESET_DELAY + last + fx_ctl.SOFT_RESET_CYCLES + GUARD + 1
                 - len(cycles))
            mark["after"] = mark["line"] + SOFT_RESET_DELAY + last + fx_ctl.SOFT_RESET_CYCLES
        elif spec["type"] == "rst_n" and "cycles" in spec:
            # a pulse of the given length with no sample inside it
            if spec["cycles"] < 1:
                raise ValueError("an rst_n pulse lasts at least one cycle")
            idle(spec["cycles"], 1)
            mark["after"] = len(cycles)
            if spec.get("soft_after"):
                # a soft reset written with its setup in the first cycle after rst_n
                idle(SOFT_RESET_DELAY + fx_ctl.SOFT_RESET_CYCLES + GUARD + 1)
                mark["soft_end"] = mark["after"] + SOFT_RESET_DELAY + fx_ctl.SOFT_RESET_CYCLES
            idle(2 * GUARD)
        elif spec["type"] == "rst_n" and spec.get("soft_after"):
            raise ValueError("a soft reset after rst_n follows a pulse with cycles")
        elif spec["type"] == "rst_n":
            idle(6, 1)
            feed(spec["at"] + RESET_DROPPED, 1)
            idle(mark["line"] + RESET_CYCLES - len(cycles), 1)
            mark["after"] = len(cycles)
            idle(2 * GUARD)
        else:
            raise ValueError("unknown event %s" % spec["type"])
        if "sync_at" in spec:
            # a sync pulse inside a reset, which rst_n loses and the soft reset keeps
            first = SOFT_RESET_DELAY if spec["type"] == "soft_reset" else 0
            if ("after" not in mark or "rst_n_at" in spec or spec.get("soft_after")
                    or not first <= spec["sync_at"] < mark["after"] - mark["line"]):
                raise ValueError("a sync pulse must fall inside the reset of its event")
            line = mark["line"] + spec["sync_at"]
            cycles[line] = cycles[line][:1] + (1,) + cycles[line][2:]
        mark["sample"] = spec["at"]
        marks.append(mark)
    feed(len(words))
    return cycles, marks


def again_lines(spec):
    """Lines of the later soft reset writes after the first, each inside the reset before it."""
    again = spec.get("again", [])
    again = [again] if isinstance(again, int) else list(again)
    again = [line for line in again if line]
    for before, line in zip([0] + again, again):
        if not before < line < before + fx_ctl.SOFT_RESET_CYCLES:
            raise ValueError("every soft reset write must fall inside the reset of the one before")
    return again


def event_commands(apb, mark, regs, case, bursts, pushes, samples_before, counts):
    """APB commands of one event, timed by the lines of the sample file."""
    kind = mark["type"]
    line = mark["line"]
    staged = [b for b in bursts if b.get("push_in") == mark.get("name")] if "name" in mark else []
    if kind == "count":
        count_reads(apb, line + GUARD // 2, counts)
    elif kind == "soft_reset" and "rst_n_at" in mark:
        apb.at_line(line - SOFT_RESET_DELAY - 1)
        apb.write("PLL_LOOP", regs["PLL_LOOP"])
        apb.at_line(line)
        apb.write("CTRL", 1)
        reset_commands(apb, mark["after"], regs, case, staged, pushes, samples_before)
    elif kind == "soft_reset":
        if "after_status" in mark:
            apb.at_line(line)
            apb.at_status(mark["after_status"])
        else:
            # the soft reset meets a running gain calculation and starts another
            apb.at_line(line - SOFT_RESET_DELAY - 1)
            apb.write("PLL_LOOP", regs["PLL_LOOP"])
            apb.at_line(line)
        apb.write("CTRL", 1)
        apb.read("CTRL", 1, 1)
        apb.write("TIM_LOOP", regs["TIM_LOOP"])
        apb.read("STATUS", fx_ctl.STATUS_QUEUE_EMPTY,
                 fx_ctl.STATUS_QUEUE_EMPTY | fx_ctl.STATUS_QUEUE_FULL | fx_ctl.STATUS_LEVEL)
        apb.write("PUSH", 0, error=1)
        apb.read("EVENTS", event_mask("PUSH_FULL"), event_mask("PUSH_FULL", "OVF"))
        apb.write("EVENTS", event_mask("PUSH_FULL"))
        for burst in staged[:1]:
            push(apb, burst, staged_only=True)
        for again in again_lines(mark):
            apb.at_line(line + again)
            apb.write("CTRL", 1)
        # an access in the first cycle after the soft reset
        apb.at_line(mark["after"])
        if staged:
            apb.write("PUSH", 0)
            pushes.append((int(samples_before[mark["after"] + 1]), descriptor(staged[0]),
                           mark["after"]))
        apb.read("CTRL", 0, 1)
        apb.read("CNT_OVF", 0)
        apb.read("EVENTS", 0, event_mask("OVF", "PUSH_FULL"))
        for name in ("CNT_BURSTS", "CNT_LATE", "CNT_NO_UW", "CNT_CW_FAIL"):
            apb.write(name, 0)
        # registers keep their values
        for name, value in sorted(case.get("registers", {}).items()):
            apb.read(name, int(value))
        # the level is read first, because the staged burst can start before the calculation ends
        apb.read("STATUS", len(staged[:1]) << fx_ctl.STATUS_LEVEL_SHIFT, fx_ctl.STATUS_LEVEL)
        apb.idle(GAIN_CYCLES)
        apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
        read_gains(apb, regs)
        for burst in staged[1:]:
            push(apb, burst)
            pushes.append((int(samples_before[mark["after"]]) + 2 * PUSH_LATENCY,
                           descriptor(burst)))
    elif kind == "rst_n":
        # rst_n meets a running gain calculation
        apb.at_line(line - 2)
        apb.write("PLL_LOOP", regs["PLL_LOOP"])
        first = mark["after"]
        if mark.get("soft_after"):
            # the soft reset clears no register, so the reads after it find the rst_n values
            apb.at_line(first)
            apb.write("CTRL", 1)
            apb.read("CTRL", 1, 1)
            first = mark["soft_end"]
        reset_commands(apb, first, regs, case, staged, pushes, samples_before)


def reset_commands(apb, first, regs, case, staged, pushes, samples_before):
    """An access in line first after rst_n, then every register back at reset."""
    apb.at_line(first)
    staged_words = [0] * fx_ctl.DESC_WORDS
    if staged:
        # the staged descriptor is pushed first, so its job meets the first gain calculation
        if len(staged) > 1 or case.get("registers"):
            raise ValueError("a push after rst_n takes one burst and the reset registers")
        push(apb, staged[0])
        pushes.append((int(samples_before[first]) + 2 * PUSH_LATENCY,
                       descriptor(staged[0])))
        staged_words = fx_ctl.descriptor_words(descriptor(staged[0]))
    apb.read("ID", ID_VALUE | case["_build"])
    apb.idle(GAIN_DONE)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    reset_regs = fx_ctl.registers()
    for name in ("CTRL", "EVENTS", "IRQ_ENABLE", "SYNC_LO", "SYNC_HI",
                 "CNT_BURSTS", "CNT_LATE", "CNT_NO_UW", "CNT_CW_FAIL", "CNT_OVF"):
        apb.read(name, 0)
    apb.read("DESC0", staged_words[0])
    apb.read("DESC5", staged_words[5])
    for name in sorted(fx_ctl.RESET):
        apb.read(name, reset_regs[name])
    # the level counts the staged burst while it waits for a start after this read
    level = 0
    if staged:
        wait = staged[0]["start"] - int(samples_before[first])
        if STAGED_STARTED < wait <= STAGED_WAITING:
            raise ValueError("a burst pushed after rst_n starts close to the STATUS read")
        level = int(wait > STAGED_WAITING)
    apb.read("STATUS", status_level(level),
             fx_ctl.STATUS_QUEUE_EMPTY | fx_ctl.STATUS_QUEUE_FULL | fx_ctl.STATUS_LEVEL)
    apb.idle(GAIN_CYCLES)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    read_gains(apb, reset_regs)
    for name, value in sorted(case.get("registers", {}).items()):
        apb.write(name, int(value))
    apb.idle(GAIN_CYCLES)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    read_gains(apb, regs)


def count_reads(apb, line, counts):
    """COUNT_LO returns the counter of its setup cycle and latches the upper bits."""
    apb.at_line(line)
    value = counts[line - 1]
    apb.read("COUNT_LO", value & 0xFFFFFFFF)
    apb.read("COUNT_HI", value >> 32)


def fill_queue(apb, early, pushes):
    """Sixteen pushes, each level read back, a refused seventeenth and refused illegal ones."""
    if len(early) != fx_ctl.QUEUE_DEPTH:
        raise ValueError("queue_full needs exactly 16 descriptors pushed before the samples")
    mask = (fx_ctl.STATUS_QUEUE_EMPTY | fx_ctl.STATUS_QUEUE_FULL | fx_ctl.STATUS_LEVEL)
    for level, burst in enumerate(early):
        apb.read("STATUS", status_level(level), mask)
        if level == 1:
            illegal_pushes(apb, burst)
        push(apb, burst)
        pushes.append((0, descriptor(burst)))
    apb.read("STATUS", status_level(fx_ctl.QUEUE_DEPTH), mask)
    apb.write("PUSH", 0, error=1)
    apb.read("STATUS", status_level(fx_ctl.QUEUE_DEPTH), mask)
    apb.read("EVENTS", event_mask("PUSH_FULL"), event_mask("PUSH_FULL", "DESC_ILLEGAL"))

    # irq follows EVENTS and IRQ_ENABLE one cycle later
    apb.irq(0)
    apb.write("IRQ_ENABLE", event_mask("PUSH_FULL"))
    apb.idle(2)
    apb.irq(1)
    apb.write("IRQ_ENABLE", event_mask("LATE", "APB_ERR"))
    apb.idle(2)
    apb.irq(0)
    apb.write("IRQ_ENABLE", event_mask("PUSH_FULL"))
    apb.idle(2)
    apb.irq(1)
    apb.write("EVENTS", event_mask("PUSH_FULL"))
    apb.idle(2)
    apb.irq(0)

    # a push that is illegal and finds the queue full sets both events
    words = fx_ctl.descriptor_words(descriptor(early[-1]))
    apb.write(fx_ctl.ADDR["DESC0"] + 20, 0)
    apb.write("PUSH", 0, error=1)
    apb.read("EVENTS", event_mask("PUSH_FULL", "DESC_ILLEGAL"),
             event_mask("PUSH_FULL", "DESC_ILLEGAL"))
    apb.idle(2)
    apb.irq(1)
    apb.write(fx_ctl.ADDR["DESC0"] + 20, words[5])
    apb.write("EVENTS", event_mask("PUSH_FULL", "DESC_ILLEGAL"))
    apb.read("EVENTS", 0, event_mask("PUSH_FULL", "DESC_ILLEGAL"))
    apb.write("IRQ_ENABLE", event_mask("LATE"))
    apb.idle(2)
    apb.irq(0)


def status_level(level):
    value = level << fx_ctl.STATUS_LEVEL_SHIFT
    if level == 0:
        value |= fx_ctl.STATUS_QUEUE_EMPTY
    if level == fx_ctl.QUEUE_DEPTH:
        value |= fx_ctl.STATUS_QUEUE_FULL
    return value


ILLEGAL = (
    ("cic_r", 0), ("cic_r", 17), ("cic_r", 31), ("hb", 3), ("mod", 3), ("zsel", 3),
    ("step", (1 << 22) - 1), ("step", (1 << 23) + 1), ("step", 0), ("ncw", 0), ("len", 0),
)


def illegal_pushes(apb, burst):
    """Every illegal field of a descriptor, refused and not queued."""
    base = descriptor(burst)
    mask = fx_ctl.STATUS_QUEUE_EMPTY | fx_ctl.STATUS_LEVEL
    variants = [dict(base, **{field: value}) for field, value in ILLEGAL]
    variants.append(dict(base, cic_r=1, hb=0))
    variants.append(dict(base, pilot_lp=3, pilot_np=0))
    for variant in variants:
        if fx_ctl.legal(variant):
            raise ValueError("descriptor meant to be illegal is legal: %s" % variant)
        for word_index, word in enumerate(fx_ctl.descriptor_words(variant)):
            apb.write(fx_ctl.ADDR["DESC0"] + 4 * word_index, word)
        apb.write("PUSH", 0, error=1)
        apb.read("EVENTS", event_mask("DESC_ILLEGAL"), event_mask("DESC_ILLEGAL", "PUSH_FULL"))
        apb.write("EVENTS", event_mask("DESC_ILLEGAL"))
        apb.read("EVENTS", 0, event_mask("DESC_ILLEGAL"))
        apb.read("STATUS", status_level(1), mask)


UNMAPPED = (0x024, 0x03C, 0x068, 0x078, 0x09C, 0x0B4, 0x0BC, 0x0D4, 0x100, 0x7FC, 0xFFC)


def register_checks(apb, regs):
    """Unmapped addresses, strobes, read-only and write-one-to-clear registers, the gains."""
    for addr in UNMAPPED:
        apb.read(addr, 0, 0, error=1)
        apb.write(addr, 0xFFFFFFFF, error=1)
    apb.read("EVENTS", event_mask("APB_ERR"))
    apb.read("SYNC_LO", 0)
    apb.read("IRQ_ENABLE", 0)

    # a byte whose strobe is low is neither written nor cleared
    apb.write_strobe("EVENTS", event_mask("APB_ERR"), 0x1)
    apb.read("EVENTS", event_mask("APB_ERR"))
    apb.write("EVENTS", 0)
    apb.read("EVENTS", event_mask("APB_ERR"))
    apb.write_strobe("EVENTS", event_mask("APB_ERR"), 0x2)
    apb.read("EVENTS", 0)
    for name in ("SYNC_LO", "DESC0", "DESC4", "DESC9"):
        apb.write(name, 0xFFFFFFFF)
        apb.write_strobe(name, 0x12345678, 0x5)
        apb.read(name, 0xFF34FF78)
        apb.write_strobe(name, 0x00000000, 0x8)
        apb.read(name, 0x0034FF78)
        apb.write_strobe(name, 0xABCDEF01, 0x0)
        apb.read(name, 0x0034FF78)
        apb.write(name, 0)
    apb.write_strobe("SYNC_HI", 0xFFFFFFFF, 0x2)
    apb.read("SYNC_HI", 0x0000FF00)
    apb.write("SYNC_HI", 0)
    apb.write_strobe("IRQ_ENABLE", 0xFFFFFFFF, 0xE)
    apb.read("IRQ_ENABLE", 0x00000100)
    apb.write("IRQ_ENABLE", 0)
    apb.write_strobe("CTRL", 1, 0x0)
    apb.read("CTRL", 0)
    apb.write_strobe("DECODER", 0x00000305, 0x1)
    apb.read("DECODER", (regs["DECODER"] & 0xFFFFFF00) | 0x05)
    apb.write("DECODER", regs["DECODER"])

    # writes to read-only registers are ignored without error
    apb.write("ID", 0)
    apb.read("ID", ID_VALUE, 0xFFFFFF00)
    apb.write("COUNT_LO", 0xFFFFFFFF)
    apb.read("COUNT_LO", 0)
    apb.write("TIM_K1", 0)
    read_gains(apb, regs)
    apb.write("STATUS", 0xFFFFFFFF)
    apb.read("STATUS", fx_ctl.STATUS_IDLE | fx_ctl.STATUS_QUEUE_EMPTY,
             fx_ctl.STATUS_IDLE | fx_ctl.STATUS_QUEUE_EMPTY | fx_ctl.STATUS_QUEUE_FULL
             | fx_ctl.STATUS_LEVEL | fx_ctl.STATUS_BURST_ACTIVE | fx_ctl.STATUS_GAIN_BUSY)

    # a loop write with no strobe starts no calculation
    apb.write_strobe("TIM_LOOP", 0, 0x0)
    apb.idle(2)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    apb.read("TIM_LOOP", regs["TIM_LOOP"])

    # the calculator runs after a loop write, a second write starts it again
    other = dict(regs)
    other["TIM_LOOP"] = 0x33330148
    other["PLL_LOOP"] = 0x2D3F0A3D
    other["AGC_LOOP"] = 0x0000028F
    other["AGC_LEVEL"] = 0x00206000
    apb.write("TIM_LOOP", other["TIM_LOOP"])
    apb.idle(2)
    apb.read("STATUS", fx_ctl.STATUS_GAIN_BUSY, fx_ctl.STATUS_GAIN_BUSY)
    apb.idle(40)
    for name in ("PLL_LOOP", "AGC_LOOP", "AGC_LEVEL"):
        apb.write(name, other[name])
    apb.idle(2)
    apb.read("STATUS", fx_ctl.STATUS_GAIN_BUSY, fx_ctl.STATUS_GAIN_BUSY)
    apb.idle(GAIN_DONE)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    read_gains(apb, other)
    for name in ("TIM_LOOP", "PLL_LOOP", "AGC_LOOP", "AGC_LEVEL"):
        apb.read(name, other[name])

    # zero target, damping and bandwidth: quotients by zero saturate
    degenerate = dict(regs, TIM_LOOP=0, PLL_LOOP=0x2D3F0000, AGC_LOOP=0, AGC_LEVEL=0x00100000)
    for name in ("TIM_LOOP", "PLL_LOOP", "AGC_LOOP", "AGC_LEVEL"):
        apb.write(name, degenerate[name])
    apb.idle(GAIN_DONE)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    read_gains(apb, degenerate)
    for name in ("TIM_LOOP", "PLL_LOOP", "AGC_LOOP", "AGC_LEVEL"):
        apb.write(name, regs[name])
    apb.idle(GAIN_DONE)
    apb.read("STATUS", 0, fx_ctl.STATUS_GAIN_BUSY)
    read_gains(apb, regs)


def counter_checks(apb, final):
    """Events of the bursts, the irq they raise, and counters cleared by a write."""
    apb.read("EVENTS", event_mask("LATE", "STATUS_SENT"),
             event_mask("LATE", "STATUS_SENT", "PUSH_FULL", "DESC_ILLEGAL", "APB_ERR"))
    apb.irq(1)
    apb.write("IRQ_ENABLE", event_mask("APB_ERR"))
    apb.idle(2)
    apb.irq(0)
    apb.write("IRQ_ENABLE", event_mask("STATUS_SENT"))
    apb.idle(2)
    apb.irq(1)
    apb.write("EVENTS", 0x1FF)
    apb.idle(2)
    apb.irq(0)
    apb.read("EVENTS", 0)
    apb.write("IRQ_ENABLE", 0)
    late = sum(j["late"] for j in final)
    apb.read("CNT_LATE", late)
    apb.write("CNT_LATE", 0xFFFFFFFF)
    apb.read("CNT_LATE", 0)
    apb.read("CNT_BURSTS", len(final))
    apb.write_strobe("CNT_BURSTS", 0, 0x0)
    apb.read("CNT_BURSTS", 0)


def epoch_stream(stream, tags):
    """The beats of the bursts with the given tags."""
    result = []
    keep = False
    for kind, data in stream:
        if kind == KIND_SOB:
            keep = (data & 0xFFFF) in tags
        if keep:
            result.append((kind, data))
    return result


def marker_lines(beats, cut_tags, optional=None):
    """Lines of a stream with SOB and EOB markers, the bursts in cut_tags flagged."""
    lines = []
    cut = False
    for index, (kind, data) in enumerate(beats):
        flags = optional[index] if optional is not None else 0
        if kind == KIND_SOB:
            cut = (data & 0xFFFF) in cut_tags
            if cut:
                lines.append((KIND_GROUP, data & 0xFFFF, 0))
        lines.append((kind, data, flags | (FLAG_CUT if cut else 0)))
        if kind == KIND_EOB:
            cut = False
    return lines


def job_lines(jobs, cut_tags, link):
    return tagged_lines([(KIND_DATA, pack_job(job, link)) for job in jobs],
                        [job["tag"] for job in jobs], cut_tags)


def tagged_lines(beats, tags, cut_tags):
    """Lines of a stream with one beat per burst."""
    lines = []
    for (kind, data), tag in zip(beats, tags):
        if tag in cut_tags:
            lines.append((KIND_GROUP, tag, 0))
            lines.append((kind, data, FLAG_CUT))
        else:
            lines.append((kind, data, 0))
    return lines


def out_lines(beats, cut_tags, free_tags=frozenset()):
    """m_axis lines, each cut or free burst opened by its tag and its words per codeword."""
    lines = []
    index = 0
    while index < len(beats):
        tag = beats[index][2] & 0xFFFF
        last = index
        while not beats[last][1]:
            last += 1
        burst = beats[index:last + 1]
        if tag in cut_tags or tag in free_tags:
            data_words = sum(1 for _d, _l, user in burst if not user & fx_out.STATUS_USER)
            sent = burst[-6][0] >> 24
            per_codeword = data_words // sent if sent else 0
            lines.append((KIND_GROUP, per_codeword << 16 | tag, 0))
        flags = FLAG_CUT if tag in cut_tags else FLAG_FREE if tag in free_tags else 0
        for data, last_flag, user in burst:
            lines.append((KIND_DATA, user << 33 | last_flag << 32 | data, flags))
        index = last + 1
    return lines


def downstream(jobs, stream, build_id, streams, cut_tags, free_tags=frozenset()):
    """Model every unit after hhb_ctl for the bursts of one epoch, adding to the streams."""
    from . import fx_front, fx_tim

    front = fx_front.run(jobs, stream)
    dil_jobs, cw = fx_dil.run(front["trk_job"], front["llr"])
    tags = [job["tag"] for job in jobs]
    for name in ("rsmp", "sym", "llr"):
        streams[name] += marker_lines(front[name], cut_tags)
    streams["cw"] += marker_lines(cw, cut_tags)
    matched = matched_beats(front["mf"])
    streams["mf"] += marker_lines([(k, d) for k, d, _o in matched], cut_tags,
                                  [o for _k, _d, o in matched])
    searched = [tag for tag, words in fx_tim.split_bursts(front["rsmp"]) if words]
    streams["uw"] += tagged_lines(front["uw"], searched, cut_tags)
    streams["tim_res"] += tagged_lines(front["tim_res"], tags, cut_tags)
    streams["trk_res"] += tagged_lines(front["trk_res"], tags, cut_tags)
    for name in ("rsmp_job", "tim_job", "acq_job", "trk_job"):
        streams[name] += job_lines(front[name], cut_tags, name[:-len("_job")])
    streams["dil_job"] += job_lines(dil_jobs, cut_tags, "dil")
    tim_records = [data for _kind, data in front["tim_res"]]
    trk_records = [data for _kind, data in front["trk_res"]]
    if build_id == fx_out.BUILD_HUB:
        dec_jobs, dec = fx_ldpc.run(dil_jobs, cw)
        streams["dec"] += marker_lines(dec, cut_tags)
        streams["dec_job"] += job_lines(dec_jobs, cut_tags, "dec")
        final = dec_jobs
        out = fx_out.run(dec_jobs, dec, build_id, tim_records, trk_records)
    else:
        final = dil_jobs
        out = fx_out.run(dil_jobs, cw, build_id, tim_records, trk_records)
    streams["out"] += out_lines(out, cut_tags, free_tags)
    return final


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
    case = dict(case, _build=build_id)
    streams, apb, cycles = build(case, build_id)
    os.makedirs(out_dir, exist_ok=True)
    for name, lines in streams.items():
        with open(os.path.join(out_dir, name + ".txt"), "w") as handle:
            for line in lines:
                handle.write("%x %x %x\n" % line)
    apb.save(os.path.join(out_dir, "apb.txt"))
    with open(os.path.join(out_dir, "samples.txt"), "w") as handle:
        for valid, sync, word, control in cycles:
            handle.write("%x %x %x %x\n" % (valid, sync, word, control))
    return streams
