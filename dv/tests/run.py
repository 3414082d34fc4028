#!/usr/bin/env python3
"""Generate vectors, build the testbenches and run every case in both simulators."""

import argparse
import fnmatch
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import threading
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

SIMS = ("icarus", "verilator")
BUILDS = {1: "hub", 0: "soft"}
BENCHES = {
    "top": ("hhb_tb", ["dv/tb/hhb_tb_mon.sv", "dv/tb/hhb_tb_apb.sv", "dv/tb/hhb_tb_src.sv",
                       "dv/tb/hhb_tb_sink.sv", "dv/tb/hhb_tb_reset.sv", "dv/tb/hhb_tb.sv"]),
    "ldpc": ("hhb_ldpc_tb", ["dv/tb/hhb_tb_mon.sv", "dv/tb/hhb_ldpc_tb.sv"]),
}


def file_list(build):
    name = "rtl/hhb_hub.f" if build == 1 else "rtl/hhb_soft.f"
    with open(os.path.join(ROOT, name)) as handle:
        words = handle.read().split()
    return [w for w in words if not w.startswith("+")]


def model_files():
    return sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "dv", "models", "*.v")))


def include_dirs(build):
    name = "rtl/hhb_hub.f" if build == 1 else "rtl/hhb_soft.f"
    with open(os.path.join(ROOT, name)) as handle:
        words = handle.read().split()
    return ["-I" + w[len("+incdir+"):] for w in words if w.startswith("+incdir+")] or ["-Irtl"]


def cores():
    return len(os.sched_getaffinity(0))


def compile_bench(sim, build, bench, out_dir):
    top, tb_files = BENCHES[bench]
    if bench == "ldpc":
        wrappers = [f for f in file_list(build) if f != "rtl/hhb_top.v" and "/hhb_ldpc" not in f
                    and f.split("/")[-1] in ("hhb_fifo.v", "hhb_ram_1p.v", "hhb_ram_2p.v", "hhb_ram_dp.v",
                                             "hhb_sram_1p.v", "hhb_sram_2p.v", "hhb_rst_port.v")]
        units = sorted(os.path.relpath(p, ROOT)
                       for p in glob.glob(os.path.join(ROOT, "rtl", "hhb_ldpc*.v")))
        sources = wrappers + units + model_files() + tb_files
    else:
        sources = file_list(build) + model_files() + tb_files
    os.makedirs(out_dir, exist_ok=True)
    log = os.path.join(out_dir, "compile.log")
    if sim == "icarus":
        exe = os.path.join(out_dir, top + ".vvp")
        cmd = ["iverilog", "-g2012", "-s", top, "-P%s.BUILD=%d" % (top, build), "-o", exe]
        cmd += include_dirs(build) + sources
    else:
        # bound checkers carry concurrent assertions, which only Verilator runs
        pattern = "hhb_ldpc*.sv" if bench == "ldpc" else "*.sv"
        checkers = sorted(os.path.relpath(p, ROOT)
                          for p in glob.glob(os.path.join(ROOT, "dv", "checkers", pattern))
                          if build == 1 or "hhb_ldpc" not in p)
        exe = os.path.join(out_dir, "obj", top)
        cmd = ["verilator", "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
               "-Wno-fatal", "-j", str(cores()), "--top-module", top, "-GBUILD=%d" % build,
               "-Mdir", os.path.join(out_dir, "obj"), "-o", top]
        if COVERAGE["on"]:
            cmd += ["--coverage-line", "--coverage-user", "-MAKEFLAGS", "OPT_FAST=-O1"]
        cmd += include_dirs(build) + sources + checkers
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.path.exists(exe):
        print("compile failed: %s %s %s, see %s" % (bench, sim, BUILDS[build], log))
        return None
    return ["vvp", "-n", exe] if sim == "icarus" else [exe]


# only the runner's own runs collect coverage, not the FER and mutant scripts that import it
COVERAGE = {"on": False}

GENERATED = {}
GENERATE_LOCK = threading.Lock()


def vector_dir(case, build, out_dir):
    return os.path.join(out_dir, "vec", "%s-%s" % (case["name"], BUILDS[build]))


def write_vectors(item):
    """None, or the reason the vectors of one case and build could not be written."""
    from hhb_model import vectors

    case, build, vec_dir = item
    shutil.rmtree(vec_dir, ignore_errors=True)
    try:
        vectors.write(case, vec_dir, build)
        return None
    except Exception as error:
        shutil.rmtree(vec_dir, ignore_errors=True)
        return "vector generation: %s: %s" % (type(error).__name__, error)


