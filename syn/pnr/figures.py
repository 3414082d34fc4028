#!/usr/bin/env python3
"""Figures of laid-out blocks, read from the reports of the flow and of KLayout."""

import argparse
import json
import pathlib
import re
import sys
import xml.etree.ElementTree as ElementTree

import tables

PLATFORM = "ihp-sg13g2"
CORNER_LINE = re.compile(
    r"^(\w+) (max|min) worst_slack (-?[0-9.]+|-?inf) total_negative_slack (-?[0-9.]+|-?inf)$"
)
MODEL_LINE = re.compile(r"^model (\S+) (\S+)$")
CHILD_LINE = re.compile(
    r"^child (\S+) (\S+) (\w+) (max|min) inputs (-?[0-9.]+|none)(?: paths \d+)? "
    r"outputs (-?[0-9.]+|none)(?: paths \d+)?$"
)
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return json.loads(path.read_text())


def value(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no value {key}")
    return metrics[key]


def corner_slacks(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slacks = {}
    for line in path.read_text().splitlines():
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        corner, check, worst, total = match.groups()
        slacks[(corner, check)] = (float(worst), float(total))
    for needed in (("slow", "max"), ("fast", "min")):
        if needed not in slacks:
            raise ReportError(f"{path}: no {needed[1]} slack at the {needed[0]} corner")
    return slacks


def child_slacks(path, modules):
    # every child must be timed with its own slow and fast models, and have
    # paths into and out of it at both corners
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    models = {}
    slacks = {}
    for line in path.read_text().splitlines():
        model = MODEL_LINE.match(line.strip())
        child = CHILD_LINE.match(line.strip())
        if model:
            models.setdefault(model.group(1), []).append(model.group(2))
        elif child:
            inst, module, corner, check, inputs, outputs = child.groups()
            if "none" in (inputs, outputs):
                raise ReportError(f"{path}: no {check} paths into or out of {inst} at the {corner} corner")
            slacks[(inst, module, corner, check)] = (float(inputs), float(outputs))
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    for module in modules:
        for corner in ("slow", "fast"):
            if not any(name.endswith(f"/{module}_{corner}.lib") for name in models.get(module, [])):
                raise ReportError(f"{path}: no {corner} model of {module}")
        for corner, check in (("slow", "max"), ("fast", "min")):
            if not any(key[1] == module and key[2:] == (corner, check) for key in slacks):
                raise ReportError(f"{path}: no {check} slack of {module} at the {corner} corner")
    return slacks


def run_time(log_dir):
    # each stage log ends in one elapsed time line
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no stage logs in {log_dir}")
    seconds = 0.0
    for log in logs:
        lines = [line for line in log.read_text(errors="replace").splitlines()
                 if line.startswith("Elapsed time:")]
        if not lines:
            raise ReportError(f"{log}: no elapsed time")
        for line in lines:
            match = ELAPSED_LINE.match(line)
            if not match:
                raise ReportError(f"{log}: unparsed line '{line}'")
            hours, minutes, secs = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def klayout_violations(drc_dir):
    databases = sorted(drc_dir.glob("*.lyrdb"))
    if not databases:
        raise ReportError(f"no KLayout DRC results in {drc_dir}")
    count = 0
    for database in databases:
        root = ElementTree.parse(database).getroot()
        items = root.find("items")
        if items is None:
            raise ReportError(f"{database}: no items section")
        count += len(items.findall("item"))
    return count


def block_figures(run_dir, block):
    log_dir = run_dir / "logs" / PLATFORM / block / "base"
    report_dir = run_dir / "reports" / PLATFORM / block / "base"
    finish_path = log_dir / "6_report.json"
    route_path = log_dir / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)
    slacks = corner_slacks(report_dir / "6_corners.rpt")
    modules = [tables.top_module(child) for child in tables.children(block)]
    children = child_slacks(report_dir / "6_children.rpt", modules) if modules else {}
    return {
        "block": block,
        "cells": int(value(finish, "finish__design__instance__count__stdcell", finish_path)),
        "cell_area": float(value(finish, "finish__design__instance__area__stdcell", finish_path)),
        "macro_area": float(value(finish, "finish__design__instance__area__macros", finish_path)),
        "utilization": float(value(finish, "finish__design__instance__utilization", finish_path)),
        "setup_wns": slacks[("slow", "max")][0],
        "setup_tns": slacks[("slow", "max")][1],
        "hold_wns": slacks[("fast", "min")][0],
        "route_drc": int(value(route, "detailedroute__route__drc_errors", route_path)),
        "klayout_drc": klayout_violations(run_dir / "drc"),
        "minutes": run_time(log_dir) / 60,
        "children": children,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="run folders, each named after its block")
    args = parser.parse_args()

    header = ("block", "cells", "cell um2", "macro um2", "util", "setup WNS", "setup TNS",
              "hold WNS", "route DRC", "KLayout DRC", "minutes")
    print(" | ".join(header))
    failed = False
    for run in args.runs:
        run_dir = pathlib.Path(run).resolve()
        try:
            figures = block_figures(run_dir, run_dir.name)
        except (ReportError, ElementTree.ParseError, json.JSONDecodeError) as error:
            print(f"{run_dir.name}: {error}", file=sys.stderr)
            failed = True
            continue
        print(f"{figures['block']} | {figures['cells']:,} | {figures['cell_area']:,.0f} | "
              f"{figures['macro_area']:,.0f} | {figures['utilization']:.2f} | "
              f"{figures['setup_wns']:+.3f} | {figures['setup_tns']:.3f} | "
              f"{figures['hold_wns']:+.3f} | {figures['route_drc']} | "
              f"{figures['klayout_drc']} | {figures['minutes']:.0f}")
        for (inst, module, corner, check), (inputs, outputs) in sorted(figures["children"].items()):
            print(f"  {inst} ({module}) {corner} {check}: into {inputs:+.3f}, out of {outputs:+.3f}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
