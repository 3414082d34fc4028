#!/usr/bin/env python3
"""Compare the store table of the specification with the stores that slang elaborates in both builds."""

import collections
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DOC = os.path.join(ROOT, "doc", "synthesis.rst")
BUILDS = [("hub", 1, "rtl/hhb_hub.f"), ("soft", 0, "rtl/hhb_soft.f")]
LISTED_BITS = 64
FIFOS = {"hhb_fifo"}
WRAPPERS = {"hhb_ram_1p", "hhb_ram_2p", "hhb_ram_dp"}
MACROS = {"hhb_sram_1p": "1P", "hhb_sram_2p": "2P"}

# arrays over the listed size that are pipeline registers or tap lines, not stores
NOT_STORES = [
    ("u_rsmp.u_main.acc_reg", "CIC integrator stages"),
    ("u_rsmp.u_shadow.acc_reg", "CIC integrator stages"),
    ("u_rsmp.u_post.comb_out_reg", "CIC comb stages"),
    ("u_rsmp.u_post.comb_delay_reg", "CIC comb stages"),
    ("u_rsmp.u_post.u_fir.g_part[*].tap_reg", "tap line"),
    ("u_rsmp.u_post.u_fir.g_part[*].pair_reg", "pipeline register"),
    ("u_rsmp.u_post.u_hb*.g_part[*].odd_line_reg", "tap line"),
    ("u_rsmp.u_post.u_hb*.g_part[*].even_line_reg", "tap line"),
    ("u_rsmp.u_post.u_hb*.g_part[*].pair_reg", "pipeline register"),
    ("u_rsmp.u_post.u_hb*.g_lane[*].partial_reg", "pipeline register"),
    ("u_tim.u_seq.window_reg", "interpolator tap window"),
    ("u_tim.u_filter.u_farrow.side_pipe_reg", "pipeline register"),
    ("u_tim.u_filter.u_farrow.g_part[*].pair_sum_reg", "pipeline register"),
    ("u_tim.u_filter.u_farrow.g_part[*].pair_diff_reg", "pipeline register"),
    ("u_tim.u_filter.u_farrow.g_part[*].branch_reg", "pipeline register"),
    ("u_tim.u_filter.u_mf.side_pipe_reg", "pipeline register"),
    ("u_tim.u_filter.u_mf.g_part[*].line_reg", "tap line"),
    ("u_tim.u_filter.u_mf.g_part[*].prod_reg", "pipeline register"),
    ("u_acq.u_peak.u_mag.x_reg", "CORDIC stages"),
    ("u_acq.u_peak.u_mag.y_reg", "CORDIC stages"),
    ("u_acq.u_peak.u_mag.side_reg", "CORDIC stages"),
    ("u_trk.u_front.info_reg", "pipeline register"),
    ("u_trk.u_front.stage_*_reg", "CORDIC stages"),
    ("u_trk.u_demap.proj_reg", "pipeline register"),
    ("u_trk.u_demap.metric_reg", "pipeline register"),
    ("u_trk.u_demap.part_reg", "pipeline register"),
    ("u_trk.u_demap.min_reg", "pipeline register"),
    ("u_trk.u_demap.delta_reg", "pipeline register"),
    ("u_trk.u_demap.scaled_reg", "pipeline register"),
]

Store = collections.namedtuple("Store", "kind depth width built")


def pattern(text):
    return re.compile("^" + re.escape(text).replace(r"\*", r"[^.]*") + "$")


