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
    scratch_addr: int = 0
    reserved: bytes = bytes(16)

    def pack(self):
        assert len(self.reserved) == 16, "bytes 48 to 63 of a descriptor"
        return struct.pack("<BBBBIQQQIIQ", self.opcode, self.flags, self.log_n,
                           self.digit_bits, self.tag, self.a_addr, self.b_addr,
                           self.r_addr, self.a_len, self.b_len, self.scratch_addr) + self.reserved

    @classmethod
    def unpack(cls, raw):
        fields = struct.unpack("<BBBBIQQQIIQ", raw[:48])
        return cls(*fields, reserved=bytes(raw[48:64]))

    def with_tail(self, tail):
        """The same descriptor with bytes 40 to 63 replaced."""
        return Desc.unpack(self.pack()[:40] + bytes(tail))


def pack_record(tag, sq_index, status, phase, ecc_count=0):
    return struct.pack("<IHBBII", tag, sq_index, status, phase & 1, ecc_count, 0)


def b_max(log_n):
    return {8: 28, 9: 28, 10: 27, 11: 27, 12: 26, 13: 26, 14: 25, 15: 25, 16: 24, 17: 24, 18: 23}[log_n]


# Large jobs: one or two sizes past max_log_n, run in four steps through a
# scratch area of the host's memory

def is_large(d, build):
    return build.max_log_n < d.log_n <= build.max_log_n + 2


def scratch_size(d):
    return (8 if d.opcode in NTT_JOBS else 16) << d.log_n


# Sparse byte memory in 4 KiB pages, unwritten bytes read zero
class Memory:
    PAGE = 1 << 12

    def __init__(self):
        self.pages = {}

    def spans(self, addr, length):
        offset = 0
        while offset < length:
            page, start = divmod(addr + offset, self.PAGE)
            count = min(self.PAGE - start, length - offset)
            yield page, start, offset, count
            offset += count

    def write(self, addr, data):
        data = bytes(data)
        for page, start, offset, count in self.spans(addr, len(data)):
            if page not in self.pages:
                self.pages[page] = bytearray(self.PAGE)
            self.pages[page][start:start + count] = data[offset:offset + count]

    def read(self, addr, length):
        out = bytearray(length)
        for page, start, offset, count in self.spans(addr, length):
            if page in self.pages:
                out[offset:offset + count] = self.pages[page][start:start + count]
        return bytes(out)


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


def kronecker_product(a, b):
    """Plain product of two polynomials over the integers, coefficients below p,
    by packing each into one integer at 18 bytes a coefficient."""
    width = 18
    packed = [int.from_bytes(b"".join(v.to_bytes(width, "little") for v in values), "little")
              for values in (a, b)]
    raw = (packed[0] * packed[1]).to_bytes(width * (len(a) + len(b)), "little")
    return [int.from_bytes(raw[i:i + width], "little") for i in range(0, len(raw) - width, width)]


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
    large = is_large(d, build)
    if (d.flags >> 1) or any(d.reserved) or (d.scratch_addr and not large):
        return BAD_RESERVED
    if d.opcode != INT_MUL and d.digit_bits:
        return BAD_RESERVED
    if d.opcode in NTT_JOBS and (d.b_addr or d.b_len):
        return BAD_RESERVED
    if d.opcode == INT_MUL and not build.carry_support:
        return UNSUPPORTED
    if not MIN_LOG_N <= d.log_n <= build.max_log_n + 2:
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
    ranges = operand_ranges(d) + [result_range(d)] + ([(d.scratch_addr, scratch_size(d))] if large else [])
    if any(addr + length > top for addr, length in ranges):
        return BAD_LENGTH
    if d.opcode in POINT_JOBS:
        addrs = [d.a_addr, d.r_addr] if d.opcode in NTT_JOBS else [d.a_addr, d.b_addr, d.r_addr]
        if any(addr % 8 for addr in addrs):
            return BAD_ALIGN
    if large and d.scratch_addr % BEAT:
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


