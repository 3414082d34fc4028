#!/usr/bin/env python3
"""Merge the Verilator coverage of a run, apply the waivers and check the figures."""

import argparse
import glob
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
WAIVERS = os.path.join(ROOT, "dv", "tests", "coverage_waivers.txt")
PLAN = os.path.join(ROOT, "doc", "verification.rst")
TARGET = 90.0

UNITS = ("hhb_ctl", "hhb_rsmp", "hhb_tim", "hhb_acq", "hhb_trk", "hhb_dil", "hhb_ldpc", "hhb_out")
TOP_CASES = "every top-level case"

# cover properties of the bound checkers that witness a point of the test plan, each given
# by its checker and a text on its label or its first line
PLAN_PROPERTIES = {
    "burst cut by the next start, EOB and SOB in one cycle": [("hhb_ctl_chk.sv", "c_cut_burst")],
    "late pop while a burst is active, status in push order": [("hhb_ctl_chk.sv", "c_late_pop")],
    "m_axis stalled for longer than a burst's output": [("hhb_out_chk.sv", "c_stall")],
    "no unique word in the search window, no hang": [("hhb_acq_chk.sv", "c_not_found")],
    "pass 1 ended by EOP, not-found answer at the end of pass 1": [
        ("hhb_acq_chk.sv", "c_eop_not_found"), ("hhb_tim_chk.sv", "cover_eop")],
    "pass 1 cut short by the answer, SOR before the last pass-1 sample": [
        ("hhb_acq_chk.sv", "c_found"), ("hhb_tim_chk.sv", "cover_replay")],
    "burst truncated inside its data, TRUNC": [("hhb_trk_chk.sv", "m_res_data[RES_TRUNC]")],
    "queue full, a push refused for room, an illegal push": [("hhb_ctl_chk.sv", "c_queue_full")],
    "soft reset and ``rst_n`` with a burst active, ABORT record": [("hhb_out_chk.sv", "c_abort")],
}


def fail(message):
    print("coverage: ERROR %s" % message)
    sys.exit(1)


def run(command):
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    if result.returncode != 0:
        fail("%s failed:\n%s" % (" ".join(command[:2]), result.stdout))
    return result.stdout


def read_points(path):
    """Coverage points of a Verilator data file as (keys, count, text)."""
    points = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                fail("%s:%d: unparsed line" % (path, number))
            fields = match.group(1).split("\x01")[1:]
            keys = dict(field.split("\x02", 1) for field in fields)
            if "f" not in keys or "l" not in keys or "page" not in keys:
                fail("%s:%d: point without file, line or page" % (path, number))
            points.append((keys, int(match.group(2)), text))
    return points


def read_waivers():
    """Waivers as (file, first line, last line, expected text, reason)."""
    waivers = []
    with open(WAIVERS) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            fields = [field.strip() for field in text.split("|")]
            match = re.match(r"(\d+)(?:-(\d+))?$|\*$", fields[1]) if len(fields) == 4 else None
            if not match or not fields[3]:
                fail("%s:%d: expected 'file | lines | text | reason'" % (WAIVERS, number))
            if fields[1] == "*":
                first, last = 1, 10 ** 9
            else:
                first = int(match.group(1))
                last = int(match.group(2) or first)
            path = os.path.join(ROOT, fields[0])
            if not os.path.exists(path):
                fail("%s:%d: no file %s" % (WAIVERS, number, fields[0]))
            if fields[2] != "*":
                with open(path) as source:
                    lines = source.read().splitlines()
                if first > len(lines) or fields[2] not in lines[first - 1]:
                    fail("%s:%d: line %d of %s no longer holds '%s'"
                         % (WAIVERS, number, first, fields[0], fields[2]))
            waivers.append((fields[0], first, last, fields[2], fields[3]))
    return waivers


def read_plan():
    """Cover points of the test plan with the cases named for each."""
    with open(PLAN) as handle:
        text = handle.read()
    match = re.search(r"\nCover points\n-+\n(.*?)\n\S[^\n]*\n-+\n", text, re.S)
    if not match:
        fail("no Cover points section in the verification chapter")
    rows = re.findall(r"^   \* - (.+)\n     - (.+)$", match.group(1), re.M)
    if not rows or rows[0][0] != "Point":
        fail("the Cover points table has no Point and Case columns")
    return [(point, re.findall(r"``(\w+)``", cases) or [cases.strip()]) for point, cases in rows[1:]]


