#!/usr/bin/env python3
"""Four-step chunk schedule model: lane plans, datapath modes, factors, switcher modes and store
runs of every chunk pass of a large job, checked end to end against direct results, and a
bus-level cycle model of the chunk schedule in which the DMA's unpacker is run cycle by cycle.

Usage: fstep_schedule.py [--quick] [--seed N] [--b-latency N] [--tables]
"""

import argparse
import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import schedule as sch  # noqa: E402

P = sch.P
# Root of the twiddle generator for large jobs, order 2^(MaxLogNLimit + 3)
ROOT_LOG = 19
ROOT_ORDER = 1 << ROOT_LOG
ROOT = pow(7, (P - 1) >> ROOT_LOG, P)
ROOT_MASK = ROOT_ORDER - 1

POW2 = [pow(2, s, P) for s in range(192)]
SHIFT_OF = {v: s for s, v in enumerate(POW2)}


_root_cache = {}


def root_pow(e):
    e &= ROOT_MASK
    v = _root_cache.get(e)
    if v is None:
        v = pow(ROOT, e, P)
        _root_cache[e] = v
    return v


def shift_of_exp(e):
    """The shift s with 2^s = ROOT^e, or None when that root is not a power of two."""
    return SHIFT_OF.get(root_pow(e))


# ---------------------------------------------------------------------------
# Geometry of a large job

CHUNK_LOG_LIMIT = 14


def build_chunk_log(m):
    """Chunks of 16,384 points, or N1 where that is smaller."""
    return min(m, CHUNK_LOG_LIMIT)


class Split:
    """N = N1 * N2 with N1 = 2^m (MaxLogN), chunks of 2^chunk_log points."""

    def __init__(self, m, split_log, chunk_log=None, quarters=False):
        self.m = m
        # Cross-pass lanes start a fixed fraction of N1 apart instead of inside the chunk
        self.quarters = quarters
        self.split_log = split_log
        self.n1 = 1 << m
        self.n2 = 1 << split_log
        self.log_n = m + split_log
        self.n = self.n1 * self.n2
        self.chunk_log = build_chunk_log(m) if chunk_log is None else chunk_log
        self.c = 1 << self.chunk_log
        self.chunks = self.n // self.c
        self.rows = self.c // 16           # load words of a chunk with 16 data lanes
        self.per_segment = self.c // self.n2
        self.groups = 16 // self.n2
        # Root exponent of omega_N and of psi_N
        self.u = ROOT_ORDER // self.n
        self.half_u = self.u // 2
        assert self.half_u >= 1 and self.rows >= 16 and self.c <= self.n1


def cross_strides(sp, negacyclic):
    """Rows, lane groups, and the point strides of a cross-pass lane between chunks and
    between groups."""
    rows = sp.c // 8 if negacyclic else sp.rows
    groups = (8 if negacyclic else 16) // sp.n2
    if sp.quarters:
        return rows, groups, rows, sp.n1 // groups
    return rows, groups, sp.per_segment, rows


def cross_plan(sp, negacyclic):
    """Lane l of a cross-pass load word: (group, segment), or None for a zero lane."""
    if not negacyclic:
        return [divmod(l, sp.n2) for l in range(16)]
    lanes = []
    for l in range(16):
        g, i = divmod(l, 2 * sp.n2)
        lanes.append((g, i) if i < sp.n2 else None)
    return lanes


# ---------------------------------------------------------------------------
# Factor requests. Every lane factor is ROOT^x * 2^s.

def lane_factors(req):
    """Returns the sixteen lane factors of a request."""
    return [root_pow(x) * POW2[s % 192] % P for x, s in lane_terms(req)]


def lane_terms(req):
    op = req[0]
    if op == "one":
        return [(0, 0)] * 16
    if op == "cross":
        # Per-lane exponents x = m_l * (E + g_l * D). Cyclic lanes l = N2*g + k take m = k;
        # negacyclic lanes l = 2*N2*g + 2k + 1 take m = 2k + 1 and even lanes are dropped.
        _, exp, step_exp, n2, odd = req
        out = []
        for l in range(16):
            if odd:
                g, i = divmod(l, 2 * n2)
                mult = i if i & 1 else 0
            else:
                g, mult = divmod(l, n2)
            out.append(((mult * (exp + g * step_exp)) & ROOT_MASK, 0))
        return out
    if op == "shift":
        # Existing TwShift with the wider exponent: one base, lane shift shift + step * l
        _, exp, shift, step = req
        return [(exp & ROOT_MASK, (shift + step * l) % 192) for l in range(16)]
    if op == "linear":
        # Per-lane exponents x = E + F * l and a common shift
        _, exp, lane_exp, shift = req
        return [((exp + lane_exp * l) & ROOT_MASK, shift % 192) for l in range(16)]
    if op == "pairs":
        # Two bases, E and E + F, on even and odd lanes, each with a shift progression
        _, exp, lane_exp, shift, step = req
        return [((exp + lane_exp * (l & 1)) & ROOT_MASK, (shift + step * (l >> 1)) % 192)
                for l in range(16)]
    raise ValueError(op)


def cross_request(sp, negacyclic, chunk, row):
    """Forward cross twiddle of load word `row` of `chunk`."""
    unit = sp.half_u if negacyclic else sp.u
    _, _, chunk_stride, group_stride = cross_strides(sp, negacyclic)
    exp = unit * (chunk * chunk_stride + row)
    return ("cross", exp & ROOT_MASK, (unit * group_stride) & ROOT_MASK, sp.n2, negacyclic)


def inverse_cross_request(sp, negacyclic):
    """Inverse cross pass: one, or psi_N^(-N1*n2) on output segment n2 (a shift)."""
    if not negacyclic:
        return ("one",)
    return ("cross", (-sp.half_u * sp.n1) & ROOT_MASK, 0, sp.n2, False)


