#!/usr/bin/env python3
"""Transform schedule model: read orders, switcher modes, twiddle requests and store order of
every pass, checked end to end with an ideal butterfly, the scratchpad placement and the
switcher rules, plus a cycle model of the reorder buffer.

Usage: schedule.py [--quick] [--vectors DIR] [--seed N]
"""

import argparse
import os
import random
import sys
import time

P = (1 << 64) - (1 << 32) + 1
PSI = pow(7, (P - 1) >> 17, P)
PSI_ORDER = 1 << 17

# Read to switcher input: SpmStageReadLatency + BuStages + MulModStages
READ_TO_SWR = 4 + 8 + 7
LOAD_TO_SWR = 8 + 7
SWR_LATENCY = 1

KINDS = ("mul", "mulneg", "nttf", "ntti")
# One datapath: operand A's stages, operand B's stages, the fused stage, the inverse
SOLO_KINDS = ("mulsolo", "mulnegsolo")


def root(order):
    return pow(7, (P - 1) // order, P)


def gray(i):
    return i ^ (i >> 1)


def parity(x):
    return bin(x).count("1") & 1


def mask(width):
    return (1 << width) - 1 if width > 0 else 0


class Geometry:
    def __init__(self, m):
        self.m = m
        self.n = 1 << m
        self.width = m - 4
        self.words = self.n >> 4
        self.stages = (m + 3) // 4
        self.sp = m % 4
        self.last_bits = self.sp if self.sp else 4


# ---------------------------------------------------------------------------
# Address maps: loc bit b takes bit map[b] of the counter value

def rotate_map(width, field):
    return [(b - field) % width for b in range(width)]


def store_map(geo, kind):
    """loc bit b of word w (points 16w..16w+15) is w bit map[b]."""
    width, sp = geo.width, geo.sp
    if geo.m < 8:
        return list(range(width))
    if kind in ("mul", "mulneg"):
        return rotate_map(width, 4)
    out = []
    for b in range(width):
        if b < sp:
            out.append(width - 2 * sp + b)
        elif b < width - 4:
            c = (b - sp) >> 2
            out.append(width - sp - 8 - 4 * c + ((b - sp) & 3))
        elif b < width - 4 + sp:
            out.append(b + 4 - sp)
        else:
            out.append(b - 2 * sp)
    return out


def apply_map(value, amap):
    loc = 0
    for b, src in enumerate(amap):
        loc |= ((value >> src) & 1) << b
    return loc


# ---------------------------------------------------------------------------
# Pass list

class Pass:
    def __init__(self, **kw):
        self.__dict__.update(kw)

    def __repr__(self):
        return ("Pass(bu=%s/%d mm=%s swr=%s field=%d tw=%s)" %
                (self.bu_op, self.radix_bits, self.mm, self.swr, self.read_field, self.tw))


def final_natural(geo, forward_structure):
    """Switcher mode of the last pass that leaves words of 16 consecutive points."""
    if geo.m == 4:
        return ("bypass", 4, 0)
    if geo.m == 6:
        return ("xinv", 2, 0) if forward_structure else ("xfwd", 2, 0)
    return ("transpose", 4, geo.width - 4 if forward_structure else 0)


def forward_passes(geo, kind):
    """Forward-structured passes: the multiply's forward phase, NTT_FWD and NTT_INV."""
    out = []
    for v in range(geo.stages):
        last = v == geo.stages - 1
        bu_op = "inv" if kind == "ntti" else "fwd"
        if not last:
            if v == geo.stages - 2 and geo.sp:
                swr = ("xfwd", geo.sp, 0)
            else:
                swr = ("transpose", 4, geo.width - 4 - 4 * v)
            tw = ("power", kind == "ntti", geo.width - 4 * v, 17 - geo.m + 4 * v)
            mm = "factor"
            radix_bits = 4
        else:
            radix_bits = geo.last_bits
            if kind in ("mul", "mulneg"):
                swr = ("bypass", 4, 0)
                tw = None
                mm = "partner"
            elif kind == "nttf":
                swr = final_natural(geo, True)
                tw = None
                mm = "one"
            else:
                swr = final_natural(geo, True)
                tw = ("shift", False, 0, 0, 192 - geo.m, 0)
                mm = "factor"
        out.append(Pass(stage=v, bu_op=bu_op, radix_bits=radix_bits, mm=mm, swr=swr,
                        read_field=swr[2], tw=tw))
    return out


def inverse_passes(geo, negacyclic):
    out = []
    for i in range(geo.stages):
        last = i == geo.stages - 1
        radix_bits = geo.last_bits if i == 0 else 4
        if not last:
            if i == 0:
                field, kwidth = 0, radix_bits
                swr = ("xinv", geo.sp, 0) if geo.sp else ("transpose", 4, 0)
            else:
                field, kwidth = geo.last_bits + 4 * (i - 1), 4
                swr = ("transpose", 4, field)
            tw = ("rho", field, kwidth, radix_bits, 9 - field)
        else:
            swr = final_natural(geo, False)
            if negacyclic:
                tw = ("shift", True, geo.width, 16 - geo.m, 192 - geo.m, 114)
            else:
                tw = ("shift", False, 0, 0, 192 - geo.m, 0)
        out.append(Pass(stage=i, bu_op="inv", radix_bits=radix_bits, mm="factor", swr=swr,
                        read_field=swr[2], tw=tw))
    return out


def read_order(geo, ps):
    amap = rotate_map(geo.width, ps.read_field) if geo.width else []
    return [apply_map(gray(i), amap) for i in range(geo.words)]


def tw_request(ps, loc):
    """Twiddle request of the word at loc: (op, exp, k, radix_bits, shift, step)."""
    tw = ps.tw
    if tw is None:
        return None
    if tw[0] == "power":
        _, neg, jwidth, amount = tw
        exp = ((loc & mask(jwidth)) << amount) % PSI_ORDER
        if neg:
            exp = (-exp) % PSI_ORDER
        return ("power", exp, 0, 4, 0, 0)
    if tw[0] == "rho":
        _, field, kwidth, radix_bits, amount = tw
        k = (loc >> field) & mask(kwidth)
        j = loc & mask(field)
        exp = (-((k * j) << amount)) % PSI_ORDER
        return ("rho", exp, k, radix_bits, 0, 0)
    _, neg, jwidth, amount, shift, step = tw
    exp = ((loc & mask(jwidth)) << amount) % PSI_ORDER
    if neg:
        exp = (-exp) % PSI_ORDER
    return ("shift", exp, 0, 4, shift, step)


def twist_request(geo, j):
    return ("shift", (j << (16 - geo.m)) % PSI_ORDER, 0, 4, 0, 78)


# ---------------------------------------------------------------------------
# Ideal units, written from the request and mode definitions

_pow_cache = {}


def psi_pow(e):
    e %= PSI_ORDER
    v = _pow_cache.get(e)
    if v is None:
        v = pow(PSI, e, P)
        _pow_cache[e] = v
    return v


def factors(req):
    op, exp, k, radix_bits, shift, step = req
    if op == "power":
        base = psi_pow(exp)
        out, acc = [], 1
        for _ in range(16):
            out.append(acc)
            acc = acc * base % P
        return out
    if op == "rho":
        r = 1 << radix_bits
        q = 16 // r
        out = []
        for lane in range(16):
            g, t = lane // r, lane % r
            e = (-q * (k * q + g) * t) % 256
            out.append(psi_pow(exp + 512 * e))
        return out
    base = psi_pow(exp)
    return [base * pow(2, (shift + step * lane) % 192, P) % P for lane in range(16)]


_dft_cache = {}


def dft_matrix(r, inverse):
    key = (r, inverse)
    if key not in _dft_cache:
        w = root(r)
        if inverse:
            w = pow(w, P - 2, P)
        _dft_cache[key] = [[pow(w, n * k % r, P) for n in range(r)] for k in range(r)]
    return _dft_cache[key]


def butterfly(word, op, radix_bits):
    r = 1 << radix_bits
    mat = dft_matrix(r, op == "inv")
    out = [0] * 16
    for g in range(16 // r):
        xs = word[g * r:(g + 1) * r]
        for k in range(r):
            row = mat[k]
            out[g * r + k] = sum(x * c for x, c in zip(xs, row)) % P
    return out


def switch_group(mode, group):
    """group: list of (loc, word) in arrival order. Returns [(loc, word)] in output order q."""
    op, radix_bits, field = mode
    if op == "bypass":
        assert len(group) == 1
        return list(group)
    width = 4 if op == "transpose" else radix_bits
    r = 1 << width
    fmask = mask(width) << field
    assert len(group) == r, "group size"
    base = group[0][0] & ~fmask
    by_value = {}
    for loc, word in group:
        assert loc & ~fmask == base, "group locs differ outside the field"
        value = (loc & fmask) >> field
        assert value not in by_value, "field value twice in a group"
        by_value[value] = word
    out = []
    if op == "transpose":
        for q in range(16):
            out.append((base | (q << field), [by_value[y][q] for y in range(16)]))
    elif op == "xfwd":
        for q in range(r):
            word = [0] * 16
            for g in range(16 // r):
                for t in range(r):
                    word[g * r + t] = by_value[t][q * (16 // r) + g]
            out.append((base | (q << field), word))
    else:
        for t in range(r):
            word = [0] * 16
            for g in range(16 // r):
                for q in range(r):
                    word[q * (16 // r) + g] = by_value[q][g * r + t]
            out.append((base | (t << field), word))
    return out


def group_size(mode):
    op, radix_bits, _ = mode
    if op == "bypass":
        return 1
    return 16 if op == "transpose" else 1 << radix_bits


# ---------------------------------------------------------------------------
# Reference transforms (independent of the schedule)

def ntt_ref(x, inverse=False):
    n = len(x)
    a = list(x)
    j = 0
    for i in range(1, n):
        bit = n >> 1
        while j & bit:
            j ^= bit
            bit >>= 1
        j |= bit
        if i < j:
            a[i], a[j] = a[j], a[i]
    length = 2
    while length <= n:
        w = root(length)
        if inverse:
            w = pow(w, P - 2, P)
        half = length >> 1
        ws = [1] * half
        for i in range(1, half):
            ws[i] = ws[i - 1] * w % P
        for start in range(0, n, length):
            for i in range(half):
                u = a[start + i]
                v = a[start + i + half] * ws[i] % P
                a[start + i] = (u + v) % P
                a[start + i + half] = (u - v) % P
        length <<= 1
    return a


def cyclic_ref(a, b):
    n = len(a)
    fa, fb = ntt_ref(a), ntt_ref(b)
    c = ntt_ref([x * y % P for x, y in zip(fa, fb)], inverse=True)
    ninv = pow(n, P - 2, P)
    return [x * ninv % P for x in c]


def negacyclic_ref(a, b):
    n = len(a)
    psi_n = root(2 * n)
    tw = [pow(psi_n, i, P) for i in range(n)]
    c = cyclic_ref([x * t % P for x, t in zip(a, tw)], [x * t % P for x, t in zip(b, tw)])
    inv = pow(psi_n, P - 2, P)
    return [x * pow(inv, i, P) % P for i, x in enumerate(c)]


def negacyclic_point(a, b, idx):
    n = len(a)
    acc = 0
    for i in range(n):
        j = (idx - i) % n
        term = a[i] * b[j]
        acc += -term if i + j >= n else term
    return acc % P


# ---------------------------------------------------------------------------
# Scratchpad and pass execution

class Failures:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, cond, what):
        if cond:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL:", what)


def load(geo, points, twist):
    mem = {}
    for j in range(geo.words):
        word = [points[lane * geo.words + j] for lane in range(16)]
        if twist:
            fac = factors(twist_request(geo, j))
            word = [x * f % P for x, f in zip(word, fac)]
        mem[j] = word
    return mem


def run_pass(geo, ps, mems, fails, tag, partner=None, target=None):
    """Runs one stage pass on mems[0] (and the partner scratchpad for the fused product), writing
    into target, or mems[0] when target is None."""
    order = read_order(geo, ps)
    fails.check(sorted(order) == list(range(geo.words)), "%s read order not a permutation" % tag)
    size = group_size(ps.swr)
    written = {}
    group = []
    for loc in order:
        word = butterfly(mems[0][loc], ps.bu_op, ps.radix_bits)
        if ps.mm == "partner":
            other = butterfly(partner[loc], ps.bu_op, ps.radix_bits)
            word = [x * y % P for x, y in zip(word, other)]
        elif ps.mm == "delayed":
            word = [x * y % P for x, y in zip(word, partner[loc])]
        elif ps.mm == "factor":
            fac = factors(tw_request(ps, loc))
            word = [x * f % P for x, f in zip(word, fac)]
        group.append((loc, word))
        if len(group) == size:
            for out_loc, out_word in switch_group(ps.swr, group):
                if out_loc in written:
                    fails.check(False, "%s loc %d written twice" % (tag, out_loc))
                written[out_loc] = out_word
            group = []
    fails.check(not group and len(written) == geo.words, "%s writes incomplete" % tag)
    (mems[0] if target is None else target).update(written)


def store(geo, mem, kind):
    amap = store_map(geo, kind)
    out = []
    for w in range(geo.words):
        out.extend(mem[apply_map(w, amap)])
    return out


def job_passes(geo, kind):
    if kind in ("mul", "mulneg"):
        return forward_passes(geo, kind) + inverse_passes(geo, kind == "mulneg")
    return forward_passes(geo, kind)


def solo_passes(geo, kind):
    """One datapath: A's last stage multiplies by one, and B's last stage takes A's word from the
    butterfly's side path and writes the product into scratchpad 0."""
    last = forward_passes(geo, kind)[-1]
    return (Pass(**dict(last.__dict__, mm="one")), Pass(**dict(last.__dict__, mm="delayed")))


def run_job(geo, kind, a, b=None, solo=False):
    fails = Failures()
    if kind in ("mul", "mulneg"):
        twist = kind == "mulneg"
        mem_a, mem_b = load(geo, a, twist), load(geo, b, twist)
        fwd = forward_passes(geo, kind)
        if solo:
            last_a, fused = solo_passes(geo, kind)
            for ps in fwd[:-1] + [last_a]:
                run_pass(geo, ps, [mem_a], fails, "%s m=%d solo fwd%d A" % (kind, geo.m, ps.stage))
            for ps in fwd[:-1]:
                run_pass(geo, ps, [mem_b], fails, "%s m=%d solo fwd%d B" % (kind, geo.m, ps.stage))
            run_pass(geo, fused, [mem_b], fails, "%s m=%d solo fused" % (kind, geo.m),
                     partner=mem_a, target=mem_a)
        else:
            for ps in fwd[:-1]:
                run_pass(geo, ps, [mem_a], fails, "%s m=%d fwd%d A" % (kind, geo.m, ps.stage))
                run_pass(geo, ps, [mem_b], fails, "%s m=%d fwd%d B" % (kind, geo.m, ps.stage))
            run_pass(geo, fwd[-1], [mem_a], fails, "%s m=%d fused" % (kind, geo.m),
                     partner=mem_b)
        for ps in inverse_passes(geo, twist):
            run_pass(geo, ps, [mem_a], fails, "%s m=%d inv%d" % (kind, geo.m, ps.stage))
        return store(geo, mem_a, kind), fails
    mem = load(geo, a, False)
    for ps in forward_passes(geo, kind):
        run_pass(geo, ps, [mem], fails, "%s m=%d st%d" % (kind, geo.m, ps.stage))
    return store(geo, mem, kind), fails


# ---------------------------------------------------------------------------
# Cycle model of reads, switcher and reorder buffer

def bank_model(geo, ps, stall_rate, rng, latency=READ_TO_SWR + SWR_LATENCY, reverse=False,
               writes=True):
    """Returns (max words held, max hold cycles, conflicts) for one pass. The switcher emits a
    group's words from one cycle after its last input, in ascending or descending order."""
    order = read_order(geo, ps)
    read_at = {}
    cycle = 0
    for loc in order:
        while stall_rate and rng.random() < stall_rate:
            cycle += 1
        read_at[cycle] = loc
        cycle += 1
    last_read = cycle - 1
    if not writes:
        return 0, 0, 0
    size = group_size(ps.swr)
    arrivals = []
    group, busy_until = [], -1
    for t in sorted(read_at):
        loc = read_at[t]
        group.append(loc)
        if len(group) == size:
            ready = t + latency
            outs = [o for o, _ in switch_group(ps.swr, [(x, [0] * 16) for x in group])] \
                if ps.swr[0] != "bypass" else group
            if reverse:
                outs.reverse()
            for loc_out in outs:
                slot = max(ready, busy_until + 1)
                arrivals.append((slot, loc_out))
                busy_until = slot
                ready = slot + 1
            group = []
    arrivals.sort()
    queue = []
    held_max, hold_max, conflicts = 0, 0, 0
    idx = 0
    t = arrivals[0][0]
    written = set()
    while idx < len(arrivals) or queue:
        while idx < len(arrivals) and arrivals[idx][0] == t:
            queue.append((t, arrivals[idx][1]))
            idx += 1
        rd_bank = parity(read_at[t]) if t in read_at else None
        for n, (since, loc) in enumerate(queue):
            if parity(loc) != rd_bank:
                hold_max = max(hold_max, t - since)
                if loc in written:
                    conflicts += 1
                written.add(loc)
                del queue[n]
                break
        held_max = max(held_max, len(queue))
        t += 1
    if len(written) != geo.words or t <= last_read:
        conflicts += 1
    return held_max, hold_max, conflicts


# ---------------------------------------------------------------------------
# Vector files for the testbench

def req_hex(req):
    """Packed mk_pkg::tw_req_t: op[3] exp[19] k[4] radix[2] shift[8] step[8] and the
    five zero bits of the large-job fields. The request counts its exponent in
    psi' = psi^(1/4), so exp goes in four times over."""
    ops = {"power": 0, "rho": 1, "shift": 2}
    op, exp, k, radix_bits, shift, step = req
    value = ops[op]
    value = (value << 19) | (4 * exp)
    value = (value << 4) | k
    value = (value << 2) | (radix_bits - 1)
    value = (value << 8) | shift
    value = (value << 8) | step
    value = value << 5
    return "%013x" % value


def mode_fields(ps):
    bu_ops = {"fwd": 1, "inv": 2}
    mm = {"factor": 0, "one": 1, "partner": 2, "delayed": 3}
    swr_ops = {"bypass": 0, "transpose": 1, "xfwd": 2, "xinv": 3}
    op, radix_bits, field = ps.swr
    swr_radix = 3 if op in ("bypass", "transpose") else radix_bits - 1
    return (bu_ops[ps.bu_op], ps.radix_bits - 1, mm[ps.mm], swr_ops[op], swr_radix, field)


def vector_passes(geo, kind):
    if kind in SOLO_KINDS:
        base = kind[:-len("solo")]
        fwd = forward_passes(geo, base)
        last_a, fused = solo_passes(geo, base)
        return fwd[:-1] + [last_a] + fwd[:-1] + [fused] + inverse_passes(geo, base == "mulneg")
    return job_passes(geo, kind)


def write_vectors(geo, kind, path):
    base = kind[:-len("solo")] if kind in SOLO_KINDS else kind
    with open(path, "w") as f:
        if base == "mulneg":
            f.write("L %x\n" % geo.words)
            for j in range(geo.words):
                f.write("T %s\n" % req_hex(twist_request(geo, j)))
        for ps in vector_passes(geo, kind):
            order = read_order(geo, ps)
            f.write("P %x %x %x %x %x %x %x\n" % ((ps.tw is not None,) + mode_fields(ps)))
            for loc in order:
                req = tw_request(ps, loc)
                f.write("R %x %s\n" % (loc, req_hex(req) if req else "0"))
        f.write("S %x\n" % geo.words)
        amap = store_map(geo, base)
        for w in range(geo.words):
            f.write("W %x\n" % apply_map(w, amap))


def write_data(geo, kind, path, rng):
    """Input points and the expected result, one hex value a line."""
    a = [rng.randrange(P) for _ in range(geo.n)]
    b = [rng.randrange(P) for _ in range(geo.n)]
    if kind in ("mul", "mulsolo"):
        c = cyclic_ref(a, b)
    elif kind in ("mulneg", "mulnegsolo"):
        c = negacyclic_ref(a, b)
    elif kind == "nttf":
        c = ntt_ref(a)
    else:
        ninv = pow(geo.n, P - 2, P)
        c = [x * ninv % P for x in ntt_ref(a, inverse=True)]
    with open(path, "w") as f:
        for x in a + b + c:
            f.write("%016x\n" % x)


# ---------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true", help="sizes up to 4096 only")
    parser.add_argument("--vectors", help="write testbench vectors into this folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    assert PSI == 0xABD0A6E8AA3D8A0E
    sizes = [4, 6] + list(range(8, 13 if args.quick else 17))
    total = Failures()
    depth_rows = []
    start = time.time()

    for m in sizes:
        geo = Geometry(m)
        n = geo.n

        # Exact results
        a = [rng.randrange(P) for _ in range(n)]
        b = [rng.randrange(P) for _ in range(n)]
        out, fails = run_job(geo, "mul", a, b)
        total.passed += fails.passed
        total.failed += fails.failed
        total.check(out == cyclic_ref(a, b), "m=%d cyclic convolution" % m)

        out, fails = run_job(geo, "mulneg", a, b)
        total.passed += fails.passed
        total.failed += fails.failed
        ref = negacyclic_ref(a, b)
        total.check(out == ref, "m=%d negacyclic convolution" % m)

        # One datapath, the operands one after the other
        for kind, expected in (("mul", cyclic_ref(a, b)), ("mulneg", ref)):
            out, fails = run_job(geo, kind, a, b, solo=True)
            total.passed += fails.passed
            total.failed += fails.failed
            total.check(out == expected, "m=%d %s on one datapath" % (m, kind))
        for idx in (0, n - 1, rng.randrange(n)):
            total.check(out[idx] == negacyclic_point(a, b, idx),
                        "m=%d negacyclic point %d (direct sum)" % (m, idx))

        fwd, fails = run_job(geo, "nttf", a)
        total.passed += fails.passed
        total.failed += fails.failed
        total.check(fwd == ntt_ref(a), "m=%d NTT_FWD natural order" % m)
        omega = root(n)
        for idx in (1, rng.randrange(n)):
            direct = sum(x * pow(omega, i * idx % n, P) for i, x in enumerate(a)) % P
            total.check(fwd[idx] == direct, "m=%d NTT_FWD point %d (direct sum)" % (m, idx))

        back, fails = run_job(geo, "ntti", fwd)
        total.passed += fails.passed
        total.failed += fails.failed
        total.check(back == a, "m=%d INTT(NTT(x)) = x" % m)
        ninv = pow(n, P - 2, P)
        total.check(back == [x * ninv % P for x in ntt_ref(fwd, inverse=True)],
                    "m=%d NTT_INV natural order" % m)

        # Reorder buffer depth, in-order reads and reads with random stalls
        worst = [0, 0, 0]
        for kind in ("mul", "nttf", "ntti"):
            for ps in job_passes(geo, kind):
                for rate in (0.0, 0.1, 0.3):
                    for latency in range(READ_TO_SWR + SWR_LATENCY, READ_TO_SWR + 21):
                        held, hold, conflicts = bank_model(geo, ps, rate, rng, latency,
                                                           latency & 1 == 1)
                        total.check(conflicts == 0,
                                    "m=%d %s pass %d bank model" % (m, kind, ps.stage))
                        idx = 0 if rate == 0.0 else 1
                        worst[idx] = max(worst[idx], held)
                        worst[2] = max(worst[2], hold)
        depth_rows.append((n, worst[0], worst[1], worst[2]))

        if args.vectors:
            os.makedirs(args.vectors, exist_ok=True)
            for kind in KINDS + SOLO_KINDS:
                write_vectors(geo, kind, os.path.join(args.vectors, "seq_%d_%s.txt" % (m, kind)))
                if m <= 11:
                    write_data(geo, kind, os.path.join(args.vectors, "data_%d_%s.txt" % (m, kind)),
                               rng)
        print("m=%2d done (%.1f s)" % (m, time.time() - start), flush=True)

    print("reorder buffer: N, words held (no stalls), words held (random stalls), longest hold")
    for row in depth_rows:
        print("  %6d %3d %3d %3d" % row)
    print("schedule: %d passed, %d failed" % (total.passed, total.failed))
    return 1 if total.failed else 0


if __name__ == "__main__":
    sys.exit(main())