def generate(case, build, out_dir):
    """Vectors of a case and build, written once, and the failures of its checks."""
    vec_dir = vector_dir(case, build, out_dir)
    with GENERATE_LOCK:
        if vec_dir not in GENERATED:
            GENERATED[vec_dir] = write_vectors((case, build, vec_dir))
    checks = []
    if GENERATED[vec_dir] is None and "checks" in case:
        path = os.path.join(vec_dir, "checks.txt")
        if not os.path.exists(path):
            checks.append("checks: %s missing" % path)
        else:
            with open(path) as handle:
                checks = [line[5:].rstrip() for line in handle if line.startswith("FAIL ")]
    return vec_dir, GENERATED[vec_dir], checks


def frame_figures(limits, text):
    """Cycles, iterations and frame errors of a decoder bench run against the case's limits."""
    match = re.search(r"FER frames (\d+) errors (\d+) syndrome_fails \d+ undetected \d+ "
                      r"iterations (\d+) cycles (\d+)", text)
    if not match or int(match.group(1)) == 0:
        return ["ERROR check: no FER line with frames in the log"]
    frames, errors, iterations, cycles = (int(value) for value in match.groups())
    lines = ["figure: %d codewords, %.1f cycles and %.2f iterations per codeword"
             % (frames, cycles / frames, iterations / frames)]
    if "max_cycles" in limits and cycles > limits["max_cycles"] * frames:
        lines.append("ERROR check: %.1f cycles per codeword above %d"
                     % (cycles / frames, limits["max_cycles"]))
    if "max_errors" in limits and errors > limits["max_errors"]:
        lines.append("ERROR check: %d of %d codewords decoded wrong, at most %d allowed"
                     % (errors, frames, limits["max_errors"]))
    if "iterations" in limits and iterations != limits["iterations"] * frames:
        lines.append("ERROR check: %d iterations for %d codewords, expected %d each"
                     % (iterations, frames, limits["iterations"]))
    return lines


