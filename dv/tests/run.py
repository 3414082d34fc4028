#!/usr/bin/env python3
"""Generate vectors, build the testbenches and run every case in both simulators."""

import argparse
import fnmatch
import glob
import json
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

SIMS = ("icarus", "verilator")
BUILDS = {1: "hub", 0: "soft"}
BENCHES = {
    "top": ("hhb_tb", ["dv/tb/hhb_tb_mon.sv", "dv/tb/hhb_tb_apb.sv", "dv/tb/hhb_tb_src.sv",
                       "dv/tb/hhb_tb_sink.sv", "dv/tb/hhb_tb.sv"]),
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


def compile_bench(sim, build, bench, out_dir):
    top, tb_files = BENCHES[bench]
    if bench == "ldpc":
        wrappers = [f for f in file_list(build) if f != "rtl/hhb_top.v" and "/hhb_ldpc" not in f
                    and f.split("/")[-1] in ("hhb_fifo.v", "hhb_ram_1p.v", "hhb_ram_2p.v", "hhb_ram_dp.v",
                                             "hhb_sram_1p.v", "hhb_sram_2p.v")]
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
               "-Wno-fatal", "-j", "0", "--top-module", top, "-GBUILD=%d" % build,
               "-Mdir", os.path.join(out_dir, "obj"), "-o", top]
        cmd += include_dirs(build) + sources + checkers
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.path.exists(exe):
        print("compile failed: %s %s %s, see %s" % (bench, sim, BUILDS[build], log))
        return None
    return ["vvp", "-n", exe] if sim == "icarus" else [exe]


GENERATED = set()


def run_case(case, sim, build, exe, out_dir):
    from hhb_model import vectors

    name = "%s-%s-%s" % (case["name"], sim, BUILDS[build])
    vec_dir = os.path.join(out_dir, "vec", "%s-%s" % (case["name"], BUILDS[build]))
    if vec_dir not in GENERATED:
        GENERATED.add(vec_dir)
        shutil.rmtree(vec_dir, ignore_errors=True)
        try:
            vectors.write(case, vec_dir, build)
        except Exception as error:
            shutil.rmtree(vec_dir, ignore_errors=True)
            print("FAIL %s: vector generation: %s: %s" % (name, type(error).__name__, error))
            return False
    if exe is None:
        print("FAIL %s: no simulator build" % name)
        return False
    plusargs = ["+vec=%s" % vec_dir, "+test=%s" % name]
    plusargs += ["+%s=%s" % item for item in sorted(case.get("plusargs", {}).items())]
    log = os.path.join(out_dir, "%s.log" % name)
    with open(log, "w") as handle:
        try:
            returncode = subprocess.run(exe + plusargs, cwd=ROOT, stdout=handle,
                                        stderr=subprocess.STDOUT,
                                        timeout=case.get("wall_seconds", 1800)).returncode
        except subprocess.TimeoutExpired:
            handle.write("ERROR runner: no result after %d seconds\n"
                         % case.get("wall_seconds", 1800))
            returncode = 1
    with open(log) as handle:
        text = handle.read()
    failed = ("ERROR" in text or "%Error" in text or "Assertion failed" in text
              or "PASS %s\n" % name not in text)
    if returncode != 0 or failed:
        lines = [l for l in text.splitlines() if "ERROR" in l or "Error" in l or "FAIL" in l]
        if "known_issue" in case:
            print("KNOWN %s: %s" % (name, case["known_issue"]))
        else:
            print("FAIL %s (%s)" % (name, log))
        for line in lines[:8]:
            print("    " + line)
        return None if "known_issue" in case else False
    print("PASS %s" % name)
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="*", help="case name pattern")
    parser.add_argument("--sim", choices=SIMS, help="one simulator only")
    parser.add_argument("--build", choices=("hub", "soft"), help="one build only")
    parser.add_argument("--all-sims", action="store_true",
                        help="run in every simulator, also cases listed for Verilator only")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "test"))
    args = parser.parse_args()

    out_dir = os.path.abspath(args.build_dir)
    cases = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.json"))):
        with open(path) as handle:
            case = json.load(handle)
        if case.get("suite", "test") == "test" and fnmatch.fnmatch(case["name"], args.case):
            cases.append(case)

    passed = failed = 0
    if fnmatch.fnmatch("check_codes", args.case) and args.sim is None and args.build is None:
        result = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "tests", "check_codes.py")],
                                cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        ok = result.returncode == 0
        print("%s check_codes" % ("PASS" if ok else "FAIL"))
        if not ok:
            print(result.stdout)
        passed += ok
        failed += not ok
    elif not cases:
        print("no case matches %s" % args.case)
        failed += 1
    executables = {}
    for case in cases:
        builds = [b for b in case.get("builds", [1, 0])
                  if args.build is None or BUILDS[b] == args.build]
        listed = list(SIMS) if args.all_sims else case.get("sims", list(SIMS))
        sims = [s for s in listed if args.sim in (None, s)]
        for build in builds:
            for sim in sims:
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
                # a known issue that fails counts neither way
                outcome = run_case(case, sim, build, executables[key], out_dir)
                passed += outcome is True
                failed += outcome is False

    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
