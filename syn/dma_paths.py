#!/usr/bin/env python3
"""Sums the DMA's paths that cross sub-units without a register, and finds each sub-unit's
earliest output change, from their routed netlists."""
import argparse
import os
import subprocess
import sys

INPUT_DELAY_PS = 750.0
# Early input delay that every sub-unit's hold repair assumed
EARLY_INPUT_DELAY_PS = 100.0

# Legs by sub-unit: name, start port (or "-" for any register), end port (or "-")
LEGS = {
    "mk_dma_issue": [
        ("plan_fetch", "-", "plan_fetch_o*"),
        ("plan_is_int", "-", "plan_is_int_o"),
        ("round_req", "-", "round_req_o"),
        ("round_gnt", "round_gnt_i", "-"),
    ],
    "mk_dma_unpack": [
        ("plan_to_request", "plan_fetch_i*", "gather_req_o"),
        ("grant", "gather_gnt_i", "-"),
        ("plan_to_release", "plan_is_int_i", "release_o"),
    ],
    "mk_dma_rd": [
        ("gather_arbiter", "gather_req_i*", "gather_gnt_o*"),
        ("round_arbiter", "round_req_i*", "round_gnt_o*"),
        ("release", "release_i*", "-"),
    ],
}

# Chains: legs in order; the first starts at a register, the last ends at one
CHAINS = {
    "gather request and grant": [("mk_dma_issue", "plan_fetch"), ("mk_dma_unpack", "plan_to_request"),
                                 ("mk_dma_rd", "gather_arbiter"), ("mk_dma_unpack", "grant")],
    "round release": [("mk_dma_issue", "plan_is_int"), ("mk_dma_unpack", "plan_to_release"),
                      ("mk_dma_rd", "release")],
    "round request and grant": [("mk_dma_issue", "round_req"), ("mk_dma_rd", "round_arbiter"),
                                ("mk_dma_issue", "round_gnt")],
}


def run_sta(args, unit, libs, legs):
    base = os.path.join(args.pnr, unit, "results", "asap7", unit, "base")
    for name in ("6_final.v", "6_final.spef", "6_1_fill.sdc"):
        if not os.path.isfile(os.path.join(base, name)):
            sys.exit(f"{unit}: missing {name} in {base}")
    env = dict(os.environ, PATH_LIBS=libs, PATH_UNIT=unit, PATH_BASE=base, PATH_LEGS=legs)
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "dma_paths.tcl")
    result = subprocess.run([args.sta, "-no_splash", "-exit", script], env=env,
                            capture_output=True, text=True, timeout=1800)
    if result.returncode != 0:
        sys.exit(f"{unit}: timing run failed with exit {result.returncode}\n{result.stderr[-2000:]}")
    return result


def earliest_output(args, unit):
    result = run_sta(args, unit, args.fast_libs, "outputs")
    for line in result.stdout.splitlines():
        fields = line.split()
        if fields and fields[0] == "earliest":
            if len(fields) != 3:
                sys.exit(f"{unit}: unparsed line: {line}")
            return float(fields[1]), fields[2]
    sys.exit(f"{unit}: no earliest output change found")


def run_unit(args, unit):
    result = run_sta(args, unit, args.libs, " ".join(":".join(leg) for leg in LEGS[unit]))
    legs = {}
    for line in result.stdout.splitlines():
        fields = line.split()
        if not fields or fields[0] != "leg":
            continue
        if len(fields) != 4:
            sys.exit(f"{unit}: no path or unparsed line: {line}")
        legs[fields[1]] = (float(fields[2]), float(fields[3]))
    for name, _, _ in LEGS[unit]:
        if name not in legs:
            sys.exit(f"{unit}: no result for leg {name}")
    return legs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pnr", required=True, help="folder of the layout runs")
    parser.add_argument("--libs", required=True, help="slow-corner Liberty files, space-separated")
    parser.add_argument("--fast-libs", required=True, help="fast-corner Liberty files, space-separated")
    parser.add_argument("--sta", default="sta")
    args = parser.parse_args()

    results = {unit: run_unit(args, unit) for unit in LEGS}
    failed = False
    for chain, legs in CHAINS.items():
        total = 0.0
        parts = []
        for index, (unit, name) in enumerate(legs):
            arrival, slack = results[unit][name]
            delay = arrival if index == 0 else arrival - INPUT_DELAY_PS
            total += delay
            parts.append(f"{name} {delay:.1f}")
        last_arrival, last_slack = results[legs[-1][0]][legs[-1][1]]
        required = last_arrival + last_slack
        margin = required - total
        print(f"{chain}: {' + '.join(parts)} = {total:.1f} ps, required {required:.1f} ps, margin {margin:.1f} ps")
        failed |= margin < 0

    # Hold between sub-units: each one's outputs must change no earlier than the
    # early input delay that the others were repaired against
    for unit in LEGS:
        arrival, start = earliest_output(args, unit)
        print(f"{unit}: earliest output change at the fast corner {arrival:.1f} ps, from {start}")
        failed |= arrival < EARLY_INPUT_DELAY_PS
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
