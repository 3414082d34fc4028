#!/usr/bin/env python3
"""Run every table generator on a copy of the tree and compare its output with the committed tables."""

import filecmp
import os
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
GENERATORS = ["gen_tim_tables.py", "gen_gain_table.py", "gen_rsmp_tables.py", "gen_acq_tables.py",
              "gen_trk_tables.py", "gen_ldpc_codes.py"]
TABLES = ["rtl/gen/hhb_ctl_gain_table.vh", "rtl/gen/hhb_ldpc_codes.txt", "rtl/gen/hhb_rsmp_tables.vh",
          "rtl/gen/hhb_tim_agc_tables.vh", "rtl/gen/hhb_tim_farrow_coef.vh", "rtl/gen/hhb_tim_mf_coef.vh",
          "rtl/gen/hhb_tim_prefilter_coef.vh", "rtl/gen/hhb_trk_tables.vh", "rtl/hhb_acq_tables.vh"]


def main():
    failures = 0
    with tempfile.TemporaryDirectory() as copy:
        for folder in ("rtl", os.path.join("dv", "model")):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                            ignore=shutil.ignore_patterns("__pycache__"))

        # the generators run in dependency order, each on the tables written before it
        for name in GENERATORS:
            result = subprocess.run([sys.executable, os.path.join(copy, "rtl", "gen", name)],
                                    cwd=copy, capture_output=True, text=True)
            if result.returncode != 0:
                print("FAIL %s: %s" % (name, (result.stderr.strip().splitlines() or ["no output"])[-1]))
                failures += 1

        for table in TABLES:
            fresh = os.path.join(copy, table)
            if not os.path.exists(fresh) or not filecmp.cmp(fresh, os.path.join(ROOT, table), shallow=False):
                print("FAIL %s differs from its generator's output" % table)
                failures += 1
            else:
                print("PASS %s" % table)
    print("%d passed, %d failed" % (len(TABLES) - min(failures, len(TABLES)), failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
