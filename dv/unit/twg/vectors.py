#!/usr/bin/env python3
"""Stage requests of the large-job factor forms and their expected words.

Each line is "V REQUEST F0 .. F15": a packed mk_pkg::tw_req_t and the sixteen
lane factors, all in hex. Requests and factors come from the four-step
schedule model (dv/unit/agu/fstep_schedule.py) at N = 2^13 and 2^14
(MaxLogN 12) and 2^17 and 2^18 (MaxLogN 16), and every word of a pass is
also checked here against the four-step definitions by Python's pow over
GF(p).

Usage: python3 dv/unit/twg/vectors.py OUTPUT [--seed SEED]
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "agu"))
import fstep_schedule as model  # noqa: E402

P = model.P
EXP_BITS = model.ROOT_LOG
EXP_MASK = model.ROOT_MASK
PSI = model.ROOT
LANES = 16
OPS = {"shift": 2, "cross": 3, "final": 4}
# (MaxLogN, log2 N2)
SIZES = [(12, 1), (12, 2), (16, 1), (16, 2)]
# Steps that give D = 0 for the inverse cross
ZERO_STEPS = [EXP_BITS, EXP_BITS + 1, 255]
RANDOM_BASES = 100


def root(n):
    return pow(7, (P - 1) // n, P)


def inverse(x):
    return pow(x, P - 2, P)


def req_hex(op, exp=0, shift=0, step=0, split=0, segment=0, negacyclic=0):
    """Packed tw_req_t: op[3] exp[19] k[4] radix[2] shift[8] step[8] split[2] segment[2]
    negacyclic[1], with k and radix zero."""
    assert 0 <= exp < 2**EXP_BITS and 0 <= shift < 192 and 0 <= step < 256
    value = OPS[op]
    value = (value << EXP_BITS) | exp
    value = (value << 4) | 0
    value = (value << 2) | 0
    value = (value << 8) | shift
    value = (value << 8) | step
    value = (value << 2) | split
    value = (value << 2) | segment
    value = (value << 1) | negacyclic
    return "%013x" % value


def line(req, word):
    assert len(word) == LANES
    return "V %s %s" % (req, " ".join("%016x" % f for f in word))


def step_of(d):
    """log2 D of a power of two below 2^19."""
    assert d > 0 and d & (d - 1) == 0 and d <= EXP_MASK
    return d.bit_length() - 1


def picks(count, fixed, rng, extra):
    out = [v for v in fixed if 0 <= v < count]
    out += [rng.randrange(count) for _ in range(extra)]
    return sorted(set(out))


def cross_lines(sp, negacyclic, rng):
    """Forward cross twiddles of chunk load words. Lane l = N2 g + k2 of word j
    of chunk c holds point n1 = c Q + g R + j of output segment k2 and takes
    omega_N^(n1 k2). Negacyclic lane l = 2 N2 g + 2 k2 + 1 holds
    n1 = c Q + g R' + j and takes psi_N^(n1 (2 k2 + 1)), and even lanes take
    one."""
    rows, groups, chunk_stride, group_stride = model.cross_strides(sp, negacyclic)
    omega_n, psi_n = root(sp.n), root(2 * sp.n)
    out = []
    for chunk in picks(sp.chunks, [0, 1, sp.chunks - 1], rng, 1):
        for row in picks(rows, [0, 1, rows // 2 + 3, rows - 1], rng, 1):
            _, exp, lane_step, n2, odd = model.cross_request(sp, negacyclic, chunk, row)
            assert n2 == sp.n2 and odd == negacyclic
            word = model.lane_factors(("cross", exp, lane_step, n2, odd))
            for lane in range(LANES):
                if negacyclic:
                    group, index = divmod(lane, 2 * sp.n2)
                    if index % 2 == 0:
                        assert word[lane] == 1
                        continue
                    n1 = chunk * chunk_stride + group * group_stride + row
                    direct = pow(psi_n, n1 * index, P)
                else:
                    group, k2 = divmod(lane, sp.n2)
                    n1 = chunk * chunk_stride + group * group_stride + row
                    direct = pow(omega_n, n1 * k2, P)
                assert group < groups and word[lane] == direct
            req = req_hex("cross", exp, step=step_of(lane_step), split=sp.split_log,
                          negacyclic=int(negacyclic))
            out.append(line(req, word))
    return out


def inverse_cross_lines(sp):
    """Negacyclic inverse cross output: lane l holds output segment n2 = l mod N2
    and takes psi_N^(-N1 n2), a TwCross with D = 0."""
    _, exp, lane_step, n2, odd = model.inverse_cross_request(sp, True)
    assert lane_step == 0 and not odd
    word = model.lane_factors(("cross", exp, lane_step, n2, odd))
    psi_n = root(2 * sp.n)
    for lane in range(LANES):
        assert word[lane] == inverse(pow(psi_n, sp.n1 * (lane % sp.n2), P))
    return [line(req_hex("cross", exp, step=step, split=sp.split_log), word)
            for step in ZERO_STEPS]


def final_lines(sp, negacyclic, k2, rng):
    """Sub-job final factors: lane l of the last-pass word with base n1 holds
    point n1 + l N1/16 and takes N^-1 omega_N^(-n1 k2), or N^-1 psi_N^(-n1 (2 k2 + 1))
    when negacyclic. The model's form is a TwShift where the lane ratio is a
    shift, and both that and TwFinal are given."""
    stride = sp.n1 // 16
    n_inv = inverse(sp.n)
    if negacyclic:
        root_n, power = root(2 * sp.n), 2 * k2 + 1
    else:
        root_n, power = root(sp.n), k2
    out = []
    for base in picks(stride, [0, 1, 2, stride // 2 + 3, stride - 1], rng, 3):
        req = model.final_request(sp, negacyclic, k2, base)
        word = model.lane_factors(req)
        for lane in range(LANES):
            n1 = base + lane * stride
            assert word[lane] == n_inv * inverse(pow(root_n, n1 * power, P)) % P
        form, exp = req[0], req[1]
        inv_shift = (192 - sp.log_n) % 192
        out.append(line(req_hex("final", exp, shift=inv_shift, split=sp.split_log, segment=k2,
                                negacyclic=int(negacyclic)), word))
        if form == "shift":
            _, _, shift, step = req
            out.append(line(req_hex("shift", exp, shift=shift, step=step), word))
        else:
            assert form == "linear" and negacyclic and sp.n2 == 4
    return out


def random_lines(rng):
    """Any base exponent and step, each op by its own form: TwCross
    x = m (E + g 2^step), TwFinal b 2^shift psi_(16 N2)^(-l m) with b = psi'^E."""
    out = []
    for _ in range(RANDOM_BASES):
        exp = rng.randrange(2**EXP_BITS)
        split = rng.randrange(1, 3)
        n2 = 1 << split
        negacyclic = rng.randrange(2)
        step = rng.randrange(EXP_BITS + 2) if rng.randrange(4) else rng.randrange(256)
        lane_step = (1 << step) & EXP_MASK
        word = model.lane_factors(("cross", exp, lane_step, n2, bool(negacyclic)))
        out.append(line(req_hex("cross", exp, step=step, split=split, negacyclic=negacyclic),
                        word))

        segment = rng.randrange(n2)
        shift = rng.randrange(192)
        m = 2 * segment + negacyclic
        lane_exp = -m * (2**EXP_BITS // (32 * n2))
        word = model.lane_factors(("linear", exp, lane_exp & EXP_MASK, shift))
        ratio = inverse(root(32 * n2))
        base = pow(PSI, exp, P)
        for lane in range(LANES):
            assert word[lane] == base * pow(2, shift, P) * pow(ratio, lane * m, P) % P
        req = req_hex("final", exp, shift=shift, split=split, segment=segment,
                      negacyclic=negacyclic)
        out.append(line(req, word))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    assert pow(PSI, 4, P) == 0xABD0A6E8AA3D8A0E
    lines = []
    for max_log_n, split_log in SIZES:
        sp = model.Split(max_log_n, split_log)
        for negacyclic in (False, True):
            lines += cross_lines(sp, negacyclic, rng)
            for k2 in range(sp.n2):
                lines += final_lines(sp, negacyclic, k2, rng)
        lines += inverse_cross_lines(sp)
    lines += random_lines(rng)
    with open(args.output, "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
