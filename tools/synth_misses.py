#!/usr/bin/env python3
"""Paths between kept units that miss the clock, from a gatesyn run with SYN_UNIT_REPORTS=1:
synth_misses.py OUTDIR. Ideal clocks come from paths/misses.rpt (every endpoint that misses, with its worst
path), the layout estimate from estimate.rpt. Fails on a missing report or an unparsed path."""

import re
import sys
from pathlib import Path

ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
STARTPOINT_RE = re.compile(r"^Startpoint (\S+), ")
STEP_RE = re.compile(r"^\s+-?[0-9.]+\s+-?[0-9.]+ [v^]\s+\d+\s+\S+\s+\S+\s+(\S+) -> \S+ \((\S+)\) (\S+)$")
MODULE_RE = re.compile(r"^Module (\S+): ")
ESTIMATE_RE = re.compile(r"^Path from (\S+) to (\S+): starts at .*, slack (-?[0-9.]+)$")


def fail(message):
    sys.exit(f"synth_misses: {message}")


def kept_instances(out):
    """Kept instance path and its unit, from the top module of the netlist."""
    netlist = out / "mk_engine.v"
    if not netlist.is_file():
        fail(f"no {netlist}")
    text = netlist.read_text()
    modules = re.findall(r"^module (\S+?)\(", text, re.M)
    if not modules:
        fail(f"no module in {netlist}")
    top = text[text.index(f"module {modules[-1]}("):]
    units = {}
    for module, instance in re.findall(r"^  (\S+) \\?(\S+) +\($", top, re.M):
        if module in modules:
            units[instance] = re.sub(r"(__[0-9a-f]+)?(__net\d+)?$", "", module)
    if not units:
        fail(f"no kept instance in the top module of {netlist}")
    return units


def short(instance):
    return re.sub(r"\.g_net\.u_net$", "", instance)


def owner(pin, units):
    """Kept instance that holds a pin, or 'around' for the logic between units, 'port' for the engine's."""
    if "/" not in pin:
        return "port"
    head = pin.split("/", 1)[0]
    return head if head in units else "around"


def ideal_misses(out, units):
    report = out / "paths" / "misses.rpt"
    if not report.is_file():
        fail(f"no {report}")
    groups, inside = {}, {}
    path = None
    for line in report.read_text().splitlines():
        if line.startswith("No paths") or line.startswith("no path"):
            continue
        match = ENDPOINT_RE.match(line)
        if match:
            path = {"end": match.group(1), "slack": float(match.group(2)), "owners": []}
            continue
        match = STARTPOINT_RE.match(line)
        if match and path is not None:
            path["start"] = match.group(1)
            path["owners"].append(owner(match.group(1), units))
            continue
        match = STEP_RE.match(line)
        if match and path is not None:
            path["owners"].append(owner(match.group(1), units))
            continue
        if re.search(r"\sslack \((violated|met)\)$", line) and path is not None:
            if "start" not in path:
                fail(f"path to {path['end']} in {report} has no start point")
            path["owners"].append(owner(path["end"], units))
            chain = [o for i, o in enumerate(path["owners"]) if i == 0 or o != path["owners"][i - 1]]
            if len(chain) == 1:
                group = inside.setdefault(chain[0], {"count": 0, "worst": path})
                group["count"] += 1
                if path["slack"] < group["worst"]["slack"]:
                    group["worst"] = path
            else:
                end_unit = units.get(chain[-1], chain[-1])
                key = (chain[0], end_unit, tuple(o for o in chain[1:-1] if o != "around"))
                group = groups.setdefault(key, {"count": 0, "worst": path, "ends": set()})
                group["count"] += 1
                group["ends"].add(chain[-1])
                if path["slack"] < group["worst"]["slack"]:
                    group["worst"] = path
            path = None
    if path is not None:
        fail(f"unparsed path to {path['end']} in {report}")
    return groups, inside


def estimate_misses(out):
    report = out / "estimate.rpt"
    if not report.is_file():
        fail(f"no {report}")
    module, misses, paths = None, [], 0
    for line in report.read_text().splitlines():
        match = MODULE_RE.match(line)
        if match:
            module = match.group(1)
            continue
        if line.startswith("Path from"):
            match = ESTIMATE_RE.match(line)
            if not match or module is None:
                fail(f"unparsed line in {report}: {line}")
            paths += 1
            if float(match.group(3)) < 0:
                misses.append((float(match.group(3)), module, match.group(1), match.group(2)))
    if not paths:
        fail(f"no path in {report}")
    return sorted(misses)


def main():
    out = Path(sys.argv[1])
    units = kept_instances(out)
    groups, inside = ideal_misses(out, units)
    lines = ["Ideal clocks: worst path of each group of endpoints that miss, by start instance, end unit and the"
             " units passed between them",
             f"{'slack_ps':>9} {'ends':>5}  {'from':<26} {'to':<30} {'through':<26} worst path"]
    for (start, end, through), group in sorted(groups.items(), key=lambda item: item[1]["worst"]["slack"]):
        worst = group["worst"]
        ends = group["ends"]
        target = short(next(iter(ends))) if len(ends) == 1 else f"{end} ({len(ends)} instances)"
        lines.append(f"{worst['slack']:9.1f} {group['count']:5d}  {short(start):<26} {target:<30} "
                     f"{' '.join(map(short, through)) or '-':<26} {worst['start']} -> {worst['end']}")
    lines.append("")
    lines.append("Ideal clocks: worst path of the endpoints that miss inside one unit or the logic around the units")
    lines.append(f"{'slack_ps':>9} {'ends':>5}  {'in':<26} worst path")
    for where, group in sorted(inside.items(), key=lambda item: item[1]["worst"]["slack"]):
        worst = group["worst"]
        lines.append(f"{worst['slack']:9.1f} {group['count']:5d}  {short(where):<26} {worst['start']} -> {worst['end']}")
    lines.append("")
    lines.append("Layout estimate: paths that miss, by the module that holds their part shown")
    lines.append(f"{'slack_ps':>9}  {'module':<32} path")
    for slack, module, start, end in estimate_misses(out):
        lines.append(f"{slack:9.1f}  {module:<32} {start} -> {end}")
    text = "\n".join(lines) + "\n"
    (out / "misses.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