def run_case(case, sim, build, exe, out_dir):
    """Outcome (True, False, or None for a known issue that failed) and the lines to print."""
    name = "%s-%s-%s" % (case["name"], sim, BUILDS[build])
    vec_dir, error, checks = generate(case, build, out_dir)
    if error is not None:
        if "known_issue" in case:
            return None, ["KNOWN %s: %s" % (name, case["known_issue"]), "    " + error]
        return False, ["FAIL %s: %s" % (name, error)]
    if exe is None:
        return False, ["FAIL %s: no simulator build" % name]
    plusargs = ["+vec=%s" % vec_dir, "+test=%s" % name]
    plusargs += ["+%s=%s" % item for item in sorted(case.get("plusargs", {}).items())]
    data = None
    if sim == "verilator" and COVERAGE["on"]:
        data = os.path.join(out_dir, "coverage", "%s.dat" % name)
        os.makedirs(os.path.dirname(data), exist_ok=True)
        if os.path.exists(data):
            os.remove(data)
        plusargs.append("+verilator+coverage+file+%s" % data)
    log = os.path.join(out_dir, "%s.log" % name)
    with open(log, "w") as handle:
        try:
            returncode = subprocess.run(exe + case.get("sim_args", {}).get(sim, []) + plusargs,
                                        cwd=ROOT, stdout=handle,
                                        stderr=subprocess.STDOUT,
                                        timeout=case.get("wall_seconds", 1800)).returncode
        except subprocess.TimeoutExpired:
            handle.write("ERROR runner: no result after %d seconds\n"
                         % case.get("wall_seconds", 1800))
            returncode = 1
        if data and not os.path.exists(data):
            handle.write("ERROR runner: no coverage data in %s\n" % data)
        for line in checks:
            handle.write("ERROR check: %s\n" % line)
    if "per_frame" in case:
        with open(log) as handle:
            text = handle.read()
        with open(log, "a") as handle:
            for line in frame_figures(case["per_frame"], text):
                handle.write(line + "\n")
    with open(log) as handle:
        text = handle.read()
    failed = ("ERROR" in text or "%Error" in text or "Assertion failed" in text
              or "PASS %s\n" % name not in text)
    if returncode != 0 or failed:
        lines = [l for l in text.splitlines() if "ERROR" in l or "Error" in l or "FAIL" in l]
        if "known_issue" in case:
            head = "KNOWN %s: %s" % (name, case["known_issue"])
        else:
            head = "FAIL %s (%s)" % (name, log)
        return (None if "known_issue" in case else False), [head] + ["    " + l for l in lines[:8]]
    figures = [l for l in text.splitlines() if l.startswith("figure:")]
    return True, ["PASS %s" % name] + ["    " + l for l in figures]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="*", help="case name patterns, separated by commas")
    parser.add_argument("--sim", choices=SIMS, help="one simulator only")
    parser.add_argument("--build", choices=("hub", "soft"), help="one build only")
    parser.add_argument("--all-sims", action="store_true",
                        help="run in every simulator, also cases listed for Verilator only")
    parser.add_argument("--all", action="store_true",
                        help="every case in every simulator it lists, as make regress runs them")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--jobs", type=int, default=cores(),
                        help="simulations, and vector writers, run at once")
    args = parser.parse_args()

    out_dir = os.path.abspath(args.build_dir)
    COVERAGE["on"] = True
    patterns = args.case.split(",")
    cases = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.json"))):
        with open(path) as handle:
            case = json.load(handle)
        if case.get("suite", "test") == "test" and (args.all or case.get("tier") != "regress") \
                and any(fnmatch.fnmatch(case["name"], pattern) for pattern in patterns):
            cases.append(case)

    passed = failed = 0
    # a case named in full that this run does not take is a failure, never a silent skip
    for pattern in patterns:
        if (not any(c in pattern for c in "*?[") and pattern != "check_codes"
                and not any(case["name"] == pattern for case in cases)):
            print("FAIL %s: no such case in this suite%s" % (pattern, "" if args.all else " outside make regress"))
            failed += 1
    if (any(fnmatch.fnmatch("check_codes", pattern) for pattern in patterns)
            and args.sim is None and args.build is None):
        result = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "tests", "check_codes.py")],
                                cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        ok = result.returncode == 0
        print("%s check_codes" % ("PASS" if ok else "FAIL"))
        if not ok:
            print(result.stdout)
        passed += ok
        failed += not ok
    elif not cases and not failed:
        print("no case matches %s%s" % (args.case, "" if args.all else " outside make regress"))
        failed += 1
    # every case, build and simulator that runs
    plan = []
    for case in cases:
        builds = [b for b in case.get("builds", [1, 0])
                  if args.build is None or BUILDS[b] == args.build]
        listed = case.get("sims", list(SIMS))
        if args.all_sims:
            listed = list(SIMS)
        elif not args.all:
            listed = case.get("ci_sims", listed)
        sims = [s for s in listed if args.sim in (None, s)]
        plan += [(case, build, sim) for build in builds for sim in sims]
        if case["name"] in patterns and not (builds and sims):
            print("FAIL %s: no run in this build and simulator selection" % case["name"])
            failed += 1

    # vectors are written by worker processes while the benches compile
    items = {}
    for case, build, _ in plan:
        vec_dir = vector_dir(case, build, out_dir)
        items.setdefault(vec_dir, (case, build, vec_dir))
    writers = ProcessPoolExecutor(max_workers=max(1, args.jobs))
    written = writers.map(write_vectors, list(items.values()))

    executables = {}
    runs = []
    for case, build, sim in plan:
        bench = case.get("bench", "top")
        key = (sim, build, bench)
        if key not in executables:
            if shutil.which("iverilog" if sim == "icarus" else "verilator") is None:
                print("missing tool for %s" % sim)
                executables[key] = None
            else:
                executables[key] = compile_bench(
                    sim, build, bench,
                    os.path.join(out_dir, "%s-%s-%s" % (bench, sim, BUILDS[build])))
        runs.append((case, sim, build, executables[key]))

    for vec_dir, error in zip(list(items), written):
        GENERATED[vec_dir] = error
    writers.shutdown()

    print_lock = threading.Lock()

    def one(item):
        case, sim, build, exe = item
        outcome, lines = run_case(case, sim, build, exe, out_dir)
        with print_lock:
            print("\n".join(lines), flush=True)
        return outcome

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(one, runs))
    # a known issue that fails counts neither way
    passed += sum(outcome is True for outcome in outcomes)
    failed += sum(outcome is False for outcome in outcomes)

    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
