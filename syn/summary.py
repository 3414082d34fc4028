#!/usr/bin/env python3
"""Summary of make synth: cells and flops per unit, macros, area and worst paths."""

import glob
import json
import os
import re
import sys

UNITS = ("hhb_ctl", "hhb_rsmp", "hhb_tim", "hhb_acq", "hhb_trk", "hhb_dil", "hhb_ldpc", "hhb_out")
FLOP = re.compile(r"^sg13g2_(s?dfrbp|sdfbbp)")
MACRO = re.compile(r"^(RM_IHPSG13_\w+)")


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


def main():
    out = sys.argv[1]
    stat = json.loads(need(os.path.join(out, "stat.json")))
    netlist = need(os.path.join(out, "hhb_top.v"))
    need(os.path.join(out, "memories.txt"))
    slack_text = need(os.path.join(out, "sta_slack.txt"))
    paths_text = need(os.path.join(out, "sta_paths.txt"))
    lines = []

    # cells and flops per unit
    modules = stat.get("modules")
    if not modules:
        sys.exit("synth: no module statistics in stat.json")
    lines.append("%-10s %9s %8s %12s" % ("unit", "cells", "flops", "area um2"))
    total_cells = 0
    for unit in ("hhb_top",) + UNITS:
        names = [n for n in modules if re.match(r"^\\?%s(\$|$)" % unit, n)]
        if not names:
            if unit == "hhb_ldpc":
                continue
            sys.exit("synth: no statistics for %s" % unit)
        cells = flops = 0
        area = 0.0
        for name in names:
            entry = modules[name]
            by_type = entry.get("num_cells_by_type", {})
            cells += sum(count for kind, count in by_type.items() if not kind.startswith("hhb_"))
            flops += sum(count for kind, count in by_type.items() if FLOP.match(kind))
            area += float(entry.get("area", 0.0))
        total_cells += cells
        lines.append("%-10s %9d %8d %12.0f" % (unit, cells, flops, area))
    design_area = float(stat.get("design", {}).get("area", 0.0))
    if design_area <= 0.0:
        sys.exit("synth: no design area in stat.json")
    lines.append("%-10s %9d %8s %12.0f" % ("total", total_cells, "", design_area))

    # macros
    areas = macro_areas()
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
    if "worst_slack" not in values:
        sys.exit("synth: no worst slack in sta_slack.txt")
    slack = float(values["worst_slack"])
    if int(values.get("soft_reset_flops", "0")) < 1:
        sys.exit("synth: the soft reset flop of the timing exception is not in the netlist")
    rows = []
    for line in paths_text.splitlines():
        fields = line.split()
        if len(fields) >= 3 and re.match(r"^-?[0-9.]+$", fields[-1]) and not line.startswith("-"):
            rows.append((fields[0], fields[1], float(fields[-1])))
    if not rows:
        sys.exit("synth: no paths in sta_paths.txt")
    lines.append("")
    lines.append("worst setup slack %.3f ns at 12.5 ns, total negative slack %s ns, failing endpoints %s"
                 % (slack, values.get("total_negative_slack", "?"), values.get("failing_endpoints", "?")))
    for start, end, path_slack in rows[:10]:
        lines.append("  %8.3f  %s -> %s" % (path_slack, start, end))

    text = "\n".join(lines) + "\n"
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    if slack < 0.0:
        sys.exit("synth: negative setup slack, see %s" % os.path.join(out, "sta_worst.txt"))


if __name__ == "__main__":
    main()
