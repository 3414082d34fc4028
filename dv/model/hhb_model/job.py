"""Job record packing, one layout per link, field positions taken from rtl/hhb_defs.vh."""

import os
import re

# links named by the unit that sends the record
LINKS = ("ctl", "rsmp", "tim", "acq", "trk", "dil", "dec")

_DEFS = os.path.join(os.path.dirname(os.path.abspath(__file__)),
                     "..", "..", "..", "rtl", "hhb_defs.vh")

# fields that hold two's complement values
SIGNED = ("freq_coarse", "phase", "uw_frac")

# macros of a layout that are not fields
_NOT_FIELDS = ("W", "ONWARD", "ONWARD_W", "FROM_TIM")


def _read_layouts(path):
    layouts = {link: {} for link in LINKS}
    widths = {}
    pattern = re.compile(r"`define\s+HHB_([A-Z]+)_JOB_(\w+)\s+(\d+)(?::(\d+))?\s*$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match or match.group(1).lower() not in layouts:
                continue
            link, name = match.group(1).lower(), match.group(2)
            if name == "W":
                widths[link] = int(match.group(3))
            if name in _NOT_FIELDS:
                continue
            msb = int(match.group(3))
            lsb = int(match.group(4)) if match.group(4) else msb
            layouts[link][name.lower()] = (msb, lsb)
    return layouts, widths


LAYOUTS, WIDTHS = _read_layouts(_DEFS)


def empty_job():
    return {name: 0 for layout in LAYOUTS.values() for name in layout}


def pack_job(job, link):
    """The record of one link, fields that the link does not carry are left out."""
    word = 0
    for name, (msb, lsb) in LAYOUTS[link].items():
        value = job[name]
        bits = msb - lsb + 1
        if name in SIGNED:
            if not -(1 << (bits - 1)) <= value < (1 << (bits - 1)):
                raise ValueError("%s out of range: %d" % (name, value))
        elif not 0 <= value < (1 << bits):
            raise ValueError("%s out of range: %d" % (name, value))
        word |= (value & ((1 << bits) - 1)) << lsb
    return word


def unpack_job(word, link):
    """Fields of one link's record, every field the link does not carry reads 0."""
    job = empty_job()
    for name, (msb, lsb) in LAYOUTS[link].items():
        bits = msb - lsb + 1
        value = (word >> lsb) & ((1 << bits) - 1)
        if name in SIGNED and value >> (bits - 1):
            value -= 1 << bits
        job[name] = value
    return job
