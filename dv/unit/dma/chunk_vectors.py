#!/usr/bin/env python3
"""Chunk loads and run stores of the large-job passes for the DMA's unit testbench, with lane
runs and store runs taken from the four-step schedule model.

Usage: chunk_vectors.py OUT_FILE
"""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "agu"))
import fstep_schedule as fs  # noqa: E402

# N1 = 4,096 with chunks of N1 and N1 = 65,536 with chunks of 16,384 points
SIZES = (12, 16)
SPLITS = (1, 2)

# chunk_order_e of mk_pkg
PLAN_CROSS, PLAN_NEGACYCLIC, PLAN_INTERLEAVE, PLAN_SEGMENTS = range(4)

POINT_SRC = 0xE000_0000
INT_SRC = 0xE800_0003
STORE_DST = 0xF000_0000


def chunks_of(sp, rng):
    """First and last chunk of a small split, one chunk between them of a large one."""
    if sp.chunks > 2:
        return [rng.randrange(1, sp.chunks - 1)]
    return [0, sp.chunks - 1]


def load_cases(sp, rng):
    n = sp.n
    cases = [
        ("cross", fs.Step("cross_fwd", src=POINT_SRC, src_len=8 * n), PLAN_CROSS),
        ("cross_neg", fs.Step("cross_fwd", negacyclic=True, src=POINT_SRC, src_len=8 * n),
         PLAN_NEGACYCLIC),
        ("cross_inv", fs.Step("cross_inv", src=POINT_SRC, src_len=8 * n), PLAN_CROSS),
        ("interleave", fs.Step("interleave", src=POINT_SRC, src_len=8 * n), PLAN_INTERLEAVE),
    ]
    for b in (23, 9):
        full = b * (n // 2) // 8
        cases.append(("int_b%d" % b, fs.Step("cross_fwd", is_int=True, digit_bits=b,
                                             src=INT_SRC, src_len=full), PLAN_CROSS))
        cases.append(("int_b%d_odd" % b, fs.Step("cross_fwd", is_int=True, digit_bits=b,
                                                 src=INT_SRC, src_len=full - 5), PLAN_CROSS))
    cases.append(("deinterleave", fs.Step("deinterleave", src=POINT_SRC, src_len=8 * n), None))
    out = []
    for name, step, order in cases:
        for chunk in chunks_of(sp, rng):
            plan, rows = fs.lane_plan(sp, step, chunk)
            log_n = (16 * rows).bit_length() - 1
            if plan is None:
                out.append(("L", name, chunk, 0, 0, log_n, 0, 0, 1, 0, 0, 0,
                            step.src + 8 * chunk * sp.c, 8 * sp.c, [None] * 16))
                continue
            negacyclic = order == PLAN_NEGACYCLIC
            if step.kind == "interleave":
                chunk_stride, group_stride = sp.per_segment, sp.rows
            else:
                _, _, chunk_stride, group_stride = fs.cross_strides(sp, negacyclic)
            seg_bytes, chunk_bytes, group_bytes, _ = fs.lane_strides(sp, step, chunk_stride,
                                                                     group_stride, rows)
            lanes = [None if lane is None else (lane[1] - step.src, lane[2] - step.src)
                     for lane in plan]
            assert fs.lane_position_bits(sp, step) <= sp.m + 6
            out.append(("L", name, chunk, int(step.is_int), step.digit_bits, log_n, order,
                        sp.split_log, 0, seg_bytes, group_bytes, chunk * chunk_bytes, step.src,
                        step.src_len, lanes))
    return out


def store_cases(sp, rng):
    out = []
    steps = [
        ("cross", fs.Step("cross_fwd", dst=STORE_DST)),
        ("cross_neg", fs.Step("cross_fwd", negacyclic=True, dst=STORE_DST)),
        ("cross_inv", fs.Step("cross_inv", dst=STORE_DST)),
        ("interleave", fs.Step("interleave", dst=STORE_DST)),
        ("deinterleave", fs.Step("deinterleave", dst=STORE_DST)),
    ]
    for name, step in steps:
        for chunk in chunks_of(sp, rng):
            runs = fs.store_runs(sp, step, chunk)
            run_list = [(addr - STORE_DST, 128 * len(locs)) for addr, locs in runs]
            assert sum(size for _, size in run_list) == 8 * sp.c
            log_n = sp.chunk_log
            if len(runs) == 1:
                # One run of C points is an ordinary store at the run's address
                out.append(("S", name, chunk, log_n, 0, 0, 0, 0, runs[0][0], [(0, 8 * sp.c)]))
            else:
                out.append(("S", name, chunk, log_n, PLAN_SEGMENTS, sp.split_log, 8 * sp.n1,
                            8 * chunk * sp.per_segment, STORE_DST, run_list))
    return out


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    rng = random.Random(4099)
    lines = []
    for m in SIZES:
        for split_log in SPLITS:
            sp = fs.Split(m, split_log)
            tag = "N1=%d N2=%d" % (sp.n1, sp.n2)
            for case in load_cases(sp, rng):
                (_, name, chunk, is_int, b, log_n, order, split, linear, seg, group, offset,
                 src, src_len, lanes) = case
                fields = [is_int, b, log_n, order, split, linear, seg, group, offset, src,
                          src_len]
                runs = []
                for lane in lanes:
                    runs += [-1, -1] if lane is None else list(lane)
                lines.append("L %s_%s_c%d %s %s" % (
                    name, tag.replace(" ", "_"), chunk, " ".join(str(f) for f in fields),
                    " ".join(str(r) for r in runs)))
            for case in store_cases(sp, rng):
                _, name, chunk, log_n, order, split, seg, offset, dst, run_list = case
                flat = []
                for rel, size in run_list:
                    flat += [rel, size]
                lines.append("S %s_%s_c%d %d %d %d %d %d %d %d %s" % (
                    name, tag.replace(" ", "_"), chunk, log_n, order, split, seg, offset, dst,
                    len(run_list), " ".join(str(f) for f in flat)))
    # Two chunk loads of an inverse cross pass started together, default build sizes
    sp = fs.Split(16, 1)
    step = fs.Step("cross_inv", src=POINT_SRC, src_len=8 * sp.n)
    for chunk in (0, 1):
        plan, rows = fs.lane_plan(sp, step, chunk)
        _, _, chunk_stride, group_stride = fs.cross_strides(sp, False)
        seg_bytes, chunk_bytes, group_bytes, _ = fs.lane_strides(sp, step, chunk_stride,
                                                                 group_stride, rows)
        runs = []
        for lane in plan:
            runs += [-1, -1] if lane is None else [lane[1] - step.src, lane[2] - step.src]
        fields = [0, 0, sp.chunk_log, PLAN_CROSS, 1, 0, seg_bytes, group_bytes,
                  chunk * chunk_bytes, step.src, step.src_len]
        lines.append("P cross_inv_pair_c%d %s %s" % (chunk, " ".join(str(f) for f in fields),
                                                     " ".join(str(r) for r in runs)))
    # Bus use of a chunk load and a run store at default build sizes, on a memory without stalls
    bus = [line for line in lines if "_N1=65536_N2=4_" in line and
           (line.startswith("L cross_N1") or line.startswith("S cross_N1"))]
    lines += ["B" + line for line in bus]
    with open(sys.argv[1], "w") as out:
        out.write("\n".join(lines) + "\nE\n")


if __name__ == "__main__":
    main()