def final_request(sp, negacyclic, k2, base, form=None):
    """Final factor of a sub-job in its last pass, for the word whose lane 0 holds point
    n1 = base and whose lane l holds n1 = base + l*N1/16."""
    inv_shift = (192 - sp.log_n) % 192
    if not negacyclic:
        exp = -sp.u * k2 * base
        step = shift_of_exp(-sp.u * k2 * (sp.n1 // 16))
        assert step is not None
        return ("shift", exp & ROOT_MASK, inv_shift, step)
    odd = 2 * k2 + 1
    exp = -sp.half_u * odd * base
    lane_exp = (-sp.half_u * odd * (sp.n1 // 16)) & ROOT_MASK
    step = shift_of_exp(lane_exp)
    if step is not None and form is None:
        return ("shift", exp & ROOT_MASK, inv_shift, step)
    if form == "pairs":
        step2 = shift_of_exp(2 * lane_exp)
        assert step2 is not None
        return ("pairs", exp & ROOT_MASK, lane_exp, inv_shift, step2)
    return ("linear", exp & ROOT_MASK, lane_exp, inv_shift)


# ---------------------------------------------------------------------------
# Host memory and the DMA's lane plans

class Memory:
    def __init__(self, size):
        self.data = bytearray(size)

    def read_point(self, addr):
        return int.from_bytes(self.data[addr:addr + 8], "little")

    def write_point(self, addr, value):
        self.data[addr:addr + 8] = value.to_bytes(8, "little")

    def write_bytes(self, addr, raw):
        self.data[addr:addr + len(raw)] = raw

    def points(self, addr, count):
        return [self.read_point(addr + 8 * i) for i in range(count)]


class Step:
    def __init__(self, kind, **kw):
        self.kind = kind
        self.negacyclic = False
        self.is_int = False
        self.digit_bits = 0
        self.src_len = 0
        self.__dict__.update(kw)

    def __repr__(self):
        fields = ", ".join("%s=%s" % (k, v) for k, v in sorted(self.__dict__.items())
                           if k != "kind")
        return "%s(%s)" % (self.kind, fields)


def lane_plan(sp, step, chunk):
    """The DMA's lanes for one chunk: a list of 16 (first point or digit, byte start, byte end)
    with None for a zero lane, and the load words of the chunk. Linear loads return None."""
    kind = step.kind
    if kind in ("deinterleave", "carry"):
        return None, sp.rows
    if kind == "interleave":
        lanes = [(l % sp.groups, l // sp.groups) for l in range(16)]
        rows, chunk_stride, group_stride = sp.rows, sp.per_segment, sp.rows
    else:
        negacyclic = kind == "cross_fwd" and step.negacyclic
        lanes = cross_plan(sp, negacyclic)
        rows, _, chunk_stride, group_stride = cross_strides(sp, negacyclic)
    seg_bytes, chunk_bytes, group_bytes, lane_bytes = lane_strides(sp, step, chunk_stride,
                                                                   group_stride, rows)
    out = []
    for lane in lanes:
        if lane is None:
            out.append(None)
            continue
        g, segment = lane
        first = segment * sp.n1 + chunk * chunk_stride + g * group_stride
        # The DMA's lane base, from whole-byte strides, must start at the lane's first digit
        lo = segment * seg_bytes + chunk * chunk_bytes + g * group_bytes
        unit = step.digit_bits if step.is_int else 64
        assert lo * 8 == first * unit, "lane base off its first digit"
        hi = min(lo + lane_bytes, step.src_len)
        out.append((first, step.src + lo, step.src + hi) if lo < hi else None)
    return out, rows


def lane_strides(sp, step, chunk_stride, group_stride, rows):
    """Byte strides of a chunk load's lane bases (segment, chunk, group) and a lane's length:
    8 bytes a point, or b/8 bytes a digit, whole because N1, Q and R are multiples of 8."""
    bits = step.digit_bits if step.is_int else 64
    out = []
    for count in (sp.n1, chunk_stride, group_stride, rows):
        assert count * bits % 8 == 0, "stride not a whole byte"
        out.append(count * bits // 8)
    return out


def lane_position_bits(sp, step):
    """Width of the DMA's lane positions relative to the source's first beat: every lane end
    of every chunk, with up to 63 bytes of start offset."""
    top = 0
    for chunk in range(sp.chunks):
        plan, _ = lane_plan(sp, step, chunk)
        if plan is not None:
            top = max([top] + [hi - step.src + 63 for lane in plan if lane for _, _, hi in [lane]])
    return top.bit_length()


def lane_values(sp, step, mem, lane, rows):
    """The values one lane delivers, from its byte run alone, zero-padded past its end."""
    if lane is None:
        return [0] * rows
    first, lo, hi = lane
    raw = bytes(mem.data[lo:hi])
    if step.is_int:
        bits = int.from_bytes(raw, "little")
        b = step.digit_bits
        assert first * b % 8 == 0
        return [(bits >> (b * j)) & ((1 << b) - 1) for j in range(rows)]
    vals = [int.from_bytes(raw[8 * j:8 * j + 8], "little") for j in range(len(raw) // 8)]
    return vals + [0] * (rows - len(vals))


def load_words(sp, step, mem, chunk, fails):
    plan, rows = lane_plan(sp, step, chunk)
    if plan is None:
        # Linear load, two consecutive beats to a word, zero past the source's end
        first = chunk * sp.c
        count = max(0, min(sp.c, step.src_len // 8 - first))
        flat = mem.points(step.src + 8 * first, count) + [0] * (sp.c - count)
        words = [flat[16 * w:16 * w + 16] for w in range(rows)]
    else:
        columns = [lane_values(sp, step, mem, lane, rows) for lane in plan]
        words = [[columns[l][j] for l in range(16)] for j in range(rows)]
    for word in words:
        fails.check(all(x < P for x in word), "%s noncanonical load point" % step.kind)
    return words


# ---------------------------------------------------------------------------
# Datapath, switcher and store of a chunk

def datapath_mode(sp, step):
    """(butterfly op, radix bits) or None for a bypassed butterfly."""
    if step.kind == "cross_fwd":
        return ("fwd", sp.split_log + (1 if step.negacyclic else 0))
    if step.kind == "cross_inv":
        return ("inv", sp.split_log)
    return None


def switcher_mode(sp, step):
    """Switcher mode in schedule.py's form, and whether even output words are dropped."""
    if step.kind in ("cross_fwd", "cross_inv"):
        return ("transpose", 4, 0), step.kind == "cross_fwd" and step.negacyclic
    if step.kind == "interleave":
        return ("xinv", 4 - sp.split_log, 0), False
    if step.kind == "deinterleave":
        return ("xinv", sp.split_log, 0), False
    return ("bypass", 4, 0), False


def word_request(sp, step, chunk, row):
    if step.kind == "cross_fwd":
        return cross_request(sp, step.negacyclic, chunk, row)
    if step.kind == "cross_inv":
        return inverse_cross_request(sp, step.negacyclic)
    return ("one",)


def store_runs(sp, step, chunk):
    """Store runs of a chunk: (destination byte address, locs in store order)."""
    kind = step.kind
    if kind in ("cross_fwd", "cross_inv"):
        negacyclic = kind == "cross_fwd" and step.negacyclic
        lanes_out = 8 if negacyclic else 16
        groups = lanes_out // sp.n2
        words = sp.c // (16 * lanes_out)
        runs = []
        if sp.quarters:
            rows, _, chunk_stride, group_stride = cross_strides(sp, negacyclic)
            for k2 in range(sp.n2):
                for g in range(groups):
                    locs = [lanes_out * i + sp.n2 * g + k2 for i in range(words)]
                    addr = k2 * sp.n1 + g * group_stride + chunk * chunk_stride
                    runs.append((step.dst + 8 * addr, locs))
            return runs
        for k2 in range(sp.n2):
            locs = [lanes_out * i + sp.n2 * g + k2 for g in range(groups) for i in range(words)]
            runs.append((step.dst + 8 * (k2 * sp.n1 + chunk * sp.per_segment), locs))
        return runs
    if kind == "interleave":
        r = sp.groups
        locs = [r * i + d for d in range(r) for i in range(sp.rows // r)]
        return [(step.dst + 8 * chunk * sp.c, locs)]
    if kind == "deinterleave":
        runs = []
        for d in range(sp.n2):
            locs = [sp.n2 * i + d for i in range(sp.rows // sp.n2)]
            runs.append((step.dst + 8 * (d * sp.n1 + chunk * sp.per_segment), locs))
        return runs
    return [(None, list(range(sp.rows)))]


def run_chunk(sp, step, mem, chunk, fails):
    """One chunk: load words through the datapath and switcher into a scratchpad, then its
    store. Returns the words in store order for the carry pass, else None."""
    words = load_words(sp, step, mem, chunk, fails)
    bu = datapath_mode(sp, step)
    mode, drop_even = switcher_mode(sp, step)
    size = sch.group_size(mode)
    spm = {}
    group = []
    tag = "%s chunk %d" % (step.kind, chunk)
    for row, word in enumerate(words):
        if bu is not None:
            word = sch.butterfly(word, bu[0], bu[1])
        req = word_request(sp, step, chunk, row)
        if req[0] != "one":
            word = [x * f % P for x, f in zip(word, lane_factors(req))]
        group.append((row, word))
        if len(group) == size:
            for loc, out in sch.switch_group(mode, group):
                if drop_even:
                    if loc & 1 == 0:
                        continue
                    # Odd output words are kept and packed, loc = 8*group + (q >> 1)
                    loc >>= 1
                fails.check(loc not in spm, "%s loc %d written twice" % (tag, loc))
                spm[loc] = out
            group = []
    fails.check(not group and sorted(spm) == list(range(sp.c // 16)),
                "%s scratchpad words incomplete" % tag)
    runs = store_runs(sp, step, chunk)
    read = [loc for _, locs in runs for loc in locs]
    fails.check(sorted(read) == list(range(sp.c // 16)), "%s store reads not a permutation" % tag)
    if step.kind == "carry":
        return [spm[loc] for loc in read]
    for addr, locs in runs:
        for w, loc in enumerate(locs):
            for lane, value in enumerate(spm[loc]):
                mem.write_point(addr + 128 * w + 8 * lane, value)
    return None


class CarryModel:
    """Carry resolution kept across chunks: 16 coefficients of b bits per word, one overflow
    check at the end of the job."""

    def __init__(self, digit_bits, out_bytes):
        self.b = digit_bits
        self.out_bytes = out_bytes
        self.carry = 0
        self.value = 0
        self.pos = 0

    def word(self, coefs):
        total = self.carry
        for i, c in enumerate(coefs):
            total += c << (self.b * i)
        width = 16 * self.b
        self.value |= (total & ((1 << width) - 1)) << self.pos
        self.pos += width
        self.carry = total >> width

    def finish(self):
        whole = self.value | (self.carry << self.pos)
        overflow = whole >> (8 * self.out_bytes) != 0
        return (whole & ((1 << (8 * self.out_bytes)) - 1)).to_bytes(self.out_bytes, "little"), \
            overflow


def run_pass(sp, step, mem, fails):
    carry = CarryModel(step.digit_bits, step.out_bytes) if step.kind == "carry" else None
    for chunk in range(sp.chunks):
        words = run_chunk(sp, step, mem, chunk, fails)
        if carry:
            for w in words:
                carry.word(w)
    if carry:
        out, overflow = carry.finish()
        fails.check(not overflow, "carry past the result")
        mem.write_bytes(step.dst, out)


# ---------------------------------------------------------------------------
# Sub-jobs at N1, ideal apart from the placement of the final factor

def last_stage_placement(m, kind):
    """For the last pass of an N1 job (product inverse or NTT_INV), the point n1 that lane l of
    the word read at loc holds: returns base(loc) and checks n1 = base + l*N1/16."""
    geo = sch.Geometry(m)
    if kind == "mul":
        mode = sch.final_natural(geo, False)
    else:
        mode = sch.final_natural(geo, True)
    _, _, field = mode
    amap = sch.store_map(geo, kind)
    w_of = {sch.apply_map(w, amap): w for w in range(geo.words)}
    base = {}
    for loc in range(geo.words):
        y = (loc >> field) & 15
        for lane in range(16):
            out_loc = (loc & ~(15 << field)) | (lane << field)
            n1 = 16 * w_of[out_loc] + y
            if lane == 0:
                base[loc] = n1
            assert n1 == base[loc] + lane * (geo.n >> 4), "last stage placement not linear"
    return base


def base_rule(m, kind, loc):
    """The address generator's rule for base(loc): loc itself after a product, the radix-16
    digits of loc in reverse order after NTT_INV."""
    if kind == "mul":
        return loc
    digits = (m - 4) // 4
    out = 0
    for d in range(digits):
        out = (out << 4) | ((loc >> (4 * d)) & 15)
    return out


_placement = {}


def placement(m, kind):
    key = (m, kind)
    if key not in _placement:
        _placement[key] = last_stage_placement(m, kind)
    return _placement[key]


def final_factors(sp, negacyclic, k2, kind, form=None):
    """Factor of every point n1 of a sub-job, formed per word from the request."""
    out = [0] * sp.n1
    quarter = sp.n1 // 16
    for loc, base in placement(sp.m, kind).items():
        facs = lane_factors(final_request(sp, negacyclic, k2, base, form))
        for lane in range(16):
            out[base + lane * quarter] = facs[lane]
    return out


def sub_product(sp, a, b, negacyclic, k2):
    fa, fb = sch.ntt_ref(a), sch.ntt_ref(b)
    c = sch.ntt_ref([x * y % P for x, y in zip(fa, fb)], inverse=True)
    return [x * f % P for x, f in zip(c, final_factors(sp, negacyclic, k2, "mul"))]


def sub_ntt_inv(sp, x, k2):
    c = sch.ntt_ref(x, inverse=True)
    return [v * f % P for v, f in zip(c, final_factors(sp, False, k2, "ntti"))]


def run_sub_job(sp, step, mem):
    a = mem.points(step.a, sp.n1)
    if step.op == "product":
        b = mem.points(step.b, sp.n1)
        out = sub_product(sp, a, b, step.negacyclic, step.segment)
    elif step.op == "ntt_fwd":
        out = sch.ntt_ref(a)
    else:
        out = sub_ntt_inv(sp, a, step.segment)
    for i, v in enumerate(out):
        mem.write_point(step.r + 8 * i, v)


# ---------------------------------------------------------------------------
# Step expansion and jobs

def expand(sp, op, a_addr, b_addr, r_addr, scratch, a_len, b_len, digit_bits=0):
    """Steps of a large job, in order, as the step expander issues them."""
    r0, r1 = scratch, scratch + 8 * sp.n
    seg = lambda base, k2: base + 8 * sp.n1 * k2  # noqa: E731
    neg = op == "POLY_NEGACYCLIC"
    is_int = op == "INT_MUL"
    steps = []
    if op in ("INT_MUL", "POLY_CYCLIC", "POLY_NEGACYCLIC"):
        steps.append(Step("cross_fwd", src=a_addr, src_len=a_len, dst=r0, negacyclic=neg,
                          is_int=is_int, digit_bits=digit_bits))
        steps.append(Step("cross_fwd", src=b_addr, src_len=b_len, dst=r1, negacyclic=neg,
                          is_int=is_int, digit_bits=digit_bits))
        for k2 in range(sp.n2):
            steps.append(Step("job", op="product", a=seg(r0, k2), b=seg(r1, k2), r=seg(r0, k2),
                              segment=k2, negacyclic=neg))
        if is_int:
            steps.append(Step("cross_inv", src=r0, src_len=8 * sp.n, dst=r1))
            steps.append(Step("carry", src=r1, src_len=8 * sp.n, dst=r_addr,
                              digit_bits=digit_bits, out_bytes=a_len + b_len))
        else:
            steps.append(Step("cross_inv", src=r0, src_len=8 * sp.n, dst=r_addr, negacyclic=neg))
    elif op == "NTT_FWD":
        steps.append(Step("cross_fwd", src=a_addr, src_len=a_len, dst=r0))
        for k2 in range(sp.n2):
            steps.append(Step("job", op="ntt_fwd", a=seg(r0, k2), r=seg(r0, k2), segment=k2))
        steps.append(Step("interleave", src=r0, src_len=8 * sp.n, dst=r_addr))
    else:
        steps.append(Step("deinterleave", src=a_addr, src_len=a_len, dst=r0))
        for k2 in range(sp.n2):
            steps.append(Step("job", op="ntt_inv", a=seg(r0, k2), r=seg(r0, k2), segment=k2))
        steps.append(Step("cross_inv", src=r0, src_len=8 * sp.n, dst=r_addr))
    return steps


def expected_cross(sp, x, negacyclic):
    """A'_k2[n1] straight from the definition, as R0 must hold it after a forward cross."""
    omega = sch.root(sp.n)
    psi = sch.root(2 * sp.n)
    w2 = sch.root(sp.n2)
    out = []
    for k2 in range(sp.n2):
        for n1 in range(sp.n1):
            acc = 0
            for n2 in range(sp.n2):
                v = x[n1 + sp.n1 * n2]
                if negacyclic:
                    v = v * pow(psi, sp.n1 * n2, P) % P
                acc += v * pow(w2, n2 * k2, P)
            tw = pow(psi, n1 * (2 * k2 + 1), P) if negacyclic else pow(omega, n1 * k2, P)
            out.append(acc * tw % P)
    return out


def run_large(sp, op, rng, fails, digit_bits=None, short=False):
    """One large job through its steps. Short operands end at random places, so that lanes
    end inside a chunk, lie wholly past the end or are zero-padded."""
    n = sp.n
    a_addr, b_addr, r_addr = 0x40, 0x40 + 8 * n, 0x40 + 16 * n
    scratch = r_addr + 8 * n
    mem = Memory(scratch + 16 * n + 64)
    tag = "%s N1=2^%d N2=%d%s%s" % (op, sp.m, sp.n2, " short" if short else "",
                                   " quarters" if sp.quarters else "")
    if op == "INT_MUL":
        b = digit_bits
        a_len = b_len = n // 2 * b // 8
        if short:
            a_len, b_len = rng.randrange(1, a_len + 1), rng.randrange(1, b_len + 1)
        # All ones in one operand tests the bound, random digits in the other
        a_int = (1 << (8 * a_len)) - 1
        b_int = rng.getrandbits(8 * b_len)
        mem.write_bytes(a_addr, a_int.to_bytes(a_len, "little"))
        mem.write_bytes(b_addr, b_int.to_bytes(b_len, "little"))
        # Bytes past an operand's end must never be read
        mem.write_bytes(a_addr + a_len, b"\xff" * (n // 2 * b // 8 - a_len))
        x = [(a_int >> (b * i)) & ((1 << b) - 1) for i in range(n)]
    else:
        a_count = b_count = n
        if short:
            a_count, b_count = rng.randrange(1, n + 1), rng.randrange(1, n + 1)
        a_len, b_len = 8 * a_count, 8 * b_count
        x = [rng.randrange(P) if i < a_count else 0 for i in range(n)]
        y = [rng.randrange(P) if i < b_count else 0 for i in range(n)]
        for i in range(a_count):
            mem.write_point(a_addr + 8 * i, x[i])
        for i in range(b_count):
            mem.write_point(b_addr + 8 * i, y[i])
        # Points past an operand's end must never be read, so they are made noncanonical
        for i in range(a_count, n):
            mem.write_point(a_addr + 8 * i, (1 << 64) - 1)
        for i in range(b_count, n):
            mem.write_point(b_addr + 8 * i, (1 << 64) - 1)
    steps = expand(sp, op, a_addr, b_addr, r_addr, scratch, a_len, b_len, digit_bits or 0)
    for index, step in enumerate(steps):
        if step.kind == "job":
            run_sub_job(sp, step, mem)
        else:
            run_pass(sp, step, mem, fails)
        if index == 0 and op != "NTT_INV":
            fails.check(mem.points(scratch, n) == expected_cross(sp, x, op == "POLY_NEGACYCLIC"),
                        "%s forward cross pass into R0" % tag)
    if op == "INT_MUL":
        out = int.from_bytes(mem.data[r_addr:r_addr + a_len + b_len], "little")
        fails.check(out == a_int * b_int, "%s product" % tag)
        return
    out = mem.points(r_addr, n)
    if op == "POLY_CYCLIC":
        ref = sch.cyclic_ref(x, y)
        fails.check(out == ref, "%s cyclic convolution" % tag)
        idx = rng.randrange(n)
        direct = sum(x[i] * y[(idx - i) % n] for i in range(n)) % P
        fails.check(out[idx] == direct, "%s point %d (direct sum)" % (tag, idx))
    elif op == "POLY_NEGACYCLIC":
        fails.check(out == sch.negacyclic_ref(x, y), "%s negacyclic convolution" % tag)
        idx = rng.randrange(n)
        fails.check(out[idx] == sch.negacyclic_point(x, y, idx),
                    "%s point %d (direct sum)" % (tag, idx))
    elif op == "NTT_FWD":
        fails.check(out == sch.ntt_ref(x), "%s natural order" % tag)
        omega = sch.root(n)
        idx = rng.randrange(n)
        direct = sum(v * pow(omega, i * idx % n, P) for i, v in enumerate(x)) % P
        fails.check(out[idx] == direct, "%s point %d (direct sum)" % (tag, idx))
    else:
        ninv = pow(n, P - 2, P)
        fails.check(out == [v * ninv % P for v in sch.ntt_ref(x, inverse=True)],
                    "%s natural order" % tag)
        omega_inv = pow(sch.root(n), P - 2, P)
        idx = rng.randrange(n)
        direct = sum(v * pow(omega_inv, i * idx % n, P) for i, v in enumerate(x)) * ninv % P
        fails.check(out[idx] == direct, "%s point %d (direct sum)" % (tag, idx))


# ---------------------------------------------------------------------------
# The final factor through the real last pass of an N1 job

def last_pass_with(geo, ps, mem, req_of_loc, fails, tag):
    order = sch.read_order(geo, ps)
    size = sch.group_size(ps.swr)
    written, group = {}, []
    for loc in order:
        word = sch.butterfly(mem[loc], ps.bu_op, ps.radix_bits)
        word = [x * f % P for x, f in zip(word, lane_factors(req_of_loc(loc)))]
        group.append((loc, word))
        if len(group) == size:
            written.update(sch.switch_group(ps.swr, group))
            group = []
    fails.check(len(written) == geo.words, "%s last pass writes" % tag)
    mem.update(written)


def check_final_in_passes(sp, rng, fails):
    """Runs sub-products and sub-INTTs through schedule.py's passes with the final factor
    request in the last pass, against the ideal sub-job."""
    geo = sch.Geometry(sp.m)
    a = [rng.randrange(P) for _ in range(sp.n1)]
    b = [rng.randrange(P) for _ in range(sp.n1)]
    base_mul = placement(sp.m, "mul")
    base_inv = placement(sp.m, "ntti")
    for kind, table in (("mul", base_mul), ("ntti", base_inv)):
        fails.check(all(base_rule(sp.m, kind, loc) == base for loc, base in table.items()),
                    "N1=2^%d %s last-stage base rule" % (sp.m, kind))
    for k2 in range(sp.n2):
        forms = [None] + (["pairs"] if sp.n2 == 4 else [])
        for negacyclic in (False, True):
            for form in forms if negacyclic else [None]:
                tag = "N1=2^%d N2=%d k2=%d %s %s" % (sp.m, sp.n2, k2,
                                                    "neg" if negacyclic else "cyc", form or "")
                mem_a, mem_b = sch.load(geo, a, False), sch.load(geo, b, False)
                fwd = sch.forward_passes(geo, "mul")
                for ps in fwd[:-1]:
                    sch.run_pass(geo, ps, [mem_a], fails, tag)
                    sch.run_pass(geo, ps, [mem_b], fails, tag)
                sch.run_pass(geo, fwd[-1], [mem_a], fails, tag, partner=mem_b)
                inv = sch.inverse_passes(geo, False)
                for ps in inv[:-1]:
                    sch.run_pass(geo, ps, [mem_a], fails, tag)
                last_pass_with(geo, inv[-1], mem_a,
                               lambda loc: final_request(sp, negacyclic, k2, base_mul[loc], form),
                               fails, tag)
                out = sch.store(geo, mem_a, "mul")
                fails.check(out == sub_product(sp, a, b, negacyclic, k2),
                            "%s final factor in the product's last pass" % tag)
        tag = "N1=2^%d N2=%d k2=%d NTT_INV" % (sp.m, sp.n2, k2)
        mem = sch.load(geo, a, False)
        passes = sch.forward_passes(geo, "ntti")
        for ps in passes[:-1]:
            sch.run_pass(geo, ps, [mem], fails, tag)
        last_pass_with(geo, passes[-1], mem,
                       lambda loc: final_request(sp, False, k2, base_inv[loc]), fails, tag)
        fails.check(sch.store(geo, mem, "ntti") == sub_ntt_inv(sp, a, k2),
                    "%s final factor in the last pass" % tag)


# ---------------------------------------------------------------------------
# Cycle model at the bus level

JOB_TYPES = ("INT_MUL", "POLY_CYCLIC", "POLY_NEGACYCLIC", "NTT_FWD", "NTT_INV")

READ_LATENCY = 200
READS_IN_FLIGHT = 32
WRITES_IN_FLIGHT = 16
BURST_BEATS = 16
BEAT_BITS = 512
# Three round slots of 256 beats in the gather buffer
ROUND_SLOTS = 3
GATHER_BEATS = 768
# Lane beats per round: 16 for point loads, negacyclic cross loads included, and 32 for integer
# loads
POINT_ROUND = 16
WIDE_ROUND = 32
# Last unpacker step to the word leaving it
UNPACK_STAGES = 2
# Word out of the unpacker to its write in the scratchpad: butterfly, multipliers, one
# switcher group and the write-back
DATAPATH_PIPE = 8 + 7 + 16 + 3 + 2
# Linear loads into the scratchpad without the datapath (carry)
DIRECT_PIPE = 2
# Store command to its first W beat: read register, scratchpad, packer, one buffered burst
STORE_SETUP = 4 + 3 + 2 + BURST_BEATS
# Between the phases of a sub-job
PHASE_GAP = 16

SUB_TIMES = {
    # MaxLogN: (NTT + INTT phases, measured), single transforms taken as half of it
    16: 33087,
    12: 1777,
}


class LoadShape:
    """Timing of one load through the unpacker, relative to its first beat: the beats' span,
    the last word out of the unpacker, and the release of each round's slot."""

    def __init__(self, beats, span, last_word, releases):
        self.beats = beats
        self.span = span
        self.last_word = last_word
        self.releases = releases

    @property
    def tail(self):
        return self.last_word - self.span


_shapes = {}


def unpack_load(lanes, lane_beats, round_beats, step_bits, steps, hold=0):
    """Cycle simulation of one load in mk_dma_unpack's rules: each lane a window of two
    beats, one lane read a cycle from the gather buffer (round robin, data the next cycle), a
    step once every lane holds its next bits, a head beat freed one step before a step that
    spans two beats (its rest kept in a carry), and a round's slot released when every lane has
    read its beats of it. Rounds take a slot before their reads issue and their beats arrive
    one a cycle, lane by lane, READ_LATENCY after issue. The unpacker starts `hold` cycles
    after the first beat is due."""
    key = (lanes, lane_beats, round_beats, step_bits, steps, hold)
    if key in _shapes:
        return _shapes[key]
    rounds = -(-lane_beats // round_beats)
    held, inflight, requested, arrived, pos = ([0] * lanes for _ in range(5))
    carry = [False] * lanes
    pending = []
    head = issued = released = 0
    releases = []
    returning = None
    rr = done = t = 0
    first = last = last_step = None
    while done < steps:
        while issued < rounds and issued - released < ROUND_SLOTS:
            beats = min(round_beats, lane_beats - issued * round_beats)
            pending += [(lane, t + READ_LATENCY) for lane in range(lanes) for _ in range(beats)]
            issued += 1
        if head < len(pending) and t >= pending[head][1]:
            arrived[pending[head][0]] += 1
            head += 1
            first = t if first is None else first
            last = t
        run = t >= READ_LATENCY + hold
        ready = run and all(held[l] and (carry[l] or pos[l] + step_bits <= BEAT_BITS
                                         or held[l] == 2) for l in range(lanes))
        pick = None
        for k in range(lanes if run else 0):
            l = (rr + k) % lanes
            if held[l] + inflight[l] < 2 and requested[l] < min(lane_beats, arrived[l]):
                pick = l
                break
        if returning is not None:
            inflight[returning] -= 1
            held[returning] += 1
        returning = pick
        if pick is not None:
            requested[pick] += 1
            inflight[pick] += 1
            rr = pick + 1
        if ready:
            done += 1
            last_step = t
            for l in range(lanes):
                pos[l] += step_bits
                if carry[l]:
                    pos[l] -= BEAT_BITS
                    carry[l] = False
                elif pos[l] >= BEAT_BITS:
                    pos[l] -= BEAT_BITS
                    held[l] -= 1
                elif pos[l] + step_bits > BEAT_BITS:
                    held[l] -= 1
                    carry[l] = True
        if released < issued:
            need = min((released + 1) * round_beats, lane_beats)
            if min(requested) >= need:
                released += 1
                releases.append(t - first)
        t += 1
    shape = LoadShape(lanes * lane_beats, last - first + 1, last_step + UNPACK_STAGES - first,
                      releases)
    _shapes[key] = shape
    return shape


def linear_shape(beats, hold=0):
    """Linear loads form each word from two consecutive beats, with no lane rounds. Held beats
    wait in the gather buffer and then go at one word a cycle."""
    return LoadShape(beats, beats, max(beats, hold + beats // 2) + UNPACK_STAGES, [])


def chunk_shape(sp, step, neg_round=POINT_ROUND, hold=0):
    """The unpacker's work for one chunk: one word a step into datapath 0."""
    if step.kind in ("deinterleave", "carry"):
        return linear_shape(beats_of(8 * sp.c), hold)
    if step.kind == "cross_fwd" and step.is_int:
        lane_bytes = sp.rows * step.digit_bits // 8
        return unpack_load(8, beats_of(lane_bytes), WIDE_ROUND, step.digit_bits, sp.rows, hold)
    if step.kind == "cross_fwd" and step.negacyclic:
        rows = sp.c // 8
        return unpack_load(8, rows // 8, neg_round, 64, rows, hold)
    return unpack_load(16, sp.rows // 8, POINT_ROUND, 64, sp.rows, hold)


def sub_load_shape(sp):
    """An ordinary load of N1 points, two words a step into the scratchpad."""
    return unpack_load(16, sp.n1 // 128, POINT_ROUND, 128, sp.n1 // 32)


class Bus:
    def __init__(self, b_latency):
        self.b_latency = b_latency
        self.rd_free = 0
        self.wr_free = 0
        assert READ_LATENCY <= READS_IN_FLIGHT * BURST_BEATS
        assert b_latency + BURST_BEATS <= WRITES_IN_FLIGHT * BURST_BEATS

    def read(self, issue, beats):
        """Issued reads return beats back to back after the latency, in issue order."""
        start = max(issue + READ_LATENCY, self.rd_free)
        self.rd_free = start + beats
        return start, self.rd_free

    def write(self, ready, beats, cycles=0):
        start = max(ready + STORE_SETUP, self.wr_free)
        end = start + max(beats, cycles)
        self.wr_free = end
        return start, end


class Timeline:
    def __init__(self, sp, b_latency, lead=0, neg_round=POINT_ROUND, route_hold=True):
        self.sp = sp
        self.route_hold = route_hold
        # Cycles by which a chunk load may issue its reads before its scratchpad is free
        self.lead = lead
        self.neg_round = neg_round
        self.bus = Bus(b_latency)
        self.spm_free = [0, 0]
        self.next_spm = 0
        self.dp0_free = 0
        self.dp1_free = 0
        # Every write of the last chunk through datapath 0 counted, so the route may turn
        self.route_free = 0
        # Last round slot granted to a chunk load, ahead of the next chunk's first
        self.slot_free = 0
        self.route_wait = 0
        self.written = {}
        self.rows = []

    def ready(self, regions):
        return max([self.written.get(r, 0) for r in regions] + [0])

    def mark(self, regions, t):
        for r in regions:
            self.written[r] = max(self.written.get(r, 0), t)


def beats_of(nbytes):
    return (nbytes + 63) // 64


def regions(name, sp, segment=None):
    if segment is None:
        return [(name, k) for k in range(sp.n2)]
    return [(name, segment)]


def pass_traffic(sp, step):
    """Per chunk: write beats and the cycles the store needs at least."""
    if step.kind == "carry":
        return beats_of(sp.c * step.digit_bits // 8), sp.c // 16
    return beats_of(8 * sp.c), 0


def time_pass(tl, step, reads, writes, name):
    sp = tl.sp
    t_ready = tl.ready(reads)
    through_dp = step.kind != "carry"
    wr_beats, st_cycles = pass_traffic(sp, step)
    first = None
    last_write = 0
    rd_total = 0
    for chunk in range(sp.chunks):
        s = tl.next_spm
        tl.next_spm ^= 1
        # Round slots go to chunk loads in chunk order
        issue = max(tl.spm_free[s] - tl.lead, t_ready, tl.dp0_free, tl.slot_free)
        if first is None:
            first = issue
        beat0 = max(issue + READ_LATENCY, tl.bus.rd_free)
        # The chunk's words enter the unpacker once its scratchpad is free and, through datapath
        # 0, once the previous chunk's writes are counted and the route may turn. Its beats wait
        # in the gather buffer meanwhile, and its later rounds wait for slots.
        entry = max(beat0, tl.spm_free[s])
        if through_dp:
            tl.route_wait += max(0, tl.route_free - entry)
            entry = max(entry, tl.route_free)
        assert tl.spm_free[s] - beat0 <= GATHER_BEATS
        shape = chunk_shape(sp, step, tl.neg_round, entry - beat0)
        tl.bus.read(issue, shape.span)
        last_word = beat0 + shape.last_word
        rounds = len(shape.releases)
        if rounds > ROUND_SLOTS:
            tl.slot_free = beat0 + shape.releases[rounds - 1 - ROUND_SLOTS]
        else:
            tl.slot_free = issue
        rd_total += shape.beats
        written = last_word + (DATAPATH_PIPE if through_dp else DIRECT_PIPE)
        # Without the hold the next chunk would still wait for this one's last word into the
        # datapath, as datapath 0 serves one chunk at a time
        if through_dp:
            tl.route_free = written if tl.route_hold else last_word
        _, store_end = tl.bus.write(written, wr_beats, st_cycles)
        tl.spm_free[s] = store_end
        last_write = store_end
    done = last_write + tl.bus.b_latency
    tl.mark(writes, done)
    tl.rows.append((name, first, done, rd_total, sp.chunks * wr_beats))
    return done


def time_sub_product(tl, k2, a_regions, b_regions, r_regions, name):
    sp = tl.sp
    beats = beats_of(8 * sp.n1)
    shape = sub_load_shape(sp)
    xform = SUB_TIMES[sp.m]
    forward = xform // 2
    inverse = xform - forward
    # B loads into scratchpad 1, which the previous job releases after its forward phase
    b_issue = max(tl.spm_free[1], tl.ready(b_regions))
    a_issue = max(tl.spm_free[0], tl.ready(a_regions))
    first = min(a_issue, b_issue)
    if b_issue <= a_issue:
        b_beat0, _ = tl.bus.read(b_issue, beats)
        a_beat0, _ = tl.bus.read(a_issue, beats)
    else:
        a_beat0, _ = tl.bus.read(a_issue, beats)
        b_beat0, _ = tl.bus.read(b_issue, beats)
    loaded = max(a_beat0, b_beat0) + shape.last_word + DIRECT_PIPE
    start = max(loaded, tl.dp0_free, tl.dp1_free) + PHASE_GAP
    fwd_end = start + forward
    tl.spm_free[1] = fwd_end
    tl.dp1_free = fwd_end
    inv_end = fwd_end + PHASE_GAP + inverse
    tl.dp0_free = inv_end
    _, store_end = tl.bus.write(inv_end, beats)
    tl.spm_free[0] = store_end
    done = store_end + tl.bus.b_latency
    tl.mark(r_regions, done)
    tl.rows.append((name, first, done, 2 * beats, beats))
    # The next chunk pass starts on scratchpad 1, which frees first
    tl.next_spm = 1
    return done


def time_sub_ntt(tl, regions_rw, name):
    sp = tl.sp
    beats = beats_of(8 * sp.n1)
    shape = sub_load_shape(sp)
    xform = SUB_TIMES[sp.m] // 2
    issue = max(tl.spm_free[0], tl.ready(regions_rw))
    beat0, _ = tl.bus.read(issue, beats)
    start = max(beat0 + shape.last_word + DIRECT_PIPE, tl.dp0_free) + PHASE_GAP
    end = start + xform
    tl.dp0_free = end
    _, store_end = tl.bus.write(end, beats)
    tl.spm_free[0] = store_end
    done = store_end + tl.bus.b_latency
    tl.mark(regions_rw, done)
    tl.rows.append((name, issue, done, beats, beats))
    tl.next_spm = 1
    return done


def time_job(sp, op, digit_bits, b_latency, lead=0, neg_round=POINT_ROUND, detail=False,
             route_hold=True):
    """Cycles from the first step's first read to the last write response."""
    tl = Timeline(sp, b_latency, lead, neg_round, route_hold)
    neg = op == "POLY_NEGACYCLIC"
    is_int = op == "INT_MUL"
    if op in ("INT_MUL", "POLY_CYCLIC", "POLY_NEGACYCLIC"):
        fwd = dict(is_int=is_int, digit_bits=digit_bits, negacyclic=neg)
        time_pass(tl, Step("cross_fwd", **fwd), [], regions("R0", sp), "forward cross A")
        time_pass(tl, Step("cross_fwd", **fwd), [], regions("R1", sp), "forward cross B")
        for k2 in range(sp.n2):
            time_sub_product(tl, k2, regions("R0", sp, k2), regions("R1", sp, k2),
                             regions("R0", sp, k2), "sub-product %d" % k2)
        if is_int:
            time_pass(tl, Step("cross_inv"), regions("R0", sp), regions("R1", sp),
                      "inverse cross")
            time_pass(tl, Step("carry", digit_bits=digit_bits), regions("R1", sp),
                      [("result", 0)], "carry")
        else:
            time_pass(tl, Step("cross_inv"), regions("R0", sp), [("result", 0)], "inverse cross")
    elif op == "NTT_FWD":
        time_pass(tl, Step("cross_fwd"), [], regions("R0", sp), "forward cross")
        for k2 in range(sp.n2):
            time_sub_ntt(tl, regions("R0", sp, k2), "sub-NTT %d" % k2)
        time_pass(tl, Step("interleave"), regions("R0", sp), [("result", 0)], "interleave")
    else:
        time_pass(tl, Step("deinterleave"), [], regions("R0", sp), "de-interleave")
        for k2 in range(sp.n2):
            time_sub_ntt(tl, regions("R0", sp, k2), "sub-INTT %d" % k2)
        time_pass(tl, Step("cross_inv"), regions("R0", sp), [("result", 0)], "inverse cross")
    total = max(done for _, _, done, _, _ in tl.rows)
    if detail:
        return total, tl.rows, tl
    return total, tl.rows


def print_job_rows(rows):
    prev = 0
    print("    %-18s %8s %8s %8s %7s %7s" % ("step", "start", "end", "adds", "reads", "writes"))
    for name, first, done, rd, wr in rows:
        span = done - first
        if name.startswith("sub"):
            use = "%7s %7s" % ("-", "-")
        else:
            use = "%6.1f%% %6.1f%%" % (100.0 * rd / span, 100.0 * wr / span)
        print("    %-18s %8d %8d %8d %s" % (name, first, done, done - prev, use))
        prev = done


# ---------------------------------------------------------------------------
# Tables for the documentation

def print_tables(sp):
    print("lane plans at N1=2^%d N2=%d, chunk %d points, chunk 1:" % (sp.m, sp.n2, sp.c))
    dummy = {"cross_fwd": Step("cross_fwd", src=0, src_len=8 * sp.n),
             "cross_fwd neg": Step("cross_fwd", src=0, src_len=8 * sp.n, negacyclic=True),
             "cross_fwd int": Step("cross_fwd", src=0, src_len=sp.n // 2 * 24 // 8, is_int=True,
                                   digit_bits=24),
             "interleave": Step("interleave", src=0, src_len=8 * sp.n)}
    for name, step in dummy.items():
        plan, rows = lane_plan(sp, step, 1)
        cells = []
        for lane in plan:
            cells.append("-" if lane is None else "%d" % lane[0])
        print("  %-14s rows %4d first index per lane: %s" % (name, rows, " ".join(cells)))
    for name, step in (("cross", Step("cross_fwd", dst=0)),
                       ("cross neg", Step("cross_fwd", dst=0, negacyclic=True)),
                       ("interleave", Step("interleave", dst=0)),
                       ("deinterleave", Step("deinterleave", dst=0))):
        runs = store_runs(sp, step, 1)
        print("  %-14s store runs %d, first locs of run 0: %s" %
              (name, len(runs), runs[0][1][:8]))
    print("  forward cross word 0 chunk 1 lane exponents:",
          [x for x, _ in lane_terms(cross_request(sp, False, 1, 0))])
    print("  final factor k2=1 cyclic, loc 1:", final_request(sp, False, 1, 1))
    print("  final factor k2=1 negacyclic, loc 1:", final_request(sp, True, 1, 1))
    if sp.n2 == 4:
        print("  final factor k2=1 negacyclic, pairs form:",
              final_request(sp, True, 1, 1, "pairs"))


# ---------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="N1 = 2^8 only in the data check")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--b-latency", type=int, default=0,
                        help="cycles from the last W beat to its B response")
    parser.add_argument("--tables", action="store_true", help="print lane plans and requests")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    start = time.time()
    fails = sch.Failures()

    # Roots that the plans rely on
    fails.check(SHIFT_OF[sch.root(4)] == 48 and SHIFT_OF[sch.root(8)] == 120
                and SHIFT_OF[sch.root(16)] == 156 and SHIFT_OF[sch.root(32)] == 78,
                "butterfly and table roots")
    fails.check(root_pow(4) == sch.PSI, "new root squared twice is the old one")
    # The lane tables cover x[12:0] and the rest is a rotation of 39 per step of x[18:13]
    fails.check(root_pow(1 << 13) == POW2[39] and shift_of_exp(1 << 12) is None,
                "rotation of 39 per 2^13, none for 2^12")

    # Last-pass placement at the default build's N1, where no data check runs
    for kind in ("mul", "ntti"):
        fails.check(all(base_rule(16, kind, loc) == base
                        for loc, base in placement(16, kind).items()),
                    "N1=2^16 %s last-stage base rule" % kind)

    # Data check of every job type, with the build's chunk size and with chunks of N1/4 as in
    # the default build
    sizes = [(8, None)] if args.quick else [(8, None), (12, None), (12, 10)]
    for m, chunk_log in sizes:
        for split_log in (1, 2):
            sp = Split(m, split_log, chunk_log)
            if args.tables:
                print_tables(sp)
            if chunk_log is None:
                check_final_in_passes(sp, rng, fails)
            for op in JOB_TYPES:
                bits = sch_digit_bits(sp.log_n) if op == "INT_MUL" else None
                run_large(sp, op, rng, fails, bits)
                bits = rng.randrange(8, bits + 1) if bits else None
                run_large(sp, op, rng, fails, bits, short=True)
            if split_log == 2:
                # Odd digit widths, whose lane strides are whole bytes but not whole points
                for bits in (23, 9):
                    run_large(sp, "INT_MUL", rng, fails, bits)
                    run_large(sp, "INT_MUL", rng, fails, bits, short=True)
            if m == 8:
                sp = Split(m, split_log, quarters=True)
                for op in ("INT_MUL", "POLY_CYCLIC", "POLY_NEGACYCLIC", "NTT_FWD"):
                    bits = sch_digit_bits(sp.log_n) if op == "INT_MUL" else None
                    run_large(sp, op, rng, fails, bits)
            print("N1=2^%d N2=%d chunk %d done (%.1f s)" % (m, sp.n2, sp.c, time.time() - start),
                  flush=True)
    print("data check: %d passed, %d failed" % (fails.passed, fails.failed))

    # Lane positions of chunk loads relative to the source, MaxLogN + 6 bits
    for m in (12, 16):
        sp = Split(m, 2)
        widths = [lane_position_bits(sp, Step("cross_fwd", src=0, src_len=8 * sp.n)),
                  lane_position_bits(sp, Step("cross_fwd", src=0, src_len=sp.n // 2 * 28 // 8,
                                              is_int=True, digit_bits=28))]
        fails.check(max(widths) == m + 6, "N1=2^%d lane positions %s bits" % (m, widths))

    cycle_report(args.b_latency)
    print("fstep model: %d passed, %d failed (%.1f s)" %
          (fails.passed, fails.failed, time.time() - start))
    return 1 if fails.failed else 0


def cycle_report(b_latency):
    print("cycle model: read latency %d, B latency %d" % (READ_LATENCY, b_latency))
    print("  unpacker, last beat to last word, beats back to back:")
    for m in (16, 12):
        sp = Split(m, 2)
        for name, step in (("point chunk", Step("cross_fwd")),
                           ("negacyclic chunk", Step("cross_fwd", negacyclic=True)),
                           ("integer chunk b=9", Step("cross_fwd", is_int=True, digit_bits=9)),
                           ("integer chunk b=23", Step("cross_fwd", is_int=True, digit_bits=23))):
            for neg_round in ((POINT_ROUND, WIDE_ROUND) if step.negacyclic else (WIDE_ROUND,)):
                shape = chunk_shape(sp, step, neg_round)
                label = name + (" %d-beat rounds" % neg_round if step.negacyclic else "")
                print("    N1=2^%-2d chunk %5d %-34s beats %4d span %4d tail %4d" %
                      (m, sp.c, label, shape.beats, shape.span, shape.tail))
        shape = sub_load_shape(sp)
        print("    N1=2^%-2d %-46s beats %4d span %4d tail %4d" %
              (m, "sub-job load", shape.beats, shape.span, shape.tail))

    sp = Split(16, 2)
    total, rows, tl = time_job(sp, "INT_MUL", 9, b_latency, detail=True)
    print("  INT_MUL 1,179,648-bit operands, N = 2^18, b = 9, chunks of %d points: %d cycles "
          "(estimated about 345,000)" % (sp.c, total))
    print_job_rows(rows)
    print("    chunk loads held for the route: %d cycles in all, job %d cycles without the hold"
          % (tl.route_wait, time_job(sp, "INT_MUL", 9, b_latency, route_hold=False)[0]))
    total_lead, rows_lead = time_job(sp, "INT_MUL", 9, b_latency, READ_LATENCY)
    print("  the same with chunk reads issued %d cycles before their scratchpad is free: %d"
          % (READ_LATENCY, total_lead))
    print_job_rows(rows_lead)

    print("  chunk size, default build, INT_MUL at 2^18, b = 9:")
    best = None
    for chunk_log in range(10, 17):
        t, _ = time_job(Split(16, 2, chunk_log), "INT_MUL", 9, b_latency)
        best = (t, chunk_log) if best is None or t < best[0] else best
        print("    %6d points (N1/%d): %d cycles" % (1 << chunk_log, 1 << (16 - chunk_log), t))
    print("    fastest %d points, build rule %d" % (1 << best[1], 1 << build_chunk_log(16)))
    print("  chunk size, default build (INT_MUL at b_max with N/2 digits):")
    print("    %-16s %6s %10s %10s %10s" % ("job", "N", "N1/8", "N1/4", "N1/2"))
    for split_log in (1, 2):
        for op in JOB_TYPES:
            bits = sch_digit_bits(16 + split_log) if op == "INT_MUL" else 0
            cells = [time_job(Split(16, split_log, chunk_log), op, bits, b_latency)[0]
                     for chunk_log in (13, 14, 15)]
            print("    %-16s 2^%-4d %10d %10d %10d" % ((op, 16 + split_log) + tuple(cells)))
    print("  chunk size, layout build (INT_MUL at b_max with N/2 digits):")
    print("    %-16s %6s %10s %10s %10s" % ("job", "N", "N1/4", "N1/2", "N1"))
    for split_log in (1, 2):
        for op in JOB_TYPES:
            bits = sch_digit_bits(12 + split_log) if op == "INT_MUL" else 0
            cells = [time_job(Split(12, split_log, chunk_log), op, bits, b_latency)[0]
                     for chunk_log in (10, 11, 12)]
            print("    %-16s 2^%-4d %10d %10d %10d" % ((op, 12 + split_log) + tuple(cells)))
    print("    build rule %d points" % (1 << build_chunk_log(12)))

    print("  every job type, chunks of 16,384 points or N1 (INT_MUL at b_max with N/2 digits):")
    print("    %-16s %6s %10s %12s %12s" % ("job", "N", "cycles", "no route hold",
                                             "32-beat neg"))
    for m in (16, 12):
        for split_log in (1, 2):
            sp = Split(m, split_log)
            for op in JOB_TYPES:
                bits = sch_digit_bits(sp.log_n) if op == "INT_MUL" else 0
                t, _ = time_job(sp, op, bits, b_latency)
                free, _ = time_job(sp, op, bits, b_latency, route_hold=False)
                extra = ""
                if op == "POLY_NEGACYCLIC":
                    extra = "%12d" % time_job(sp, op, bits, b_latency, neg_round=WIDE_ROUND)[0]
                print("    %-16s 2^%-4d %10d %12d %s" % (op, sp.log_n, t, free, extra))


def sch_digit_bits(log_n):
    """Largest legal digit width, N/2 * (2^b - 1)^2 < p."""
    n = 1 << log_n
    b = 28
    while n // 2 * ((1 << b) - 1) ** 2 >= P:
        b -= 1
    return b


if __name__ == "__main__":
    sys.exit(main())
