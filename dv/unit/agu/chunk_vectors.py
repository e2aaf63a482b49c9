#!/usr/bin/env python3
"""Vectors of the chunk passes of large jobs, and of the last passes of their sub-jobs, for the
address generator's and the switcher's unit testbenches, taken from the four-step schedule model.

Usage: chunk_vectors.py --agu DIR | --swr DIR
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fstep_schedule as fs  # noqa: E402
import schedule as sch  # noqa: E402

# N1 = 4,096 and 65,536, chunks of 1,024 and 16,384 points
SIZES = (12, 16)
SPLITS = (1, 2)

# Pass names of the testbenches, with the model's step and the chunk_pass_e value
PASSES = (
    ("cross", dict(kind="cross_fwd"), 1),
    ("cross_neg", dict(kind="cross_fwd", negacyclic=True), 2),
    ("cross_inv", dict(kind="cross_inv"), 3),
    ("interleave", dict(kind="interleave"), 4),
    ("deinterleave", dict(kind="deinterleave"), 5),
    ("carry", dict(kind="carry"), 6),
)

# The address generator also runs the negacyclic inverse cross, which differs
# from the cyclic one only in its factor request
AGU_PASSES = PASSES + (("cross_inv_neg", dict(kind="cross_inv", negacyclic=True), 3),)

# Chunks whose requests are listed: the four of a pass and the two of the abort runs
REQUEST_CHUNKS = 6

# Encodings of mk_pkg
BU_OP = {None: 0, "fwd": 1, "inv": 2}
SWR_OP = {"bypass": 0, "transpose": 1, "xinv": 3}
TW_OP = {"shift": 2, "cross": 3, "linear": 4}
XFORM = {"mul": 1, "ntti": 3}


def split_of(n2):
    return n2.bit_length() - 1


def rtl_request(req):
    """The model's request in the fields of mk_pkg::tw_req_t: op, exp, shift, step, split,
    segment, negacyclic. None for a word without a factor."""
    op = req[0]
    if op == "one":
        return None
    if op == "cross":
        _, exp, group_exp, n2, odd = req
        step = group_exp.bit_length() - 1 if group_exp else fs.ROOT_LOG
        assert group_exp in (0, 1 << step)
        return (TW_OP[op], exp, 0, step, split_of(n2), 0, int(odd))
    if op == "shift":
        _, exp, shift, step = req
        return (TW_OP[op], exp, shift, step, 0, 0, 0)
    if op == "linear":
        _, exp, lane_exp, shift = req
        # lane_exp = -m * psi_(16 N2) with m = 2 k2 + negacyclic
        for split in (1, 2):
            unit = 1 << (fs.ROOT_LOG - 5 - split)
            m = (-lane_exp) % fs.ROOT_ORDER // unit
            if (-m * unit) % fs.ROOT_ORDER == lane_exp and m < 2 << split:
                return (TW_OP[op], exp, shift, 0, split, m >> 1, m & 1)
    raise ValueError(req)


def generator_terms(fields):
    """Lane exponents and shifts of a request, as the twiddle generator's request table in the
    datapath document defines them."""
    op, exp, shift, step, split, segment, neg = fields
    n2 = 1 << split
    out = []
    for lane in range(16):
        if op == TW_OP["cross"]:
            if neg:
                g, i = divmod(lane, 2 * n2)
                m = i if i & 1 else 0
            else:
                g, m = divmod(lane, n2)
            group = (g << step) if step < fs.ROOT_LOG else 0
            out.append(((m * (exp + group)) & fs.ROOT_MASK, 0))
        elif op == TW_OP["linear"]:
            m = 2 * segment + neg
            out.append(((exp - lane * m * (1 << (fs.ROOT_LOG - 5 - split))) & fs.ROOT_MASK,
                        shift % 192))
        else:
            out.append((exp & fs.ROOT_MASK, (shift + step * lane) % 192))
    return out


def checked(req):
    """The request's fields, after checking that the generator gives the model's lane terms."""
    fields = rtl_request(req)
    if fields is not None:
        model = [(x & fs.ROOT_MASK, s % 192) for x, s in fs.lane_terms(req)]
        assert generator_terms(fields) == model, (req, fields)
    return fields


def request_line(chunk, row, fields):
    return "T %x %x %s\n" % (chunk, row, " ".join("%x" % v for v in fields))


def step_of(spec):
    kind = spec["kind"]
    return fs.Step(kind, negacyclic=spec.get("negacyclic", False))


def rows_of(sp, step):
    """Load words of one chunk."""
    _, rows = fs.lane_plan(sp, fs.Step(step.kind, negacyclic=step.negacyclic, src=0,
                                       src_len=8 * sp.n), 0)
    return rows


def header(sp, step):
    """Datapath and switcher controls of the chunk load: bu op, bu radix (log2 r - 1), switcher
    op, radix, field and pack_odd, then load words and scratchpad words of a chunk."""
    bu = fs.datapath_mode(sp, step)
    mode, drop_even = fs.switcher_mode(sp, step)
    op, radix_bits, field = mode
    if bu is None:
        bu_op, bu_radix = 0, 3
    else:
        bu_op, bu_radix = BU_OP[bu[0]], bu[1] - 1
    swr_radix = 3 if op in ("bypass", "transpose") else radix_bits - 1
    return [bu_op, bu_radix, SWR_OP[op], swr_radix, field, int(drop_even), rows_of(sp, step),
            sp.c // 16]


def switch_chunk(sp, step, words):
    """The switcher's writes of one chunk, [(loc, word)] in output order, with the model's rule
    for dropped even words."""
    mode, drop_even = fs.switcher_mode(sp, step)
    size = sch.group_size(mode)
    out = []
    group = []
    for row, word in enumerate(words):
        group.append((row, word))
        if len(group) == size:
            for loc, result in sch.switch_group(mode, group):
                if drop_even:
                    if loc & 1 == 0:
                        continue
                    loc >>= 1
                out.append((loc, result))
            group = []
    assert not group
    return out


def store_order(sp, step):
    runs = fs.store_runs(sp, fs.Step(step.kind, negacyclic=step.negacyclic, dst=0), 0)
    return [loc for _, locs in runs for loc in locs]


def input_word(chunk, row):
    """Point ids of the switcher testbench: chunk, row and lane, all distinct."""
    return [(chunk << 32) | (row << 4) | lane for lane in range(16)]


def write_agu(folder):
    os.makedirs(folder, exist_ok=True)
    names = []
    for m in SIZES:
        for split_log in SPLITS:
            sp = fs.Split(m, split_log)
            for name, spec, code in AGU_PASSES:
                step = step_of(spec)
                order = store_order(sp, step)
                assert sorted(order) == list(range(sp.c // 16))
                words = [input_word(0, j) for j in range(rows_of(sp, step))]
                if step.kind == "carry":
                    writes = list(range(sp.c // 16))
                else:
                    writes = [loc for loc, _ in switch_chunk(sp, step, words)]
                fname = "agu_%s_%d_%d.txt" % (name, m, split_log)
                with open(os.path.join(folder, fname), "w") as f:
                    f.write("P %d %d %d %d %s\n" % (m, split_log, code, int(step.negacyclic),
                                                    " ".join("%x" % v for v in header(sp, step))))
                    for chunk in range(REQUEST_CHUNKS):
                        for row in range(rows_of(sp, step)):
                            fields = checked(fs.word_request(sp, step, chunk, row))
                            if fields is not None:
                                f.write(request_line(chunk, row, fields))
                    for loc in writes:
                        f.write("G %x\n" % loc)
                    for loc in order:
                        f.write("W %x\n" % loc)
                names.append(fname)
    with open(os.path.join(folder, "list.txt"), "w") as f:
        f.write("\n".join(names) + "\n")
    print("chunk vectors: %d address generator passes in %s" % (len(names), folder))
    write_final(folder)


def write_final(folder):
    """The last inverse pass of every sub-job: its reads in the model's order, and the final
    factor request of each read."""
    names = []
    for m in SIZES:
        geo = sch.Geometry(m)
        lasts = {"mul": sch.inverse_passes(geo, False)[-1],
                 "ntti": sch.forward_passes(geo, "ntti")[-1]}
        stages = (m + 3) // 4
        for split_log in SPLITS:
            sp = fs.Split(m, split_log)
            for kind, negacyclic in (("mul", False), ("mul", True), ("ntti", False)):
                base = fs.placement(m, kind)
                order = sch.read_order(geo, lasts[kind])
                for k2 in range(sp.n2):
                    fname = "final_%s%s_%d_%d_%d.txt" % (kind, "_neg" if negacyclic else "", m,
                                                         split_log, k2)
                    with open(os.path.join(folder, fname), "w") as f:
                        f.write("F %d %d %d %d %d %d\n" % (m, split_log, k2, int(negacyclic),
                                                           XFORM[kind], stages - 1))
                        for loc in order:
                            fields = checked(fs.final_request(sp, negacyclic, k2, base[loc]))
                            f.write("R %x\n" % loc)
                            f.write(request_line(0, loc, fields))
                    names.append(fname)
    with open(os.path.join(folder, "final_list.txt"), "w") as f:
        f.write("\n".join(names) + "\n")
    print("chunk vectors: %d sub-job last passes in %s" % (len(names), folder))


def write_swr(folder):
    os.makedirs(folder, exist_ok=True)
    names = []
    for m in SIZES:
        for split_log in SPLITS:
            sp = fs.Split(m, split_log)
            for name, spec, _ in PASSES:
                if spec["kind"] == "carry":
                    continue
                step = step_of(spec)
                fname = "swr_%s_%d_%d.txt" % (name, m, split_log)
                with open(os.path.join(folder, fname), "w") as f:
                    f.write("P %s\n" % " ".join("%x" % v for v in header(sp, step)))
                    for chunk in range(2):
                        words = [input_word(chunk, j) for j in range(rows_of(sp, step))]
                        writes = switch_chunk(sp, step, words)
                        assert sorted(loc for loc, _ in writes) == list(range(sp.c // 16))
                        f.write("C %x\n" % chunk)
                        for loc, word in writes:
                            f.write("X %x %s\n" % (loc, " ".join("%x" % v for v in word)))
                names.append(fname)
    with open(os.path.join(folder, "list.txt"), "w") as f:
        f.write("\n".join(names) + "\n")
    print("chunk vectors: %d switcher passes in %s" % (len(names), folder))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--agu", help="folder for the address generator's vectors")
    parser.add_argument("--swr", help="folder for the switcher's vectors")
    args = parser.parse_args()
    if not args.agu and not args.swr:
        parser.error("name --agu or --swr")
    if args.agu:
        write_agu(args.agu)
    if args.swr:
        write_swr(args.swr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
