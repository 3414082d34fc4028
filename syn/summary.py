#!/usr/bin/env python3
"""Summary of make synth: cells and flops per unit, macros, area and worst paths."""

import glob
import json
import os
import re
import sys

UNITS = ("hhb_ctl", "hhb_rsmp", "hhb_tim", "hhb_acq", "hhb_trk", "hhb_dil", "hhb_ldpc", "hhb_out")
FLOP = re.compile(r"^sg13g2_(s?dfrbp|sdfbbp)")
PATH = re.compile(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?[0-9.]+)$")


def need(path):
    if not os.path.exists(path) or os.path.getsize(path) == 0:
        sys.exit("synth: report %s is missing or empty" % path)
    with open(path) as handle:
        return handle.read()


def macro_areas():
    areas = {}
    pattern = os.path.join(os.environ["PDK_ROOT"], "ihp-sg13g2", "libs.ref", "sg13g2_sram", "lib",
                           "*_slow_1p08V_125C.lib")
    for path in glob.glob(pattern):
        name = os.path.basename(path)[:-len("_slow_1p08V_125C.lib")]
        with open(path) as handle:
            found = re.search(r"^\s*area\s*:\s*([0-9.]+)", handle.read(), re.M)
        if found is None:
            sys.exit("synth: no area in %s" % path)
        areas[name] = float(found.group(1))
    return areas


def pin_name(pin):
    return re.sub(r"\\+sg13g2_\w+/", "/", pin)


def unit_of(pin):
    instance = pin.split("/")[0]
    for unit in UNITS:
        if instance.split(".")[-1] == "u_" + unit[len("hhb_"):]:
            return unit
    return "hhb_top"


def main():
    out = sys.argv[1]
    top = sys.argv[2] if len(sys.argv) > 2 else "hhb_top"
    units = ("hhb_top",) + UNITS if top == "hhb_top" else (top,)
    stat = json.loads(need(os.path.join(out, "stat.json")))
    netlist = need(os.path.join(out, top + ".v"))
    need(os.path.join(out, "memories.txt"))
    slack_text = need(os.path.join(out, "sta_slack.txt"))
    paths_text = need(os.path.join(out, "sta_paths.txt"))
    lines = []

    # cells, flops and macros per unit
    modules = stat.get("modules")
    if not modules:
        sys.exit("synth: no module statistics in stat.json")
    areas = macro_areas()
    lines.append("%-10s %9s %8s %7s %14s %14s" % ("unit", "cells", "flops", "macros", "cell area um2",
                                                "macro area um2"))
    totals = [0, 0, 0, 0.0, 0.0]
    table = []
    for unit in units:
        names = [n for n in modules if re.match(r"^\\?%s(\$|$)" % unit, n)]
        if not names:
            sys.exit("synth: no statistics for %s" % unit)
        row = [0, 0, 0, 0.0, 0.0]
        for name in names:
            entry = modules[name]
            for kind, count in entry.get("num_cells_by_type", {}).items():
                if kind in areas:
                    row[2] += count
                    row[4] += count * areas[kind]
                elif not kind.startswith("hhb_"):
                    row[0] += count
                    row[1] += count if FLOP.match(kind) else 0
            row[3] += float(entry.get("area", 0.0))
        row[3] -= row[4]
        table.append([unit] + row)
    # the area of the top module includes its units
    if top == "hhb_top":
        table[0][4] -= sum(row[4] + row[5] for row in table[1:])
    for row in table:
        totals = [total + value for total, value in zip(totals, row[1:])]
        lines.append("%-10s %9d %8d %7d %14.0f %14.0f" % tuple(row))
    lines.append("%-10s %9d %8d %7d %14.0f %14.0f" % tuple(["total"] + totals))
    design_area = float(stat.get("design", {}).get("area", 0.0))
    if min(row[4] for row in table) < -1.0 or abs(design_area - totals[3] - totals[4]) > 1.0:
        sys.exit("synth: the unit areas do not add up to the design area %.0f um2" % design_area)

    # macros
    instances = re.findall(r"^\s*(RM_IHPSG13_\w+)\s+(\S+)\s*\(", netlist, re.M)
    lines.append("")
    lines.append("macros: %d" % len(instances))
    macro_total = 0.0
    for cell, instance in sorted(instances, key=lambda pair: pair[1]):
        shape = re.search(r"_(\d+x\d+)_", cell).group(1)
        macro_total += areas[cell]
        lines.append("  %-40s %-9s %10.0f  %s" % (cell, shape, areas[cell], instance.lstrip("\\")))
    counts = {}
    for cell, _ in instances:
        counts[cell] = counts.get(cell, 0) + 1
    for cell in sorted(counts):
        lines.append("  %-40s x%d %10.0f um2" % (cell, counts[cell], counts[cell] * areas[cell]))
    lines.append("macro area %.0f um2, standard-cell area %.0f um2, total %.0f um2"
                 % (macro_total, design_area - macro_total, design_area))

    # timing
    values = dict(line.split()[:2] for line in slack_text.splitlines() if len(line.split()) >= 2)
    for key in ("worst_slack", "total_negative_slack", "failing_endpoints", "soft_reset_flops"):
        if key not in values:
            sys.exit("synth: no %s in sta_slack.txt" % key)
    slack = float(values["worst_slack"])
    if top in ("hhb_top", "hhb_ctl") and int(values["soft_reset_flops"]) != 1:
        sys.exit("synth: the soft reset net of the timing exception is not driven by one flop")
    rows = []
    for line in paths_text.splitlines()[2:]:
        if not line.strip() or line.startswith("max_delay/setup group"):
            continue
        found = PATH.match(line)
        if found is None:
            sys.exit("synth: unparsed line in sta_paths.txt: %s" % line)
        rows.append((pin_name(found.group(1)), pin_name(found.group(2)), float(found.group(3))))
    if not rows:
        sys.exit("synth: no paths in sta_paths.txt")
    lines.append("")
    lines.append("worst setup slack %.3f ns at 12.5 ns, total negative slack %s ns, failing endpoints %s"
                 % (slack, values["total_negative_slack"], values["failing_endpoints"]))
    for start, end, path_slack in rows[:10]:
        unit = unit_of(end) if top == "hhb_top" else top
        lines.append("  %8.3f  %-9s %s -> %s" % (path_slack, unit, start, end))

    text = "\n".join(lines) + "\n"
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    if slack < 0.0:
        sys.exit("synth: negative setup slack, see %s" % os.path.join(out, "sta_worst.txt"))


if __name__ == "__main__":
    main()
