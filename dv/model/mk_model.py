#!/usr/bin/env python3
"""Transaction-level reference model of the Makiling-NTT engine."""

import random
import struct
import sys
from dataclasses import dataclass

P = 2**64 - 2**32 + 1
GENERATOR = 7
PSI = 0xABD0A6E8AA3D8A0E

# Opcodes
INT_MUL, POLY_CYCLIC, POLY_NEGACYCLIC, NTT_FWD, NTT_INV = 1, 2, 3, 4, 5
POINT_JOBS = (POLY_CYCLIC, POLY_NEGACYCLIC, NTT_FWD, NTT_INV)
NTT_JOBS = (NTT_FWD, NTT_INV)

# Status codes
OK, BAD_OPCODE, BAD_SIZE, BAD_DIGIT, BAD_LENGTH, BAD_ALIGN = 0, 1, 2, 3, 4, 5
BAD_RESERVED, UNSUPPORTED, DESC_ERROR, NONCANONICAL = 6, 7, 8, 9
READ_ERROR, ECC_ERROR, WRITE_ERROR, ABORTED = 10, 11, 12, 13

MIN_LOG_N = 8
BEAT = 64


@dataclass
class Build:
    num_datapaths: int = 2
    carry_support: int = 1
    max_log_n: int = 16
    axi_addr_width: int = 48


@dataclass
class Desc:
    opcode: int = 0
    flags: int = 0
    log_n: int = 0
    digit_bits: int = 0
    tag: int = 0
    a_addr: int = 0
    b_addr: int = 0
    r_addr: int = 0
    a_len: int = 0
    b_len: int = 0
    reserved: bytes = bytes(24)

    def pack(self):
        return struct.pack("<BBBBIQQQII", self.opcode, self.flags, self.log_n,
                           self.digit_bits, self.tag, self.a_addr, self.b_addr,
                           self.r_addr, self.a_len, self.b_len) + self.reserved

    @classmethod
    def unpack(cls, raw):
        fields = struct.unpack("<BBBBIQQQII", raw[:40])
        return cls(*fields, reserved=bytes(raw[40:64]))


def pack_record(tag, sq_index, status, phase, ecc_count=0):
    return struct.pack("<IHBBII", tag, sq_index, status, phase & 1, ecc_count, 0)


def b_max(log_n):
    return {8: 28, 9: 28, 10: 27, 11: 27, 12: 26, 13: 26, 14: 25, 15: 25, 16: 24}[log_n]


# Sparse byte memory, unwritten bytes read zero
class Memory:
    def __init__(self):
        self.bytes = {}

    def write(self, addr, data):
        for i, value in enumerate(data):
            self.bytes[addr + i] = value

    def read(self, addr, length):
        return bytes(self.bytes.get(addr + i, 0) for i in range(length))


# Field arithmetic and transforms