def unit_of(path):
    name = os.path.basename(path)
    for unit in UNITS:
        if name.startswith(unit + "_") or name.startswith(unit + "."):
            return unit
    return "wrappers"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def expected_tests(build_dir, every):
    """Every Verilator run of make test, or of make regress, as (test, data file, log, bench)."""
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.json"))):
        with open(path) as handle:
            case = json.load(handle)
        sims = case.get("sims", ["icarus", "verilator"])
        if not every:
            if case.get("tier") == "regress":
                continue
            sims = case.get("ci_sims", sims)
        if "verilator" not in sims:
            continue
        name = case["name"]
        suite = case.get("suite", "test")
        if suite == "test":
            folder = os.path.join(build_dir, "test")
            for build in case.get("builds", [1, 0]):
                test = "%s-verilator-%s" % (name, "hub" if build == 1 else "soft")
                tests.append((test, os.path.join(folder, "coverage", test + ".dat"),
                              os.path.join(folder, test + ".log"), case.get("bench", "top")))
        elif suite == "front":
            folder = os.path.join(build_dir, "front")
            for unit in case.get("units", ["acq", "tim"]):
                test = "%s-%s-verilator" % (name, unit)
                tests.append((test, os.path.join(folder, unit + "-verilator", test + ".dat"),
                              os.path.join(folder, test + ".log"), unit))
        elif suite == "dil":
            folder = os.path.join(build_dir, "dil")
            test = "%s-verilator" % name
            tests.append((test, os.path.join(folder, "dil-verilator", test + ".dat"),
                          os.path.join(folder, test + ".log"), "dil"))
    return tests


