#!/usr/bin/env python3
"""Draw mutant lines across the units with shuf and pick each fault from a fixed operator list."""
import argparse
import csv
import glob
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["ctl", "rsmp", "tim", "acq", "trk", "dil", "ldpc", "out"]
PER_CLASS = 15
UNIT_CAP = 3
SEED_TEXT = "holyhead-bdm mutants"

# ordered operator list: the first one that applies to a line is used
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (">>>", ">>"),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|count|ptr|level|busy|sob|eob|kind|last|done|start|flag|stall|"
    r"_en\b|enable|full|empty|phase_sel|slot|iter|pop|push|sel|mode|active|pending",
    re.IGNORECASE,
)
# a fault in a loop header leaves a loop that never ends, which does not build
SKIP = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|localparam|parameter|module|endmodule|"
    r"`|//|\)|\(|genvar|function|endfunction|task|endtask|for\b)"
)
TOP_TEST = "short_qpsk:verilator:hub"
UNIT_TEST = {"ldpc": "ldpc_short:verilator:hub"}
HEADER = ["id", "unit", "class", "file", "line", "old", "new", "test", "note"]


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def candidates():
    rows = []
    for unit in UNITS:
        for path in sorted(glob.glob(f"rtl/hhb_{unit}*.v")):
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    code = strip_comment(text)
                    if not code.strip() or SKIP.match(code):
                        continue
                    # a nonblocking assignment's "<=" is not a relational operator
                    probe = re.sub(r"^\s*[\w\[\]\.:`]+\s*<=", "", code)
                    fault = None
                    for old, new in OPERATORS:
                        if old in probe:
                            fault = (old, new)
                            break
                    if fault is None:
                        continue
                    klass = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((unit, klass, path, number, code, fault))
    return rows


def shuffled(keys):
    seed = subprocess.run(
        ["bash", "-c", f"yes '{SEED_TEXT}' | head -c 65536"],
        capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile(suffix=".bin") as source:
        source.write(seed)
        source.flush()
        result = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def apply_fault(code, fault):
    old, new = fault
    head = re.match(r"^(\s*[\w\[\]\.:`]+\s*<=)", code)
    prefix = head.group(1) if head else ""
    body = code[len(prefix):]
    return prefix + body.replace(old, new, 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--add", type=int, default=0,
                        help="draw this many further rows into an existing table")
    args = parser.parse_args()
    table = os.path.abspath(args.table)
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

    existing = []
    if os.path.exists(table):
        with open(table) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
        if not args.add:
            print("table exists; draws only add rows (use --add N)")
            return 1
    taken = {(row["file"], int(row["line"])) for row in existing}
    taken_text = {(row["file"], row["old"]) for row in existing}

    pool = {f"{path}:{number}": (unit, klass, path, number, code, fault)
            for unit, klass, path, number, code, fault in candidates()
            if (path, number) not in taken and (path, code.strip()) not in taken_text}
    order = shuffled(sorted(pool))

    # further draws even out the classes first, then fill the least used units
    have = {"control": 0, "data": 0}
    per_unit = {}
    for row in existing:
        have[row["class"]] += 1
        per_unit[(row["unit"], row["class"])] = per_unit.get((row["unit"], row["class"]), 0) + 1
    wanted = {"control": PER_CLASS, "data": PER_CLASS}
    if args.add:
        wanted = {"control": 0, "data": 0}
        for _ in range(args.add):
            klass = min(("control", "data"), key=lambda name: have[name] + wanted[name])
            wanted[klass] += 1
    picked = []
    caps = range(1, UNIT_CAP + len(UNITS) + 1) if args.add else [UNIT_CAP]
    for cap in caps:
        for key in order:
            unit, klass, path, number, code, fault = pool[key]
            if wanted[klass] == 0 or per_unit.get((unit, klass), 0) >= cap:
                continue
            if any(item[2:4] == (path, number) for item in picked):
                continue
            per_unit[(unit, klass)] = per_unit.get((unit, klass), 0) + 1
            wanted[klass] -= 1
            picked.append((unit, klass, path, number, code, fault))
    if any(wanted.values()):
        print(f"not enough candidate lines: {wanted}")
        return 1

    # numbers of rows that left the table are never used again
    removed = os.path.join(os.path.dirname(table), "removed.tsv")
    if os.path.exists(removed):
        with open(removed) as handle:
            existing_ids = [row["id"] for row in csv.DictReader(handle, delimiter="\t")]
    else:
        existing_ids = []
    existing_ids += [row["id"] for row in existing]
    start = max((int(name[1:]) for name in existing_ids), default=0)
    with open(table, "a" if existing else "w", newline="") as handle:
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        if not existing:
            writer.writerow(HEADER)
        for index, (unit, klass, path, number, code, fault) in enumerate(picked, start + 1):
            writer.writerow([f"M{index:02d}", unit, klass, path, number, code.strip(),
                             apply_fault(code, fault).strip(), UNIT_TEST.get(unit, TOP_TEST), ""])
    print(f"{len(picked)} rows written to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
