#!/usr/bin/env python3
"""Stage requests of the large-job factor forms and their expected words.

Each line is "V REQUEST F0 .. F15": a packed mk_pkg::tw_req_t and the sixteen
lane factors, all in hex. The factors come from the four-step definitions by
Python's pow over GF(p), at N = 2^13 and 2^14 (MaxLogN 12) and 2^17 and 2^18
(MaxLogN 16).

Usage: python3 dv/unit/twg/vectors.py OUTPUT [--seed SEED]
"""

import argparse
import random

P = 2**64 - 2**32 + 1
EXP_BITS = 19
PSI = pow(7, (P - 1) >> EXP_BITS, P)
LANES = 16
OPS = {"cross": 3, "final": 4, "segment": 5}
SIZES = [(13, 12), (14, 12), (17, 16), (18, 16)]
RANDOM_BASES = 100


def omega(n):
    return pow(7, (P - 1) // n, P)


def inverse(x):
    return pow(x, P - 2, P)


def req_hex(op, exp=0, shift=0, split=0, segment=0, negacyclic=0):
    """Packed tw_req_t: op[3] exp[19] k[4] radix[2] shift[8] step[8] split[2] segment[2]
    negacyclic[1], with k, radix and step zero."""
    assert 0 <= exp < 2**EXP_BITS and 0 <= shift < 192
    value = OPS[op]
    value = (value << EXP_BITS) | exp
    value = (value << 4) | 0
    value = (value << 2) | 0
    value = (value << 8) | shift
    value = (value << 8) | 0
    value = (value << 2) | split
    value = (value << 2) | segment
    value = (value << 1) | negacyclic
    return "%013x" % value


def line(req, word):
    assert len(word) == LANES
    return "V %s %s" % (req, " ".join("%016x" % f for f in word))


def cross_lines(log_n, split, negacyclic, rng):
    """Forward cross twiddles: lane l = N2 g + k2 of the word whose quarter
    runs start at point base holds point n1 = g N/16 + base of output segment
    k2, and takes omega_N^(n1 k2), or psi_N^(n1 (2 k2 + 1)) when negacyclic."""
    n = 1 << log_n
    n2 = 1 << split
    quarter = n // 16
    root = omega(2 * n) if negacyclic else omega(n)
    bases = [0, 1, 2, 3, quarter // 2 + 1, quarter - 1] + [rng.randrange(quarter) for _ in range(4)]
    out = []
    for base in bases:
        exp = base * (2**EXP_BITS // (2 * n if negacyclic else n))
        assert pow(PSI, exp, P) == pow(root, base, P)
        word = []
        for lane in range(LANES):
            group, k2 = divmod(lane, n2)
            n1 = group * quarter + base
            power = 2 * k2 + 1 if negacyclic else k2
            word.append(pow(root, n1 * power, P))
        out.append(line(req_hex("cross", exp, split=split, negacyclic=negacyclic), word))
    return out


def final_lines(log_n, max_log_n, negacyclic, rng):
    """Sub-job final factors: lane l of word j of segment k2's last inverse
    stage holds point n1 = l N1/16 + j and takes N^-1 omega_N^(-n1 k2), or
    N^-1 psi_N^(-n1 (2 k2 + 1)) when negacyclic."""
    n = 1 << log_n
    split = log_n - max_log_n
    n1_size = 1 << max_log_n
    stride = n1_size // 16
    n_inv = inverse(n)
    root = omega(2 * n) if negacyclic else omega(n)
    out = []
    for k2 in range(1 << split):
        power = 2 * k2 + 1 if negacyclic else k2
        words = [0, 1, 2, stride // 2 + 3, stride - 1] + [rng.randrange(stride) for _ in range(3)]
        for j in words:
            exp = (-j * power * (2**EXP_BITS // (2 * n if negacyclic else n))) % 2**EXP_BITS
            assert pow(PSI, exp, P) == inverse(pow(root, j * power, P))
            word = []
            for lane in range(LANES):
                n1 = lane * stride + j
                word.append(n_inv * inverse(pow(root, n1 * power, P)) % P)
            req = req_hex("final", exp, shift=192 - log_n, split=split, segment=k2,
                          negacyclic=negacyclic)
            out.append(line(req, word))
    return out


def segment_lines(log_n, max_log_n, negacyclic):
    """Negacyclic inverse cross output: lane l holds output segment
    n2 = l mod N2 and takes psi_N^(-N1 n2)."""
    n = 1 << log_n
    split = log_n - max_log_n
    n1_size = 1 << max_log_n
    psi_n = omega(2 * n)
    word = [inverse(pow(psi_n, n1_size * (lane % (1 << split)), P)) for lane in range(LANES)]
    return [line(req_hex("segment", split=split, negacyclic=negacyclic), word)]


def random_lines(rng):
    """Any base exponent, each op by its own definition: b = psi'^E, lane
    l = N2 g + k2, psi_m the 2m-th root of unity 7^((p - 1) / 2m)."""
    out = []
    for _ in range(RANDOM_BASES):
        exp = rng.randrange(2**EXP_BITS)
        split = rng.randrange(1, 3)
        n2 = 1 << split
        negacyclic = rng.randrange(2)
        base = pow(PSI, exp, P)
        word = []
        for lane in range(LANES):
            group, k2 = divmod(lane, n2)
            if negacyclic:
                word.append(pow(base, 2 * k2 + 1, P) * pow(omega(32), group * (2 * k2 + 1), P) % P)
            else:
                word.append(pow(base, k2, P) * pow(omega(16), group * k2, P) % P)
        out.append(line(req_hex("cross", exp, split=split, negacyclic=negacyclic), word))

        segment = rng.randrange(n2)
        shift = rng.randrange(192)
        ratio = inverse(omega(32 * n2))
        m = 2 * segment + negacyclic
        word = [base * pow(2, shift, P) * pow(ratio, lane * m, P) % P for lane in range(LANES)]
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
    for log_n, max_log_n in SIZES:
        split = log_n - max_log_n
        for negacyclic in (0, 1):
            lines += cross_lines(log_n, split, negacyclic, rng)
            lines += final_lines(log_n, max_log_n, negacyclic, rng)
            lines += segment_lines(log_n, max_log_n, negacyclic)
    lines += random_lines(rng)
    with open(args.output, "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
