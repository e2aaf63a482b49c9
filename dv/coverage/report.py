#!/usr/bin/env python3
"""Merges the coverage files of the unit and top-level tests and checks the targets."""

import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
UNITS = ("mulmod", "bu", "twg", "spm", "swr", "agu", "crr", "jobq", "dma", "fstep", "seq")

parser = argparse.ArgumentParser()
parser.add_argument("--build", default="build")
parser.add_argument("--builds", default="default dp1 nocarry", help="top-level builds")
parser.add_argument("--units", default=" ".join(UNITS[:-1]), help="unit testbenches")
parser.add_argument("--tests", default="", help="top-level tests; the list file when empty")
parser.add_argument("--reduced-tests", default="",
                    help="top-level tests of the builds other than default; the reduced list file when empty")
parser.add_argument("--layout-tests", default="",
                    help="top-level tests of the layout build; the large-job list file when empty")
parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv/coverage/exclusions.txt"))
parser.add_argument("--known", default=os.path.join(ROOT, "dv/coverage/known_issues.txt"))
args = parser.parse_args()

cov_dir = os.path.join(args.build, "coverage")
tests = args.tests.split() or open(os.path.join(ROOT, "dv/tests/top_tests.txt")).read().split()

# Every expected file must be there: a test that left none did not run to its end
expected = [os.path.join(cov_dir, "unit", f"{unit}.dat") for unit in args.units.split()]
reduced = args.reduced_tests.split() or open(os.path.join(ROOT, "dv/tests/reduced_tests.txt")).read().split()
layout = args.layout_tests.split() or open(os.path.join(ROOT, "dv/tests/fstep_tests.txt")).read().split()
lists = {"default": tests, "layout": layout}

# A test that fails ends before Verilator writes its file, so a known failure
# of the top-level runner's list (TEST or TEST@build_BUILD) may leave none
known_failures = set()
known_failures_path = os.path.join(ROOT, "dv/tests/known_failures.txt")
if os.path.exists(known_failures_path):
    for line in open(known_failures_path):
        if line.strip() and not line.startswith("#"):
            known_failures.add(line.split()[0])

for build in args.builds.split():
    for test in lists.get(build, reduced):
        path = os.path.join(cov_dir, f"top-{build}", f"{test}.dat")
        if (test in known_failures or f"{test}@build_{build}" in known_failures) and not os.path.exists(path):
            print(f"coverage: no file of the known failure {test} on the {build} build, not counted")
        else:
            expected.append(path)
missing = [path for path in expected if not os.path.exists(path)]
for path in missing:
    print(f"coverage: missing {path}")



