#!/usr/bin/env python3
"""Cases of carry resolution in chunks, with results from Python integers.

Each case is a product of N = N2 * N1 coefficients that the testbench resolves
in N2 chained chunks of N1 and again in one run. The file holds, per case, a
line "bits log_n1 n2 bytes overflow", the N coefficients in hex and the
result bytes in hex, lowest first.
Usage: chunked.py --out FILE [--seed N]
"""
import argparse
import random

P = 2**64 - 2**32 + 1


def digits_of(value, bits, count):
    mask = (1 << bits) - 1
    return [(value >> (bits * index)) & mask for index in range(count)]


def convolution(a_digits, b_digits, size):
    # Kronecker substitution: every coefficient fits in a field of Spread bits
    spread = 96
    a_packed = sum(d << (spread * i) for i, d in enumerate(a_digits))
    b_packed = sum(d << (spread * i) for i, d in enumerate(b_digits))
    return digits_of(a_packed * b_packed, spread, size)


def largest_bits(points):
    # Widest digit whose worst coefficient stays below p
    bits = 8
    while (points // 2) * ((1 << (bits + 1)) - 1) ** 2 < P and bits < 28:
        bits += 1
    return bits


class Case:
    def __init__(self, bits, log_n1, n2):
        self.bits = bits
        self.log_n1 = log_n1
        self.n2 = n2
        self.points = n2 << log_n1
        self.max_len = bits * self.points // 16
        assert (self.points // 2) * ((1 << bits) - 1) ** 2 < P

    def product(self, a_len, b_len, a_value=None, b_value=None, short=0):
        a_value = random.getrandbits(8 * a_len) if a_value is None else a_value
        b_value = random.getrandbits(8 * b_len) if b_value is None else b_value
        a_count = -(-8 * a_len // self.bits)
        b_count = -(-8 * b_len // self.bits)
        assert a_count <= self.points // 2 and b_count <= self.points // 2
        self.coeffs = convolution(digits_of(a_value, self.bits, a_count),
                                  digits_of(b_value, self.bits, b_count), self.points)
        self.value = a_value * b_value
        assert self.value == self.resolved()
        self.bytes = a_len + b_len - short
        return self

    def coefficients(self, coeffs, length):
        self.coeffs = coeffs
        self.value = self.resolved()
        self.bytes = length
        return self

    def resolved(self):
        return sum(c << (self.bits * i) for i, c in enumerate(self.coeffs))

    def write(self, out):
        overflow = int(self.value >> (8 * self.bytes) != 0)
        out.write(f"{self.bits} {self.log_n1} {self.n2} {self.bytes} {overflow}\n")
        assert len(self.coeffs) == self.points and all(0 <= c < P for c in self.coeffs)
        for c in self.coeffs:
            out.write(f"{c:016x}\n")
        low = self.value & ((1 << (8 * self.bytes)) - 1)
        for byte in low.to_bytes(self.bytes, "little"):
            out.write(f"{byte:02x}\n")


def carry_run(case, spill_limit):
    # Digits all ones with a one at the bottom: the carry runs the whole
    # length and across every chunk edge, partly through the high parts
    points = case.points
    spill = [random.randint(0, spill_limit) if i + 1 < points - 1 else 0 for i in range(points)]
    coeffs = []
    for i in range(points):
        c = (1 << case.bits) - 1 + (spill[i] << case.bits) - (spill[i - 1] if i else 0)
        coeffs.append(c if i < points - 1 else 0)
    coeffs[0] += 1
    return coeffs


def cases(rng_bits):
    for bits in (8, 23, 24, 26, rng_bits):
        for n2 in (2, 4):
            case = Case(bits, 8, n2)
            yield case.product(random.randint(1, case.max_len), random.randint(1, case.max_len))
            case = Case(bits, 8, n2)
            yield case.product(case.max_len, case.max_len)
        # All ones: the largest coefficients and carries
        case = Case(bits, 8, 4)
        ones = (1 << (8 * case.max_len)) - 1
        yield case.product(case.max_len, case.max_len, ones, ones)
        case = Case(bits, 8, 2)
        yield case.product(case.max_len, case.max_len, (1 << (8 * case.max_len)) - 1)
        # Carry runs over the chunk edges, then one that ends past the result
        for n2 in (2, 4):
            case = Case(bits, 8, n2)
            yield case.coefficients(carry_run(case, 7), (bits * (case.points - 1)) // 8 + 1)
        case = Case(bits, 8, 4)
        coeffs = [(1 << bits) - 1] * case.points
        coeffs[0] += 1
        yield case.coefficients(coeffs, bits * case.points // 8)
    # A result that ends in the first chunk, so the later ones write nothing
    case = Case(24, 8, 4)
    yield case.product(40, 50)
    # One byte short: the overflow is a bit in the middle of the run
    case = Case(23, 8, 2)
    yield case.product(case.max_len, case.max_len // 2, short=1)
    # Larger chunks
    case = Case(26, 9, 4)
    yield case.product(case.max_len, case.max_len)
    case = Case(8, 10, 2)
    yield case.coefficients(carry_run(case, 3), (8 * (case.points - 1)) // 8 + 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    random.seed(args.seed)
    rng_bits = random.randint(9, largest_bits(4 << 8))
    with open(args.out, "w") as out:
        for case in cases(rng_bits):
            case.write(out)
    print(f"chunked.py: cases written to {args.out}, random digit width {rng_bits}")


if __name__ == "__main__":
    main()
