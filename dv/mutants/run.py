#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree and run the test named in the row.

The test of a row is one of

  case:sim:build     a case of dv/tests/run.py (top-level or decoder bench), build hub or soft
  case:sim:unit      a case of dv/tests/unit_front.py on the unit bench tim or acq
  equiv:top:nets     no test, the mutant is proved equivalent to the design with Yosys, the
                     listed nets (the mutated one and its aliases) left unmatched

Vectors come from the unmutated model, once per case, and every row compiles only the bench
that its test needs.
"""
import argparse
import concurrent.futures
import csv
import glob
import hashlib
import importlib.util
import json
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
UNIT_BENCHES = ("tim", "acq")
BUILDS = ("hub", "soft")
# a crash of the child exits with 1, which must never read as a kill
KILLED, SURVIVED, NO_KILL = 3, 0, 2


def parse_test(text):
    if text == "waived":
        return {"kind": "waived"}
    parts = text.split(":")
    if parts[0] == "equiv" and len(parts) == 3:
        nets = [net for net in parts[2].split(",") if net]
        return {"kind": "equiv", "top": parts[1], "nets": nets}
    if len(parts) != 3 or parts[1] not in ("icarus", "verilator"):
        raise ValueError("test %r is not case:sim:build, case:sim:unit or equiv:top:nets" % text)
    case, sim, target = parts
    if target in BUILDS:
        return {"kind": "run", "case": case, "sim": sim, "build": target, "text": text}
    if target in UNIT_BENCHES:
        return {"kind": "front", "case": case, "sim": sim, "unit": target, "text": text}
    raise ValueError("test %r names neither a build nor a unit bench" % text)


def load_case(root, name):
    with open(os.path.join(root, "dv", "tests", "cases", name + ".json")) as handle:
        return json.load(handle)


def tree_files(root):
    listing = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                             cwd=root, capture_output=True, text=True, check=True).stdout
    return sorted(set(name for name in listing.split("\n")
                      if name and os.path.isfile(os.path.join(root, name))))


def copy_tree(dest):
    for name in tree_files(ROOT):
        target = os.path.join(dest, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), target)


def apply(dest, row):
    """Mutate the drawn line, found by its text nearest to its recorded number."""
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    places = [index for index, text in enumerate(lines)
              if text.split("//", 1)[0].strip() == row["old"]]
    if not places:
        return False
    index = min(places, key=lambda place: abs(place - number))
    head = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = head + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


# vectors of the unmutated model

def vector_dir(build_dir, test):
    if test["kind"] == "front":
        return os.path.join(build_dir, "vec", test["case"])
    return os.path.join(build_dir, "vec", "%s-%s" % (test["case"], test["build"]))


def vector_stamp(test):
    digest = hashlib.sha256(test["kind"].encode())
    names = [os.path.join("dv", "tests", "cases", test["case"] + ".json"), "rtl/hhb_defs.vh",
             "dv/tests/unit_front.py"]
    names += [name for name in tree_files(ROOT)
              if name.startswith(("dv/model/", "rtl/gen/")) and not name.endswith(".pyc")]
    for name in sorted(names):
        with open(os.path.join(ROOT, name), "rb") as handle:
            digest.update(name.encode() + b"\0" + handle.read())
    return digest.hexdigest()


def make_vectors(build_dir, tests, jobs):
    """Write the vectors that are missing or stale, one model process per case."""
    lines = []
    stale = []
    for test in tests:
        out = vector_dir(build_dir, test)
        stamp = vector_stamp(test)
        path = os.path.join(out, "stamp")
        if os.path.exists(path):
            with open(path) as handle:
                if handle.read().strip() == stamp:
                    lines.append((True, "vectors of %s reused" % os.path.basename(out)))
                    continue
        shutil.rmtree(out, ignore_errors=True)
        stale.append((test, out, stamp))
    commands = []
    for test, out, _ in stale:
        if test["kind"] == "front":
            commands.append([sys.executable, "dv/tests/unit_front.py", "--vectors-only", "--all",
                             "--case", test["case"], "--build-dir", build_dir])
        else:
            commands.append([sys.executable, os.path.abspath(__file__), "--write-vectors",
                             out + ":" + test["case"] + ":" + test["build"]])
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda cmd: subprocess.run(cmd, cwd=ROOT, capture_output=True,
                                                             text=True), commands))
    errors = [(r.stdout + r.stderr).strip().splitlines()[-1:] for r in results if r.returncode]
    for test, out, stamp in stale:
        if os.path.isdir(out) and not errors:
            with open(os.path.join(out, "stamp"), "w") as handle:
                handle.write(stamp + "\n")
            lines.append((True, "vectors of %s written" % os.path.basename(out)))
        else:
            shutil.rmtree(out, ignore_errors=True)
            lines.append((False, "vectors of %s failed: %s"
                          % (os.path.basename(out), errors or "no folder")))
    return lines


def write_vectors(targets):
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    from hhb_model import vectors

    for target in targets:
        out, case_name, build = target.rsplit(":", 2)
        vectors.write(load_case(ROOT, case_name), out, 1 if build == "hub" else 0)


# tests of one mutant, run inside its copy of the tree

def load_module(name):
    spec = importlib.util.spec_from_file_location(
        "mutant_" + name, os.path.join(ROOT, "dv", "tests", name + ".py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def run_tests(tests, vec_root, out_dir, wall):
    """Run the tests in order until one fails on its own checks.

    Returns KILLED, SURVIVED when every test passed, or NO_KILL when no test failed on its
    checks and one of them could not build, was stopped by the wall clock or is a known issue.
    """
    runner = front = None
    executables = {}
    outcome_of_all = SURVIVED
    # the builds outweigh the short runs, so the generated C++ is compiled without optimization
    os.environ["MAKEFLAGS"] = "OPT_FAST=-O0 OPT_GLOBAL=-O0"
    os.makedirs(os.path.join(out_dir, "vec"), exist_ok=True)
    for test in map(parse_test, tests):
        vec_dir = vector_dir(vec_root, test)
        if not os.path.exists(os.path.join(vec_dir, "stamp")):
            print("no kill: vectors of %s missing" % test["text"])
            return NO_KILL
        case = load_case(ROOT, test["case"])
        if test["kind"] == "run":
            runner = runner or load_module("run")
            build = 1 if test["build"] == "hub" else 0
            bench = case.get("bench", "top")
            key = (test["sim"], build, bench)
            if key not in executables:
                executables[key] = runner.compile_bench(
                    test["sim"], build, bench,
                    os.path.join(out_dir, "%s-%s-%s" % (bench, test["sim"], test["build"])))
            if executables[key] is None:
                outcome_of_all = NO_KILL
                continue
            case["wall_seconds"] = min(case.get("wall_seconds", 1800), wall)
            # the runner takes a folder it has already written as current
            local = os.path.join(out_dir, "vec", "%s-%s" % (test["case"], test["build"]))
            if not os.path.lexists(local):
                os.symlink(vec_dir, local)
            runner.GENERATED[local] = None
            outcome, _lines = runner.run_case(case, test["sim"], build, executables[key], out_dir)
            name = "%s-%s-%s" % (case["name"], test["sim"], test["build"])
            with open(os.path.join(out_dir, name + ".log")) as handle:
                log = handle.read()
            if "no result after" in log:
                print("no kill: %s hit the wall-clock limit" % test["text"])
                outcome_of_all = NO_KILL
                continue
            if outcome is None:
                print("no kill: %s is a known issue" % test["text"])
                outcome_of_all = NO_KILL
                continue
        else:
            front = front or load_module("unit_front")
            key = (test["sim"], test["unit"])
            if key not in executables:
                executables[key] = front.compile_bench(
                    test["sim"], test["unit"],
                    os.path.join(out_dir, "%s-%s" % (test["unit"], test["sim"])))
            if executables[key] is None:
                outcome_of_all = NO_KILL
                continue
            limit = min(case.get("wall_seconds", 1200), wall)
            name = "%s-%s-%s" % (case["name"], test["unit"], test["sim"])
            started = time.time()
            outcome = front.run_bench(executables[key], name, vec_dir, case.get("plusargs", {}),
                                      out_dir, limit)
            if not outcome and time.time() - started >= limit:
                print("no kill: %s hit the wall-clock limit" % test["text"])
                outcome_of_all = NO_KILL
                continue
        sys.stdout.flush()
        if outcome is False:
            print("killed by %s" % test["text"])
            return KILLED
    return outcome_of_all


# equivalence proof of a waived row

PROOF = """\
read_verilog -I{gold}/rtl -I{gold}/rtl/gen {gold_files}
prep -flatten -top {top}
rename {top} gold
design -stash gold
read_verilog -I{gate}/rtl -I{gate}/rtl/gen {gate_files}
prep -flatten -top {top}
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make {blacklist}gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
"""


def prove(dest, row, test):
    """Prove with Yosys that the mutant of the row leaves every matched signal unchanged."""
    files = sorted(os.path.relpath(path, ROOT)
                   for path in glob.glob(os.path.join(ROOT, "rtl", "hhb_*.v")))
    folder = os.path.join(dest, "build", "equiv")
    os.makedirs(folder, exist_ok=True)
    blacklist = ""
    if test["nets"]:
        blacklist = os.path.join(folder, "blacklist")
        with open(blacklist, "w") as handle:
            handle.write("\n".join(test["nets"]) + "\n")
        blacklist = "-blacklist %s " % blacklist
    script = os.path.join(folder, "proof.ys")
    with open(script, "w") as handle:
        handle.write(PROOF.format(
            gold=ROOT, gate=dest, top=test["top"], blacklist=blacklist,
            gold_files=" ".join(os.path.join(ROOT, name) for name in files),
            gate_files=" ".join(os.path.join(dest, name) for name in files)))
    log = os.path.join(folder, "proof.log")
    result = subprocess.run(["yosys", "-q", "-l", log, script], cwd=dest,
                            capture_output=True, text=True)
    with open(log) as handle:
        text = handle.read()
    return result.returncode == 0 and "Equivalence successfully proven!" in text, log


def run_row(row, tests, args):
    build_dir = os.path.abspath(args.build_dir)
    dest = os.path.join(build_dir, "rows", row["id"])
    shutil.rmtree(dest, ignore_errors=True)
    copy_tree(dest)
    if not apply(dest, row):
        return False, "FAIL %s: line %s of %s no longer holds the old text" % (
            row["id"], row["line"], row["file"])
    first = parse_test(tests[0])
    if first["kind"] == "waived":
        return None, "WAIVED %s: %s" % (row["id"], row.get("note") or "no reason given")
    if first["kind"] == "equiv":
        proved, log = prove(dest, row, first)
        if proved:
            return True, "PASS %s: equivalent, proved with Yosys equiv_induct (%s)" % (
                row["id"], row.get("note") or "no reason given")
        return False, "FAIL %s: equivalence proof did not pass, see %s" % (row["id"], log)
    result = subprocess.run(
        [sys.executable, "dv/mutants/run.py", "--child", "--vectors", build_dir,
         "--build-dir", os.path.join(dest, "build"), "--wall", str(args.wall)] + tests,
        cwd=dest, capture_output=True, text=True)
    with open(os.path.join(dest, "result.txt"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    lines = result.stdout.strip().splitlines() or ["no output"]
    if result.returncode == KILLED:
        detail = [line.strip() for line in lines if line.startswith("    ")][:1] or ["no detail"]
        return True, "PASS %s %s: %s" % (row["id"], lines[-1], detail[0])
    if result.returncode == SURVIVED:
        return False, "FAIL %s survived %s: %s" % (row["id"], ", ".join(tests), row["new"])
    reason = [line for line in lines if line.startswith("no kill") or "compile failed" in line]
    return False, "FAIL %s %s" % (row["id"], reason[0] if reason else "no kill: " + lines[-1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--units", default="",
                        help="comma-separated units whose rows run, all if empty")
    parser.add_argument("--rows", default="", help="comma-separated row ids, all if empty")
    parser.add_argument("--try", dest="tries", default="",
                        help="comma-separated tests run in this order instead of each row's own")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--wall", type=int, default=900, help="wall-clock limit of one simulation")
    parser.add_argument("--child", action="store_true", help=argparse.SUPPRESS)
    parser.add_argument("--vectors", help=argparse.SUPPRESS)
    parser.add_argument("--write-vectors", nargs="+", help=argparse.SUPPRESS)
    parser.add_argument("tests", nargs="*", help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.write_vectors:
        write_vectors(args.write_vectors)
        return 0
    if args.child:
        return run_tests(args.tests, args.vectors, os.path.abspath(args.build_dir), args.wall)

    units = set(filter(None, args.units.split(",")))
    ids = set(filter(None, args.rows.split(",")))
    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t")
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not rows:
        print("no row of %s selected" % args.table)
        return 1
    plans = [(row, args.tries.split(",") if args.tries else [row["test"]]) for row in rows]
    try:
        needed = {}
        for _row, tests in plans:
            for test in map(parse_test, tests):
                if test["kind"] == "run" or test["kind"] == "front":
                    needed[vector_dir(args.build_dir, test)] = test
    except ValueError as error:
        print("FAIL table: %s" % error)
        return 1

    build_dir = os.path.abspath(args.build_dir)
    os.makedirs(build_dir, exist_ok=True)
    vectors_ok = True
    for ok, line in make_vectors(build_dir, list(needed.values()), args.jobs):
        print(line if ok else "FAIL " + line, flush=True)
        vectors_ok &= ok
    if not vectors_ok:
        print("0 passed, %d failed" % len(rows))
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        passed = failed = 0
        waived = []
        results = pool.map(lambda plan: run_row(plan[0], plan[1], args), plans)
        for (row, _tests), (ok, line) in zip(plans, results):
            print(line, flush=True)
            if ok is None:
                waived.append(row["id"])
                continue
            passed += ok
            failed += not ok
    if waived:
        print("waived: %s" % ", ".join(waived))
    # at most two rows of the whole table may be waived
    with open(args.table) as handle:
        all_waived = [row["id"] for row in csv.DictReader(handle, delimiter="\t")
                      if row["test"] == "waived"]
    if len(all_waived) > 2:
        print("FAIL table: %d rows waived, at most 2 allowed" % len(all_waived))
        failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