def read_points(path):
    """Points of a coverage file as (fields, count)."""
    points = []
    for line in open(path, encoding="latin-1"):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            if line.startswith("#") or not line.strip():
                continue
            sys.exit(f"coverage: unparsed line in {path}: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


# The merge skips lines that it cannot read, so every input is read here first
merged = os.path.join(cov_dir, "merged.dat")
present = [path for path in expected if os.path.exists(path)]
if not present:
    sys.exit("coverage: no coverage files, run make test first")
for path in present:
    if not read_points(path):
        sys.exit(f"coverage: no points in {path}")
subprocess.run(["verilator_coverage", "--write", merged] + present, check=True,
               stdout=subprocess.DEVNULL)


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    stem = stem[3:] if stem.startswith("mk_") else stem
    head = stem.split("_")[0]
    return head if head in UNITS else stem


def line_set(ranges):
    lines = set()
    for part in ranges.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# Exclusions: file, line or *, kind (line, branch or all) and the reason
exclusions = []
for number, text in enumerate(open(args.exclusions), 1):
    text = text.split("#")[0].strip()
    if not text:
        continue
    words = text.split(None, 3)
    if len(words) < 4 or words[2] not in ("line", "branch", "all"):
        sys.exit(f"coverage: {args.exclusions}:{number}: want FILE LINE KIND REASON")
    exclusions.append((words[0], words[1], words[2]))


def excluded(path, line, kind):
    return any(path == file and (at == "*" or int(at) == line) and what in (kind, "all")
               for file, at, what in exclusions)


# Known issues: "cover NAME REASON" (NAME may hold * and ?) or "lines|branches UNIT REASON"
if not os.path.exists(args.known):
    sys.exit(f"coverage: no known-issues file {args.known}")
known = {}
for number, text in enumerate(open(args.known), 1):
    text = text.split("#")[0].strip()
    if not text:
        continue
    words = text.split(None, 2)
    if len(words) < 3 or words[0] not in ("cover", "lines", "branches"):
        sys.exit(f"coverage: {args.known}:{number}: want cover|lines|branches NAME REASON")
    known[(words[0], words[1])] = words[2]

# Line and branch points of rtl/, merged over instances and builds
branches = collections.defaultdict(int)
blocks = collections.defaultdict(int)
block_lines = {}
covers = collections.defaultdict(int)
for fields, count in read_points(merged):
    kind = fields.get("t")
    path = fields.get("f", "")
    if kind == "covergroup":
        name = re.sub(r"^.*?u_cover\.", "", fields.get("h", ""))
        covers[name] += count
        continue
    if not path.startswith("rtl/") or kind not in ("line", "branch"):
        continue
    key = (path, int(fields["l"]), fields.get("n"), fields.get("o"))
    if kind == "branch":
        if not excluded(path, int(fields["l"]), "branch"):
            branches[key] += count
    else:
        blocks[key] += count
        block_lines[key] = line_set(fields.get("S", fields["l"]))

# A line is covered when every block that holds it ran
line_state = {}
for key, count in blocks.items():
    path = key[0]
    for line in block_lines[key]:
        if excluded(path, line, "line"):
            continue
        line_state[(path, line)] = line_state.get((path, line), True) and count > 0

table = collections.defaultdict(lambda: [0, 0, 0, 0])
for (path, _line), hit in line_state.items():
    row = table[unit_of(path)]
    row[0] += hit
    row[1] += 1
for (path, *_rest), count in branches.items():
    row = table[unit_of(path)]
    row[2] += count > 0
    row[3] += 1


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


failures = len(missing)

# A unit with no points at all was not in the merged files
for unit in UNITS:
    if unit not in table:
        print(f"coverage: no line or branch points of unit {unit}")
        failures += 1

out = ["unit          lines            branches",
       "------------  ---------------  ---------------"]
totals = [0, 0, 0, 0]
for unit in sorted(table):
    row = table[unit]
    totals = [a + b for a, b in zip(totals, row)]
    marks = []
    for label, hit, total, target in (("lines", row[0], row[1], LINE_TARGET),
                                      ("branches", row[2], row[3], BRANCH_TARGET)):
        if percent(hit, total) < target:
            if (label, unit) in known:
                marks.append(f"{label} below target, known issue")
            else:
                marks.append(f"{label} below target")
                failures += 1
    out.append(f"{unit:<12}  {percent(row[0], row[1]):5.1f} % {row[0]:>5}/{row[1]:<5}"
               f"  {percent(row[2], row[3]):5.1f} % {row[2]:>5}/{row[3]:<5}"
               + (f"  ({'; '.join(marks)})" if marks else ""))
out.append(f"{'all rtl/':<12}  {percent(totals[0], totals[1]):5.1f} % {totals[0]:>5}/{totals[1]:<5}"
           f"  {percent(totals[2], totals[3]):5.1f} % {totals[2]:>5}/{totals[3]:<5}")
for label, hit, total, target in (("lines", totals[0], totals[1], LINE_TARGET),
                                  ("branches", totals[2], totals[3], BRANCH_TARGET)):
    if percent(hit, total) < target and (label, "all") not in known:
        failures += 1

out.append("")
out.append("cover point                                             hits")
missed = 0
if not covers:
    out.append("no cover points in the coverage files")
    failures += 1
for name in sorted(covers):
    count = covers[name]
    note = ""
    if count == 0:
        missed += 1
        if any(kind == "cover" and fnmatch.fnmatchcase(name, pattern) for kind, pattern in known):
            note = "  missed, known issue"
        else:
            note = "  MISSED"
            failures += 1
    out.append(f"{name:<54}  {count:>8}{note}")

# A known issue that no longer holds is reported, so the list can be brought up to date
for kind, name in known:
    if kind == "cover":
        stale = not any(fnmatch.fnmatchcase(point, name) and covers[point] == 0 for point in covers)
    else:
        row = table.get(name) if name != "all" else totals
        index, target = (0, LINE_TARGET) if kind == "lines" else (2, BRANCH_TARGET)
        stale = row is not None and percent(row[index], row[index + 1]) >= target
    if stale:
        out.append(f"known issue {kind} {name} is met and can be taken off the list")

out.append("")
out.append(f"cover points: {len(covers) - missed} hit, {missed} missed")
out.append(f"coverage: {failures} failure(s) against the targets of {LINE_TARGET:.0f} % lines, "
           f"{BRANCH_TARGET:.0f} % branches and every cover point")

report = "\n".join(out) + "\n"
print(report, end="")
with open(os.path.join(cov_dir, "report.txt"), "w") as handle:
    handle.write(report)

# Annotated sources for finding what was missed
subprocess.run(["verilator_coverage", "--annotate", os.path.join(cov_dir, "annotated"),
                "--annotate-min", "1", merged], check=False, stdout=subprocess.DEVNULL,
               stderr=subprocess.DEVNULL)
sys.exit(1 if failures else 0)