def elaborate(build, flist, folder):
    """Dump the AST of one build and return its JSON design."""
    out = os.path.join(folder, "ast_%d.json" % build)
    models = sorted(glob.glob(os.path.join(ROOT, "dv", "models", "*.v")))
    result = subprocess.run(["slang", "--top", "hhb_top", "-GBUILD=%d" % build, "-f", flist, "-q",
                             "--ast-json", out] + models, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(out):
        last = (result.stderr.strip().splitlines() or ["no output"])[-1]
        raise RuntimeError("slang failed on %s: %s" % (flist, last))
    with open(out) as handle:
        return json.load(handle)["design"]


def nodes(tree):
    """Every object of a JSON tree, the tree's own first."""
    if isinstance(tree, dict):
        yield tree
        for value in tree.values():
            yield from nodes(value)
    elif isinstance(tree, list):
        for value in tree:
            yield from nodes(value)


def collect_bodies(design, bodies):
    for node in nodes(design):
        if node.get("kind") == "InstanceBody" and "addr" in node:
            bodies[str(node["addr"])] = node


def body_of(instance, bodies):
    body = instance["body"]
    if isinstance(body, str):
        body = bodies[body.split()[0]]
    return body


def parameters(body):
    return {member["name"]: int(member["value"]) for member in body.get("members", [])
            if member.get("kind") == "Parameter" and re.fullmatch(r"-?\d+", str(member.get("value", "")))}


def array_shape(kind):
    """Words and bits of an unpacked array type such as reg signed[17:0]$[1:8], or None."""
    match = re.fullmatch(r"(?:reg|logic|bit)(?: signed)?(?:\[(\d+):(\d+)\])?\$((?:\[\d+:\d+\])+)", kind)
    if not match:
        if "$" in kind:
            raise ValueError("unparsed array type %s" % kind)
        return None
    bits = abs(int(match.group(1)) - int(match.group(2))) + 1 if match.group(1) else 1
    ranges = [abs(int(high) - int(low)) + 1 for high, low in re.findall(r"\[(\d+):(\d+)\]", match.group(3))]
    for extra in ranges[1:]:
        bits *= extra
    return ranges[0], bits


def vector_bits(kind):
    match = re.fullmatch(r"(?:reg|logic|bit)(?: signed)?\[(\d+):(\d+)\]", kind)
    if not match:
        return 1 if kind in ("reg", "logic", "bit") else None
    return abs(int(match.group(1)) - int(match.group(2))) + 1


def macros_below(node, bodies, shapes):
    if isinstance(node, dict):
        if node.get("isUninstantiated"):
            return
        if node.get("kind") == "Instance":
            body = body_of(node, bodies)
            if body["name"] in MACROS:
                values = parameters(body)
                shapes["%s %dx%d" % (MACROS[body["name"]], values["DEPTH"], values["WIDTH"])] += 1
                return
            node = body
        for key, value in node.items():
            if key != "body":
                macros_below(value, bodies, shapes)
    elif isinstance(node, list):
        for value in node:
            macros_below(value, bodies, shapes)


def written_by(left, found):
    if left.get("kind") == "Concatenation":
        for operand in left["operands"]:
            written_by(operand, found)
    elif "symbol" in left:
        found.add(left["symbol"].split()[0])
    elif left.get("kind") in ("ElementSelect", "RangeSelect"):
        written_by(left["value"], found)
    else:
        raise ValueError("unparsed assignment target %s" % left.get("kind"))


def targets(statement, found):
    """Symbols written by the assignments below one statement."""
    for node in nodes(statement):
        if node.get("kind") == "Assignment":
            written_by(node["left"], found)


def clocked(scope, found):
    """Symbols that the edge-triggered blocks of one module and its generate blocks write."""
    for member in scope.get("members", []):
        kind = member.get("kind")
        body = member.get("body", {}) if kind == "ProceduralBlock" else {}
        if body.get("kind") == "Timed" and body["timing"].get("edge") == "PosEdge":
            targets(body["stmt"], found)
        elif kind in ("GenerateBlock", "GenerateBlockArray") and not member.get("isUninstantiated"):
            clocked(member, found)
    return found


def walk(node, path, bodies, stores, registers, written=None):
    """Record the stores and the static registers below one scope, flops only."""
    if written is None:
        written = clocked(node, set())
    for member in node.get("members", []):
        kind = member.get("kind")
        name = member.get("name", "")
        if kind == "Instance":
            body = body_of(member, bodies)
            where = path + [name]
            values = parameters(body)
            if body["name"] in FIFOS:
                stores[".".join(where)] = Store("fifo", values["DEPTH"], values["WIDTH"], "flops")
            elif body["name"] in WRAPPERS or body["name"] in MACROS:
                shapes = collections.Counter()
                if body["name"] in MACROS:
                    shapes["%s %dx%d" % (MACROS[body["name"]], values["DEPTH"], values["WIDTH"])] += 1
                else:
                    macros_below(body, bodies, shapes)
                built = ", ".join("%s%s" % ("" if count == 1 else "%d " % count, shape)
                                  for shape, count in sorted(shapes.items())) or "flops"
                stores[".".join(where)] = Store("ram", values["DEPTH"], values["WIDTH"], built)
            else:
                walk(body, where, bodies, stores, registers)
        elif kind == "GenerateBlock":
            if member.get("isUninstantiated"):
                continue
            walk(member, path + [name] if name else path, bodies, stores, registers, written)
        elif kind == "GenerateBlockArray":
            for block in member.get("members", []):
                if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                    continue
                index = next((inner["value"] for inner in block.get("members", [])
                              if inner.get("kind") == "Parameter"), None)
                if index is None:
                    raise ValueError("no index for a block of %s" % ".".join(path + [name]))
                walk(block, path + ["%s[%s]" % (name, index)], bodies, stores, registers, written)
        elif kind == "InstanceArray":
            raise ValueError("instance array %s is not handled" % ".".join(path + [name]))
        elif kind == "Variable" and member.get("lifetime") == "Static" and str(member["addr"]) in written:
            shape = array_shape(member.get("type", ""))
            where = ".".join(path + [name])
            if shape:
                stores[where] = Store("array", shape[0], shape[1], "flops")
            else:
                bits = vector_bits(member.get("type", ""))
                if bits:
                    registers[where] = bits


def elaborated(build, flist, folder):
    design = elaborate(build, flist, folder)
    bodies = {}
    collect_bodies(design, bodies)
    tops = [member for member in design.get("members", []) if member.get("kind") == "Instance"]
    if len(tops) != 1 or tops[0]["name"] != "hhb_top":
        raise RuntimeError("no single hhb_top in the elaborated %s" % flist)
    stores = {}
    registers = {}
    walk(body_of(tops[0], bodies), [], bodies, stores, registers)
    return stores, registers


def number(text):
    return int(text.replace(",", ""))


def read_table():
    """Rows of the list table in the section Stores, as dictionaries keyed by header."""
    with open(DOC) as handle:
        text = handle.read()
    match = re.search(r"^Stores\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.S | re.M)
    if not match:
        raise RuntimeError("no section Stores in %s" % DOC)
    rows = []
    for line in match.group(1).splitlines():
        item = re.match(r"^   (\*| ) - (.*)$", line)
        if item:
            if item.group(1) == "*":
                rows.append([])
            rows[-1].append(item.group(2).strip())
        elif rows and line.startswith("       ") and line.strip():
            rows[-1][-1] += " " + line.strip()
    if len(rows) < 2:
        raise RuntimeError("no store table in the section Stores")
    header = rows[0]
    needed = ["Instance", "Words x bits", "Count", "Total bits", "Built from"]
    if any(name not in header for name in needed):
        raise RuntimeError("store table header %s lacks one of %s" % (header, needed))
    for row in rows[1:]:
        if len(row) != len(header):
            raise RuntimeError("store table row %s has %d cells, not %d" % (row[0], len(row), len(header)))
    return [dict(zip(header, row)) for row in rows[1:]]


def check_row(row, stores, registers, claimed):
    """Failures of one table row against the hub build."""
    failures = []
    names = re.findall(r"``([^`]+)``", row["Instance"])
    if not names or re.sub(r"``[^`]+``|[, ]|and", "", row["Instance"]):
        return ["instance cell %r is not a list of paths" % row["Instance"]]
    size = re.fullmatch(r"([\d,]+) x ([\d,]+)(?: \(\S+ used\))?", row["Words x bits"])
    count = re.fullmatch(r"\d+", row["Count"])
    bits = re.fullmatch(r"[\d,]+", row["Total bits"])
    if not size or not count or not bits:
        return ["cells %r, %r, %r are not sizes" % (row["Words x bits"], row["Count"], row["Total bits"])]
    depth, width = number(size.group(1)), number(size.group(2))
    found = []
    for name in names:
        matched = sorted(path for path in stores if pattern(name).match(path))
        if not matched:
            matched = sorted(path for path in registers if pattern(name).match(path))
            if not matched:
                failures.append("%s is neither a store nor a register of the hub build" % name)
            for path in matched:
                found.append((path, Store("register", 1, registers[path], "flops")))
        else:
            found.extend((path, stores[path]) for path in matched)
    for path, store in found:
        if path in claimed:
            failures.append("%s is listed in two rows" % path)
        claimed.add(path)
        if (store.depth, store.width) != (depth, width):
            failures.append("%s is %d x %d, listed as %d x %d" % (path, store.depth, store.width, depth, width))
        if store.built != row["Built from"]:
            failures.append("%s is built from %s, listed as %s" % (path, store.built, row["Built from"]))
    if found and len(found) != int(row["Count"]):
        failures.append("%d instances match, listed as %s" % (len(found), row["Count"]))
    if number(row["Total bits"]) != int(row["Count"]) * depth * width:
        failures.append("bits %s are not count x words x bits" % row["Total bits"])
    return failures


def main():
    if shutil.which("slang") is None:
        print("FAIL slang is not on PATH")
        return 1
    failures = 0
    with tempfile.TemporaryDirectory() as folder:
        try:
            builds = {name: elaborated(build, flist, folder) for name, build, flist in BUILDS}
            table = read_table()
        except (RuntimeError, ValueError, KeyError, OSError) as error:
            print("FAIL %s" % error)
            return 1
    stores, registers = builds["hub"]

    claimed = set()
    for row in table:
        problems = check_row(row, stores, registers, claimed)
        for problem in problems:
            print("FAIL %s: %s" % (row["Instance"], problem))
        if not problems:
            print("PASS %s" % row["Instance"])
        failures += bool(problems)

    # every store over the listed size is in the table or is a named pipeline register or tap line
    excluded = set()
    for name, reason in NOT_STORES:
        matched = {path for path in stores if pattern(name).match(path)}
        if not matched:
            print("FAIL %s (%s) is not in the hub build" % (name, reason))
            failures += 1
        excluded |= matched
    for path, store in sorted(stores.items()):
        if store.depth * store.width > LISTED_BITS and path not in claimed and path not in excluded:
            print("FAIL %s (%s, %d x %d) is missing from the table" % (path, store.kind, store.depth, store.width))
            failures += 1

    # the soft build holds no store that the hub build lacks
    soft_stores = builds["soft"][0]
    for path, store in sorted(soft_stores.items()):
        if stores.get(path) != store:
            print("FAIL soft build store %s (%d x %d) differs from the hub build" % (path, store.depth, store.width))
            failures += 1

    print("%d rows, %d hub stores, %d soft stores, %d failed" % (len(table), len(stores), len(soft_stores), failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
