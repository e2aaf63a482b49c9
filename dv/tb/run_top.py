#!/usr/bin/env python3
"""Generates the vectors and runs the top-level tests in Verilator or the simulator named by --sim."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

parser = argparse.ArgumentParser()
parser.add_argument("--build", default="build")
parser.add_argument("--seed", type=int, default=1)
parser.add_argument("--sim", default="verilator")
parser.add_argument("--files", default="rtl/build_default.f")
parser.add_argument("--two-state", type=int, help="random start state of mk_engine in the simulator")
parser.add_argument("tests", nargs="*")
args = parser.parse_args()

tests = args.tests or open(os.path.join(ROOT, "dv/tests/top_tests.txt")).read().split()
vectors = os.path.abspath(os.path.join(args.build, "top", "vectors"))
subprocess.run([sys.executable, os.path.join(ROOT, "dv/model/mk_gen.py"), vectors] + tests,
               check=True, stdout=subprocess.DEVNULL)
plusargs = [f"+vectors={vectors}", f"+seed={args.seed}"]
failed = []
for test in tests:
    if args.sim == "verilator":
        command = [os.path.abspath(os.path.join(args.build, "top", "Vtb_top")), f"+test={test}",
                   f"+verilator+seed+{args.seed}"] + plusargs
    else:
        command = [args.sim, "sim", "-Irtl", "-f", args.files, "-f", "dv/tb/files.f", "--top", "tb_top",
                   "--seed", str(args.seed), f"+test={test}"] + plusargs
        if args.two_state is not None:
            command += [f"--two-state=random:{args.two_state}", "--two-state-module", "mk_engine"]
    run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    lines = re.findall(r"^top: .*$", run.stdout, re.M)
    summary = lines[-1] if lines else "no summary"
    ok = run.returncode == 0 and summary.endswith(" 0 failed")
    print(f"{test}: {'PASS' if ok else 'FAIL'} ({summary})")
    if not ok:
        failed.append(test)
        with open(os.path.join(args.build, "top", f"{test}.log"), "w") as log:
            log.write(run.stdout + run.stderr)
print(f"top tests: {len(tests) - len(failed)} passed, {len(failed)} failed")
sys.exit(1 if failed else 0)