def root_of_unity(n):
    return pow(GENERATOR, (P - 1) // n, P)


def bit_reverse(values):
    n = len(values)
    bits = n.bit_length() - 1
    out = [0] * n
    for i, value in enumerate(values):
        out[int(format(i, f"0{bits}b")[::-1], 2) if bits else 0] = value
    return out


def ntt(values, omega=None):
    """X_k = sum x_n omega^(nk), radix-2 decimation in time, no scaling."""
    n = len(values)
    omega = root_of_unity(n) if omega is None else omega
    data = bit_reverse([v % P for v in values])
    half = 1
    while half < n:
        step = pow(omega, n // (2 * half), P)
        for start in range(0, n, 2 * half):
            w = 1
            for j in range(start, start + half):
                t = data[j + half] * w % P
                data[j + half] = (data[j] - t) % P
                data[j] = (data[j] + t) % P
                w = w * step % P
        half *= 2
    return data


def intt(values):
    n = len(values)
    inverse = ntt(values, pow(root_of_unity(n), P - 2, P))
    n_inv = pow(n, P - 2, P)
    return [v * n_inv % P for v in inverse]


def cyclic_convolution(a, b):
    fa, fb = ntt(a), ntt(b)
    return intt([x * y % P for x, y in zip(fa, fb)])


def negacyclic_convolution(a, b):
    n = len(a)
    psi = pow(GENERATOR, (P - 1) // (2 * n), P)
    twist = [pow(psi, i, P) for i in range(n)]
    untwist = [pow(psi, P - 1 - i, P) for i in range(n)]
    product = cyclic_convolution([x * t % P for x, t in zip(a, twist)],
                                 [x * t % P for x, t in zip(b, twist)])
    return [x * t % P for x, t in zip(product, untwist)]


# Schönhage–Strassen integer product

def split_digits(value, bits, count):
    mask = (1 << bits) - 1
    return [(value >> (bits * i)) & mask for i in range(count)]


def int_mul(a_bytes, b_bytes, log_n, bits):
    n = 1 << log_n
    a = split_digits(int.from_bytes(a_bytes, "little"), bits, n)
    b = split_digits(int.from_bytes(b_bytes, "little"), bits, n)
    coefficients = cyclic_convolution(a, b)
    value = 0
    for i, c in enumerate(coefficients):
        value += c << (bits * i)
    length = len(a_bytes) + len(b_bytes)
    return (value % (1 << (8 * length))).to_bytes(length, "little")


# Descriptor checks, in the order of the status table

def check(desc, build=Build()):
    d = desc
    if not 1 <= d.opcode <= 5:
        return BAD_OPCODE
    if (d.flags >> 1) or any(d.reserved):
        return BAD_RESERVED
    if d.opcode != INT_MUL and d.digit_bits:
        return BAD_RESERVED
    if d.opcode in NTT_JOBS and (d.b_addr or d.b_len):
        return BAD_RESERVED
    if d.opcode == INT_MUL and not build.carry_support:
        return UNSUPPORTED
    if not MIN_LOG_N <= d.log_n <= build.max_log_n:
        return BAD_SIZE
    if d.opcode == INT_MUL and not 8 <= d.digit_bits <= b_max(d.log_n):
        return BAD_DIGIT
    n = 1 << d.log_n
    lengths = [d.a_len] if d.opcode in NTT_JOBS else [d.a_len, d.b_len]
    if any(length == 0 for length in lengths):
        return BAD_LENGTH
    if d.opcode == INT_MUL:
        if any(-(-8 * length // d.digit_bits) > n // 2 for length in lengths):
            return BAD_LENGTH
    elif any(length % 8 or length > 8 * n for length in lengths):
        return BAD_LENGTH
    top = 1 << build.axi_addr_width
    if any(addr + length > top for addr, length in operand_ranges(d) + [result_range(d)]):
        return BAD_LENGTH
    if d.opcode in POINT_JOBS:
        addrs = [d.a_addr, d.r_addr] if d.opcode in NTT_JOBS else [d.a_addr, d.b_addr, d.r_addr]
        if any(addr % 8 for addr in addrs):
            return BAD_ALIGN
    return OK


def operand_ranges(d):
    if d.opcode in NTT_JOBS:
        return [(d.a_addr, d.a_len)]
    return [(d.a_addr, d.a_len), (d.b_addr, d.b_len)]


def result_range(d):
    if d.opcode == INT_MUL:
        return (d.r_addr, d.a_len + d.b_len)
    return (d.r_addr, 8 << d.log_n)


def lines_of(addr, length):
    return (addr // BEAT * BEAT, -(-(addr + length) // BEAT) * BEAT)


def points_of(raw, n):
    values = [int.from_bytes(raw[i:i + 8], "little") for i in range(0, len(raw), 8)]
    return values + [0] * (n - len(values))


def compute(d, operands):
    """Result bytes of a checked job, or a status for a noncanonical operand."""
    n = 1 << d.log_n
    if d.opcode == INT_MUL:
        return int_mul(operands[0], operands[1], d.log_n, d.digit_bits)
    points = [points_of(raw, n) for raw in operands]
    if any(v >= P for values in points for v in values):
        return NONCANONICAL
    if d.opcode == POLY_CYCLIC:
        out = cyclic_convolution(*points)
    elif d.opcode == POLY_NEGACYCLIC:
        out = negacyclic_convolution(*points)
    elif d.opcode == NTT_FWD:
        out = ntt(points[0])
    else:
        out = intt(points[0])
    return b"".join(v.to_bytes(8, "little") for v in out)


def run_job(desc_bytes, memory, build=Build(), read_error=None, write_error=None):
    """Returns (desc, status, writes) where writes maps an address to result bytes.

    desc_bytes None means the descriptor read failed.  read_error and
    write_error take a half-open byte range of whole beats and say whether the
    memory answers it with SLVERR or DECERR.
    """
    if desc_bytes is None:
        return None, DESC_ERROR, {}
    d = Desc.unpack(desc_bytes)
    status = check(d, build)
    if status != OK:
        return d, status, {}
    if read_error and any(read_error(*lines_of(a, n)) for a, n in operand_ranges(d)):
        return d, READ_ERROR, {}
    operands = [memory.read(a, n) for a, n in operand_ranges(d)]
    result = compute(d, operands)
    if isinstance(result, int):
        return d, result, {}
    if write_error and write_error(*lines_of(d.r_addr, len(result))):
        return d, WRITE_ERROR, {}
    return d, OK, {d.r_addr: result}


def completion(desc, sq_index, status, phase):
    tag = 0 if desc is None else desc.tag
    return pack_record(tag, sq_index, status, phase)


def irq_raised(desc, status):
    return desc is None or bool(desc.flags & 1)


# Self-check

def self_check():
    import galois
    rng = random.Random(1)
    results = []

    def expect(name, condition):
        results.append(bool(condition))
        if not condition:
            print(f"model: FAIL {name}")

    field = galois.GF(P)
    expect("generator is 7", int(field.primitive_element) == GENERATOR)
    expect("psi", pow(GENERATOR, (P - 1) >> 17, P) == PSI)
    expect("psi order", pow(PSI, 1 << 16, P) == P - 1)
    expect("psi^4096", pow(PSI, 4096, P) == pow(2, 78, P))
    for order, exponent in [(2, 96), (4, 48), (8, 120), (16, 156), (32, 78), (64, 39)]:
        expect(f"omega_{order}", root_of_unity(order) == pow(2, exponent, P))
    for log_n in range(8, 17):
        n = 1 << log_n
        psi_n = pow(GENERATOR, (P - 1) // (2 * n), P)
        expect(f"psi_{n}^(N/16)", pow(psi_n, n // 16, P) == pow(2, 78, P))
        expect(f"N^-1 {n}", pow(n, P - 2, P) == pow(2, 192 - log_n, P))
        expect(f"b_max {n}", (n // 2) * (2 ** b_max(log_n) - 1) ** 2 < P
               <= (n // 2) * (2 ** (b_max(log_n) + 1) - 1) ** 2)

    # Transforms against galois and the plain sum
    for n in (4, 16, 256, 512, 4096):
        x = [rng.randrange(P) for _ in range(n)]
        ours = ntt(x)
        expect(f"ntt {n} galois", ours == [int(v) for v in galois.ntt(x, modulus=P)])
        expect(f"intt {n} galois", intt(x) == [int(v) for v in galois.intt(x, modulus=P)])
        expect(f"intt(ntt) {n}", intt(ours) == x)
        if n <= 16:
            w = root_of_unity(n)
            plain = [sum(x[j] * pow(w, j * k, P) for j in range(n)) % P for k in range(n)]
            expect(f"ntt {n} sum", ours == plain)

    # Polynomial products against schoolbook
    for n in (16, 256):
        a = [rng.randrange(P) for _ in range(n)]
        b = [rng.randrange(P) for _ in range(n)]
        cyc, neg = [0] * n, [0] * n
        for j in range(n):
            for k in range(n):
                term = a[j] * b[k]
                cyc[(j + k) % n] += term
                neg[(j + k) % n] += term if j + k < n else -term
        expect(f"cyclic {n}", cyclic_convolution(a, b) == [v % P for v in cyc])
        expect(f"negacyclic {n}", negacyclic_convolution(a, b) == [v % P for v in neg])

    # Integer products against Python
    cases = []
    for log_n in (8, 9, 10, 12):
        for bits in sorted({8, 16, 24, b_max(log_n)}):
            full = (1 << (log_n - 1)) * bits // 8
            cases.append((log_n, bits, full, full, True))
            for _ in range(3):
                cases.append((log_n, bits, rng.randint(1, full), rng.randint(1, full), False))
    for log_n, bits, a_len, b_len, ones in cases:
        a = b"\xff" * a_len if ones else rng.randbytes(a_len)
        b = b"\xff" * b_len if ones else rng.randbytes(b_len)
        expected = (int.from_bytes(a, "little") * int.from_bytes(b, "little")).to_bytes(a_len + b_len, "little")
        expect(f"int_mul {log_n} {bits} {a_len} {b_len}", int_mul(a, b, log_n, bits) == expected)

    # Checks in table order, with build parameters
    base = dict(opcode=INT_MUL, log_n=8, digit_bits=16, a_addr=0x1000, b_addr=0x2000,
                r_addr=0x3000, a_len=32, b_len=32)
    point = dict(base, opcode=POLY_CYCLIC, digit_bits=0, a_len=64, b_len=64)
    top = 1 << 48
    table = [
        (base, Build(), OK),
        (dict(base, opcode=0), Build(), BAD_OPCODE),
        (dict(base, opcode=6, flags=2), Build(), BAD_OPCODE),
        (dict(base, flags=0x80), Build(), BAD_RESERVED),
        (dict(base, reserved=bytes(23) + b"\x01"), Build(), BAD_RESERVED),
        (dict(point, digit_bits=8), Build(), BAD_RESERVED),
        (dict(point, opcode=NTT_FWD, b_len=8, b_addr=0), Build(), BAD_RESERVED),
        (dict(point, opcode=NTT_INV, b_len=0), Build(), BAD_RESERVED),
        (dict(point, opcode=NTT_INV, b_addr=0, b_len=0), Build(), OK),
        (base, Build(carry_support=0), UNSUPPORTED),
        (dict(base, log_n=7), Build(carry_support=0), UNSUPPORTED),
        (dict(point, log_n=7), Build(carry_support=0), BAD_SIZE),
        (dict(base, log_n=17), Build(), BAD_SIZE),
        (dict(base, log_n=13), Build(max_log_n=12), BAD_SIZE),
        (dict(base, log_n=12, digit_bits=26), Build(max_log_n=12), OK),
        (dict(base, digit_bits=7), Build(), BAD_DIGIT),
        (dict(base, digit_bits=29), Build(), BAD_DIGIT),
        (dict(base, log_n=10, digit_bits=28), Build(), BAD_DIGIT),
        (dict(base, digit_bits=7, a_len=0), Build(), BAD_DIGIT),
        (dict(base, a_len=0), Build(), BAD_LENGTH),
        (dict(base, b_len=0), Build(), BAD_LENGTH),
        (dict(base, digit_bits=28, a_len=448), Build(), OK),
        (dict(base, digit_bits=28, a_len=449), Build(), BAD_LENGTH),
        (dict(base, digit_bits=9, b_len=145), Build(), BAD_LENGTH),
        (dict(base, digit_bits=9, b_len=144), Build(), OK),
        (dict(point, a_len=12), Build(), BAD_LENGTH),
        (dict(point, b_len=8 * 256 + 8), Build(), BAD_LENGTH),
        (dict(point, b_len=8 * 256), Build(), OK),
        (dict(base, a_addr=top - 32), Build(), OK),
        (dict(base, a_addr=top - 31), Build(), BAD_LENGTH),
        (dict(base, r_addr=top - 63), Build(), BAD_LENGTH),
        (dict(base, r_addr=top - 64), Build(), OK),
        (dict(point, r_addr=top - 2048), Build(), OK),
        (dict(point, r_addr=top - 2040), Build(), BAD_LENGTH),
        (dict(base, a_addr=1 << 40), Build(axi_addr_width=40), BAD_LENGTH),
        (dict(point, a_addr=0x1004), Build(), BAD_ALIGN),
        (dict(point, b_addr=0x2001), Build(), BAD_ALIGN),
        (dict(point, r_addr=0x3002), Build(), BAD_ALIGN),
        (dict(point, a_len=12, a_addr=0x1004), Build(), BAD_LENGTH),
        (dict(base, a_addr=0x1001, r_addr=0x3003), Build(), OK),
    ]
    for index, (fields, build, status) in enumerate(table):
        got = check(Desc(**fields), build)
        expect(f"check {index} {got} != {status}", got == status)

    # Whole jobs through run_job, with either build width of the datapath
    memory = Memory()
    a, b = rng.randbytes(40), rng.randbytes(37)
    memory.write(0x1003, a)
    memory.write(0x2005, b)
    desc = Desc(INT_MUL, 1, 8, 24, 0x55, 0x1003, 0x2005, 0x3001, 40, 37)
    expected = (int.from_bytes(a, "little") * int.from_bytes(b, "little")).to_bytes(77, "little")
    for build in (Build(), Build(num_datapaths=1)):
        _, status, writes = run_job(desc.pack(), memory, build)
        expect("run int_mul", status == OK and writes == {0x3001: expected})
    _, status, writes = run_job(desc.pack(), memory, Build(carry_support=0))
    expect("run unsupported", status == UNSUPPORTED and not writes)
    _, status, _ = run_job(desc.pack(), memory, read_error=lambda lo, hi: lo < 0x2040 and hi > 0x2000)
    expect("run read_error", status == READ_ERROR)
    _, status, _ = run_job(desc.pack(), memory, write_error=lambda lo, hi: lo <= 0x3000 < hi)
    expect("run write_error", status == WRITE_ERROR)
    expect("run desc_error", run_job(None, memory)[1] == DESC_ERROR)
    memory.write(0x4000, (P).to_bytes(8, "little"))
    nc = Desc(POLY_CYCLIC, 0, 8, 0, 1, 0x4000, 0x4000, 0x5000, 8, 8)
    expect("run noncanonical", run_job(nc.pack(), memory)[1] == NONCANONICAL)
    x = [rng.randrange(P) for _ in range(256)]
    memory.write(0x6000, b"".join(v.to_bytes(8, "little") for v in x))
    _, _, fwd = run_job(Desc(NTT_FWD, 0, 8, 0, 2, 0x6000, 0, 0x7000, 2048, 0).pack(), memory)
    memory.write(0x7000, fwd[0x7000])
    _, _, inv = run_job(Desc(NTT_INV, 0, 8, 0, 3, 0x7000, 0, 0x8000, 2048, 0).pack(), memory)
    expect("run ntt round trip", points_of(inv[0x8000], 256) == x)
    record = completion(desc, 0x1234, BAD_DIGIT, 1)
    expect("record layout", record == bytes.fromhex("55000000341203010000000000000000"))
    expect("record desc_error", completion(None, 7, DESC_ERROR, 0)[:8] == bytes.fromhex("0000000007000800"))

    passed = sum(results)
    failed = len(results) - passed
    print(f"model: {passed} passed, {failed} failed")
    return failed == 0


if __name__ == "__main__":
    if "--self-check" in sys.argv:
        sys.exit(0 if self_check() else 1)
    print("usage: mk_model.py --self-check")
