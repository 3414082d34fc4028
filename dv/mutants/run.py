#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test named in its row."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def copy_tree(dest):
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--units", default="", help="comma-separated units whose rows run")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    units = set(filter(None, args.units.split(",")))
    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t")
                if not units or row["unit"] in units]
    def one(row):
        dest = os.path.join(os.path.abspath(args.build_dir), row["id"])
        shutil.rmtree(dest, ignore_errors=True)
        copy_tree(dest)
        if not apply(dest, row):
            return False, "FAIL %s: line %s of %s no longer holds the old text" % (
                row["id"], row["line"], row["file"])
        case, sim, build = row["test"].split(":")
        result = subprocess.run(
            [sys.executable, "dv/tests/run.py", "--case", case, "--sim", sim, "--build", build,
             "--build-dir", os.path.join(dest, "build")],
            cwd=dest, capture_output=True, text=True)
        tail = result.stdout.strip().splitlines()[-1:] or ["no output"]
        # a build error or a wall-clock time-out is no kill, the testbench's watchdog is
        no_kill = ("compile failed" in result.stdout or "no result after" in result.stdout
                   or "TimeoutExpired" in result.stderr)
        if result.returncode != 0 and not no_kill:
            return True, "PASS %s killed by %s (%s)" % (row["id"], row["test"], tail[0])
        reason = "does not build or timed out" if no_kill else "survived"
        return False, "FAIL %s %s %s: %s" % (row["id"], reason, row["file"], row["new"])

    killed = survived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ok, line in pool.map(one, rows):
            print(line, flush=True)
            killed += ok
            survived += not ok
    print("%d passed, %d failed" % (killed, survived))
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
