#!/usr/bin/env python3
"""Generates the vectors and runs the top-level tests in Verilator or the simulator named by --sim."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Top-level parameters of tb_top and the model's names for them
PARAMETERS = {"NumDatapaths": "num_datapaths", "CarrySupport": "carry_support", "MaxLogN": "max_log_n"}


def file_parameters(path):
    """-G settings of a file list and of the lists it includes."""
    found = {}
    for line in open(os.path.join(ROOT, path)):
        words = line.split("//")[0].split()
        for index, word in enumerate(words):
            if word.startswith("-G") and "=" in word:
                name, value = word[2:].split("=", 1)
                found[name] = value
            elif word == "-f" and index + 1 < len(words):
                found = {**file_parameters(words[index + 1]), **found}
    return found


parser = argparse.ArgumentParser()
parser.add_argument("--build", default="build")
parser.add_argument("--seed", type=int, default=1)
parser.add_argument("--sim", default="verilator",
                    help="verilator, or a command template for another simulator with {files}, {seed}, "
                         "{test} and {plusargs} fields")
parser.add_argument("--files", default="rtl/build_default.f")
parser.add_argument("--list", default="dv/tests/top_tests.txt", help="test list used when no test is named")
parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                    help="build parameter of the engine, on top of the -G settings in --files")
parser.add_argument("--jobs", type=int, default=1, help="tests run at once")
parser.add_argument("--coverage", help="folder for the coverage file of each test (Verilator only)")
parser.add_argument("--known", default="dv/tests/known_failures.txt",
                    help="tests that fail as known issues: reported, not counted as failures; "
                         "TEST@LIST names a test on one build list only (TEST@build_layout)")
parser.add_argument("tests", nargs="*")
args = parser.parse_args()

parameters = file_parameters(args.files)
for setting in args.param:
    name, value = setting.split("=", 1)
    parameters[name] = value
unknown = set(parameters) - set(PARAMETERS)
if unknown:
    sys.exit(f"run_top: no model setting for {', '.join(sorted(unknown))}")
if args.sim == "verilator" and args.param:
    sys.exit("run_top: the Verilator binary takes its parameters from --files at build time")

tests = args.tests or open(os.path.join(ROOT, args.list)).read().split()
variant = os.path.splitext(os.path.basename(args.files))[0]
variant += "".join(f"-{setting.replace('=', '')}" for setting in args.param)
top_dir = os.path.abspath(os.path.join(args.build, "top"))
vectors = os.path.join(top_dir, "vectors" if variant == "build_default" else f"vectors-{variant}")
model_build = [f"{PARAMETERS[name]}={value}" for name, value in parameters.items()]
subprocess.run([sys.executable, os.path.join(ROOT, "dv/model/mk_gen.py"), vectors]
               + [f"--build={setting}" for setting in model_build] + tests,
               check=True, stdout=subprocess.DEVNULL)
plusargs = [f"+vectors={vectors}", f"+seed={args.seed}"]


def log_path(test):
    return os.path.join(top_dir, f"{test}{'' if variant == 'build_default' else '-' + variant}.log")


# One Verilator binary per build list, in top/<build>/
binary = os.path.join(top_dir, variant.replace("build_", "", 1), "Vtb_top")
if args.sim == "verilator" and not os.access(binary, os.X_OK):
    sys.exit(f"run_top: no binary {binary}")
if args.coverage:
    os.makedirs(args.coverage, exist_ok=True)


def run(test):
    if os.path.exists(log_path(test)):
        os.remove(log_path(test))
    if args.sim == "verilator":
        # Every variable starts from its own random value on the run's seed
        command = [binary, f"+test={test}", "+verilator+rand+reset+2",
                   f"+verilator+seed+{args.seed}"] + plusargs
        if args.coverage:
            dat = os.path.join(os.path.abspath(args.coverage), f"{test}.dat")
            if os.path.exists(dat):
                os.remove(dat)
            command.append(f"+verilator+coverage+file+{dat}")
    else:
        fields = {"files": args.files, "seed": str(args.seed), "test": test,
                  "plusargs": " ".join(plusargs + [f"-G{setting}" for setting in args.param])}
        command = shlex.split(args.sim.format(**fields))
    start = time.monotonic()
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    return result, time.monotonic() - start


# A known failure is a test name and its reason, one a line
known = {}
if os.path.exists(os.path.join(ROOT, args.known)):
    for line in open(os.path.join(ROOT, args.known)):
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.strip().partition(" ")
            known[name] = reason.strip()

# A known failure on one build list only
known.update({name.split("@")[0]: reason for name, reason in known.items() if name.endswith(f"@{variant}")})

failed = []
known_failed = []
with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
    for test, (result, seconds) in zip(tests, pool.map(run, tests)):
        lines = re.findall(r"^top: .*$", result.stdout, re.M)
        summary = lines[-1] if lines else "no summary"
        ok = result.returncode == 0 and bool(re.fullmatch(r"top: [1-9]\d* passed, 0 failed", summary))
        verdict = "PASS" if ok else ("KNOWN FAIL" if test in known else "FAIL")
        print(f"{test}: {verdict} ({summary}, {seconds:.0f} s)", flush=True)
        if ok and test in known:
            print(f"  {test} passes but is listed in {args.known}")
        for line in re.findall(r"^perf: .*$|^\S+: stop check after .*$", result.stdout, re.M):
            print(f"  {line}")
        if not ok:
            (known_failed if test in known else failed).append(test)
            with open(log_path(test), "w") as log:
                log.write(result.stdout + result.stderr)
passed = len(tests) - len(failed) - len(known_failed)
print(f"top tests: {passed} passed, {len(failed)} failed, {len(known_failed)} known failures")
sys.exit(1 if failed else 0)