def newest_source():
    """Time and name of the newest file whose change makes coverage data stale."""
    paths = []
    for pattern in ("rtl/*.v", "rtl/*.vh", "rtl/gen/*", "dv/checkers/*.sv", "dv/tb/*.sv",
                    "dv/models/*.v", "dv/tests/hhb_cov_file.sv"):
        paths += glob.glob(os.path.join(ROOT, pattern))
    newest = max(paths, key=os.path.getmtime)
    return os.path.getmtime(newest), os.path.relpath(newest, ROOT)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True,
                        help="build folder of make test, with its test, front and dil folders")
    parser.add_argument("--all", action="store_true",
                        help="expect every run of make regress instead of make test")
    parser.add_argument("--out", required=True, help="folder for the merged results")
    args = parser.parse_args()

    if shutil.which("verilator_coverage") is None:
        fail("verilator_coverage not found")
    build_dir = os.path.abspath(args.build_dir)
    target = "regress" if args.all else "test"
    tests = {}
    data = []
    problems = []
    changed, source = newest_source()
    for test, path, log, bench in expected_tests(build_dir, args.all):
        if not os.path.exists(log):
            problems.append("%s: no log %s" % (test, log))
        elif not os.path.exists(path) or os.path.getsize(path) == 0:
            problems.append("%s: no data file %s" % (test, path))
        elif os.path.getmtime(path) < changed:
            problems.append("%s: data file older than %s" % (test, source))
        else:
            tests[test] = (log, bench)
            data.append(path)
    if problems:
        for problem in problems[:20]:
            print("coverage: ERROR %s" % problem)
        fail("%d of %d runs of make %s have no current data, run make %s first"
             % (len(problems), len(problems) + len(data), target, target))
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    # merge, after reading every file because verilator_coverage skips lines it cannot parse
    for path in data:
        read_points(path)
    merged = os.path.join(out, "merged.dat")
    run(["verilator_coverage", "--write", merged] + data)
    points = read_points(merged)

    # rtl points less waivers
    waivers = read_waivers()
    used = [0] * len(waivers)
    kept = []
    blocks = {}
    waived = {}
    for keys, count, text in points:
        path = os.path.relpath(os.path.join(ROOT, keys["f"]), ROOT)
        if not path.startswith("rtl" + os.sep) or keys["page"].startswith("v_user"):
            continue
        if keys.get("t") not in ("line", "branch"):
            fail("coverage point of type %s in %s" % (keys.get("t"), path))
        # a block is waived by its own first line, a branch without a block by its condition
        line = int(re.split(r"[-,]", keys["S"])[0]) if keys.get("S") else int(keys["l"])
        matches = [index for index, (name, first, last, _, _) in enumerate(waivers)
                   if name == path and first <= line <= last]
        for index in matches:
            used[index] += 1
        identity = (path, line, keys["t"], keys.get("o", ""), keys.get("S", ""))
        if matches:
            waived[identity] = waived.get(identity, 0) + count
            continue
        kept.append(text)
        blocks[identity] = blocks.get(identity, 0) + count
    for index, waiver in enumerate(waivers):
        if not used[index]:
            fail("waiver of %s line %d matches no coverage point" % (waiver[0], waiver[1]))
    if not blocks:
        fail("no rtl coverage points in %s" % merged)
    rtl = os.path.join(out, "rtl.dat")
    with open(rtl, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        handle.writelines(kept)

    # annotated sources, info file and the points never hit
    info = os.path.join(out, "coverage.info")
    annotated = os.path.join(out, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    run(["verilator_coverage", "--write-info", info, rtl])
    run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", rtl])
    with open(os.path.join(out, "uncovered.txt"), "w") as handle:
        for path, line, kind, comment, span in sorted(blocks):
            if blocks[(path, line, kind, comment, span)] == 0:
                handle.write("%s:%d %s %s lines %s\n" % (path, line, kind, comment, span))

    # line and branch figures per unit, each point once over instances and builds
    figures = {}
    for (path, _, kind, _, _), count in blocks.items():
        unit = figures.setdefault(unit_of(path), [0, 0, 0, 0])
        offset = 0 if kind == "line" else 2
        unit[offset] += 1
        unit[offset + 1] += count > 0
    total = [sum(unit[index] for unit in figures.values()) for index in range(4)]

    print("%d runs merged. A line is a statement block and a branch one arm of an if, ?: or"
          % len(data))
    print("case, counted once over instances, builds and runs, in files under rtl/ less waivers.\n")
    print("%-10s %22s %22s" % ("unit", "lines", "branches"))
    for unit in UNITS + ("wrappers",):
        if unit in figures:
            lines, lines_hit, branches, branches_hit = figures[unit]
            print("%-10s %6d/%-6d %6.1f %% %6d/%-6d %6.1f %%"
                  % (unit, lines_hit, lines, percent(lines_hit, lines),
                     branches_hit, branches, percent(branches_hit, branches)))
        else:
            print("%-10s no points" % unit)
    print("%-10s %6d/%-6d %6.1f %% %6d/%-6d %6.1f %%"
          % ("total", total[1], total[0], percent(total[1], total[0]),
             total[3], total[2], percent(total[3], total[2])))
    kinds = [kind for _, _, kind, _, _ in waived]
    print("waived: %d lines and %d branches, in %d waivers"
          % (kinds.count("line"), kinds.count("branch"), len(waivers)))

    # user cover points, summed over builds and instances
    covers = {}
    for keys, count, _ in points:
        if keys["page"].startswith("v_user"):
            name = "%s:%s" % (os.path.basename(keys["f"]), keys["l"])
            label = keys.get("o", "")
            entry = covers.setdefault(name, [label, 0])
            entry[1] += count
    if not covers:
        fail("no user cover points in %s" % merged)
    print("\ncover points of the checkers")
    for name in sorted(covers):
        print("  %-26s %-40s %d%s" % (name, covers[name][0], covers[name][1],
                                      "" if covers[name][1] else ", not hit"))

    # test plan
    passed = set()
    for test, (log, bench) in tests.items():
        with open(log) as handle:
            text = handle.read()
        # the runner's own rule, so a known issue that failed its checks is not a pass
        failed = "ERROR" in text or "%Error" in text or "Assertion failed" in text
        if bench in ("top", "ldpc") and ("PASS %s\n" % test) in text and not failed:
            passed.add(test.rsplit("-", 2)[0])
    top = {test.rsplit("-", 2)[0] for test, (_, bench) in tests.items() if bench == "top"}
    errors = []
    plan = read_plan()
    for point in PLAN_PROPERTIES:
        if point not in [row[0] for row in plan]:
            fail("cover point '%s' is not in the test plan" % point)
    print("\ncover points of the test plan")
    for point, cases in plan:
        if cases == [TOP_CASES]:
            cases = sorted(top)
        hit_cases = [case for case in cases if case in passed]
        missing = []
        for checker, text in PLAN_PROPERTIES.get(point, []):
            with open(os.path.join(ROOT, "dv", "checkers", checker)) as handle:
                marks = [number for number, line in enumerate(handle, 1)
                         if text in line]
            counts = [entry[1] for name, entry in covers.items()
                      if name.split(":")[0] == checker
                      and any(0 <= int(name.split(":")[1]) - mark <= 2 for mark in marks)]
            if not counts:
                fail("no cover property at '%s' of %s in the data" % (text, checker))
            if sum(counts) == 0:
                missing.append("%s %s" % (checker, text))
        hit = bool(hit_cases) and not missing
        print("  %-4s %s (passed: %s%s)" % ("hit" if hit else "MISS", point,
                                          ", ".join(hit_cases) or "none",
                                          "; not hit: " + ", ".join(missing) if missing else ""))
        if not hit:
            errors.append("cover point not hit: %s" % point)

    if percent(total[1], total[0]) < TARGET:
        errors.append("line coverage %.1f %% below %.0f %%" % (percent(total[1], total[0]), TARGET))
    if percent(total[3], total[2]) < TARGET:
        errors.append("branch coverage %.1f %% below %.0f %%"
                      % (percent(total[3], total[2]), TARGET))
    for error in errors:
        print("coverage: FAIL %s" % error)
    print("coverage: %s, results in %s" % ("FAIL" if errors else "PASS", out))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