def compute(d, operands, large=False):
    """Result bytes of a checked job, or a status for a noncanonical operand.

    A large job's product comes straight from Python's integer multiply, and
    its point results from transforms of all N points, never from a split into
    the engine's steps.
    """
    n = 1 << d.log_n
    if d.opcode == INT_MUL and large:
        length = len(operands[0]) + len(operands[1])
        product = int.from_bytes(operands[0], "little") * int.from_bytes(operands[1], "little")
        return product.to_bytes(length, "little")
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


@dataclass
class Step:
    kind: str
    reads: list
    writes: list
    operand: int = -1  # operand whose input points this step reads, or -1


def large_steps(d, build=Build()):
    """Memory ranges of a large job's steps, in the order the engine runs them."""
    n = 1 << d.log_n
    n1 = 1 << build.max_log_n
    r0, r1 = d.scratch_addr, d.scratch_addr + 8 * n
    whole0, whole1 = (r0, 8 * n), (r1, 8 * n)
    result = result_range(d)
    segments = range(n // n1)
    if d.opcode in NTT_JOBS:
        first = "cross_forward" if d.opcode == NTT_FWD else "deinterleave"
        steps = [Step(first, [(d.a_addr, d.a_len)], [whole0], 0)]
        steps += [Step("sub_job", [(r0 + 8 * n1 * k2, 8 * n1)], [(r0 + 8 * n1 * k2, 8 * n1)]) for k2 in segments]
        last = "interleave" if d.opcode == NTT_FWD else "cross_inverse"
        return steps + [Step(last, [whole0], [result])]
    points = -1 if d.opcode == INT_MUL else 0
    steps = [Step("cross_forward", [(d.a_addr, d.a_len)], [whole0], points),
             Step("cross_forward", [(d.b_addr, d.b_len)], [whole1], points + (points >= 0))]
    steps += [Step("sub_job", [(r0 + 8 * n1 * k2, 8 * n1), (r1 + 8 * n1 * k2, 8 * n1)],
                   [(r0 + 8 * n1 * k2, 8 * n1)]) for k2 in segments]
    if d.opcode == INT_MUL:
        return steps + [Step("cross_inverse", [whole0], [whole1]), Step("carry", [whole1], [result])]
    return steps + [Step("cross_inverse", [whole0], [result])]


def large_outcome(d, memory, build=Build(), read_error=None, write_error=None):
    """Status of a checked large job and the index of its failing step (None if OK).

    Steps run one after the other and the first error ends the job. Within a
    step a read error is taken ahead of a write error; tests never put both
    in one step, because the engine may meet them in either order.
    """
    operands = [memory.read(a, n) for a, n in operand_ranges(d)]
    n = 1 << d.log_n
    for index, step in enumerate(large_steps(d, build)):
        if read_error and any(read_error(*lines_of(a, length)) for a, length in step.reads):
            return READ_ERROR, index
        if step.operand >= 0 and any(v >= P for v in points_of(operands[step.operand], n)):
            return NONCANONICAL, index
        if write_error and any(write_error(*lines_of(a, length)) for a, length in step.writes):
            return WRITE_ERROR, index
    return OK, None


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
    if is_large(d, build):
        status, _ = large_outcome(d, memory, build, read_error, write_error)
        if status != OK:
            return d, status, {}
        return d, OK, {d.r_addr: compute(d, [memory.read(a, n) for a, n in operand_ranges(d)], large=True)}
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
    for log_n in range(8, 19):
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

    # A large size against galois, and the products there against Kronecker
    # substitution through Python integers
    n = 1 << 13
    x = [rng.randrange(P) for _ in range(n)]
    expect(f"ntt {n} galois", ntt(x) == [int(v) for v in galois.ntt(x, modulus=P)])
    expect(f"intt {n} galois", intt(x) == [int(v) for v in galois.intt(x, modulus=P)])
    a = [rng.randrange(P) for _ in range(n)]
    b = [rng.randrange(P) for _ in range(n - 5)] + [P - 1] * 5
    full = kronecker_product(a, b)
    full += [0] * (2 * n - len(full))
    expect(f"cyclic {n} kronecker", cyclic_convolution(a, b) == [(full[k] + full[k + n]) % P for k in range(n)])
    expect(f"negacyclic {n} kronecker",
           negacyclic_convolution(a, b) == [(full[k] - full[k + n]) % P for k in range(n)])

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
    full = (1 << 12) * b_max(13) // 8
    cases.append((13, b_max(13), full, full, True))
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
        (dict(base, reserved=bytes(15) + b"\x01"), Build(), BAD_RESERVED),
        (dict(point, digit_bits=8), Build(), BAD_RESERVED),
        (dict(point, opcode=NTT_FWD, b_len=8, b_addr=0), Build(), BAD_RESERVED),
        (dict(point, opcode=NTT_INV, b_len=0), Build(), BAD_RESERVED),
        (dict(point, opcode=NTT_INV, b_addr=0, b_len=0), Build(), OK),
        (base, Build(carry_support=0), UNSUPPORTED),
        (dict(base, log_n=7), Build(carry_support=0), UNSUPPORTED),
        (dict(point, log_n=7), Build(carry_support=0), BAD_SIZE),
        (dict(base, log_n=19), Build(), BAD_SIZE),
        (dict(base, log_n=15), Build(max_log_n=12), BAD_SIZE),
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
    # Large jobs: sizes, digit bounds, the scratch address and the reserved bytes
    layout = Build(max_log_n=12)
    big = dict(base, log_n=17, digit_bits=24, scratch_addr=0x100_0000)
    big_point = dict(point, log_n=18, scratch_addr=0x100_0000)
    big_ntt = dict(big_point, opcode=NTT_INV, b_addr=0, b_len=0)
    table += [
        (big, Build(), OK),
        (dict(big, scratch_addr=0), Build(), OK),
        (dict(big, log_n=18, digit_bits=23), Build(), OK),
        (dict(big, log_n=18, digit_bits=24), Build(), BAD_DIGIT),
        (dict(big, digit_bits=25), Build(), BAD_DIGIT),
        (dict(big, log_n=19, scratch_addr=0), Build(), BAD_SIZE),
        (dict(big, log_n=13, digit_bits=26), layout, OK),
        (dict(big, log_n=13, digit_bits=27), layout, BAD_DIGIT),
        (dict(big, log_n=14, digit_bits=25), layout, OK),
        (dict(big, log_n=14, digit_bits=26), layout, BAD_DIGIT),
        (dict(big, log_n=15, digit_bits=25, scratch_addr=0), layout, BAD_SIZE),
        (dict(big, log_n=13, digit_bits=26), Build(max_log_n=12, carry_support=0), UNSUPPORTED),
        (dict(big, log_n=19, scratch_addr=0), Build(carry_support=0), UNSUPPORTED),
        (dict(big, scratch_addr=0x100_0020), Build(), BAD_ALIGN),
        (dict(big, scratch_addr=0x100_0001), Build(), BAD_ALIGN),
        (dict(big_point, scratch_addr=0x100_0008), Build(), BAD_ALIGN),
        (dict(big, scratch_addr=top - (16 << 17)), Build(), OK),
        (dict(big, scratch_addr=top - (16 << 17) + 64), Build(), BAD_LENGTH),
        (dict(big, scratch_addr=top - (16 << 17) + 1), Build(), BAD_LENGTH),
        (dict(big, scratch_addr=(1 << 64) - 64), Build(), BAD_LENGTH),
        (dict(big_ntt, scratch_addr=top - (8 << 18)), Build(), OK),
        (dict(big_ntt, scratch_addr=top - (8 << 18) + 64), Build(), BAD_LENGTH),
        (dict(big_point, scratch_addr=top - (8 << 18)), Build(), BAD_LENGTH),
        (dict(big_point, scratch_addr=top - (16 << 18)), Build(), OK),
        (dict(big_point, b_len=8 << 18), Build(), OK),
        (dict(big_point, b_len=(8 << 18) + 8), Build(), BAD_LENGTH),
        (dict(big, a_len=(1 << 16) * 24 // 8), Build(), OK),
        (dict(big, a_len=(1 << 16) * 24 // 8 + 1), Build(), BAD_LENGTH),
        (dict(big_point, a_addr=0x1004), Build(), BAD_ALIGN),
        (dict(big, reserved=bytes(15) + b"\x01"), Build(), BAD_RESERVED),
        (dict(big, reserved=b"\x80" + bytes(15), digit_bits=30), Build(), BAD_RESERVED),
        (dict(base, scratch_addr=0x40), Build(), BAD_RESERVED),
        (dict(base, scratch_addr=1 << 63, digit_bits=40), Build(), BAD_RESERVED),
        (dict(point, log_n=12, scratch_addr=0x100_0000), layout, BAD_RESERVED),
        (dict(point, log_n=13, scratch_addr=0x100_0000), layout, OK),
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
    # Large jobs through run_job: the result, and the first error of the steps
    layout = Build(max_log_n=12)
    n = 1 << 13
    scratch = 0x40_0000
    a, b = rng.randbytes(9000), rng.randbytes(13312)
    memory.write(0x10_0001, a)
    memory.write(0x20_0003, b)
    large = Desc(INT_MUL, 0, 13, 26, 9, 0x10_0001, 0x20_0003, 0x30_0005, len(a), len(b), scratch)
    expected = (int.from_bytes(a, "little") * int.from_bytes(b, "little")).to_bytes(len(a) + len(b), "little")
    _, status, writes = run_job(large.pack(), memory, layout)
    expect("run large int_mul", status == OK and writes == {0x30_0005: expected})
    _, status, writes = run_job(large.with_tail(bytes(24)).pack(), memory, Build())
    expect("run int_mul 8192 ordinary", status == OK and writes == {0x30_0005: expected})
    kinds = [step.kind for step in large_steps(large, layout)]
    expect("large int_mul steps", kinds == ["cross_forward"] * 2 + ["sub_job"] * 2 + ["cross_inverse", "carry"])

    def hits(lo_hit):
        return lambda lo, hi: lo <= lo_hit < hi

    r1 = scratch + 8 * n
    for where, read, write, status in [
            ("operand b", hits(0x20_0040), None, READ_ERROR),
            ("scratch r1 in a sub-job", hits(r1 + 8 * 4096), None, READ_ERROR),
            ("scratch r0 by the first pass", None, hits(scratch + 64), WRITE_ERROR),
            ("result", None, hits(0x30_0040), WRITE_ERROR),
            ("operand b before the result", hits(0x20_0000), hits(0x30_0000), READ_ERROR),
            ("scratch write before the operand b", hits(0x20_0000), hits(scratch), WRITE_ERROR)]:
        _, got, writes = run_job(large.pack(), memory, layout, read_error=read, write_error=write)
        expect(f"large {where}", got == status and not writes)

    x = [rng.randrange(P) for _ in range(n)]
    memory.write(0x50_0000, b"".join(v.to_bytes(8, "little") for v in x))
    fwd = Desc(NTT_FWD, 0, 13, 0, 10, 0x50_0000, 0, 0x60_0000, 8 * n, 0, scratch)
    _, status, writes = run_job(fwd.pack(), memory, layout)
    expect("run large ntt", status == OK and points_of(writes[0x60_0000], n) == ntt(x))
    kinds = [step.kind for step in large_steps(fwd, layout)]
    expect("large ntt steps", kinds == ["cross_forward", "sub_job", "sub_job", "interleave"])
    memory.write(0x50_0000 + 8 * 77, (P + 3).to_bytes(8, "little"))
    expect("large noncanonical", run_job(fwd.pack(), memory, layout)[1] == NONCANONICAL)
    expect("large read error before noncanonical",
           run_job(fwd.pack(), memory, layout, read_error=hits(0x50_0000))[1] == READ_ERROR)
    expect("large noncanonical before a result error",
           run_job(fwd.pack(), memory, layout, write_error=hits(0x60_0000))[1] == NONCANONICAL)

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
