"""Job record packing, field positions taken from rtl/hhb_defs.vh."""

import os
import re

JOB_W = 544

_DEFS = os.path.join(os.path.dirname(os.path.abspath(__file__)),
                     "..", "..", "..", "rtl", "hhb_defs.vh")

# fields that hold two's complement values
SIGNED = ("freq_coarse", "phase", "uw_frac")


def _read_fields(path):
    fields = {}
    pattern = re.compile(r"`define\s+HHB_JOB_(\w+)\s+(\d+)(?::(\d+))?\s*$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match or match.group(1) == "W":
                continue
            msb = int(match.group(2))
            lsb = int(match.group(3)) if match.group(3) else msb
            fields[match.group(1).lower()] = (msb, lsb)
    return fields


FIELDS = _read_fields(_DEFS)


def width(name):
    msb, lsb = FIELDS[name]
    return msb - lsb + 1


def empty_job():
    return {name: 0 for name in FIELDS}


def pack_job(job):
    word = 0
    for name, value in job.items():
        msb, lsb = FIELDS[name]
        bits = msb - lsb + 1
        if name in SIGNED:
            if not -(1 << (bits - 1)) <= value < (1 << (bits - 1)):
                raise ValueError("%s out of range: %d" % (name, value))
        elif not 0 <= value < (1 << bits):
            raise ValueError("%s out of range: %d" % (name, value))
        word |= (value & ((1 << bits) - 1)) << lsb
    return word


def unpack_job(word):
    job = {}
    for name, (msb, lsb) in FIELDS.items():
        bits = msb - lsb + 1
        value = (word >> lsb) & ((1 << bits) - 1)
        if name in SIGNED and value >> (bits - 1):
            value -= 1 << bits
        job[name] = value
    return job
