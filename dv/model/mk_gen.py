#!/usr/bin/env python3
"""Writes the command and memory files of the top-level tests.

Usage: mk_gen.py OUT_DIR [--build=NAME=VALUE ...] [TEST ...]   (all tests when none is named)

--build gives a build parameter of the engine under the model's name
(num_datapaths, carry_support, max_log_n).

Each test gets OUT_DIR/TEST/cmd.hex (commands of six 64-bit words) and
OUT_DIR/TEST/stage.hex (bytes that LOAD and CHECK commands refer to).
"""

import dataclasses
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mk_model as m  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

# Commands, as tb_top decodes them
END, WR32, RD32, POLL, POLL_GE, LOAD, CHECK, ALLOW, ALLOW_CLEAR = range(9)
ERR_RANGE, WAIT, CFG, RESET, IRQ_EXPECT, WAIT_TRAFFIC, RESET_ACCESS = range(9, 16)
FLIP, ERR_CLEAR, BUDGET = 16, 17, 18
RD32_GE, MEM_GE, SKIP_UNLESS, ARM, WAIT_BEATS, FLIP_ALL, PERF, NO_STORE, BYTE_IN = range(19, 28)
WAIT_COMPUTE, IN_COMPUTE, WORD_IN, WAIT_STORE, WAIT_RECORD, COMPARE, CHECK_EITHER = range(28, 35)
FETCH_LOG, FETCH_CHECK, ACCESS_PAIR, FETCH_BOUND, LITE_RESET, IRQ_WATCH, IRQ_SEEN, IRQ_TALLY, FETCH_SPAN = range(35, 44)
FETCH_QUIET, SWEEP_TALLY, FETCH_RUN, SKIP_UNLESS_FETCHED, SWEEP_READ, RESET_HELD = range(44, 50)
ORDER_MARK, SWEEP_ORDER, SKIP_UNLESS_STEP, ACCESS_SAME = range(50, 54)
SKIP_UNLESS_REG, SWEEP, STEP, BUS_IDLE, PERF_REGION, WAIT_REGION, READ_ALLOW = range(54, 61)
WATCH, WATCH_ABORT, WATCH_ANCHOR, WAIT_ANCHOR, WATCH_CHECK, WATCH_TALLY, OVERLAP = range(61, 68)
FETCH_WAIT, FETCH_WITHIN = range(68, 70)
STOP_CLEAR, STOP_RANGE, STOP_ABORT, STOP_CHECK, READ_MIX = range(70, 75)

# Modes of STOP_CHECK, as a mask
STOP_ABORTED, STOP_READ_ERROR, STOP_WRITE_ERROR = 1, 2, 4

# Operations of SWEEP
SWEEP_START, SWEEP_ORIGIN, SWEEP_MARK, SWEEP_OUTCOME, SWEEP_COUNT, SWEEP_FIXED = range(6)

# Measurements
PERF_DOORBELL, PERF_PHASES, PERF_READ, PERF_STORE, PERF_LARGE = range(5)

# Error range kinds
RD_SLVERR, RD_DECERR, WR_SLVERR, WR_DECERR, RD_FORBIDDEN = 1, 2, 3, 4, 5

# Memory model settings
(RD_LATENCY, RD_JITTER, AR_STALL, AW_STALL, W_STALL, R_GAP, B_GAP, B_LATENCY,
 COMMIT_AT_B, INTERLEAVE, LITE_DELAY, WRITE_STROBE, B_JITTER, OLDEST_FIRST,
 W_PERIOD, W_HOLD, B_PERIOD, B_HOLD, R_PERIOD, R_HOLD) = range(20)

# Registers
ID, VERSION, CAPABILITY, ECC_COUNT = 0x000, 0x004, 0x008, 0x00C
SQ_BASE_LO, SQ_BASE_HI, SQ_SIZE, SQ_TAIL, SQ_HEAD = 0x00, 0x04, 0x08, 0x0C, 0x10
CQ_BASE_LO, CQ_BASE_HI, CQ_SIZE, CQ_HEAD, CQ_TAIL = 0x14, 0x18, 0x1C, 0x20, 0x24
CONTROL, STATUS, IRQ_STATUS, IRQ_ENABLE, CPL_ERROR, ABORT = 0x28, 0x2C, 0x30, 0x34, 0x38, 0x3C


def capability(build):
    return build.num_datapaths | build.carry_support << 4 | build.max_log_n << 8 | 4 << 16


# Statuses of a large job that ran some of its steps
LARGE_RUN_STATUSES = (m.OK, m.READ_ERROR, m.NONCANONICAL, m.WRITE_ERROR)

FORBIDDEN_BASE = 0x7000_0000
STAGE_BYTES = 1 << 23
MAX_COMMANDS = 1 << 18
TOP = 1 << 48


def qreg(q, offset):
    return 0x100 + 0x40 * q + offset


def read_case(name):
    values = {}
    path = os.path.join(CASES, name + ".txt")
    if os.path.exists(path):
        for line in open(path):
            if ":" in line:
                key, value = line.split(":", 1)
                values[key.strip()] = value.split()
    return values


class Queue:
    def __init__(self, q, sq_base, sq_log, cq_base, cq_log):
        self.q, self.sq_base, self.sq_log = q, sq_base, sq_log
        self.cq_base, self.cq_log = cq_base, cq_log
        self.sq_tail = self.cq_tail = 0
        self.phase = 1
        self.irq = 0
        self.unchecked = []


class Scenario:
    def __init__(self, name, seed, build=m.Build()):
        self.name = name
        self.build = build
        self.rng = random.Random(seed)
        self.cmds = []
        self.stage = bytearray()
        self.mem = m.Memory()
        self.read_errors = []
        self.write_errors = []
        self.queues = {}
        self.next_buffer = 0x10_0000
        self.undefined = []
        self.log = []
        self.shared = {}
        self.readable = set()

    # Raw commands
    def cmd(self, op, *args):
        self.cmds.append((op,) + tuple(args) + (0,) * (5 - len(args)))

    def staged(self, data, share=False):
        if share and bytes(data) in self.shared:
            return self.shared[bytes(data)]
        offset = len(self.stage)
        self.stage += data
        if share:
            self.shared[bytes(data)] = offset
        return offset

    def load(self, addr, data, share=False):
        self.mem.write(addr, data)
        self.cmd(LOAD, addr, self.staged(data, share), len(data))

    def fill(self, addr, length, block):
        """Loads length bytes of a repeated block, staged once."""
        for start in range(0, length, len(block)):
            self.load(addr + start, block[:length - start], share=True)

    def check_bytes(self, addr, data, share=False):
        self.cmd(CHECK, addr, self.staged(data, share), len(data))

    def check(self, addr, length):
        self.check_bytes(addr, self.mem.read(addr, length))

    def wr32(self, addr, value):
        self.cmd(WR32, addr, value)

    def rd32(self, addr, value, mask=0xFFFF_FFFF):
        self.cmd(RD32, addr, value, mask)

    def poll(self, addr, value, mask=0xFFFF_FFFF):
        self.cmd(POLL, addr, value, mask)

    def cfg(self, **settings):
        for key, value in settings.items():
            self.cmd(CFG, globals()[key.upper()], value)

    def allow_read(self, addr, length):
        """Opens the lines of a range to reads for the rest of the test."""
        if (addr, length) not in self.readable:
            self.readable.add((addr, length))
            self.cmd(READ_ALLOW, addr, length)

    def allow_job_reads(self, d):
        """Operands, and the scratch area of a large job, of a descriptor that passes its checks."""
        if d is None or m.check(d, self.build) != m.OK:
            return
        for addr, length in m.operand_ranges(d):
            self.allow_read(addr, length)
        if m.is_large(d, self.build):
            self.allow_read(d.scratch_addr, m.scratch_size(d))

    def error_range(self, addr, length, kind):
        self.cmd(ERR_RANGE, addr, length, kind)
        if kind in (RD_SLVERR, RD_DECERR):
            self.read_errors.append((addr, addr + length))
        elif kind in (WR_SLVERR, WR_DECERR):
            self.write_errors.append((addr, addr + length))

    # Buffers
    def buffer(self, length, offset=0):
        addr = self.next_buffer + offset
        self.next_buffer += (offset + length + 4096 + 4095) // 4096 * 4096
        return addr

    def operand(self, data, offset=0):
        addr = self.buffer(len(data), offset)
        self.load(addr, data)
        return addr

    def result_buffer(self, length, offset=0):
        addr = self.buffer(length + 64, offset + 64)
        self.load(addr - 64, self.rng.randbytes(length + 128))
        return addr

    def points(self, count, top=m.P):
        return b"".join(self.rng.randrange(top).to_bytes(8, "little") for _ in range(count))

    # Queues
    def setup_queue(self, q, sq_log=4, cq_log=4, weight=1, irq_enable=0, sq_base=None, cq_base=None):
        sq_base = self.buffer(64 << sq_log) if sq_base is None else sq_base
        cq_base = self.buffer(16 << cq_log) if cq_base is None else cq_base
        self.load(sq_base, bytes(64 << sq_log))
        self.load(cq_base, b"\xee" * (16 << cq_log))
        self.cmd(ALLOW, cq_base, 16 << cq_log)
        self.allow_read(sq_base, 64 << sq_log)
        self.queues[q] = Queue(q, sq_base, sq_log, cq_base, cq_log)
        for offset, value in [(SQ_BASE_LO, sq_base & 0xFFFF_FFFF), (SQ_BASE_HI, sq_base >> 32),
                              (SQ_SIZE, sq_log), (CQ_BASE_LO, cq_base & 0xFFFF_FFFF),
                              (CQ_BASE_HI, cq_base >> 32), (CQ_SIZE, cq_log),
                              (IRQ_ENABLE, irq_enable), (CONTROL, 1 | (weight - 1) << 8)]:
            self.wr32(qreg(q, offset), value)
        self.rd32(qreg(q, STATUS), 1, 0x703)
        self.rd32(qreg(q, CQ_TAIL), 1 << 16)

    def submit(self, q, descs, doorbell=True):
        queue = self.queues[q]
        for desc in descs:
            raw = desc.pack() if isinstance(desc, m.Desc) else desc
            slot = queue.sq_base + 64 * queue.sq_tail
            self.load(slot, raw)
            fetched = None if self.overlaps(self.read_errors, slot, slot + 64) else raw
            d, status, writes = m.run_job(fetched, self.mem, self.build, read_error=self.read_error,
                                          write_error=self.write_error)
            self.allow_job_reads(d)
            for addr, data in writes.items():
                self.mem.write(addr, data)
            result_kind = "result"
            if d is not None and m.is_large(d, self.build) and status in LARGE_RUN_STATUSES:
                result_kind = self.large_submitted(queue, d, status)
            if status in (m.OK, m.WRITE_ERROR) and result_kind:
                r_addr, length = m.result_range(d)
                self.cmd(ALLOW, r_addr, length)
                if status == m.WRITE_ERROR:
                    self.undefined.append((r_addr, r_addr + length))
                queue.unchecked.append((result_kind, r_addr, length))
            self.log.append(f"queue {q} sq {queue.sq_tail} cq {queue.cq_tail} phase {queue.phase} "
                            f"tag {0 if d is None else d.tag:#x} status {status}\n")
            cq_slot = queue.cq_base + 16 * queue.cq_tail
            self.mem.write(cq_slot, m.completion(d, queue.sq_tail, status, queue.phase))
            queue.unchecked.append(("record", cq_slot, 16))
            if m.irq_raised(d, status):
                queue.irq |= 1
            queue.cq_tail = (queue.cq_tail + 1) % (1 << queue.cq_log)
            queue.phase ^= queue.cq_tail == 0
            queue.sq_tail = (queue.sq_tail + 1) % (1 << queue.sq_log)
        if doorbell:
            self.wr32(qreg(q, SQ_TAIL), queue.sq_tail)

    def large_submitted(self, queue, d, status):
        """Scratch and guards of a large job that passed its checks, and how its result is checked.

        Returns the kind of check of a result that the job writes, or None
        where a step failed. A failure before the last step leaves the result
        range unwritten, so it must keep its contents, and a failure in the
        last step leaves it undefined.
        """
        size = m.scratch_size(d)
        self.cmd(ALLOW, d.scratch_addr, size)
        self.undefined.append((d.scratch_addr, d.scratch_addr + size))
        # A large job reads only lines that hold bytes of its operands or its
        # area, so the lines on either side of them fail the test when read
        for addr, length in m.operand_ranges(d) + [(d.scratch_addr, size)]:
            lo, hi = m.lines_of(addr, length)
            for line in (lo - m.BEAT, hi):
                if 0 <= line < TOP:
                    self.error_range(line, m.BEAT, RD_FORBIDDEN)
        if d.scratch_addr >= 64:
            queue.unchecked.append(("bytes", d.scratch_addr - 64, 64))
        if d.scratch_addr + size + 64 <= TOP:
            queue.unchecked.append(("bytes", d.scratch_addr + size, 64))
        kind = "shared_result" if m.result_range(d)[1] >= 1 << 20 else "result"
        if status == m.OK:
            return kind
        steps = m.large_steps(d, self.build)
        _, failed = m.large_outcome(d, self.mem, self.build, self.read_error, self.write_error)
        r_addr, length = m.result_range(d)
        if failed == len(steps) - 1:
            self.cmd(ALLOW, r_addr, length)
            self.undefined.append((r_addr, r_addr + length))
        else:
            queue.unchecked.append(("result", r_addr, length))
        return None

    def cq_tail_value(self, q):
        queue = self.queues[q]
        return queue.cq_tail | queue.phase << 16

    def wait_done(self, q, check=True, consume=True):
        queue = self.queues[q]
        self.poll(qreg(q, CQ_TAIL), self.cq_tail_value(q), 0x1FFFF)
        if check:
            self.check_queue(q)
        self.rd32(qreg(q, SQ_HEAD), queue.sq_tail, 0xFFFF)
        if consume:
            self.wr32(qreg(q, CQ_HEAD), queue.cq_tail)

    def check_queue(self, q):
        queue = self.queues[q]
        for kind, addr, length in queue.unchecked:
            if kind in ("record", "bytes"):
                self.check(addr, length)
            elif self.overlaps(self.undefined, addr, addr + length):
                pass
            elif kind == "shared_result":
                self.check(addr - 64, 64)
                self.check_bytes(addr, self.mem.read(addr, length), share=True)
                self.check(addr + length, 64)
            else:
                self.check(addr - 64, length + 128)
        queue.unchecked = []

    @staticmethod
    def overlaps(ranges, lo, hi):
        return any(lo < end and start < hi for start, end in ranges)

    def read_error(self, lo, hi):
        return self.overlaps(self.read_errors, lo, hi)

    def write_error(self, lo, hi):
        return self.overlaps(self.write_errors, lo, hi)

    # Jobs
    def int_mul(self, log_n, bits, a, b, tag, flags=0, offsets=(0, 0, 0)):
        a_addr = self.operand(a, offsets[0])
        b_addr = self.operand(b, offsets[1])
        r_addr = self.result_buffer(len(a) + len(b), offsets[2])
        return m.Desc(m.INT_MUL, flags, log_n, bits, tag, a_addr, b_addr, r_addr, len(a), len(b))

    def point_job(self, opcode, log_n, a, b, tag, flags=0):
        a_addr = self.operand(a, 8 * self.rng.randrange(8))
        b_addr = self.operand(b, 8 * self.rng.randrange(8)) if b else 0
        r_addr = self.result_buffer(8 << log_n, 8 * self.rng.randrange(8))
        return m.Desc(opcode, flags, log_n, 0, tag, a_addr, b_addr, r_addr, len(a), len(b) if b else 0)

    def product(self, log_n, bits, tag, flags=0, full_size=True):
        """Random INT_MUL, or a cyclic product in a build without carry resolution."""
        if self.build.carry_support and not full_size:
            return self.random_int_mul(log_n, bits, tag, flags)
        if self.build.carry_support:
            full = (1 << (log_n - 1)) * bits // 8
            return self.int_mul(log_n, bits, self.rng.randbytes(full), self.rng.randbytes(full), tag, flags,
                                (3, 5, 7))
        n = 1 << log_n
        return self.point_job(m.POLY_CYCLIC, log_n, self.points(n), self.points(n), tag, flags)

    def random_int_mul(self, log_n, bits, tag, flags=0):
        full = (1 << (log_n - 1)) * bits // 8
        a = self.rng.randbytes(self.rng.randint(1, full))
        b = self.rng.randbytes(self.rng.randint(1, full))
        offsets = [self.rng.randrange(1, 64, 2) for _ in range(3)]
        return self.int_mul(log_n, bits, a, b, tag, flags, offsets)

    def perf(self, kind, name, target, figure=0):
        raw = name.encode().ljust(16, b"\0")
        self.cmd(PERF, kind, int.from_bytes(raw[:8], "little"), int.from_bytes(raw[8:16], "little"), target,
                 figure)

    def last_record(self, q):
        """Address and expected bytes of the newest record of queue q."""
        queue = self.queues[q]
        slot = queue.cq_base + 16 * ((queue.cq_tail - 1) % (1 << queue.cq_log))
        return slot, self.mem.read(slot, 16)

    def expect_status(self, q, statuses, result_defined=False):
        """Replaces the newest job's expected record by one of several statuses.

        The result is checked only where the record says OK.
        """
        queue = self.queues[q]
        slot, record = self.last_record(q)
        queue.unchecked.remove(("record", slot, 16))
        results = [entry for entry in queue.unchecked if entry[0] == "result"]
        result = results[-1] if results and not result_defined else None
        if result:
            queue.unchecked.remove(result)
        queue.deferred = getattr(queue, "deferred", []) + [(slot, record, statuses, result)]

    def check_deferred(self, q):
        queue = self.queues[q]
        for slot, record, statuses, result in getattr(queue, "deferred", []):
            self.check_bytes(slot, record[:6])
            self.check_bytes(slot + 7, record[7:8])
            self.check_bytes(slot + 12, record[12:16])
            self.cmd(BYTE_IN, slot + 6, statuses[0], statuses[-1])
            if result and m.OK in statuses:
                _, addr, length = result
                self.cmd(SKIP_UNLESS, slot + 6, m.OK)
                self.check(addr - 64, length + 128)
        queue.deferred = []

    def drop_jobs(self, q):
        """Forgets the pending jobs of queue q, which a reset drops without a record."""
        queue = self.queues[q]
        for kind, addr, length in queue.unchecked:
            if kind == "record":
                self.mem.write(addr, b"\xee" * 16)
        queue.unchecked = [entry for entry in queue.unchecked if entry[0] == "record"]

    def operand_beats(self, desc):
        return sum((hi - lo) // m.BEAT for lo, hi in (m.lines_of(a, n) for a, n in m.operand_ranges(desc)))

    def finish(self, out_dir):
        if len(self.stage) > STAGE_BYTES:
            sys.exit(f"mk_gen: {self.name} stages {len(self.stage)} bytes, tb_top holds {STAGE_BYTES}")
        if len(self.cmds) >= MAX_COMMANDS:
            sys.exit(f"mk_gen: {self.name} has {len(self.cmds)} commands, tb_top holds {MAX_COMMANDS - 1}")
        self.cmd(END)
        folder = os.path.join(out_dir, self.name)
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "cmd.hex"), "w") as f:
            for command in self.cmds:
                f.write("".join(f"{word:016x}\n" for word in command))
        with open(os.path.join(folder, "stage.hex"), "w") as f:
            f.write("\n".join(f"{byte:02x}" for byte in self.stage or b"\0") + "\n")
        with open(os.path.join(folder, "jobs.txt"), "w") as f:
            f.write("".join(self.log))


# Tests

def test_regs(s):
    for addr, value in [(ID, 0x4D4B4E54), (VERSION, 0x00010000), (CAPABILITY, capability(s.build)),
                        (ECC_COUNT, 0), (0x040, 0), (0x0FC, 0), (0x200, 0), (0xFFC, 0)]:
        s.rd32(addr, value)
    s.wr32(0x040, 0x1234_5678)
    s.rd32(0x040, 0)
    s.wr32(ID, 0)
    s.rd32(ID | 3, 0x4D4B4E54)
    for q in range(4):
        for offset in (SQ_BASE_LO, SQ_SIZE, SQ_TAIL, SQ_HEAD, CQ_TAIL, CONTROL, STATUS,
                       IRQ_STATUS, IRQ_ENABLE, CPL_ERROR, ABORT):
            s.rd32(qreg(q, offset), 0)
    s.wr32(qreg(1, SQ_BASE_LO), 0xFFFF_FFFF)
    s.rd32(qreg(1, SQ_BASE_LO), 0xFFFF_FFC0)
    s.wr32(qreg(1, CQ_BASE_LO), 0xFFFF_FFFF)
    s.rd32(qreg(1, CQ_BASE_LO), 0xFFFF_FFF0)
    s.rd32(qreg(1, CQ_TAIL), 1 << 16)
    s.wr32(qreg(1, CONTROL), 1)
    s.rd32(qreg(1, CONTROL), 0, 1)
    s.wr32(qreg(2, SQ_SIZE), 3)
    s.wr32(qreg(2, SQ_TAIL), 8)
    s.rd32(qreg(2, SQ_TAIL), 0)
    s.wr32(qreg(2, SQ_TAIL), 7)
    s.rd32(qreg(2, SQ_TAIL), 7)
    s.wr32(qreg(2, SQ_SIZE), 2)
    s.rd32(qreg(2, SQ_TAIL), 0)
    s.wr32(qreg(3, IRQ_ENABLE), 7)
    s.rd32(qreg(3, IRQ_ENABLE), 7)
    s.wr32(qreg(3, ABORT), 1)
    s.rd32(qreg(3, ABORT), 0)
    s.poll(qreg(3, STATUS), 2, 0x703)
    s.rd32(qreg(3, IRQ_STATUS), 2)
    s.cmd(IRQ_EXPECT, 0b1000)
    s.wr32(qreg(3, IRQ_STATUS), 2)
    s.rd32(qreg(3, IRQ_STATUS), 0)
    s.cmd(IRQ_EXPECT, 0)


def test_int_mul_256_ones(s, case):
    bits = int(case.get("digit_bits", ["28"])[0])
    s.cfg(rd_latency=20)
    s.setup_queue(0, irq_enable=1)
    full = 128 * bits // 8
    s.submit(0, [s.int_mul(8, bits, b"\xff" * full, b"\xff" * full, 0xA11_0E5, flags=1)])
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.cmd(IRQ_EXPECT, 1)
    s.wr32(qreg(0, IRQ_STATUS), 1)
    s.cmd(IRQ_EXPECT, 0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


def test_int_mul_256_rand(s, case):
    s.cfg(rd_latency=200, rd_jitter=20, ar_stall=30, aw_stall=30, w_stall=30, r_gap=20,
          b_gap=20, b_latency=10, interleave=1)
    s.setup_queue(0, sq_log=4, cq_log=4)
    descs = []
    for bits in map(int, case["digit_bits"]):
        for _ in range(int(case["jobs_per_width"][0])):
            descs.append(s.random_int_mul(8, bits, 0x100 + len(descs)))
    s.submit(0, descs)
    s.wait_done(0)


def test_two_queues(s, case):
    s.cfg(rd_latency=50, r_gap=10, b_gap=10)
    s.setup_queue(0, irq_enable=7)
    s.setup_queue(1, sq_log=2, cq_log=1, irq_enable=7)
    s.submit(0, [s.random_int_mul(8, 24, 0x20, flags=1)])
    s.submit(1, [s.random_int_mul(8, 16, 0x21)])
    s.wait_done(0)
    s.wait_done(1, consume=False)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.rd32(qreg(1, IRQ_STATUS), 0)
    s.cmd(IRQ_EXPECT, 0b0001)
    s.wr32(qreg(0, IRQ_STATUS), 1)
    s.cmd(IRQ_EXPECT, 0)

    # A full completion ring holds back the next job of queue 1
    queue = s.queues[1]
    blocked_slot = queue.cq_base + 16 * 1
    old_record = s.mem.read(blocked_slot, 16)
    s.submit(1, [s.random_int_mul(8, 8, 0x22, flags=1)])
    s.cmd(WAIT, 3000)
    s.rd32(qreg(1, CQ_TAIL), 1 | 1 << 16)
    s.rd32(qreg(1, SQ_HEAD), 1, 0xFFFF)
    s.rd32(qreg(1, STATUS), 1, 0x703)
    s.check_bytes(blocked_slot, old_record)
    s.wr32(qreg(1, CQ_HEAD), 1)
    s.wait_done(1)
    s.rd32(qreg(1, CQ_TAIL), 0)
    s.submit(1, [s.random_int_mul(8, 28, 0x23)])
    s.wait_done(1)
    s.rd32(qreg(1, CQ_TAIL), 1)
    s.rd32(qreg(1, IRQ_STATUS), 1)
    s.cmd(IRQ_EXPECT, 0b0010)
    s.wr32(qreg(1, IRQ_STATUS), 7)
    s.wr32(qreg(1, CONTROL), 0)
    s.poll(qreg(1, STATUS), 0, 0x703)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.cmd(IRQ_EXPECT, 0)


def bad_descriptors(s):
    base = dict(opcode=m.INT_MUL, log_n=8, digit_bits=16, tag=0, a_addr=FORBIDDEN_BASE + 0x1001,
                b_addr=FORBIDDEN_BASE + 0x2003, r_addr=FORBIDDEN_BASE + 0x3005, a_len=32, b_len=32)
    poly = dict(base, opcode=m.POLY_CYCLIC, digit_bits=0, a_addr=FORBIDDEN_BASE + 0x1000,
                b_addr=FORBIDDEN_BASE + 0x2000, r_addr=FORBIDDEN_BASE + 0x3000, a_len=64, b_len=64)
    ntt = dict(poly, opcode=m.NTT_FWD, b_addr=0, b_len=0)
    reserved = bytes(15) + b"\x80"
    return [
        dict(base, opcode=0), dict(base, opcode=6), dict(base, opcode=0xFF, flags=2),
        dict(base, flags=2), dict(base, flags=0x81), dict(base, scratch_addr=1),
        dict(base, reserved=reserved), dict(poly, digit_bits=16), dict(ntt, b_addr=FORBIDDEN_BASE),
        dict(ntt, opcode=m.NTT_INV, b_len=8), dict(base, flags=4, log_n=7),
        dict(base, log_n=7), dict(base, log_n=19), dict(poly, log_n=0), dict(base, log_n=19, digit_bits=0),
        dict(base, digit_bits=7), dict(base, digit_bits=29), dict(base, log_n=10, digit_bits=28),
        dict(base, digit_bits=0, a_len=0),
        dict(base, a_len=0), dict(base, b_len=0), dict(base, digit_bits=28, a_len=449),
        dict(base, digit_bits=8, b_len=129), dict(poly, a_len=12), dict(poly, b_len=8 * 256 + 8),
        dict(ntt, a_len=0), dict(base, a_addr=TOP - 31), dict(base, b_addr=TOP - 1),
        dict(base, r_addr=TOP - 63), dict(poly, r_addr=TOP - 2040), dict(poly, a_len=12, a_addr=FORBIDDEN_BASE + 4),
        dict(poly, a_addr=FORBIDDEN_BASE + 4), dict(poly, b_addr=FORBIDDEN_BASE + 2),
        dict(poly, opcode=m.POLY_NEGACYCLIC, r_addr=FORBIDDEN_BASE + 1),
        dict(ntt, opcode=m.NTT_INV, r_addr=FORBIDDEN_BASE + 0x3004),
    ]


def test_bad_desc(s, case):
    s.cfg(rd_latency=30, r_gap=10)
    s.error_range(FORBIDDEN_BASE, 1 << 20, RD_FORBIDDEN)
    s.error_range(TOP - 4096, 4096, RD_FORBIDDEN)
    s.setup_queue(0, sq_log=6, cq_log=6, irq_enable=1)
    descs = []
    bad = bad_descriptors(s)
    for index, fields in enumerate(bad):
        fields["tag"] = 0xBAD00 + index
        desc = m.Desc(**fields)
        assert m.check(desc) != m.OK, index
        descs.append(desc)
        if index % 2:
            descs.append(s.random_int_mul(8, 16, 0x600D0 + index))
    descs.append(s.random_int_mul(8, 16, 0x600DF, flags=1))
    s.submit(0, descs)
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.cmd(IRQ_EXPECT, 1)
    s.rd32(qreg(0, STATUS), 1, 0x703)


def test_reset_midflight(s, case):
    s.cfg(rd_latency=200, b_latency=400)
    s.setup_queue(0)
    s.submit(0, [s.product(8, 28, 0x31, full_size=False), s.product(8, 28, 0x32, full_size=False),
                 s.product(8, 24, 0x33, full_size=False)])
    s.cmd(WAIT_TRAFFIC, 1, 1, 200_000)
    s.cmd(ALLOW_CLEAR)
    s.cmd(RESET_ACCESS, 10, ID, 0x4D4B4E54, qreg(0, SQ_TAIL))
    s.cfg(rd_latency=40, b_latency=0)
    s.cmd(IRQ_EXPECT, 0)
    s.rd32(CAPABILITY, capability(s.build))
    for offset in (SQ_BASE_LO, SQ_SIZE, SQ_TAIL, SQ_HEAD, CQ_BASE_LO, CQ_SIZE, CQ_HEAD, CQ_TAIL,
                   CONTROL, STATUS, IRQ_STATUS, IRQ_ENABLE, CPL_ERROR):
        s.rd32(qreg(0, offset), 0)
    s.cmd(WAIT, 2000)
    s.setup_queue(0)
    s.submit(0, [s.random_int_mul(8, 20, 0x34, flags=1)])
    s.wait_done(0)


def test_desc_error(s, case):
    s.cfg(rd_latency=25)
    s.setup_queue(0, irq_enable=1)
    s.setup_queue(1, irq_enable=0)
    q0, q1 = s.queues[0], s.queues[1]
    s.error_range(q0.sq_base + 64, 64, RD_DECERR)
    s.error_range(q1.sq_base, 64, RD_SLVERR)
    s.submit(0, [s.random_int_mul(8, 16, 0x41), s.random_int_mul(8, 16, 0x1234, flags=0),
                 s.random_int_mul(8, 16, 0x43)])
    s.submit(1, [s.random_int_mul(8, 16, 0x44)])
    s.wait_done(0)
    s.wait_done(1)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.rd32(qreg(1, IRQ_STATUS), 1)
    s.cmd(IRQ_EXPECT, 0b0001)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.rd32(qreg(1, STATUS), 1, 0x703)


def test_cpl_visible(s, case):
    s.cfg(rd_latency=40, b_latency=80, b_gap=30, commit_at_b=1, lite_delay=0)
    s.setup_queue(0)
    jobs = int(case["jobs"][0])
    s.submit(0, [s.random_int_mul(8, 8 + 4 * (i % 6), 0x60 + i) for i in range(jobs)])
    queue = s.queues[0]
    pending = queue.unchecked
    queue.unchecked = []
    records = [entry for entry in pending if entry[0] == "record"]
    for index, (_, addr, length) in enumerate(records):
        s.cmd(POLL_GE, qreg(0, CQ_TAIL), index + 1, 0xFFFF)
        s.check(addr, length)
    queue.unchecked = [entry for entry in pending if entry[0] == "result"]
    s.wait_done(0)


def test_chained(s, case):
    s.cfg(rd_latency=200, b_latency=150, b_gap=20, commit_at_b=1)
    s.setup_queue(0)
    a1 = bytes.fromhex(case["a1"][0])
    b1 = bytes.fromhex(case["b1"][0])
    job1 = s.int_mul(8, 16, a1, b1, 0x71, offsets=(1, 3, 5))
    r1_len = len(a1) + len(b1)
    a2 = s.rng.randbytes(50)
    a2_addr = s.operand(a2, 7)
    r2_addr = s.result_buffer(len(a2) + r1_len, 11)
    job2 = m.Desc(m.INT_MUL, 0, 8, 16, 0x72, a2_addr, job1.r_addr, r2_addr, len(a2), r1_len)
    r2_len = len(a2) + r1_len
    a3 = s.rng.randbytes(60)
    a3_addr = s.result_buffer(len(a3) + r2_len, 13)
    s.load(a3_addr, a3)
    job3 = m.Desc(m.INT_MUL, 0, 8, 16, 0x73, job2.r_addr, a3_addr, a3_addr, r2_len, len(a3))
    s.submit(0, [job1, job2, job3])
    s.wait_done(0)


def test_op_errors(s, case):
    s.cfg(rd_latency=60, r_gap=10)
    s.setup_queue(0, sq_log=4, cq_log=4, irq_enable=1)
    read_bad = s.random_int_mul(8, 16, 0x81)
    s.error_range(read_bad.b_addr // 64 * 64, 64, RD_SLVERR)
    write_bad = s.random_int_mul(8, 24, 0x82)
    s.error_range(write_bad.r_addr // 64 * 64, 64, WR_DECERR)
    high = (m.P).to_bytes(8, "little")
    top = (2**64 - 1).to_bytes(8, "little")
    noncanonical = s.point_job(m.POLY_CYCLIC, 8, s.points(20) + high + s.points(3), s.points(8), 0x83)
    noncanonical_b = s.point_job(m.NTT_FWD, 8, s.points(255) + top, b"", 0x84)
    point_read_bad = s.point_job(m.POLY_NEGACYCLIC, 8, s.points(16), s.points(16), 0x85)
    s.error_range(point_read_bad.a_addr // 64 * 64, 64, RD_DECERR)
    good = [s.random_int_mul(8, 16, 0x90 + i) for i in range(5)]
    jobs = [read_bad, good[0], write_bad, good[1], noncanonical, good[2], noncanonical_b, good[3], point_read_bad,
            good[4]]
    stop_watch(s, jobs)
    s.submit(0, jobs)
    s.wait_done(0)
    s.cmd(STOP_CHECK, STOP_READ_ERROR | STOP_WRITE_ERROR)
    s.rd32(qreg(0, STATUS), 1, 0x703)


def poly_test(log_n):
    def run(s, case):
        n = 1 << log_n
        s.cfg(rd_latency=100, r_gap=10, w_stall=10, interleave=1)
        s.setup_queue(0)
        s.submit(0, [s.point_job(m.POLY_CYCLIC, log_n, s.points(n), s.points(n), 0x200),
                     s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n), 0x201),
                     s.point_job(m.POLY_CYCLIC, log_n, s.points(n // 2 + 3), s.points(17), 0x202),
                     s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(1), s.points(n - 1), 0x203)])
        s.wait_done(0)
    return run


def ntt_test(log_n):
    def run(s, case):
        n = 1 << log_n
        s.cfg(rd_latency=100, r_gap=10, w_stall=10, interleave=1)
        s.setup_queue(0)
        forward = s.point_job(m.NTT_FWD, log_n, s.points(n), b"", 0x300)
        short = s.point_job(m.NTT_FWD, log_n, s.points(n // 4 + 1), b"", 0x301)
        inverse = s.point_job(m.NTT_INV, log_n, s.points(n), b"", 0x302)
        back = m.Desc(m.NTT_INV, 0, log_n, 0, 0x303, short.r_addr, 0, s.result_buffer(8 * n), 8 * n, 0)
        s.submit(0, [forward, short, inverse, back])
        s.wait_done(0)
    return run


def phase_target(log_n):
    return 2 * -(-log_n // 4) * ((1 << log_n) // 16 + 48)


# The requirement's figure read literally, with log16 N = m/4 and the last stage
# counted as a fraction of one. It is below the streaming time at every
# mixed-radix size, so it is printed and not checked.
def phase_literal(log_n):
    return log_n * ((1 << log_n) // 16 + 48) // 2


# One INT_MUL at N = 65,536 with full operands and 200-cycle reads. The target
# is 110% of the transform time plus the operand and result transfer at one
# beat per cycle.
def test_perf_mul_65536(s, case):
    s.cfg(rd_latency=200, lite_delay=0)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    full = (1 << 15) * 24 // 8
    desc = s.int_mul(16, 24, s.rng.randbytes(full), s.rng.randbytes(full), 0x6500)
    s.cmd(ARM)
    s.submit(0, [desc])
    s.wait_done(0)
    transfer = (2 * full + 2 * full) // m.BEAT
    s.perf(PERF_DOORBELL, "mul_65536", (phase_target(16) + transfer) * 11 // 10)
    s.perf(PERF_PHASES, "mul_phases_65536", phase_target(16))


# Transform phases of one full POLY_CYCLIC job at N, measured on the
# sequencer's compute state. At N = 65,536 the same job gives the read
# efficiency of the operand load and the W-channel occupancy of the store.
def perf_ntt_test(log_n):
    def run(s, case):
        n = 1 << log_n
        s.cfg(rd_latency=200, lite_delay=0)
        s.cmd(BUDGET, 4_000_000)
        s.setup_queue(0)
        desc = s.point_job(m.POLY_CYCLIC, log_n, s.points(n), s.points(n), 0x6600 + log_n)
        s.cmd(ARM)
        s.submit(0, [desc])
        s.wait_done(0)
        s.perf(PERF_PHASES, f"ntt_intt_{n}", phase_target(log_n), phase_literal(log_n))
        if log_n == 16:
            s.perf(PERF_READ, "dma_read_65536", 900)
            s.perf(PERF_STORE, "dma_store_65536", 900)
    return run


# Short N = 256 operands right behind a full N = 65,536 transform, so stale
# scratchpad contents would show in the zero padding
def test_stale_256(s, case):
    s.cfg(rd_latency=100)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    big = s.point_job(m.NTT_FWD, 16, s.points(1 << 16), b"", 0x7100)
    small = [s.point_job(m.NTT_FWD, 8, s.points(3), b"", 0x7101),
             s.point_job(m.POLY_NEGACYCLIC, 8, s.points(5), s.points(7), 0x7102),
             s.int_mul(8, 16, s.rng.randbytes(9), s.rng.randbytes(11), 0x7103)]
    s.submit(0, [big] + small)
    s.wait_done(0)


# ECC: every word of both scratchpads gets the same flip once the operands
# have arrived and before the first result burst. The spec gives no scratchpad
# layout and does not say how often a word is read, so for a single-bit flip
# the counts are checked as at least one. A double-bit flip in a point must
# end the job with ECC_ERROR. A clean job follows, with no corrections.
def ecc_test(bits):
    def run(s, case):
        log_n = 10
        n = 1 << log_n
        s.cfg(rd_latency=40)
        s.setup_queue(0)
        s.rd32(ECC_COUNT, 0)
        desc = s.point_job(m.POLY_CYCLIC, log_n, s.points(n), s.points(n), 0xECC0)
        s.cmd(ARM)
        s.submit(0, [desc])
        s.cmd(WAIT_BEATS, s.operand_beats(desc), 100_000, 20)
        s.cmd(NO_STORE)
        s.cmd(FLIP_ALL, bits[0], bits[-1])
        s.cmd(NO_STORE)
        queue = s.queues[0]
        slot, record = s.last_record(0)
        if len(bits) == 1:
            queue.unchecked.remove(("record", slot, 16))
            s.wait_done(0)
            s.check_bytes(slot, record[:8])
            s.check_bytes(slot + 12, record[12:16])
            s.cmd(MEM_GE, slot + 8, 1)
            s.cmd(RD32_GE, ECC_COUNT, 1, 0xFFFF_FFFF)
        else:
            s.expect_status(0, [m.ECC_ERROR])
            s.wait_done(0)
            s.check_deferred(0)
            s.rd32(qreg(0, STATUS), 1, 0x703)
        s.wr32(ECC_COUNT, 0)
        s.rd32(ECC_COUNT, 0)
        s.submit(0, [s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n - 3), 0xECC1),
                     s.random_int_mul(10, 20, 0xECC2)])
        s.wait_done(0)
        s.rd32(ECC_COUNT, 0)
    return run


# Abort of queue 0 while its N = 4096 INT_MUL transforms and queue 1 has a job
# waiting behind it. The abort lands while the compute phase runs and before
# any result write, so the job must end ABORTED.
def test_abort_running(s, case):
    s.cfg(rd_latency=100, lite_delay=0)
    s.setup_queue(0, irq_enable=2)
    s.setup_queue(1, irq_enable=1)
    job = s.product(12, 26, 0xAB00)
    s.cmd(ARM)
    stop_watch(s, [job])
    s.submit(0, [job])
    s.submit(1, [s.random_int_mul(10, 24, 0xAB01, flags=1)])
    s.expect_status(0, [m.ABORTED])
    s.cmd(WAIT_BEATS, s.operand_beats(job), 100_000, int(case.get("abort_delay", ["300"])[0]))
    s.cmd(IN_COMPUTE, 1)
    abort_queue(s, 0)
    s.cmd(NO_STORE)
    s.poll(qreg(0, STATUS), 2, 0x703)
    s.cmd(STOP_CHECK, STOP_ABORTED)
    s.rd32(qreg(0, CONTROL), 0, 1)
    s.rd32(qreg(0, IRQ_STATUS), 2, 2)
    s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
    s.check_deferred(0)
    s.wait_done(1)
    s.rd32(qreg(1, IRQ_STATUS), 1)
    s.cmd(IRQ_EXPECT, 0b0011)
    s.wr32(qreg(0, IRQ_STATUS), 7)
    s.wr32(qreg(1, IRQ_STATUS), 7)
    s.cmd(IRQ_EXPECT, 0)

    # Queue 0 resumes at SQ_HEAD
    s.rd32(qreg(0, SQ_HEAD), 1, 0xFFFF)
    s.wr32(qreg(0, CONTROL), 1)
    s.rd32(qreg(0, STATUS), 1, 0x3)
    s.submit(0, [s.product(12, 26, 0xAB02)])
    s.wait_done(0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# Abort of queue 0 in the first inverse pass of its N = 4096 product, with
# queue 1's job accepted behind it. The abort is written once the compute
# state has run for the forward phase's cycle target and half an inverse
# pass, and before any result write, so exactly ABORTED is allowed. With one
# datapath the forward phase runs both operands, twice the passes.
def test_abort_inverse(s, case):
    s.cfg(rd_latency=60, lite_delay=0)
    s.setup_queue(0, irq_enable=2)
    s.setup_queue(1, irq_enable=1)
    log_n = 12
    job = s.product(log_n, 26, 0xAC00)
    s.cmd(ARM)
    stop_watch(s, [job])
    s.submit(0, [job])
    s.submit(1, [s.product(10, 24, 0xAC01, flags=1, full_size=False)])
    s.expect_status(0, [m.ABORTED])
    per_pass = (1 << log_n) // 16 + 48
    forward = -(-log_n // 4) * per_pass * (2 if s.build.num_datapaths == 1 else 1)
    s.cmd(WAIT_COMPUTE, forward + per_pass // 2, 200_000)
    s.cmd(IN_COMPUTE, forward + per_pass // 2)
    abort_queue(s, 0)
    s.cmd(NO_STORE)
    s.poll(qreg(0, STATUS), 2, 0x703)
    s.cmd(STOP_CHECK, STOP_ABORTED)
    s.rd32(qreg(0, CONTROL), 0, 1)
    s.rd32(qreg(0, IRQ_STATUS), 2)
    s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
    s.check_deferred(0)
    s.wait_done(1)
    s.rd32(qreg(1, IRQ_STATUS), 1)
    s.cmd(IRQ_EXPECT, 0b0011)
    s.wr32(qreg(0, IRQ_STATUS), 7)
    s.wr32(qreg(1, IRQ_STATUS), 7)
    s.cmd(IRQ_EXPECT, 0)
    s.rd32(qreg(0, SQ_HEAD), 1, 0xFFFF)
    s.wr32(qreg(0, CONTROL), 1)
    s.submit(0, [s.product(12, 26, 0xAC02), s.point_job(m.NTT_INV, 11, s.points(2048), b"", 0xAC03)])
    s.wait_done(0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# Reset while queue 0's N = 4096 product is in its inverse transform and queue
# 1 has a job behind it. The wait after the last operand beat sits between the
# forward phase target and the store, which NO_STORE confirms.
def test_reset_inverse(s, case):
    s.cfg(rd_latency=50, lite_delay=0)
    s.setup_queue(0)
    s.setup_queue(1)
    n = 1 << 12
    job = s.point_job(m.POLY_CYCLIC, 12, s.points(n), s.points(n), 0xBE00)
    s.cmd(ARM)
    s.submit(0, [job])
    s.submit(1, [s.random_int_mul(8, 24, 0xBE01)])
    s.cmd(WAIT_BEATS, s.operand_beats(job), 100_000, int(case.get("reset_delay", ["1650"])[0]))
    s.cmd(NO_STORE)
    s.cmd(ALLOW_CLEAR)
    s.cmd(RESET, 10)
    s.drop_jobs(0)
    s.drop_jobs(1)
    s.cmd(WAIT, 500)
    s.cmd(IRQ_EXPECT, 0)
    s.rd32(qreg(0, STATUS), 0)
    s.rd32(qreg(1, STATUS), 0)
    s.rd32(ECC_COUNT, 0)
    s.check_queue(0)
    s.check_queue(1)
    s.setup_queue(0)
    s.submit(0, [s.point_job(m.POLY_CYCLIC, 12, s.points(n), s.points(n - 1), 0xBE02),
                 s.random_int_mul(12, 26, 0xBE03)])
    s.wait_done(0)


# Stage mixes with a radix-2 or radix-8 last stage: INT_MUL with all-ones
# operands of N/2 digits at b_max, both transforms and a negacyclic product
def mixed_test(log_n):
    def run(s, case):
        n = 1 << log_n
        bits = m.b_max(log_n)
        full = (n // 2) * bits // 8
        s.cfg(rd_latency=60, r_gap=5, w_stall=5, interleave=1)
        s.setup_queue(0)
        jobs = [s.int_mul(log_n, bits, b"\xff" * full, b"\xff" * full, 0x8000 + log_n),
                s.point_job(m.NTT_FWD, log_n, s.points(n), b"", 0x8100 + log_n),
                s.point_job(m.NTT_INV, log_n, s.points(n), b"", 0x8200 + log_n),
                s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n), 0x8300 + log_n)]
        if log_n > s.build.max_log_n:
            s.cmd(BUDGET, 4_000_000)
            for desc in jobs:
                desc.scratch_addr = scratch_area(s, desc.opcode, log_n)
        s.submit(0, jobs)
        s.wait_done(0)
    return run


# All-ones INT_MUL of N/2 digits each at b_max, the worst case of the digit
# bound, then a full all-ones A against a one-byte B at odd addresses
def ones_test(log_n):
    def run(s, case):
        bits = m.b_max(log_n)
        full = (1 << (log_n - 1)) * bits // 8
        s.cfg(rd_latency=80, r_gap=5, w_stall=5, interleave=1)
        s.cmd(BUDGET, 4_000_000)
        s.setup_queue(0, irq_enable=1)
        jobs = [s.int_mul(log_n, bits, b"\xff" * full, b"\xff" * full, 0x1000 + log_n, flags=1)]
        if log_n <= 12:
            jobs.append(s.int_mul(log_n, bits, b"\xff" * full, b"\xff", 0x1100 + log_n, offsets=(3, 61, 17)))
        s.submit(0, jobs)
        s.wait_done(0)
        s.rd32(qreg(0, IRQ_STATUS), 1)
    return run


# Full negacyclic product and inverse transform at the largest N
def test_poly_65536(s, case):
    n = 1 << 16
    s.cfg(rd_latency=100, r_gap=5, w_stall=5, interleave=1)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    s.submit(0, [s.point_job(m.POLY_NEGACYCLIC, 16, s.points(n), s.points(n), 0x6610),
                 s.point_job(m.NTT_INV, 16, s.points(n), b"", 0x6611)])
    s.wait_done(0)


# Every job type at N = 65,536 with random operands, back to back on one
# queue, so that the product's last forward stage and every stage's twiddles
# meet random neighbouring words
def test_job_types_65536(s, case):
    s.cfg(rd_latency=120, rd_jitter=30, r_gap=5, w_stall=10, b_latency=40, interleave=1)
    s.cmd(BUDGET, 8_000_000)
    s.setup_queue(0, irq_enable=1)
    s.submit(0, store_jobs(s, 16, 0x6800))
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


def stage0_locations(log_n):
    """loc of each read of forward stage 0, in read order (Gray counter rotated by f)."""
    width = log_n - 4
    stages = -(-log_n // 4)
    field = 0 if stages == 2 and log_n % 4 else width - 4
    order = []
    for i in range(1 << width):
        gray = i ^ (i >> 1)
        order.append(sum(1 << ((b + field) % width) for b in range(width) if gray >> b & 1))
    return order


# Scrub on write-back: one bit in one point of every word that forward stage 0
# reads in its second half is flipped a few cycles into the compute phase,
# before those reads. Each flip must be corrected and counted exactly once, in
# the record and in ECC_COUNT, because every stage rewrites what it read.
# Operand B is flipped only where it transforms beside A.
def test_ecc_scrub(s, case):
    log_n = 12
    n = 1 << log_n
    s.cfg(rd_latency=40)
    s.setup_queue(0)
    s.rd32(ECC_COUNT, 0)
    desc = s.point_job(m.POLY_CYCLIC, log_n, s.points(n), s.points(n), 0xECC8)
    s.cmd(ARM)
    s.submit(0, [desc])
    s.cmd(WAIT_COMPUTE, 16, 200_000)
    order = stage0_locations(log_n)
    flips = 0
    for spm in range(2 if s.build.num_datapaths == 2 else 1):
        for i in range(len(order) // 2, len(order)):
            loc = order[i]
            s.cmd(FLIP, spm, bin(loc).count("1") & 1, loc >> 1, i % 16, s.rng.randrange(64))
            flips += 1
    s.cmd(NO_STORE)
    slot, record = s.last_record(0)
    s.mem.write(slot, record[:8] + flips.to_bytes(4, "little") + record[12:])
    s.wait_done(0)
    s.rd32(ECC_COUNT, flips)
    s.wr32(ECC_COUNT, 0)
    s.submit(0, [s.point_job(m.NTT_INV, log_n, s.points(n), b"", 0xECC9),
                 s.product(log_n, 26, 0xECCA, full_size=False)])
    s.wait_done(0)
    s.rd32(ECC_COUNT, 0)


# Constrained-random job mix

SPECIAL_POINTS = [0, 1, 2, m.P - 1, m.P - 2, 1 << 32, (1 << 32) - 1, 1 << 63, m.P - (1 << 32), (1 << 64) - (1 << 32)]
SIZE_WEIGHTS = {8: 30, 9: 14, 10: 14, 11: 14, 12: 14, 13: 6, 14: 4, 15: 2, 16: 2}
OPCODE_WEIGHTS = {m.INT_MUL: 30, m.POLY_CYCLIC: 18, m.POLY_NEGACYCLIC: 18, m.NTT_FWD: 17, m.NTT_INV: 17}


class RandomJob:
    def __init__(self, q, sq_index, slot, status, result, tag):
        self.q, self.sq_index, self.slot = q, sq_index, slot
        self.status, self.result, self.tag = status, result, tag


def stop_watch(s, descs):
    """Logs the bursts of the given jobs, each operand its own load, for a
    STOP_CHECK. Raw descriptors take no part."""
    s.cmd(STOP_CLEAR)
    for job, desc in enumerate(descs):
        if not isinstance(desc, m.Desc):
            continue
        for load, (addr, length) in enumerate(m.operand_ranges(desc)):
            if length:
                lo, hi = m.lines_of(addr, length)
                s.cmd(STOP_RANGE, lo, hi - lo, 1, job, load)
        lo, hi = m.lines_of(*m.result_range(desc))
        s.cmd(STOP_RANGE, lo, hi - lo, 2, job, 2)
        if desc.log_n > s.build.max_log_n:
            s.cmd(STOP_RANGE, desc.scratch_addr, m.scratch_size(desc), 3, job, 3)


def abort_queue(s, q):
    """ABORT write whose B handshake starts the bound of STOP_CHECK."""
    s.cmd(STOP_ABORT)
    s.wr32(qreg(q, ABORT), 1)


def submit_tracked(s, q, desc):
    """Submits one descriptor without a doorbell and returns what its record must hold."""
    queue = s.queues[q]
    sq_index = queue.sq_tail
    cq_slot = queue.cq_base + 16 * queue.cq_tail
    before = len(queue.unchecked)
    s.submit(q, [desc], doorbell=False)
    result = next((entry for entry in queue.unchecked[before:] if entry[0] == "result"), None)
    record = s.mem.read(cq_slot, 16)
    job = RandomJob(q, sq_index, cq_slot, record[6], result, int.from_bytes(record[:4], "little"))
    job.irq = bool(desc.flags & 1) if isinstance(desc, m.Desc) else False
    job.irq |= job.status == m.DESC_ERROR
    return job


def check_abortable(s, q, jobs):
    """Records of jobs that an abort may have hit: the job's own status or ABORTED.

    An ABORTED record carries the tag, or zero where the abort came during the
    fetch. The result is checked where the record says OK.
    """
    queue = s.queues[q]
    for job in jobs:
        record = s.mem.read(job.slot, 16)
        queue.unchecked.remove(("record", job.slot, 16))
        if job.result:
            queue.unchecked.remove(job.result)
        s.check_bytes(job.slot + 4, record[4:6])
        s.check_bytes(job.slot + 7, record[7:16])
        s.cmd(BYTE_IN, job.slot + 6, job.status, m.ABORTED)
        s.cmd(SKIP_UNLESS, job.slot + 6, job.status)
        s.check_bytes(job.slot, record[:4])
        s.cmd(SKIP_UNLESS, job.slot + 6, m.ABORTED)
        s.cmd(WORD_IN, job.slot, job.tag, 0)
        if job.result and job.status == m.OK:
            _, addr, length = job.result
            s.cmd(SKIP_UNLESS, job.slot + 6, m.OK)
            s.check(addr - 64, length + 128)


# Aborts of one job at delays spread over its fetch, load, transforms, carry
# resolution, store and record, each followed by ENABLE and the next job
def test_abort_phases(s, case):
    s.cfg(rd_latency=30, lite_delay=0)
    s.setup_queue(0, sq_log=3, cq_log=3, irq_enable=2)
    for delay in range(0, 1400, 37):
        desc = s.product(10, 27, 0xAD000 + delay)
        job = submit_tracked(s, 0, desc)
        stop_watch(s, [desc])
        s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
        s.cmd(WAIT, delay)
        abort_queue(s, 0)
        s.poll(qreg(0, STATUS), 2, 0x703)
        s.cmd(STOP_CHECK, STOP_ABORTED)
        s.rd32(qreg(0, IRQ_STATUS), 2, 2)
        s.cmd(IRQ_EXPECT, 1)
        s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
        check_abortable(s, 0, [job])
        s.check_queue(0)
        s.wr32(qreg(0, CQ_HEAD), s.queues[0].cq_tail)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)
        s.wr32(qreg(0, CONTROL), 1)
    s.submit(0, [s.product(10, 27, 0xAD7FF)])
    s.wait_done(0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# Aborts of one product at a time during its compute phase, N = 2,048 to
# 16,384. The abort cycles step through the first pass boundaries, where the
# next pass's twiddle requests can wait for the generator.
def test_abort_compute(s, case):
    s.cfg(rd_latency=30, lite_delay=0)
    s.setup_queue(0, sq_log=3, cq_log=3, irq_enable=2)
    step = int(case.get("step", ["13"])[0])
    for log_n in [int(size) for size in case.get("sizes", ["11", "12", "13", "14"])]:
        per_pass = (1 << log_n) // 16 + 48
        for delay in range(per_pass - 52, per_pass + 40, step):
            desc = s.product(log_n, m.b_max(log_n), (log_n << 12) + delay)
            job = submit_tracked(s, 0, desc)
            s.cmd(ARM)
            stop_watch(s, [desc])
            s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
            s.cmd(WAIT_COMPUTE, delay, 200_000)
            abort_queue(s, 0)
            s.cmd(NO_STORE)
            s.poll(qreg(0, STATUS), 2, 0x703)
            s.cmd(STOP_CHECK, STOP_ABORTED)
            s.rd32(qreg(0, IRQ_STATUS), 2, 2)
            s.cmd(IRQ_EXPECT, 1)
            check_abortable(s, 0, [job])
            s.check_queue(0)
            s.wr32(qreg(0, CQ_HEAD), s.queues[0].cq_tail)
            s.wr32(qreg(0, IRQ_STATUS), 7)
            s.cmd(IRQ_EXPECT, 0)
            s.wr32(qreg(0, CONTROL), 1)
    s.submit(0, [s.product(13, m.b_max(13), 0xAE000)])
    s.wait_done(0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# Result stores under heavy W backpressure (ready low half of the cycles)
def test_store_stall(s, case):
    s.cfg(rd_latency=20, w_stall=50)
    s.setup_queue(0)
    jobs = []
    for log_n in (10, 11):
        n = 1 << log_n
        jobs += [s.point_job(m.NTT_FWD, log_n, s.points(n), b"", 0x5700 + log_n),
                 s.point_job(m.NTT_INV, log_n, s.points(n), b"", 0x5800 + log_n),
                 s.point_job(m.POLY_CYCLIC, log_n, s.points(n), s.points(n), 0x5900 + log_n)]
    s.submit(0, jobs)
    s.wait_done(0)


# Point loads that stop early: a non-canonical point near the start, middle or
# end of A, or DECERR on a line a quarter, half or three quarters into A, each
# followed by a good job
def test_load_errors(s, case):
    s.cfg(rd_latency=16, ar_stall=5, b_gap=5, b_latency=60, interleave=1, lite_delay=3)
    s.setup_queue(0, sq_log=5, cq_log=5)
    jobs = []
    for log_n in (11, 12):
        n = 1 << log_n
        for index in (3, n // 3, n - 2):
            a = bytearray(s.points(n))
            a[8 * index:8 * index + 8] = (m.P + 5).to_bytes(8, "little")
            jobs.append(s.point_job(m.POLY_NEGACYCLIC, log_n, bytes(a), s.points(n), 0x5100 + index))
            jobs.append(s.point_job(m.NTT_FWD, log_n, s.points(n), b"", 0x5200 + index))
        for quarter in (1, 2, 3):
            desc = s.point_job(m.NTT_INV, log_n, s.points(n), b"", 0x5300 + quarter)
            s.error_range(desc.a_addr // 64 * 64 + 64 * (n * 8 // 64 * quarter // 4), 64, RD_DECERR)
            jobs.append(desc)
            jobs.append(s.point_job(m.NTT_FWD, log_n, s.points(n), b"", 0x5400 + quarter))
    stop_watch(s, jobs)
    s.submit(0, jobs)
    s.wait_done(0)
    s.cmd(STOP_CHECK, STOP_READ_ERROR)


# A result write fails while the store still has reads to issue. The DMA drops
# the rest of the result and the address generator sends its last reads at
# full rate, so the store can end just as its last words leave the
# scratchpad. Every failing point job is followed by an INT_MUL, whose store
# comes next, and the failing burst and the B latency are swept.
def test_store_error_late(s, case):
    s.setup_queue(0, sq_log=5, cq_log=5)
    log_n = 10
    n = 1 << log_n
    for b_latency in (0, 3, 8, 20):
        s.cfg(rd_latency=20, b_latency=b_latency)
        jobs = []
        for burst in range(8):
            tag = 0x6000 + 0x10 * b_latency + burst
            desc = s.point_job(m.NTT_FWD, log_n, s.points(n), b"", tag)
            s.error_range(desc.r_addr // 64 * 64 + 1024 * burst, 64, WR_SLVERR)
            jobs += [desc, s.random_int_mul(8, 16, tag | 0x100)]
        stop_watch(s, jobs)
        s.submit(0, jobs)
        s.wait_done(0)
        s.cmd(STOP_CHECK, STOP_WRITE_ERROR)


def canonical_result(s, desc):
    """Fills a point job's result range with canonical points, so that a later job can read it, and returns them."""
    old = s.points(1 << desc.log_n)
    s.load(desc.r_addr, old)
    return old


def take_result(s, q):
    """Removes the newest result check of queue q and returns its entry."""
    queue = s.queues[q]
    entry = [item for item in queue.unchecked if item[0] == "result"][-1]
    queue.unchecked.remove(entry)
    return entry


# Abort of queue 0 during its store while a job of queue 1 waits on the result
# range. Writes commit at their B response. The waiting job multiplies the
# range by the unit polynomial, which copies it, so its result must equal what
# the range holds once the aborted job's writes have drained, and every byte of
# the range must be either its old or its new value. The abort comes at the
# first result burst, during the store and after the last W beat.
def test_abort_store_wait(s, case):
    log_n = 10
    n = 1 << log_n
    s.cfg(rd_latency=20, w_stall=40, b_latency=300, commit_at_b=1, lite_delay=0)
    s.setup_queue(0, irq_enable=2)
    s.setup_queue(1, weight=11)
    unit = (1).to_bytes(8, "little")
    for index, delay in enumerate((0, 150, 400)):
        first = s.point_job(m.POLY_CYCLIC, log_n, s.points(n), s.points(n), 0xA5000 + index)
        old = canonical_result(s, first)
        s.cmd(ARM)
        stop_watch(s, [first])
        s.submit(0, [first])
        new = s.mem.read(first.r_addr, 8 * n)
        s.expect_status(0, [m.ABORTED])
        s.poll(qreg(0, SQ_HEAD), s.queues[0].sq_tail, 0xFFFF)

        unit_addr = s.operand(unit, 8)
        if index % 2:
            a_addr, a_len, b_addr, b_len = unit_addr, 8, first.r_addr, 8 * n
        else:
            a_addr, a_len, b_addr, b_len = first.r_addr, 8 * n, unit_addr, 8
        second = m.Desc(m.POLY_CYCLIC, 0, log_n, 0, 0xA5100 + index, a_addr, b_addr,
                        s.result_buffer(8 * n, 8 * index), a_len, b_len)
        s.submit(1, [second])
        take_result(s, 1)

        s.cmd(WAIT_STORE, 1, 200_000)
        s.cmd(WAIT, delay)
        abort_queue(s, 0)
        s.poll(qreg(0, STATUS), 2, 0x703)
        s.cmd(STOP_CHECK, STOP_ABORTED)
        s.rd32(qreg(0, IRQ_STATUS), 2, 2)
        s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
        s.check_deferred(0)
        s.wr32(qreg(0, CQ_HEAD), s.queues[0].cq_tail)
        s.wait_done(1)
        s.cmd(CHECK_EITHER, first.r_addr, s.staged(old), s.staged(new), 8 * n)
        s.cmd(COMPARE, second.r_addr, first.r_addr, 8 * n)
        s.check(second.r_addr - 64, 64)
        s.check(second.r_addr + 8 * n, 64)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.wr32(qreg(0, CONTROL), 1)
    s.submit(0, [s.product(10, 27, 0xA5200)])
    s.wait_done(0)


# A job enters the job table while the job whose result it reads transforms
# or stores, so its load could start at once. Operand reads take one cycle
# and writes commit at their B response, so a load that ran before the hazard
# flags were in place would read the old contents. The dependent doorbell is
# swept over the forward transform and the store, on the same queue and on
# another, after one pair submitted with a single doorbell.
def test_hazard_entry(s, case):
    log_n = 9
    n = 1 << log_n
    s.cfg(rd_latency=1, w_stall=30, b_latency=40, commit_at_b=1, lite_delay=0)
    s.setup_queue(0, sq_log=3, cq_log=3, weight=5)
    s.setup_queue(1, sq_log=3, cq_log=3, weight=11)

    def pair(tag):
        first = s.point_job(m.NTT_FWD, log_n, s.points(n), b"", tag)
        canonical_result(s, first)
        second = m.Desc(m.NTT_INV, 0, log_n, 0, tag + 1, first.r_addr, 0, s.result_buffer(8 * n), 8 * n, 0)
        return first, second

    first, second = pair(0x4A000)
    s.submit(0, [first, second])
    s.wait_done(0)
    points = [(WAIT_COMPUTE, cycles) for cycles in range(1, 240, 40)]
    points += [(WAIT_STORE, delay) for delay in range(0, 260, 13)]
    for index, (event, delay) in enumerate(points):
        q = index % 2
        first, second = pair(0x4A100 + 2 * index)
        s.cmd(ARM)
        s.submit(0, [first])
        if event == WAIT_COMPUTE:
            s.cmd(WAIT_COMPUTE, delay, 100_000)
        else:
            s.cmd(WAIT_STORE, 1, 100_000)
            s.cmd(WAIT, delay)
        s.submit(q, [second])
        s.wait_done(0)
        if q:
            s.wait_done(1)


# An INT_MUL store ended by a write error on one of its last lines while the
# next INT_MUL, already transformed, waits for the store. Writes are slow, so
# the next job is ready well before the error. The jobs behind must match the
# model.
def test_store_write_error(s, case):
    s.cfg(rd_latency=20, w_stall=50, b_latency=0, interleave=1, lite_delay=0)
    s.setup_queue(0)
    cases = [(0, WR_SLVERR), (1, WR_SLVERR), (2, WR_SLVERR), (0, WR_DECERR), (4, WR_SLVERR)]
    for index, (from_end, kind) in enumerate(cases):
        full = 2048 * 26 // 8
        big = s.int_mul(12, 26, s.rng.randbytes(full), s.rng.randbytes(full - 3 * index), 0x5E000 + index,
                        offsets=(0, 0, 7 * index))
        lo, hi = m.lines_of(*m.result_range(big))
        s.error_range(hi - 64 * (from_end + 1), 64, kind)
        jobs = [big, s.random_int_mul(8, 24, 0x5E100 + index), s.random_int_mul(10, 20, 0x5E200 + index)]
        stop_watch(s, jobs)
        s.submit(0, jobs)
        s.wait_done(0)
        s.cmd(STOP_CHECK, STOP_WRITE_ERROR)
        s.cmd(ERR_CLEAR)
        s.write_errors = []
    s.rd32(qreg(0, STATUS), 1, 0x703)


# Read errors during the twisted load of negacyclic products: SLVERR and
# DECERR on the first, a middle and the last line of A or B, each job followed
# by a good negacyclic product
def test_twist_read_errors(s, case):
    s.cfg(rd_latency=12, ar_stall=5, r_gap=5, interleave=1, lite_delay=2)
    s.setup_queue(0, sq_log=5, cq_log=5)
    jobs = []
    for log_n in (10, 11):
        n = 1 << log_n
        lines = 8 * n // 64
        for operand, line, kind in [("a", 0, RD_SLVERR), ("a", lines // 4, RD_DECERR), ("a", lines // 2, RD_SLVERR),
                                    ("a", lines - 1, RD_DECERR), ("b", 0, RD_DECERR), ("b", lines // 2, RD_SLVERR),
                                    ("b", lines - 1, RD_SLVERR)]:
            tag = 0x7E0000 | log_n << 12 | line
            desc = s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n), tag)
            base = desc.a_addr if operand == "a" else desc.b_addr
            s.error_range(base // 64 * 64 + 64 * line, 64, kind)
            jobs.append(desc)
            jobs.append(s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n - 5), tag | 0x100))
    stop_watch(s, jobs)
    s.submit(0, jobs)
    s.wait_done(0)
    s.cmd(STOP_CHECK, STOP_READ_ERROR)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# CQ_HEAD written past CQ_TAIL while a job of the queue is in flight, at every
# distance from the tail. The ring of that queue is then corrupted and the
# other queues must be unaffected. We also expect the job in flight to write
# its record to the entry reserved at its acceptance, no write outside the ring
# (the memory model refuses it), no hang, and the queue to run normally once
# CQ_HEAD is back at CQ_TAIL.
def test_cq_head_past_tail(s, case):
    s.cfg(rd_latency=40, lite_delay=0)
    s.setup_queue(0, sq_log=3, cq_log=3)
    s.setup_queue(1, weight=5)
    s.submit(0, [s.random_int_mul(8, 16, 0xC000)])
    s.wait_done(0)
    for distance in range(1, 8):
        queue = s.queues[0]
        s.submit(0, [s.product(10, 27, 0xC010 + distance)])
        s.submit(1, [s.random_int_mul(10, 24, 0xC020 + distance)])
        s.poll(qreg(0, SQ_HEAD), queue.sq_tail, 0xFFFF)
        s.wr32(qreg(0, CQ_HEAD), (queue.cq_tail + distance - 1) % 8)
        s.wait_done(0, consume=False)
        s.wait_done(1)
        s.wr32(qreg(0, CQ_HEAD), queue.cq_tail)
    s.submit(0, [s.random_int_mul(10, 27, 0xC030), s.product(8, 28, 0xC031)])
    s.wait_done(0)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.rd32(qreg(1, STATUS), 1, 0x703)


# Abort while a completion record waits for its delayed B response. The job
# counts as completed once its record write was issued, so it keeps OK and its
# result, and the job behind it ends ABORTED.
def test_abort_record(s, case):
    s.cfg(rd_latency=20, b_latency=600, lite_delay=0)
    s.setup_queue(0, irq_enable=2)
    jobs = [s.random_int_mul(8, 16, 0xAE00), s.product(12, 26, 0xAE01)]
    stop_watch(s, jobs)
    s.submit(0, jobs)
    s.expect_status(0, [m.ABORTED])
    s.cmd(WAIT_RECORD, 200_000)
    abort_queue(s, 0)
    s.poll(qreg(0, STATUS), 2, 0x703)
    s.cmd(STOP_CHECK, STOP_ABORTED)
    s.rd32(qreg(0, IRQ_STATUS), 2, 2)
    s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
    s.check_queue(0)
    s.check_deferred(0)
    s.wr32(qreg(0, CQ_HEAD), s.queues[0].cq_tail)
    s.wr32(qreg(0, IRQ_STATUS), 7)
    s.cfg(b_latency=0)
    s.wr32(qreg(0, CONTROL), 1)
    s.submit(0, [s.random_int_mul(9, 28, 0xAE02)])
    s.wait_done(0)


# Abort of a queue with four products in the job table while the record of
# the job before them waits 600 cycles for its B response, with a job of
# queue 1 behind them. The four ABORTED records queue up behind that write,
# so every record register between the sequencer and the queue's slot fills.
def test_abort_table_stall(s, case):
    s.cfg(rd_latency=20, b_latency=600, lite_delay=0)
    s.setup_queue(0, sq_log=3, cq_log=3, irq_enable=2)
    s.setup_queue(1, irq_enable=1)
    s.submit(0, [s.point_job(m.NTT_FWD, 8, s.points(256), b"", 0xDB00)])
    s.cmd(WAIT_RECORD, 200_000)
    descs = [s.product(12, 26, 0xDB01 + i) for i in range(4)]
    jobs = [submit_tracked(s, 0, desc) for desc in descs]
    stop_watch(s, descs)
    s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
    s.submit(1, [s.random_int_mul(8, 16, 0xDB10, flags=1)])
    s.cmd(WAIT, 150)
    abort_queue(s, 0)
    s.poll(qreg(0, STATUS), 2, 0x703)
    s.cmd(STOP_CHECK, STOP_ABORTED)
    s.rd32(qreg(0, IRQ_STATUS), 2, 2)
    s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
    check_abortable(s, 0, jobs)
    s.check_queue(0)
    s.wait_done(1)
    s.rd32(qreg(1, IRQ_STATUS), 1)
    s.wr32(qreg(0, CQ_HEAD), s.queues[0].cq_tail)
    s.wr32(qreg(0, IRQ_STATUS), 7)
    s.wr32(qreg(1, IRQ_STATUS), 7)
    s.cfg(b_latency=0)
    s.wr32(qreg(0, CONTROL), 1)
    s.submit(0, [s.product(10, 27, 0xDB20)])
    s.wait_done(0)


# A store with slow B responses must reach 16 writes outstanding
def test_store_depth(s, case):
    s.cfg(rd_latency=20, b_latency=400, lite_delay=0)
    s.setup_queue(0)
    s.submit(0, [s.point_job(m.NTT_FWD, 11, s.points(2048), b"", 0x5D00)])
    s.cmd(WAIT_TRAFFIC, 0, 16, 100_000)
    s.wait_done(0)


class RandomMix:
    """Rounds of jobs on all four queues, each round with at most one event:
    an abort, a cleared ENABLE, a failed record write or a reset.

    Where an abort makes the outcome depend on timing, a job may end with its
    own status or ABORTED, and an ABORTED record may carry a zero tag (abort
    during the fetch). Every job of an aborted queue asks for an interrupt, so
    IRQ_STATUS.COMPLETION does not depend on the timing either.
    """

    def __init__(self, s, rounds, max_log_n, chain=False):
        self.s = s
        self.rng = s.rng
        self.rounds = rounds
        self.max_log_n = min(max_log_n, s.build.max_log_n)
        self.large = 0
        self.chain = chain
        self.sources = {q: [] for q in range(4)}
        self.event_weights = [45, 22, 10, 11, 12]

    def run(self):
        s = self.s
        s.cmd(BUDGET, 6_000_000)
        self.forbid()
        self.setup_queues()
        for _ in range(self.rounds):
            self.round()

    def forbid(self):
        self.s.error_range(FORBIDDEN_BASE, 1 << 20, RD_FORBIDDEN)

    def setup_queues(self):
        for q in range(4):
            sq_log, cq_log = self.rng.randint(2, 5), self.rng.randint(2, 5)
            weight, irq_enable = self.rng.randint(1, 16), self.rng.randrange(8)
            self.s.setup_queue(q, sq_log, cq_log, weight, irq_enable)
            self.s.queues[q].weight = weight
            self.s.queues[q].irq_enable = irq_enable

    def random_memory(self):
        rng = self.rng
        heavy = rng.random() < 0.4
        stall = (lambda: rng.choice([0, 0, 5, 20, 50])) if heavy else (lambda: rng.choice([0, 0, 2, 5]))
        self.s.cfg(rd_latency=rng.choice([1, 4, 16, 40, 100, 200, 300]), rd_jitter=rng.choice([0, 0, 8, 40]),
                   ar_stall=stall(), aw_stall=stall(), w_stall=stall(), r_gap=stall(), b_gap=stall(),
                   b_latency=rng.choice([0, 0, 10, 60, 200]), commit_at_b=rng.randint(0, 1),
                   interleave=rng.randint(0, 1), lite_delay=rng.randint(0, 6))

    # Operands
    def points(self, count):
        rng = self.rng
        if rng.random() < 0.3:
            return b"".join((rng.choice(SPECIAL_POINTS) if rng.random() < 0.5 else rng.randrange(m.P))
                            .to_bytes(8, "little") for _ in range(count))
        return self.s.points(count)

    def digits(self, length):
        rng = self.rng
        pattern = rng.random()
        if pattern < 0.15:
            return b"\xff" * length
        if pattern < 0.25:
            data = bytearray(length)
            for _ in range(rng.randint(1, 4)):
                data[rng.randrange(length)] = rng.randrange(1, 256)
            return bytes(data)
        if pattern < 0.3:
            return bytes([rng.randrange(256)]) + b"\xff" * (length - 1)
        return rng.randbytes(length)

    def offset(self, align):
        rng = self.rng
        if rng.random() < 0.3:
            return 4096 - align * rng.randint(1, 8)
        return align * rng.randrange(4096 // align)

    def log_n(self):
        sizes = [size for size in SIZE_WEIGHTS if size <= self.max_log_n and (size < 15 or not self.large)]
        size = self.rng.choices(sizes, [SIZE_WEIGHTS[size] for size in sizes])[0]
        self.large += size >= 15
        return size

    def length(self, limit, step):
        rng = self.rng
        choice = rng.random()
        if choice < 0.4:
            return limit
        if choice < 0.6:
            return step * rng.randint(1, min(4, limit // step))
        return step * rng.randint(1, limit // step)

    def chained_job(self, q, tag, flags):
        """A job of queue q that reads an older job's result of the same queue as one operand.

        A point result feeds a point job of the same size, in full or in part.
        An integer result feeds an INT_MUL of the same size and digit width,
        up to the N/2 digits that the job takes.
        """
        s, rng = self.s, self.rng
        source = rng.choice(self.sources[q])
        log_n = source.log_n
        n = 1 << log_n
        if source.opcode == m.INT_MUL:
            bits = source.digit_bits
            limit = min(source.a_len + source.b_len, (n // 2) * bits // 8)
            length = limit if rng.random() < 0.5 else rng.randint(1, limit)
            other = self.digits(self.length((n // 2) * bits // 8, 1))
            other_addr = s.operand(other, self.offset(1))
            r_addr = s.result_buffer(length + len(other), self.offset(1))
            if rng.random() < 0.5:
                return m.Desc(m.INT_MUL, flags, log_n, bits, tag, source.r_addr, other_addr, r_addr, length, len(other))
            return m.Desc(m.INT_MUL, flags, log_n, bits, tag, other_addr, source.r_addr, r_addr, len(other), length)
        opcode = rng.choice(m.POINT_JOBS)
        length = 8 * n if rng.random() < 0.5 else 8 * rng.randint(1, n)
        r_addr = s.result_buffer(8 * n, self.offset(8) - 64 if rng.random() < 0.5 else 0)
        if opcode in m.NTT_JOBS:
            return m.Desc(opcode, flags, log_n, 0, tag, source.r_addr, 0, r_addr, length, 0)
        other = self.points(self.length(n, 1))
        other_addr = s.operand(other, self.offset(8))
        if rng.random() < 0.5:
            return m.Desc(opcode, flags, log_n, 0, tag, source.r_addr, other_addr, r_addr, length, len(other))
        return m.Desc(opcode, flags, log_n, 0, tag, other_addr, source.r_addr, r_addr, len(other), length)

    def job(self, tag, flags):
        s, rng = self.s, self.rng
        opcode = rng.choices(list(OPCODE_WEIGHTS), list(OPCODE_WEIGHTS.values()))[0]
        log_n = self.log_n()
        n = 1 << log_n
        if opcode == m.INT_MUL:
            bits = rng.choice([8, m.b_max(log_n), rng.randint(8, m.b_max(log_n))])
            full = (n // 2) * bits // 8
            a = self.digits(self.length(full, 1))
            b = self.digits(self.length(full, 1))
            return s.int_mul(log_n, bits, a, b, tag, flags, (self.offset(1), self.offset(1), self.offset(1)))
        a = self.points(self.length(n, 1))
        b = self.points(self.length(n, 1)) if opcode not in m.NTT_JOBS else b""
        if rng.random() < 0.05:
            index = rng.randrange(len(a) // 8)
            a = a[:8 * index] + rng.randrange(m.P, 1 << 64).to_bytes(8, "little") + a[8 * index + 8:]
        a_addr = s.operand(a, self.offset(8))
        b_addr = s.operand(b, self.offset(8)) if b else 0
        r_addr = s.result_buffer(8 * n, self.offset(8) - 64 if rng.random() < 0.5 else 0)
        return m.Desc(opcode, flags, log_n, 0, tag, a_addr, b_addr, r_addr, len(a), len(b))

    def bad_job(self, tag, flags):
        """A descriptor that fails one check, with its buffers in the forbidden range."""
        rng = self.rng
        while True:
            base = FORBIDDEN_BASE + 64 * rng.randrange(1 << 12)
            log_n = rng.randint(8, self.max_log_n)
            opcode = rng.choice(list(OPCODE_WEIGHTS))
            fields = dict(opcode=opcode, flags=flags, log_n=log_n, tag=tag, a_addr=base, b_addr=base + 0x1000,
                          r_addr=base + 0x2000, a_len=64, b_len=64)
            if opcode == m.INT_MUL:
                fields["digit_bits"] = 16
            if opcode in m.NTT_JOBS:
                fields.update(b_addr=0, b_len=0)
            fault = rng.randrange(12)
            if fault == 0:
                fields["opcode"] = rng.choice([0, 6, 7, 0x81, 0xFF])
            elif fault == 1:
                fields["flags"] |= 2 << rng.randrange(7)
            elif fault == 2:
                tail = bytearray(24)
                tail[rng.randrange(24)] = 1 << rng.randrange(8)
                fields["scratch_addr"] = int.from_bytes(tail[:8], "little")
                fields["reserved"] = bytes(tail[8:])
            elif fault == 3:
                fields["log_n"] = rng.choice([0, 7, self.s.build.max_log_n + 3, 0xFF])
            elif fault == 4:
                fields["digit_bits"] = rng.choice([1, 7, m.b_max(log_n) + 1, 0xFF])
            elif fault == 5:
                fields["a_len" if rng.random() < 0.5 else "b_len"] = 0
            elif fault == 6:
                fields["a_len"] = (1 << log_n) * 8 + 8 if opcode != m.INT_MUL else (1 << log_n) * 2 + 1
            elif fault == 7:
                fields["a_len"] = 8 * rng.randint(1, 8) + rng.randint(1, 7)
            elif fault == 8:
                fields[rng.choice(["a_addr", "r_addr"])] += rng.randint(1, 7)
            elif fault == 9:
                fields["r_addr"] = TOP - rng.randint(1, 63)
            elif fault == 10:
                fields["digit_bits"] = 8
            else:
                fields["b_len"] = 8
                fields["b_addr"] = base + 0x1000
            desc = m.Desc(**fields)
            if m.check(desc, self.s.build) != m.OK:
                return desc

    # One round
    def round(self):
        s, rng = self.s, self.rng
        self.random_memory()
        active = sorted(rng.sample(range(4), rng.randint(1, 4)))
        event = rng.choices(["none", "abort", "pause", "record_error", "reset"], self.event_weights)[0]
        target = rng.choice(active)
        s.log.append(f"round: queues {active}, event {event}" + (f" on queue {target}\n" if event != "reset" else "\n"))
        jobs = {q: [] for q in active}
        parts = {}
        self.sources = {q: [] for q in range(4)}
        self.round_reads = []
        for q in active:
            queue = s.queues[q]
            capacity = min(1 << queue.sq_log, 1 << queue.cq_log) - 1
            count = rng.randint(1, min(capacity, 5))
            if event == "record_error" and q == target:
                count = rng.choice([1] + [c for c in range(2, min(capacity, 5) + 1)
                                          if (queue.cq_tail + c - 1) % 4 == 0])
            if rng.random() < 0.3:
                queue.weight = rng.randint(1, 16)
                s.wr32(qreg(q, CONTROL), 1 | (queue.weight - 1) << 8)
            # An aborted job leaves its result undefined, so no job of that queue reads one
            self.chainable = not (event == "abort" and q == target)
            for index in range(count):
                error_slot = event == "record_error" and q == target and index == count - 1
                jobs[q].append(self.add_job(q, flags=event == "abort" and q == target, record_error=error_slot))
            parts[q] = rng.randint(1, count) if rng.random() < 0.3 else count

        # Doorbells, some in two steps
        for q in rng.sample(active, len(active)):
            s.wr32(qreg(q, SQ_TAIL), (jobs[q][parts[q] - 1].sq_index + 1) % (1 << s.queues[q].sq_log))
        if any(parts[q] < len(jobs[q]) for q in active):
            s.cmd(WAIT, rng.randint(0, 400))
            for q in active:
                if parts[q] < len(jobs[q]):
                    s.wr32(qreg(q, SQ_TAIL), s.queues[q].sq_tail)
        self.in_flight()

        if event == "reset":
            self.reset()
            return
        if event == "abort":
            queue = s.queues[target]
            s.cmd(WAIT, rng.choice([0, 50, 300, 1000, rng.randint(0, 6000)]))
            s.wr32(qreg(target, ABORT), 1)
            s.poll(qreg(target, STATUS), 2, 0x703)
            s.rd32(qreg(target, CONTROL), 0, 1)
            s.rd32(qreg(target, IRQ_STATUS), 2, 2)
            s.wr32(qreg(target, CONTROL), 1 | (queue.weight - 1) << 8)
        if event == "pause":
            queue = s.queues[target]
            s.cmd(WAIT, rng.randint(0, 3000))
            s.wr32(qreg(target, CONTROL), (queue.weight - 1) << 8)
            s.poll(qreg(target, STATUS), 0, 0x703)
            s.wr32(qreg(target, CONTROL), 1 | (queue.weight - 1) << 8)

        # Completion, records, results and interrupts
        irq = 0
        for q in rng.sample(active, len(active)):
            queue = s.queues[q]
            expected = 1 if any(job.irq for job in jobs[q]) else 0
            if event == "abort" and q == target:
                self.finish_aborted(q, jobs[q])
                expected |= 2
            elif event == "record_error" and q == target:
                self.finish_record_error(q, jobs[q])
                expected = (1 if any(job.irq for job in jobs[q][:-1]) else 0) | 4
            else:
                s.wait_done(q)
            s.rd32(qreg(q, IRQ_STATUS), expected)
            if expected & queue.irq_enable:
                irq |= 1 << q
        s.cmd(IRQ_EXPECT, irq)
        for q in active:
            s.wr32(qreg(q, IRQ_STATUS), 7)
            if not (event == "record_error" and q == target):
                s.rd32(qreg(q, STATUS), 1, 0x703)
        s.cmd(IRQ_EXPECT, 0)
        s.rd32(ECC_COUNT, 0)
        s.cmd(ERR_CLEAR)
        s.read_errors, s.write_errors = [], []
        self.forbid()
        if event == "record_error":
            queue = s.queues[target]
            s.wr32(qreg(target, CONTROL), 1 | (queue.weight - 1) << 8)
            s.rd32(qreg(target, STATUS), 1, 0x703)

    def in_flight(self):
        """Called once the round's doorbells are written, while its jobs run."""

    def add_job(self, q, flags, record_error=False):
        s, rng = self.s, self.rng
        queue = s.queues[q]
        tag = rng.randrange(1 << 32)
        flags = 1 if flags else rng.randint(0, 1)
        slot = queue.sq_base + 64 * queue.sq_tail
        cq_slot = queue.cq_base + 16 * queue.cq_tail
        kind = rng.random()
        chained = self.chain and self.sources[q] and rng.random() < 0.4
        if kind < 0.06:
            desc = self.bad_job(tag, flags)
        elif chained:
            desc = self.chained_job(q, tag, flags)
        else:
            desc = self.job(tag, flags)
        if 0.06 <= kind < 0.09:
            s.error_range(slot, 64, rng.choice([RD_SLVERR, RD_DECERR]))
        elif 0.09 <= kind < 0.12 and not (desc.opcode == m.INT_MUL and not s.build.carry_support):
            addr, length = rng.choice(m.operand_ranges(desc))
            lo, hi = m.lines_of(addr, length)
            line = lo + 64 * rng.randrange((hi - lo) // 64)
            error = rng.choice([RD_SLVERR, RD_DECERR])
            # The error hits every read of the line, so we leave out a line
            # that an older job of the round reads, whose status is already set
            if not s.overlaps(self.round_reads, line, line + 64):
                s.error_range(line, 64, error)
        elif 0.12 <= kind < 0.15:
            lo, hi = m.lines_of(*m.result_range(desc))
            s.error_range(lo + 64 * rng.randrange((hi - lo) // 64), 64, rng.choice([WR_SLVERR, WR_DECERR]))
        old_record = s.mem.read(cq_slot, 16)
        job = submit_tracked(s, q, desc)
        self.round_reads += [m.lines_of(addr, length) for addr, length in m.operand_ranges(desc)]
        s.log.append(f"  opcode {desc.opcode} log_n {desc.log_n} b {desc.digit_bits} a {desc.a_addr:#x}+{desc.a_len} "
                     f"b {desc.b_addr:#x}+{desc.b_len} r {desc.r_addr:#x} flags {desc.flags}\n")
        if record_error:
            s.error_range(cq_slot, 16, rng.choice([WR_SLVERR, WR_DECERR]))
            s.mem.write(cq_slot, old_record)
        if self.chain and job.status == m.OK and self.chainable:
            self.sources[q].append(desc)
        return job

    def finish_aborted(self, q, jobs):
        """Every job gets one record, in ring order, whether the abort hit it or not."""
        s = self.s
        queue = s.queues[q]
        s.poll(qreg(q, CQ_TAIL), s.cq_tail_value(q), 0x1FFFF)
        check_abortable(s, q, jobs)
        s.check_queue(q)
        s.rd32(qreg(q, SQ_HEAD), queue.sq_tail, 0xFFFF)
        s.wr32(qreg(q, CQ_HEAD), queue.cq_tail)

    def finish_record_error(self, q, jobs):
        """The last job's record write fails: ERROR, CPL_ERROR, then the ring is programmed again."""
        s = self.s
        queue = s.queues[q]
        last = jobs[-1]
        s.poll(qreg(q, STATUS), 3, 0x703)
        s.rd32(qreg(q, CONTROL), 0, 1)
        s.rd32(qreg(q, CPL_ERROR), last.sq_index | last.status << 16)
        s.rd32(qreg(q, CQ_TAIL), (last.slot - queue.cq_base) // 16 | (queue.phase ^ (queue.cq_tail == 0)) << 16)
        s.check_queue(q)
        s.rd32(qreg(q, SQ_HEAD), queue.sq_tail, 0xFFFF)
        s.wr32(qreg(q, CQ_BASE_LO), queue.cq_base & 0xFFFF_FFFF)
        s.rd32(qreg(q, STATUS), 0, 0x703)
        s.rd32(qreg(q, CPL_ERROR), 0)
        s.rd32(qreg(q, CQ_TAIL), 1 << 16)
        queue.cq_tail, queue.phase = 0, 1

    def reset(self):
        """Reset under traffic: every job is dropped and the queues are set up afresh."""
        s, rng = self.s, self.rng
        s.cmd(WAIT, rng.choice([0, 20, 200, rng.randint(0, 5000)]))
        s.cmd(RESET, rng.randint(1, 20))
        s.cmd(ALLOW_CLEAR)
        s.cmd(ERR_CLEAR)
        s.read_errors, s.write_errors = [], []
        s.cmd(IRQ_EXPECT, 0)
        s.rd32(ECC_COUNT, 0)
        for q in range(4):
            s.rd32(qreg(q, STATUS), 0)
            s.rd32(qreg(q, IRQ_STATUS), 0)
        self.forbid()
        self.setup_queues()


def random_test(seed, rounds=8, max_log_n=16, chain=False):
    def run(s, case):
        s.rng = random.Random(seed)
        RandomMix(s, rounds, max_log_n, chain).run()
    return run


# The registers of the given number of queues, unmapped offsets, ignored writes
# and strobes, the rules for ring registers by queue state, and a read beside a
# write. Under Verilator every access costs far more than in the event
# simulator, so the CI test takes two queues and a sample of unmapped offsets.
def regs_map_test(queue_count, unmapped_count, pair_count):
    return lambda s, case: test_regs_map(s, queue_count, unmapped_count, pair_count)


def test_regs_map(s, queue_count, unmapped_count, pair_count):
    rng = s.rng
    s.cfg(lite_delay=3)
    queues = sorted(rng.sample(range(4), queue_count))

    # Global registers
    for addr, value in [(ID, 0x4D4B4E54), (VERSION, 0x00010000), (CAPABILITY, capability(s.build))]:
        s.wr32(addr, ~value & 0xFFFF_FFFF)
        s.rd32(addr, value)
        s.rd32(addr | rng.randint(1, 3), value)
    s.wr32(ECC_COUNT, 0xFFFF_FFFF)
    s.rd32(ECC_COUNT, 0)

    # Unmapped offsets read zero and ignore writes
    unmapped = [0x010, 0x0FC, 0x200, 0x23C, 0x240, 0xFFC]
    unmapped += rng.sample(range(0x014, 0x0FC, 4), unmapped_count // 4)
    unmapped += rng.sample(range(0x204, 0xFFC, 4), unmapped_count - unmapped_count // 4)
    for addr in unmapped:
        s.wr32(addr, rng.randrange(1, 1 << 32))
        s.rd32(addr | rng.randint(0, 3), 0)
    for q in queues:
        for offset in range(0, 0x40, 4):
            s.rd32(qreg(q, offset), 0)
    s.cmd(IRQ_EXPECT, 0)

    for q in queues:
        # Base and size fields
        high = rng.randrange(1, 1 << 32)
        s.wr32(qreg(q, SQ_BASE_LO), 0xFFFF_FFFF)
        s.rd32(qreg(q, SQ_BASE_LO), 0xFFFF_FFC0)
        s.wr32(qreg(q, SQ_BASE_HI), high)
        s.rd32(qreg(q, SQ_BASE_HI), high)
        s.wr32(qreg(q, CQ_BASE_LO), 0xFFFF_FFFF)
        s.rd32(qreg(q, CQ_BASE_LO), 0xFFFF_FFF0)
        s.wr32(qreg(q, CQ_BASE_HI), high ^ 0xFFFF_FFFF)
        s.rd32(qreg(q, CQ_BASE_HI), high ^ 0xFFFF_FFFF)
        s.rd32(qreg(q, CQ_TAIL), 1 << 16)
        s.wr32(qreg(q, IRQ_ENABLE), 0xFFFF_FFFF)
        s.rd32(qreg(q, IRQ_ENABLE), 7, 7)
        s.wr32(qreg(q, IRQ_ENABLE), 0)

        # Doorbell and head writes need a ring size and a value below it
        s.wr32(qreg(q, SQ_TAIL), 1)
        s.rd32(qreg(q, SQ_TAIL), 0, 0xFFFF)
        s.wr32(qreg(q, CQ_HEAD), 1)
        s.rd32(qreg(q, CQ_HEAD), 0, 0xFFFF)
        s.wr32(qreg(q, CONTROL), 1)
        s.rd32(qreg(q, CONTROL), 0, 1)
        s.rd32(qreg(q, STATUS), 0, 0x703)
        sq_log, cq_log = rng.randint(1, 15), rng.randint(1, 15)
        s.wr32(qreg(q, SQ_SIZE), sq_log)
        s.rd32(qreg(q, SQ_SIZE), sq_log, 0xF)
        s.wr32(qreg(q, CQ_SIZE), cq_log)
        s.rd32(qreg(q, CQ_SIZE), cq_log, 0xF)
        s.wr32(qreg(q, SQ_TAIL), 1 << sq_log)
        s.rd32(qreg(q, SQ_TAIL), 0, 0xFFFF)
        s.wr32(qreg(q, SQ_TAIL), (1 << sq_log) - 1)
        s.rd32(qreg(q, SQ_TAIL), (1 << sq_log) - 1, 0xFFFF)
        s.wr32(qreg(q, CQ_HEAD), 1 << cq_log)
        s.rd32(qreg(q, CQ_HEAD), 0, 0xFFFF)
        s.wr32(qreg(q, CQ_HEAD), (1 << cq_log) - 1)
        s.rd32(qreg(q, CQ_HEAD), (1 << cq_log) - 1, 0xFFFF)

        # Read-only registers ignore writes
        for offset in (SQ_HEAD, CQ_TAIL, STATUS, CPL_ERROR):
            s.wr32(qreg(q, offset), 0xFFFF_FFFF)
        s.rd32(qreg(q, SQ_HEAD), 0, 0xFFFF)
        s.rd32(qreg(q, CQ_TAIL), 1 << 16)
        s.rd32(qreg(q, STATUS), 0)
        s.rd32(qreg(q, CPL_ERROR), 0)

        # Writing a base or size clears the ring's indices
        s.wr32(qreg(q, SQ_SIZE), sq_log)
        s.rd32(qreg(q, SQ_TAIL), 0, 0xFFFF)
        s.wr32(qreg(q, CQ_BASE_HI), high)
        s.rd32(qreg(q, CQ_HEAD), 0, 0xFFFF)
        s.rd32(qreg(q, CQ_TAIL), 1 << 16)

        # A size field of 0 is stored and keeps the queue from running
        s.wr32(qreg(q, CQ_SIZE), 0)
        s.rd32(qreg(q, CQ_SIZE), 0, 0xF)
        s.wr32(qreg(q, CONTROL), 1)
        s.rd32(qreg(q, CONTROL), 0, 1)
        s.wr32(qreg(q, CQ_SIZE), cq_log)

        # An empty running queue takes no ring writes
        weight = rng.randint(1, 16)
        s.wr32(qreg(q, CONTROL), 1 | (weight - 1) << 8)
        s.rd32(qreg(q, CONTROL), 1 | (weight - 1) << 8, 0xF01)
        s.rd32(qreg(q, STATUS), 1, 0x703)
        s.wr32(qreg(q, SQ_BASE_LO), 0x1234_5678)
        s.wr32(qreg(q, SQ_BASE_HI), 0)
        s.wr32(qreg(q, SQ_SIZE), 0)
        s.wr32(qreg(q, CQ_BASE_LO), 0x1234_5678)
        s.wr32(qreg(q, CQ_BASE_HI), 0)
        s.wr32(qreg(q, CQ_SIZE), 0)
        s.rd32(qreg(q, SQ_BASE_LO), 0xFFFF_FFC0)
        s.rd32(qreg(q, SQ_BASE_HI), high)
        s.rd32(qreg(q, SQ_SIZE), sq_log, 0xF)
        s.rd32(qreg(q, CQ_BASE_LO), 0xFFFF_FFF0)
        s.rd32(qreg(q, CQ_BASE_HI), high)
        s.rd32(qreg(q, CQ_SIZE), cq_log, 0xF)
        s.wr32(qreg(q, CQ_HEAD), 1)
        s.rd32(qreg(q, CQ_HEAD), 1, 0xFFFF)
        s.wr32(qreg(q, CQ_HEAD), 0)

        # Disable, then abort of the idle queue, STOPPED and its interrupt
        s.wr32(qreg(q, CONTROL), (weight - 1) << 8)
        s.poll(qreg(q, STATUS), 0, 0x703)
        s.wr32(qreg(q, IRQ_ENABLE), 2)
        s.wr32(qreg(q, ABORT), 1)
        s.rd32(qreg(q, ABORT), 0)
        s.poll(qreg(q, STATUS), 2, 0x703)
        s.rd32(qreg(q, IRQ_STATUS), 2)
        s.cmd(IRQ_EXPECT, 1 << q)
        s.wr32(qreg(q, IRQ_ENABLE), 5)
        s.cmd(IRQ_EXPECT, 0)
        s.wr32(qreg(q, IRQ_ENABLE), 2)
        s.cmd(IRQ_EXPECT, 1 << q)
        s.wr32(qreg(q, IRQ_STATUS), 5)
        s.rd32(qreg(q, IRQ_STATUS), 2)
        s.wr32(qreg(q, IRQ_STATUS), 2)
        s.rd32(qreg(q, IRQ_STATUS), 0)
        s.cmd(IRQ_EXPECT, 0)

        # An abort of a stopped queue enters STOPPED again
        s.wr32(qreg(q, ABORT), 1)
        s.rd32(qreg(q, STATUS), 2, 0x703)
        s.rd32(qreg(q, IRQ_STATUS), 2)
        s.wr32(qreg(q, IRQ_STATUS), 2)

        # A stopped queue takes ring writes, and ENABLE resumes it
        s.wr32(qreg(q, SQ_BASE_LO), 0x0000_1040)
        s.rd32(qreg(q, SQ_BASE_LO), 0x0000_1040)
        s.wr32(qreg(q, CONTROL), 1)
        s.rd32(qreg(q, STATUS), 1, 0x703)
        s.wr32(qreg(q, CONTROL), 0)
        s.poll(qreg(q, STATUS), 0, 0x703)

    # Strobes other than all ones write the full word, and the low address bits are ignored
    for q in queues:
        value = rng.randrange(1 << 32)
        s.cfg(write_strobe=rng.choice([0x0, 0x1, 0x6, 0x8, 0xE]))
        s.wr32(qreg(q, SQ_BASE_HI), value)
        s.cfg(write_strobe=0xF)
        s.rd32(qreg(q, SQ_BASE_HI), value)
        s.wr32(qreg(q, IRQ_ENABLE) | rng.randint(1, 3), 5)
        s.rd32(qreg(q, IRQ_ENABLE), 5, 7)

    # A read and a write presented together are served one after the other
    for _ in range(pair_count):
        s.cfg(lite_delay=rng.randint(0, 4))
        q, other = rng.sample(queues, 2)
        value = rng.randrange(1 << 32)
        s.cmd(ACCESS_PAIR, qreg(other, IRQ_ENABLE), 5, qreg(q, CQ_BASE_HI), value)
        s.rd32(qreg(q, CQ_BASE_HI), value)
        s.cmd(ACCESS_PAIR, ID, 0x4D4B4E54, rng.choice(unmapped), value)

    # Reset returns every register to its reset value
    s.cmd(RESET, 3)
    s.cmd(IRQ_EXPECT, 0)
    for q in queues:
        for offset in range(0, 0x40, 4):
            s.rd32(qreg(q, offset), 0)


class CapturedJob:
    def __init__(self, checks, tail, irq):
        self.checks, self.tail, self.irq = checks, tail, irq


def submit_captured(s, q, desc):
    """Submits one descriptor without a doorbell and keeps the bytes its record and result must hold.

    The expected bytes are taken at once, because a later job of a wrapping ring
    writes its record into the same slot of the model's memory.
    """
    queue = s.queues[q]
    before = len(queue.unchecked)
    queue.irq = 0
    s.submit(q, [desc], doorbell=False)
    checks = []
    for kind, addr, length in queue.unchecked[before:]:
        if kind == "record":
            checks.append((addr, s.mem.read(addr, length)))
        elif not s.overlaps(s.undefined, addr, addr + length):
            checks.append((addr - 64, s.mem.read(addr - 64, length + 128)))
    del queue.unchecked[before:]
    return CapturedJob(checks, s.cq_tail_value(q), bool(queue.irq))


def short_job(s, mix, tag, flags, product_share):
    """A descriptor that fails a check, a DESC_ERROR fetch or a short N = 256 job."""
    kind = s.rng.random()
    if kind < 0.1:
        return mix.bad_job(tag, flags), s.rng.choice([RD_SLVERR, RD_DECERR])
    if kind < 1 - product_share:
        return mix.bad_job(tag, flags), None
    return s.product(8, s.rng.choice([8, 16, 28]), tag, flags, full_size=False), None


# Rings that wrap many times: bases that carry into the high word, a ring that
# ends at the top of the 48-bit space, a completion ring smaller than its
# submission ring so that the engine waits for CQ_HEAD, and doorbells written
# one descriptor at a time while the engine fetches
def ring_wrap_test(rounds, product_share):
    return lambda s, case: test_ring_wrap(s, rounds, product_share)


def test_ring_wrap(s, rounds, product_share):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    s.cfg(rd_latency=30, rd_jitter=20, ar_stall=20, aw_stall=20, w_stall=20, r_gap=10, b_gap=10,
          b_latency=30, interleave=1, lite_delay=1)
    layout = [
        # sq_log, cq_log, sq_base, cq_base, batch
        (1, 1, 0xA5A5_0000_1000, 0xA5A5_0000_2000, 1),
        (2, 3, 0x1_FFFF_FFC0, 0x2_FFFF_FFC0, 3),
        (3, 2, 0xFFFF_FFFF_FE00, 0xFFFF_FFFF_FDC0, 7),
        (4, 5, 0x3_FFFF_FE00, 0x4_FFFF_FF00, 12),
    ]
    irq_enable = {0: 1, 1: 0, 2: 1, 3: 7}
    for q, (sq_log, cq_log, sq_base, cq_base, _) in enumerate(layout):
        s.setup_queue(q, sq_log, cq_log, weight=rng.randint(1, 16), irq_enable=irq_enable[q],
                      sq_base=sq_base, cq_base=cq_base)
    tag = 0x3A00
    for round_index in range(rounds):
        jobs = {}
        for q, (sq_log, cq_log, _, _, batch) in enumerate(layout):
            queue = s.queues[q]
            jobs[q] = []
            for _ in range(batch if round_index % 2 == 0 else rng.randint(1, batch)):
                desc, error = short_job(s, mix, tag, rng.randint(0, 1), product_share)
                tag += 1
                if error:
                    s.error_range(queue.sq_base + 64 * queue.sq_tail, 64, error)
                jobs[q].append(submit_captured(s, q, desc))
                s.wr32(qreg(q, SQ_TAIL), queue.sq_tail)
                s.cmd(WAIT, rng.choice([0, 0, 3, 17]))

            # A slot that SQ_HEAD has passed is the host's again, so its job keeps the fetched descriptor
            if q == 0:
                s.poll(qreg(q, SQ_HEAD), queue.sq_tail, 0xFFFF)
                s.load(queue.sq_base + 64 * ((queue.sq_tail - 1) % (1 << queue.sq_log)), rng.randbytes(64))

        # Each ring is read back in steps of at most its free entries
        for q in rng.sample(range(4), 4):
            queue = s.queues[q]
            room = (1 << queue.cq_log) - 1
            for start in range(0, len(jobs[q]), room):
                step = jobs[q][start:start + room]
                s.poll(qreg(q, CQ_TAIL), step[-1].tail, 0x1FFFF)
                for job in step:
                    for addr, data in job.checks:
                        s.check_bytes(addr, data)
                s.wr32(qreg(q, CQ_HEAD), step[-1].tail & 0xFFFF)
            s.rd32(qreg(q, SQ_HEAD), queue.sq_tail, 0xFFFF)
            s.rd32(qreg(q, STATUS), 1, 0x703)
            irq = any(job.irq for job in jobs[q])
            s.rd32(qreg(q, IRQ_STATUS), int(irq))
        s.cmd(IRQ_EXPECT, sum(1 << q for q in range(4) if any(job.irq for job in jobs[q]) and irq_enable[q] & 1))
        for q in range(4):
            s.wr32(qreg(q, IRQ_STATUS), 1)
        s.cmd(IRQ_EXPECT, 0)
        s.cmd(ERR_CLEAR)
        s.read_errors = []
        mix.forbid()


# Weighted round robin over four queues that stay eligible: each queue's ring
# is filled before its doorbell, and the order of the descriptor fetches must
# give every queue exactly its weight of consecutive acceptances in turn
def wrr_test(set_count, jobs_per_queue):
    return lambda s, case: test_wrr_weights(s, set_count, jobs_per_queue)


def test_wrr_weights(s, set_count, jobs_per_queue):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    sq_log, cq_log = 6, 7
    stride = 64 << sq_log
    base = s.buffer(4 * stride)
    weight_sets = [[1, 16, 2, 7], [3, 1, 1, 5], [rng.randint(1, 16) for _ in range(4)], [16, 16, 16, 16]]
    weight_sets = weight_sets[:set_count]
    for q in range(4):
        s.setup_queue(q, sq_log, cq_log, sq_base=base + q * stride)
    enables = [rng.randrange(8) for _ in range(4)]
    for q in range(4):
        s.wr32(qreg(q, IRQ_ENABLE), enables[q])
    for weights in weight_sets:
        s.cfg(rd_latency=rng.choice([4, 12, 40]), rd_jitter=rng.choice([0, 10]), b_latency=rng.choice([0, 4]),
              ar_stall=rng.choice([0, 10]), aw_stall=rng.choice([0, 10]), lite_delay=0)
        first_slots = 0
        irq = 0
        for q in range(4):
            queue = s.queues[q]
            queue.irq = 0
            first_slots |= queue.sq_tail << (16 * q)
            s.wr32(qreg(q, CONTROL), 1 | (weights[q] - 1) << 8)
            for _ in range(jobs_per_queue):
                desc, error = mix.bad_job(rng.randrange(1 << 32), rng.randint(0, 1)), None
                if rng.random() < 0.05:
                    error = rng.choice([RD_SLVERR, RD_DECERR])
                    s.error_range(queue.sq_base + 64 * queue.sq_tail, 64, error)
                s.submit(q, [desc], doorbell=False)
        s.cmd(FETCH_LOG, 1)
        for q in range(4):
            s.wr32(qreg(q, SQ_TAIL), s.queues[q].sq_tail)
        s.cmd(FETCH_LOG, 2)
        for q in range(4):
            s.wait_done(q)
            s.rd32(qreg(q, IRQ_STATUS), s.queues[q].irq)
            if s.queues[q].irq & enables[q]:
                irq |= 1 << q
        s.cmd(FETCH_LOG, 0)
        s.cmd(FETCH_CHECK, base, stride, sum(w << (8 * q) for q, w in enumerate(weights)) | sq_log << 32,
              sum(jobs_per_queue << (16 * q) for q in range(4)), first_slots)
        s.cmd(IRQ_EXPECT, irq)
        for q in range(4):
            s.wr32(qreg(q, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)
        s.cmd(ERR_CLEAR)
        s.read_errors = []
        mix.forbid()


# Queue 3 at weight 2 fills the job table and empties its ring, queue 0 then
# waits eligible, and queue 3's host adds one descriptor each time its ring is
# empty again, while the table is still full. Queue 3 stops being eligible after
# each of its acceptances, so queue 0 must be accepted within queue 3's weight.
def test_wrr_refill(s, case):
    sq_log = cq_log = 6
    stride = 64 << sq_log
    base = s.buffer(4 * stride)
    weights = {0: 1, 3: 2}
    refills = 8
    s.cfg(rd_latency=20, lite_delay=0)
    for q, weight in weights.items():
        s.setup_queue(q, sq_log, cq_log, weight, sq_base=base + q * stride)

    def inverse(tag):
        return s.point_job(m.NTT_INV, 11, s.points(1 << 11), b"", tag)

    # Queue 3 fills the table, then queue 0's doorbell is the first write after the mark
    s.cmd(FETCH_LOG, 1)
    s.submit(3, [inverse(0x7300 + i) for i in range(4)])
    s.cmd(FETCH_WAIT, base, stride, 3, 4, 20_000)
    s.rd32(qreg(3, STATUS), 0x401, 0x703)
    s.cmd(FETCH_LOG, 2)
    s.submit(0, [s.point_job(m.NTT_FWD, 8, s.points(1 << 8), b"", 0x7000 + i) for i in range(4)])

    # One descriptor at a time once the last one is accepted
    for index in range(refills):
        s.submit(3, [inverse(0x7304 + index)])
        s.cmd(FETCH_WAIT, base, stride, 3, 5 + index, 40_000)
    s.wait_done(3)
    s.wait_done(0)
    s.cmd(FETCH_LOG, 0)
    s.cmd(FETCH_WITHIN, base, stride, 0, sum(w << (8 * q) for q, w in weights.items()))
    for q in weights:
        s.rd32(qreg(q, STATUS), 1, 0x703)


# A failed record write puts the queue in ERROR while later jobs of the queue
# are accepted. They retire without records and are counted in CPL_ERROR. An
# abort in ERROR then gives STOPPED with CPL_ERROR kept, and the queue runs
# again once its completion ring is programmed. Queue 1 must go on throughout.
def test_error_abort(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    s.cfg(rd_latency=20, lite_delay=0)
    s.setup_queue(0, sq_log=4, cq_log=4, irq_enable=4)
    s.setup_queue(1, sq_log=3, cq_log=3, irq_enable=1)
    for later_long, latency in ((False, 800), (True, 300)):
        queue = s.queues[0]
        s.cfg(b_latency=latency)
        cq_tail, phase = queue.cq_tail, queue.phase
        slots = [queue.cq_base + 16 * ((cq_tail + i) % (1 << queue.cq_log)) for i in range(4)]
        old = [s.mem.read(slot, 16) for slot in slots]
        first = queue.sq_tail
        failing = mix.bad_job(rng.randrange(1 << 32), 0)
        status = m.check(failing, s.build)
        s.error_range(slots[0], 16, rng.choice([WR_SLVERR, WR_DECERR]))
        later = [s.product(10, 27, 0xE1A0) if later_long else mix.bad_job(rng.randrange(1 << 32), 1)]
        later += [mix.bad_job(rng.randrange(1 << 32), 1) for _ in range(2)]
        if later_long:
            stop_watch(s, later[:1])
        s.submit(0, [failing] + later)
        queue.unchecked, queue.cq_tail, queue.phase = [], cq_tail, phase
        for slot, data in zip(slots, old):
            s.mem.write(slot, data)
        s.submit(1, [s.random_int_mul(8, 16, 0xE1B0 + later_long, flags=1)])

        s.poll(qreg(0, STATUS), 3, 0x3)
        s.rd32(qreg(0, CONTROL), 0, 1)
        if later_long:
            abort_queue(s, 0)
            s.poll(qreg(0, STATUS), 2, 0x703)
            s.cmd(STOP_CHECK, STOP_ABORTED)
            s.rd32(qreg(0, CPL_ERROR), first | status << 16, 0xFF_FFFF)
        else:
            s.poll(qreg(0, STATUS), 3, 0x703)
            s.rd32(qreg(0, CPL_ERROR), first | status << 16 | 3 << 24)
            s.rd32(qreg(0, IRQ_STATUS), 4)
            s.wr32(qreg(0, ABORT), 1)
            s.poll(qreg(0, STATUS), 2, 0x703)
            s.rd32(qreg(0, CPL_ERROR), first | status << 16 | 3 << 24)
        s.rd32(qreg(0, IRQ_STATUS), 6)
        s.rd32(qreg(0, CONTROL), 0, 1)
        s.rd32(qreg(0, CQ_TAIL), cq_tail | phase << 16)
        s.rd32(qreg(0, SQ_HEAD), queue.sq_tail, 0xFFFF)
        for slot, data in zip(slots, old):
            s.check_bytes(slot, data)
        s.wait_done(1)
        s.rd32(qreg(1, IRQ_STATUS), 1)
        s.cmd(IRQ_EXPECT, 0b11)
        for q in range(2):
            s.wr32(qreg(q, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)
        s.cmd(ERR_CLEAR)
        s.write_errors = []
        s.cfg(b_latency=0)
        mix.forbid()

        # The ring programmed again, and the queue runs from SQ_HEAD
        s.wr32(qreg(0, CQ_BASE_LO), queue.cq_base & 0xFFFF_FFFF)
        s.rd32(qreg(0, CQ_TAIL), 1 << 16)
        queue.cq_tail, queue.phase = 0, 1
        s.wr32(qreg(0, CONTROL), 1)
        s.rd32(qreg(0, STATUS), 1, 0x703)
        s.submit(0, [s.random_int_mul(8, 20, 0xE1C0 + later_long), mix.bad_job(0xE1D0, 0)])
        s.wait_done(0)
        s.rd32(qreg(0, STATUS), 1, 0x703)
        s.rd32(qreg(0, IRQ_STATUS), 0)


# A queue that is the only eligible one keeps the grant past its weight, and a
# queue whose doorbell comes during another queue's run is fetched once that
# run has reached its weight
def test_wrr_sole(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    sq_log, cq_log = 6, 7
    stride = 64 << sq_log
    base = s.buffer(4 * stride)
    for q in range(4):
        s.setup_queue(q, sq_log, cq_log, sq_base=base + q * stride)

    def descriptors(q, count):
        s.submit(q, [mix.bad_job(rng.randrange(1 << 32), 0) for _ in range(count)], doorbell=False)

    # Weight 1 alone, with the other queues RUNNING and empty
    s.cfg(rd_latency=4, lite_delay=0)
    first_slots = s.queues[0].sq_tail
    descriptors(0, 8)
    s.cmd(FETCH_LOG, 1)
    s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
    s.wait_done(0)
    s.cmd(FETCH_LOG, 0)
    s.cmd(FETCH_CHECK, base, stride, 0x01_01_01_01 | sq_log << 32, 8, first_slots)

    # The four fetches that fill the job table, at weight 16 and then at weight
    # 1, which must not take longer, as no slot goes to an empty queue
    s.cfg(rd_latency=300)
    for weight, mode in ((16, 0), (1, 1)):
        s.wr32(qreg(0, CONTROL), 1 | (weight - 1) << 8)
        descriptors(0, 4)
        s.cmd(FETCH_LOG, 1)
        s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
        s.wait_done(0)
        s.cmd(FETCH_LOG, 0)
        s.cmd(FETCH_SPAN, 4, mode)

    # Queue 0 at weight 3 alone, then queue 1's doorbell while the job table is
    # full, after 4, about 8 and about 12 fetches of queue 0. Last, queue 3's
    # doorbell and then queue 1's, so queue 3 must also wait for queue 1's run.
    s.cfg(rd_latency=300, rd_jitter=0, ar_stall=0, b_latency=0)
    s.wr32(qreg(0, CONTROL), 1 | 2 << 8)
    s.wr32(qreg(1, CONTROL), 1 | 1 << 8)
    for delay, newcomers in ((0, [1]), (330, [1]), (660, [1]), (0, [3, 1])):
        first_slots = sum(s.queues[q].sq_tail << (16 * q) for q in range(4))
        counts = [24, 4, 0, 4 if 3 in newcomers else 0]
        for q, count in enumerate(counts):
            if count:
                descriptors(q, count)
        s.cmd(FETCH_LOG, 1)
        s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
        s.cmd(WAIT, delay)
        s.cmd(WAIT_TRAFFIC, 4, 0, 2000)
        s.cmd(FETCH_LOG, 2)
        for q in newcomers:
            s.wr32(qreg(q, SQ_TAIL), s.queues[q].sq_tail)
        for q in [0] + newcomers:
            s.wait_done(q)
        s.cmd(FETCH_LOG, 0)
        s.cmd(FETCH_BOUND, 0, 1, 3, base, stride)
        s.cmd(FETCH_CHECK, base, stride, 0x01_01_02_03 | sq_log << 32, sum(c << (16 * q) for q, c in enumerate(counts)),
              first_slots)
    for q in range(4):
        s.rd32(qreg(q, STATUS), 1, 0x703)


# CPL_ERROR counts the jobs retired without a record, also those that an abort
# in ERROR retires, and keeps the count in STOPPED. Programming the completion
# ring in STOPPED or ERROR clears it and restarts the ring at entry 0 with
# phase 1, while the submission ring keeps its head and tail.
def test_cpl_error_ring(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    s.cfg(rd_latency=20, lite_delay=0)
    s.setup_queue(0, sq_log=4, cq_log=3, irq_enable=6)
    s.setup_queue(1, sq_log=3, cq_log=3, irq_enable=1)
    queue = s.queues[0]
    s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 0) for _ in range(3)])
    s.wait_done(0)
    rounds = ((True, True, CQ_BASE_LO, 300), (False, False, CQ_SIZE, 800), (True, False, CQ_BASE_HI, 800))
    for abort, running, ring_reg, latency in rounds:
        s.cfg(b_latency=latency)
        cq_tail, phase = queue.cq_tail, queue.phase
        slots = [queue.cq_base + 16 * ((cq_tail + i) % (1 << queue.cq_log)) for i in range(4)]
        old = [s.mem.read(slot, 16) for slot in slots]
        first = queue.sq_tail
        failing = mix.bad_job(rng.randrange(1 << 32), 0)
        status = m.check(failing, s.build)
        s.error_range(slots[0], 16, rng.choice([WR_SLVERR, WR_DECERR]))
        later = [s.product(12, 26, 0xC0A0) if running else mix.bad_job(rng.randrange(1 << 32), 1)]
        later += [mix.bad_job(rng.randrange(1 << 32), 1) for _ in range(2)]
        s.cmd(ARM)
        s.submit(0, [failing] + later)
        queue.unchecked, queue.cq_tail, queue.phase = [], cq_tail, phase
        for slot, data in zip(slots, old):
            s.mem.write(slot, data)
        s.submit(1, [s.random_int_mul(8, 16, 0xC0B0, flags=1)])
        cpl_error = first | status << 16 | 3 << 24

        if running:
            # A ring write in ERROR with jobs in flight is ignored
            s.poll(qreg(0, STATUS), 3, 0x3)
            s.wr32(qreg(0, CQ_BASE_LO), (queue.cq_base + 0x1000) & 0xFFFF_FFFF)
            s.cmd(RD32_GE, qreg(0, STATUS), 0x103, 0x703)
            s.rd32(qreg(0, CQ_BASE_LO), queue.cq_base & 0xFFFF_FFFF)
            s.rd32(qreg(0, CPL_ERROR), first | status << 16, 0xFF_FFFF)
            s.rd32(qreg(0, CQ_TAIL), cq_tail | phase << 16)
        else:
            s.poll(qreg(0, STATUS), 3, 0x703)
            s.rd32(qreg(0, CPL_ERROR), cpl_error)
        s.rd32(qreg(0, CONTROL), 0, 1)
        if abort:
            # The product must not have reached its store when the abort comes
            if running:
                s.cmd(NO_STORE)
            s.wr32(qreg(0, ABORT), 1)
            s.poll(qreg(0, STATUS), 2, 0x703)
            s.rd32(qreg(0, IRQ_STATUS), 6)
        else:
            s.rd32(qreg(0, IRQ_STATUS), 4)
        s.rd32(qreg(0, CPL_ERROR), cpl_error)
        s.rd32(qreg(0, CQ_TAIL), cq_tail | phase << 16)
        s.rd32(qreg(0, CQ_HEAD), cq_tail)
        s.rd32(qreg(0, SQ_HEAD), queue.sq_tail, 0xFFFF)
        for slot, data in zip(slots, old):
            s.check_bytes(slot, data)
        s.wait_done(1)
        s.cmd(ERR_CLEAR)
        s.write_errors = []
        s.cfg(b_latency=0)
        mix.forbid()

        # Descriptors submitted before the ring is programmed wait at SQ_HEAD
        head = queue.sq_tail
        queue.cq_tail, queue.phase = 0, 1
        s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 1), s.random_int_mul(8, 20, 0xC0C0, flags=1)])
        s.cmd(WAIT, 200)
        s.rd32(qreg(0, SQ_HEAD), head, 0xFFFF)
        value = {CQ_BASE_LO: queue.cq_base & 0xFFFF_FFFF, CQ_BASE_HI: queue.cq_base >> 32,
                 CQ_SIZE: queue.cq_log}[ring_reg]
        s.wr32(qreg(0, ring_reg), value)
        s.rd32(qreg(0, CPL_ERROR), 0)
        s.rd32(qreg(0, CQ_TAIL), 1 << 16)
        s.rd32(qreg(0, CQ_HEAD), 0)
        s.rd32(qreg(0, STATUS), 2 if abort else 0, 0x703)
        s.rd32(qreg(0, SQ_HEAD), head, 0xFFFF)
        s.rd32(qreg(0, SQ_TAIL), queue.sq_tail, 0xFFFF)
        s.rd32(qreg(0, IRQ_STATUS), 6 if abort else 4)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.wr32(qreg(0, CONTROL), 1)
        s.rd32(qreg(0, STATUS), 1, 0x3)
        s.wait_done(0)
        s.rd32(qreg(0, STATUS), 1, 0x703)
        s.rd32(qreg(0, IRQ_STATUS), 1)
        s.rd32(qreg(1, IRQ_STATUS), 1)
        for q in range(2):
            s.wr32(qreg(q, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)


# A queue in ERROR ignores ENABLE. After an abort, ENABLE without a new
# completion ring resumes at CQ_TAIL and CPL_ERROR keeps its value, until
# another failed record write loads its own job and counts from zero.
def test_cpl_error_restart(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    s.cfg(rd_latency=20, lite_delay=0)
    s.setup_queue(0, sq_log=4, cq_log=3, irq_enable=6)
    queue = s.queues[0]
    stride = 64 << queue.sq_log
    s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 0) for _ in range(7)])
    s.wait_done(0)

    def fail_record(later_count):
        s.cfg(b_latency=800)
        cq_tail, phase = queue.cq_tail, queue.phase
        slots = [queue.cq_base + 16 * ((cq_tail + i) % (1 << queue.cq_log)) for i in range(later_count + 1)]
        old = [s.mem.read(slot, 16) for slot in slots]
        first = queue.sq_tail
        failing = mix.bad_job(rng.randrange(1 << 32), 0)
        status = m.check(failing, s.build)
        s.error_range(slots[0], 16, rng.choice([WR_SLVERR, WR_DECERR]))
        s.submit(0, [failing] + [mix.bad_job(rng.randrange(1 << 32), 1) for _ in range(later_count)])
        queue.unchecked, queue.cq_tail, queue.phase = [], cq_tail, phase
        for slot, data in zip(slots, old):
            s.mem.write(slot, data)

        cpl_error = first | status << 16 | later_count << 24
        s.poll(qreg(0, STATUS), 3, 0x703)
        s.rd32(qreg(0, CPL_ERROR), cpl_error)
        s.rd32(qreg(0, CQ_TAIL), cq_tail | phase << 16)
        s.rd32(qreg(0, SQ_HEAD), queue.sq_tail, 0xFFFF)
        s.rd32(qreg(0, IRQ_STATUS), 4)
        for slot, data in zip(slots, old):
            s.check_bytes(slot, data)
        s.cmd(ERR_CLEAR)
        s.write_errors = []
        s.cfg(b_latency=0)
        mix.forbid()
        return cpl_error

    def restart(cpl_error, jobs):
        # ENABLE in ERROR, then a doorbell, and nothing may be fetched
        head, tail = queue.sq_tail, s.cq_tail_value(0)
        s.wr32(qreg(0, CONTROL), 1)
        s.rd32(qreg(0, STATUS), 3, 0x703)
        s.rd32(qreg(0, CONTROL), 0, 1)
        s.cmd(FETCH_LOG, 1)
        s.submit(0, jobs)
        s.cmd(WAIT, 300)
        s.cmd(FETCH_LOG, 0)
        s.cmd(FETCH_CHECK, queue.sq_base, stride, 0x01_01_01_01 | queue.sq_log << 32, 0, 0)
        s.rd32(qreg(0, STATUS), 3, 0x703)
        s.rd32(qreg(0, CONTROL), 0, 1)
        s.rd32(qreg(0, SQ_HEAD), head, 0xFFFF)
        s.rd32(qreg(0, CQ_TAIL), tail)
        s.rd32(qreg(0, CPL_ERROR), cpl_error)

        # Abort to STOPPED, which keeps CPL_ERROR and the tail
        s.wr32(qreg(0, ABORT), 1)
        s.poll(qreg(0, STATUS), 2, 0x703)
        s.rd32(qreg(0, IRQ_STATUS), 6)
        s.rd32(qreg(0, CPL_ERROR), cpl_error)
        s.rd32(qreg(0, CQ_TAIL), tail)
        s.rd32(qreg(0, SQ_HEAD), head, 0xFFFF)
        s.wr32(qreg(0, IRQ_STATUS), 7)

        # ENABLE without a new ring, so the records go on from CQ_TAIL
        s.wr32(qreg(0, CONTROL), 1)
        s.wait_done(0)
        s.rd32(qreg(0, STATUS), 1, 0x703)
        s.rd32(qreg(0, CPL_ERROR), cpl_error)
        s.rd32(qreg(0, IRQ_STATUS), 1)
        s.wr32(qreg(0, IRQ_STATUS), 7)

    # Entry 7 fails with three later jobs. The restart writes entry 7 with
    # phase one and entry 0 with phase zero.
    cpl_error = fail_record(3)
    restart(cpl_error, [mix.bad_job(rng.randrange(1 << 32), 1), s.product(8, 16, 0xC1A0, flags=1, full_size=False)])

    # A later failure takes its own job and counts from zero
    cpl_error = fail_record(1)
    restart(cpl_error, [s.product(8, 16, 0xC1B0, flags=1, full_size=False)])
    fail_record(0)

    # Only a new ring clears CPL_ERROR and leaves ERROR
    s.wr32(qreg(0, CQ_BASE_LO), queue.cq_base & 0xFFFF_FFFF)
    queue.cq_tail, queue.phase = 0, 1
    s.rd32(qreg(0, STATUS), 0, 0x703)
    s.rd32(qreg(0, CPL_ERROR), 0)
    s.rd32(qreg(0, CQ_TAIL), 1 << 16)
    s.wr32(qreg(0, IRQ_STATUS), 7)
    s.wr32(qreg(0, CONTROL), 1)
    s.submit(0, [s.product(8, 16, 0xC1C0, flags=1, full_size=False)])
    s.wait_done(0)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.wr32(qreg(0, IRQ_STATUS), 7)
    s.cmd(IRQ_EXPECT, 0)


# AXI4-Lite accesses cut by a reset: only AW, only W, both with B held, AR with
# R held, and both kinds right after their handshakes. No response may follow,
# every register must be back at its reset value, and a read and a write in the
# first cycle after the reset are served.
def test_reset_lite(s, case):
    s.setup_queue(0)
    s.cfg(lite_delay=0)
    open_addr = qreg(1, SQ_BASE_LO)
    first_addr = qreg(2, SQ_BASE_LO)
    reset_values = [(ID, 0x4D4B4E54), (VERSION, 0x00010000), (CAPABILITY, capability(s.build)), (ECC_COUNT, 0)]
    reset_values += [(qreg(q, offset), 0) for q in range(4) for offset in range(0, 0x40, 4)]
    cases = [(mode, cycles) for cycles in (1, 4) for mode in range(6)]
    for index, (mode, cycles) in enumerate(cases):
        # Registers away from their reset values
        s.wr32(qreg(3, SQ_SIZE), 5)
        s.wr32(qreg(3, CQ_BASE_HI), 0x1234 + index)
        s.wr32(qreg(3, CONTROL), 0xF00)
        s.wr32(qreg(3, IRQ_ENABLE), 7)
        s.wr32(qreg(1, SQ_BASE_HI), 0xA5A5_0000 + index)
        open_value = 0x5A5A_5A40 + (index << 6)
        first_value = 0x3C3C_3C00 + (index << 6)
        if mode in (3, 5):
            s.cmd(LITE_RESET, mode | cycles << 8, ID, VERSION | 0x00010000 << 32, first_addr | first_value << 32)
        else:
            s.cmd(LITE_RESET, mode | cycles << 8, open_addr | open_value << 32, ID | 0x4D4B4E54 << 32,
                  first_addr | first_value << 32)
        s.cmd(IRQ_EXPECT, 0)
        s.rd32(first_addr, first_value)
        for addr, value in reset_values:
            if addr != first_addr:
                s.rd32(addr, value)
        s.wr32(first_addr, 0)
    s.setup_queue(0)
    s.submit(0, [s.random_int_mul(8, 20, 0x1E5E, flags=1)])
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 1)


# A write of one to an IRQ_STATUS bit swept over the cycles around the record
# response that sets it: COMPLETION by a record with the IRQ flag, STOPPED by
# the record that ends an abort, ERROR by a record write that fails. Whichever
# comes first, irq_o must rise after the response.
def test_irq_race(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    s.cfg(lite_delay=0, rd_jitter=0, b_jitter=1, b_latency=4)
    s.setup_queue(0, sq_log=7, cq_log=7, irq_enable=1)
    s.setup_queue(2, sq_log=7, cq_log=7, irq_enable=2)
    s.setup_queue(3, sq_log=4, cq_log=4, irq_enable=4)

    # COMPLETION
    s.cfg(rd_latency=8)
    s.cmd(IRQ_WATCH, 0)
    for delay in range(64):
        s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 1)])
        s.cmd(WAIT, delay)
        s.wr32(qreg(0, IRQ_STATUS), 1)
        s.wait_done(0)
        s.cmd(IRQ_SEEN, 4, qreg(0, IRQ_STATUS), 1)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)
    s.cmd(IRQ_TALLY)

    # STOPPED, after an abort during the descriptor fetch
    s.cfg(rd_latency=40)
    s.cmd(IRQ_WATCH, 2)
    queue = s.queues[2]
    for delay in range(96):
        job = submit_tracked(s, 2, mix.bad_job(rng.randrange(1 << 32), 0))
        s.wr32(qreg(2, SQ_TAIL), queue.sq_tail)
        s.cmd(WAIT, 8)
        s.wr32(qreg(2, ABORT), 1)
        s.cmd(WAIT, delay)
        s.wr32(qreg(2, IRQ_STATUS), 2)
        s.poll(qreg(2, STATUS), 2, 0x703)
        s.cmd(IRQ_SEEN, 4, qreg(2, IRQ_STATUS), 2)
        check_abortable(s, 2, [job])
        s.wait_done(2)
        s.wr32(qreg(2, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)
        s.wr32(qreg(2, CONTROL), 1)
    s.cmd(IRQ_TALLY)

    # ERROR, with the record's entry failing every time
    s.cfg(rd_latency=8)
    s.cmd(IRQ_WATCH, 3)
    queue = s.queues[3]
    s.error_range(queue.cq_base, 16, WR_SLVERR)
    for delay in range(64):
        old = s.mem.read(queue.cq_base, 16)
        s.submit(3, [mix.bad_job(rng.randrange(1 << 32), 0)])
        queue.unchecked, queue.cq_tail, queue.phase = [], 0, 1
        s.mem.write(queue.cq_base, old)
        s.cmd(WAIT, delay)
        s.wr32(qreg(3, IRQ_STATUS), 4)
        s.poll(qreg(3, STATUS), 3, 0x703)
        s.cmd(IRQ_SEEN, 4, qreg(3, IRQ_STATUS), 4)
        s.check_bytes(queue.cq_base, old)
        s.wr32(qreg(3, CQ_BASE_LO), queue.cq_base & 0xFFFF_FFFF)
        s.wr32(qreg(3, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)
        s.wr32(qreg(3, CONTROL), 1)
    s.cmd(IRQ_TALLY)


# ENABLE cleared and ABORT written in steps of one cycle over the acceptance of
# queue 0's descriptors, which wait for a slot in a job table that queue 1's
# slow fetches fill, so the acceptance cycle is fixed. A job accepted before
# the write completes normally after the clear and ends ABORTED after the
# abort, a job not yet accepted is fetched once ENABLE is set again, and no
# descriptor is fetched while the queue is off.
def test_accept_race(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    sq_log, cq_log = 7, 7
    stride = 64 << sq_log
    base = s.buffer(4 * stride)
    s.setup_queue(0, sq_log, cq_log, sq_base=base)
    s.setup_queue(1, sq_log, cq_log, sq_base=base + stride)
    latency = 60
    s.cfg(rd_latency=latency, rd_jitter=0, ar_stall=0, b_latency=0, b_jitter=1, lite_delay=0)
    queue = s.queues[0]
    for action in ("clear", "abort"):
        for delay in range(52, 74):
            first_slots = queue.sq_tail
            s.submit(1, [mix.bad_job(rng.randrange(1 << 32), 0) for _ in range(4)])
            s.cmd(WAIT_TRAFFIC, 4, 0, 2000)
            s.cmd(FETCH_LOG, 1)
            jobs = [submit_tracked(s, 0, mix.bad_job(rng.randrange(1 << 32), 0)) for _ in range(2)]
            s.wr32(qreg(0, SQ_TAIL), queue.sq_tail)
            s.cmd(WAIT, delay)
            if action == "clear":
                s.wr32(qreg(0, CONTROL), 0)
                s.poll(qreg(0, STATUS), 0, 0x703)
            else:
                s.wr32(qreg(0, ABORT), 1)
                s.poll(qreg(0, STATUS), 2, 0x703)
                s.rd32(qreg(0, IRQ_STATUS), 2, 2)
            s.cmd(FETCH_QUIET, latency + 60)
            s.wr32(qreg(0, CONTROL), 1)
            s.wait_done(1)
            s.wait_done(0, check=False)
            if action == "abort":
                # A job fetched before the abort took hold had no descriptor yet
                check_abortable(s, 0, jobs)
                for index, job in enumerate(jobs):
                    phase = s.mem.read(job.slot, 16)[7]
                    s.cmd(SKIP_UNLESS_FETCHED, index + 1)
                    s.check_bytes(job.slot, m.completion(None, job.sq_index, m.ABORTED, phase)[:8])
            s.check_queue(0)
            s.cmd(FETCH_LOG, 0)
            s.cmd(FETCH_CHECK, base, stride, 0x01_01_01_01 | sq_log << 32, 2, first_slots)
            s.rd32(qreg(0, STATUS), 1, 0x703)
            s.wr32(qreg(0, IRQ_STATUS), 7)
        s.cmd(SWEEP_TALLY)


# WEIGHT written while queue 0 holds the grant, with the job table full so
# that the run lasts. That run ends at the old or the new weight, and every
# later run of every queue takes its new weight.
def test_wrr_reweight(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    sq_log, cq_log = 6, 7
    stride = 64 << sq_log
    base = s.buffer(4 * stride)
    for q in range(3):
        s.setup_queue(q, sq_log, cq_log, sq_base=base + q * stride)
    s.cfg(rd_latency=150, rd_jitter=0, ar_stall=0, b_latency=0, lite_delay=0)
    counts = [40, 12, 12]
    for old, new in (((16, 1, 2), (12, 3, 4)), ((6, 2, 1), (10, 1, 3))):
        first_slots = sum(s.queues[q].sq_tail << (16 * q) for q in range(3))
        for q in range(3):
            s.wr32(qreg(q, CONTROL), 1 | (old[q] - 1) << 8)
            s.submit(q, [mix.bad_job(rng.randrange(1 << 32), 0) for _ in range(counts[q])], doorbell=False)
        s.cmd(FETCH_LOG, 1)
        for q in range(3):
            s.wr32(qreg(q, SQ_TAIL), s.queues[q].sq_tail)
        s.cmd(WAIT_TRAFFIC, 4, 0, 2000)
        s.cmd(WAIT, 60)
        for q in range(3):
            s.wr32(qreg(q, CONTROL), 1 | (new[q] - 1) << 8)
        s.cmd(FETCH_LOG, 2)
        for q in range(3):
            s.wait_done(q)
        s.cmd(FETCH_LOG, 0)
        s.cmd(FETCH_RUN, base, stride, old[0], new[0])
        s.cmd(FETCH_CHECK, base, stride, sum(w << (8 * q) for q, w in enumerate(new)) | sq_log << 32,
              sum(c << (16 * q) for q, c in enumerate(counts)), first_slots)
    for q in range(3):
        s.rd32(qreg(q, STATUS), 1, 0x703)


# Result ranges that overlap, and results written over an older job's
# operands, on one queue and then across two. The younger job's bytes must be
# in memory at the end, and the older job must have read its operands as they
# were before.
def test_memory_overlap(s, case):
    rng = s.rng
    s.cfg(rd_latency=150, rd_jitter=20, b_latency=60, commit_at_b=1, lite_delay=0)
    s.setup_queue(0)
    s.setup_queue(1, weight=2)
    size = 0x8000
    region = s.buffer(size)
    s.load(region, rng.randbytes(size))

    def points_at(addr, count):
        s.load(addr, s.points(count))
        return addr

    def int_mul_at(log_n, bits, a_len, b_len, r_addr, tag, a_addr=None):
        a_addr = s.operand(rng.randbytes(a_len), 5) if a_addr is None else a_addr
        b_addr = s.operand(rng.randbytes(b_len), 11)
        return m.Desc(m.INT_MUL, 0, log_n, bits, tag, a_addr, b_addr, r_addr, a_len, b_len)

    # One queue: job 2 writes into job 1's operand B, job 3 over the end of
    # job 1's result, and two integer results overlap at odd offsets
    a1 = points_at(region, 1024)
    b1 = points_at(region + 0x2000, 1024)
    r1 = region + 0x4000
    small = s.operand(s.points(256), 8)
    first = m.Desc(m.POLY_CYCLIC, 0, 10, 0, 0x0E01, a1, b1, r1, 0x2000, 0x2000)
    write_after_read = m.Desc(m.NTT_FWD, 0, 8, 0, 0x0E02, small, 0, b1 + 8 * 100, 0x800, 0)
    write_after_write = m.Desc(m.NTT_INV, 0, 9, 0, 0x0E03, small, 0, r1 + 8 * 700, 0x800, 0)
    left = int_mul_at(8, 16, 200, 150, region + 0x6003, 0x0E04)
    right = int_mul_at(8, 16, 180, 170, region + 0x6003 + 171, 0x0E05)
    s.submit(0, [first, write_after_read, write_after_write, left, right])
    s.wait_done(0, check=False)
    s.check_queue(0)
    s.check(region, size)

    # Two queues: queue 1's jobs are accepted after queue 0's, then write into
    # its operand A and over the start of its result
    s.load(region, rng.randbytes(size))
    older = int_mul_at(10, 27, 1728, 1728, region + 0x5001, 0x0E11, a_addr=region + 0x1000)
    s.submit(0, [older], doorbell=False)
    s.submit(1, [m.Desc(m.NTT_FWD, 0, 8, 0, 0x0E12, small, 0, region + 0x1000 + 8 * 31, 0x800, 0),
                 int_mul_at(9, 20, 600, 500, region + 0x5001 - 300, 0x0E13)], doorbell=False)
    s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
    s.poll(qreg(0, SQ_HEAD), s.queues[0].sq_tail, 0xFFFF)
    s.wr32(qreg(1, SQ_TAIL), s.queues[1].sq_tail)
    for q in range(2):
        s.wait_done(q, check=False)
    for q in range(2):
        s.check_queue(q)
    s.check(region, size)
    for q in range(2):
        s.rd32(qreg(q, STATUS), 1, 0x703)


# SQ_TAIL written in steps of one cycle over the failed record write that puts
# the queue in ERROR. A descriptor accepted first is retired without a record
# and counted in CPL_ERROR. One that is not waits at SQ_HEAD while the queue is
# in ERROR and is fetched once the ring is programmed again and ENABLE is set.
def test_error_doorbell(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    sq_log, cq_log = 7, 3
    stride = 64 << sq_log
    base = s.buffer(4 * stride)
    s.setup_queue(0, sq_log, cq_log, sq_base=base)
    s.cfg(rd_latency=20, rd_jitter=0, ar_stall=0, aw_stall=0, w_stall=0, b_latency=40, b_jitter=1,
          lite_delay=0)
    queue = s.queues[0]
    ring = 1 << sq_log
    for delay in range(60, 84):
        first = queue.sq_tail
        failing = mix.bad_job(rng.randrange(1 << 32), 0)
        late = mix.bad_job(rng.randrange(1 << 32), 1)
        s.load(queue.sq_base + 64 * first, failing.pack())
        s.load(queue.sq_base + 64 * ((first + 1) % ring), late.pack())
        queue.sq_tail = (first + 2) % ring
        old = s.mem.read(queue.cq_base, 16)
        s.error_range(queue.cq_base, 16, rng.choice([WR_SLVERR, WR_DECERR]))
        cpl_error = first | m.check(failing, s.build) << 16

        s.wr32(qreg(0, SQ_TAIL), (first + 1) % ring)
        s.cmd(WAIT_TRAFFIC, 1, 0, 2000)
        s.cmd(FETCH_LOG, 1)
        s.cmd(WAIT, delay)
        s.wr32(qreg(0, SQ_TAIL), queue.sq_tail)
        s.poll(qreg(0, STATUS), 3, 0x703)
        s.cmd(FETCH_QUIET, 100, 1)
        s.check_bytes(queue.cq_base, old)
        s.rd32(qreg(0, CONTROL), 0, 1)
        s.rd32(qreg(0, IRQ_STATUS), 4)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 0)
        s.rd32(qreg(0, CPL_ERROR), cpl_error | 1 << 24)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 1)
        s.rd32(qreg(0, CPL_ERROR), cpl_error)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 0)
        s.rd32(qreg(0, SQ_HEAD), queue.sq_tail, 0xFFFF)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 1)
        s.rd32(qreg(0, SQ_HEAD), (first + 1) % ring, 0xFFFF)
        s.cmd(ERR_CLEAR)
        s.write_errors = []
        mix.forbid()

        # The ring programmed again, then ENABLE
        s.wr32(qreg(0, CQ_BASE_LO), queue.cq_base & 0xFFFF_FFFF)
        s.rd32(qreg(0, STATUS), 0, 0x703)
        s.rd32(qreg(0, CPL_ERROR), 0)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.wr32(qreg(0, CONTROL), 1)
        s.poll(qreg(0, SQ_HEAD), queue.sq_tail, 0xFFFF)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 1)
        s.poll(qreg(0, CQ_TAIL), 1 | 1 << 16)
        s.cmd(WAIT, 50)
        record = m.completion(late, (first + 1) % ring, m.check(late, s.build), 1)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 1)
        s.check_bytes(queue.cq_base, record)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 1)
        s.rd32(qreg(0, IRQ_STATUS), 1)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 0)
        s.rd32(qreg(0, CQ_TAIL), 1 << 16)
        s.cmd(SKIP_UNLESS_FETCHED, 1, 0)
        s.rd32(qreg(0, IRQ_STATUS), 0)
        s.rd32(qreg(0, STATUS), 1, 0x703)
        s.cmd(FETCH_LOG, 0)
        s.cmd(FETCH_CHECK, base, stride, 0x01_01_01_01 | sq_log << 32, 1, (first + 1) % ring)

        # Back to an empty ring at entry 0 for the next step
        s.wr32(qreg(0, CONTROL), 0)
        s.poll(qreg(0, STATUS), 0, 0x703)
        s.wr32(qreg(0, CQ_BASE_LO), queue.cq_base & 0xFFFF_FFFF)
        s.load(queue.cq_base, b"\xee" * 16)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.wr32(qreg(0, CONTROL), 1)
    s.cmd(SWEEP_TALLY)


# AXI4-Lite requests held valid through a reset of one and of four cycles:
# a write, a read, and both at once. The engine must raise no ready during the
# reset and give no response after it, and the register must read its reset
# value. A read and a write in the first cycle after each reset are served.
def test_reset_held(s, case):
    s.cfg(lite_delay=0)
    target = qreg(1, CQ_BASE_HI)
    for cycles in (1, 4):
        for mode in (1, 2, 3):
            s.setup_queue(0)
            s.wr32(target, 0x5A5A_0000 + mode)
            first_value = 0x3C3C_0000 + (cycles << 4) + mode
            s.cmd(RESET_HELD, mode | cycles << 8, target | (0xC3C3_0000 + mode) << 32, qreg(0, CONTROL),
                  ID | 0x4D4B4E54 << 32, qreg(2, CQ_BASE_HI) | first_value << 32)
            s.cmd(IRQ_EXPECT, 0)
            s.rd32(qreg(2, CQ_BASE_HI), first_value)
            for offset in range(0, 0x40, 4):
                s.rd32(qreg(0, offset), 0)
                s.rd32(qreg(1, offset), 0)
    s.setup_queue(0)
    s.submit(0, [s.random_int_mul(8, 16, 0x4E1D, flags=1)])
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 1)


# IRQ_ENABLE set in steps of one cycle over the record response that sets
# IRQ_STATUS.COMPLETION. Whichever comes first, irq_o must rise after the
# response and stay high while the bit is set and enabled.
def test_irq_enable_race(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    s.cfg(lite_delay=0, rd_jitter=0, b_jitter=1, b_latency=4, rd_latency=8)
    s.setup_queue(1, sq_log=7, cq_log=7, irq_enable=0)
    s.cmd(IRQ_WATCH, 1)
    for delay in range(40):
        s.submit(1, [mix.bad_job(rng.randrange(1 << 32), 1)])
        s.cmd(WAIT, delay)
        s.wr32(qreg(1, IRQ_ENABLE), 1)
        s.wait_done(1)
        s.cmd(IRQ_SEEN, 4, qreg(1, IRQ_STATUS), 1)
        s.cmd(IRQ_EXPECT, 0b0010)
        s.wr32(qreg(1, IRQ_ENABLE), 0)
        s.cmd(IRQ_EXPECT, 0)
        s.rd32(qreg(1, IRQ_STATUS), 1)
        s.wr32(qreg(1, IRQ_STATUS), 7)


# A write of ECC_COUNT in steps of one cycle over the correction of a single
# flipped bit in forward stage 0. The count must end at zero or one, at one
# while the write comes first and at zero once it comes after, and the
# record's own count is one.
def test_ecc_count_race(s, case):
    log_n = 8
    n = 1 << log_n
    s.cfg(rd_latency=20, lite_delay=0, rd_jitter=0, b_jitter=1)
    s.setup_queue(0, sq_log=6, cq_log=6)
    order = stage0_locations(log_n)
    index = len(order) - 1
    loc = order[index]
    for delay in range(28, 50):
        desc = s.point_job(m.POLY_CYCLIC, log_n, s.points(n), s.points(n), 0xEC00 + delay)
        s.cmd(ARM)
        s.submit(0, [desc])
        s.cmd(WAIT_COMPUTE, 1, 200_000)
        s.cmd(FLIP, 0, bin(loc).count("1") & 1, loc >> 1, index % 16, s.rng.randrange(64))
        s.cmd(WAIT, delay)
        s.wr32(ECC_COUNT, 0)
        slot, record = s.last_record(0)
        s.mem.write(slot, record[:8] + (1).to_bytes(4, "little") + record[12:])
        s.wait_done(0)
        s.rd32(ECC_COUNT, 0, 0xFFFF_FFFE)
        s.cmd(SWEEP_READ, ECC_COUNT, 1, 0xFFFF_FFFF)
        s.wr32(ECC_COUNT, 0)
    s.cmd(SWEEP_TALLY)


# ENABLE set while queue 0 drains, swept in steps of one cycle over the
# response of the record that ends the drain. After an abort the write is
# ignored while the drain lasts, so the queue must reach STOPPED with ENABLE
# at zero and fetch nothing until a later ENABLE. After a cleared ENABLE the
# queue stays RUNNING and must fetch the waiting descriptor either way.
def drain_enable_test(abort):
    return lambda s, case: test_drain_enable(s, abort)


def test_drain_enable(s, abort):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    sq_log, cq_log = 7, 7
    stride = 64 << sq_log
    base = s.buffer(4 * stride)
    s.setup_queue(0, sq_log, cq_log, sq_base=base)
    s.cfg(rd_latency=20, rd_jitter=0, ar_stall=0, aw_stall=0, w_stall=0, b_latency=60, b_jitter=1,
          lite_delay=0)
    queue = s.queues[0]
    weights = 0x01_01_01_01 | sq_log << 32

    for delay in range(40, 70) if abort else range(38, 68):
        s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 0)])
        s.cmd(WAIT_RECORD, 2000)
        s.wr32(qreg(0, ABORT) if abort else qreg(0, CONTROL), 1 if abort else 0)
        waiting = queue.sq_tail
        s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 0)])
        s.cmd(FETCH_LOG, 1)
        if abort:
            s.cmd(WAIT, delay)
            s.wr32(qreg(0, CONTROL), 1)
            s.cmd(WAIT, 150)
            s.cmd(FETCH_QUIET, 100, 0)
            s.rd32(qreg(0, IRQ_STATUS), 2, 2)
            s.cmd(SKIP_UNLESS_STEP, 1)
            s.rd32(qreg(0, STATUS), 2, 0x703)
            s.cmd(SKIP_UNLESS_STEP, 1)
            s.rd32(qreg(0, CONTROL), 0, 1)
            s.cmd(SKIP_UNLESS_STEP, 1)
            s.rd32(qreg(0, SQ_HEAD), waiting, 0xFFFF)
            s.cmd(SKIP_UNLESS_STEP, 0)
            s.rd32(qreg(0, STATUS), 1, 0x3)
            s.wr32(qreg(0, CONTROL), 1)
            s.wait_done(0)
            s.rd32(qreg(0, STATUS), 1, 0x703)
            s.wr32(qreg(0, IRQ_STATUS), 7)
        else:
            s.cmd(ORDER_MARK)
            s.cmd(WAIT, delay)
            s.cmd(FETCH_LOG, 0)
            s.cmd(FETCH_CHECK, base, stride, weights, 0, waiting)
            s.cmd(FETCH_LOG, 1)
            s.wr32(qreg(0, CONTROL), 1)
            s.rd32(qreg(0, STATUS), 1, 0x3)
            s.cmd(WAIT, 100)
            s.cmd(SWEEP_ORDER, 4)
            s.rd32(qreg(0, SQ_HEAD), queue.sq_tail, 0xFFFF)
            s.cmd(WAIT, 100)
            s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
            s.rd32(qreg(0, STATUS), 1, 0x703)

            # Where the write above was lost the checks have failed, and a
            # second ENABLE lets the next step start from a running queue
            s.wr32(qreg(0, CONTROL), 1)
            s.wait_done(0)
            s.rd32(qreg(0, IRQ_STATUS), 0)
        s.cmd(FETCH_LOG, 0)
        s.cmd(FETCH_CHECK, base, stride, weights, 1, waiting)
    s.cmd(SWEEP_TALLY)


# A record write of queue 0 fails while an abort drains the queue or after
# ENABLE was cleared. The failure must load CPL_ERROR and count the later jobs
# as in any ERROR, the abort must still end in STOPPED, and the clear must
# leave the queue in ERROR, not IDLE. Directed rounds first, then the abort
# and the clear swept in steps of one cycle over the failing response.
def test_drain_error(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    s.cfg(rd_latency=20, rd_jitter=0, ar_stall=0, aw_stall=0, w_stall=0, b_jitter=1, lite_delay=0)
    s.setup_queue(0, sq_log=4, cq_log=3, irq_enable=6)
    queue = s.queues[0]

    def failing_jobs(later_count):
        """Submits a job whose record write fails and later jobs that get no record."""
        cq_tail, phase = queue.cq_tail, queue.phase
        slots = [queue.cq_base + 16 * ((cq_tail + i) % (1 << queue.cq_log)) for i in range(later_count + 1)]
        old = [s.mem.read(slot, 16) for slot in slots]
        first = queue.sq_tail
        failing = mix.bad_job(rng.randrange(1 << 32), 0)
        s.error_range(slots[0], 16, rng.choice([WR_SLVERR, WR_DECERR]))
        before = len(queue.unchecked)
        s.submit(0, [failing] + [mix.bad_job(rng.randrange(1 << 32), 1) for _ in range(later_count)])
        del queue.unchecked[before:]
        queue.cq_tail, queue.phase = cq_tail, phase
        for slot, data in zip(slots, old):
            s.mem.write(slot, data)
        return first | m.check(failing, s.build) << 16 | later_count << 24, slots, old

    def end_state(abort, cpl_error, slots, old):
        s.rd32(qreg(0, STATUS), 2 if abort else 3, 0x703)
        s.rd32(qreg(0, CPL_ERROR), cpl_error)
        s.rd32(qreg(0, IRQ_STATUS), 6 if abort else 4)
        s.rd32(qreg(0, CONTROL), 0, 1)
        s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
        s.rd32(qreg(0, SQ_HEAD), queue.sq_tail, 0xFFFF)
        for slot, data in zip(slots, old):
            s.check_bytes(slot, data)

    def restart(abort, job=None):
        s.cmd(ERR_CLEAR)
        s.write_errors = []
        mix.forbid()
        s.wr32(qreg(0, CQ_BASE_LO), queue.cq_base & 0xFFFF_FFFF)
        queue.cq_tail, queue.phase = 0, 1
        s.rd32(qreg(0, STATUS), 2 if abort else 0, 0x703)
        s.rd32(qreg(0, CPL_ERROR), 0)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.wr32(qreg(0, CONTROL), 1)
        if job:
            s.submit(0, [job])
            s.wait_done(0)
            s.rd32(qreg(0, STATUS), 1, 0x703)
            s.rd32(qreg(0, IRQ_STATUS), 1)
            s.wr32(qreg(0, IRQ_STATUS), 7)

    # The abort or the clear written while the failing record or a good
    # record ahead of it waits for its response
    rounds = ((True, False, 2), (True, True, 1), (False, False, 0), (False, True, 0), (False, False, 1))
    s.cfg(b_latency=300)
    for index, (abort, good_first, later_count) in enumerate(rounds):
        if good_first:
            s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 0)], doorbell=False)
        cpl_error, slots, old = failing_jobs(later_count)
        s.cmd(WAIT_RECORD, 2000)
        s.wr32(qreg(0, ABORT if abort else CONTROL), 1 if abort else 0)
        s.cmd(WAIT, 1000)
        end_state(abort, cpl_error, slots, old)
        s.check_queue(0)
        restart(abort, s.product(8, 16, 0xDE00 + index, flags=1, full_size=False))

    # Swept over the failing response, one later job each time
    s.cfg(b_latency=40)
    for abort in (True, False):
        for delay in range(60, 90):
            cpl_error, slots, old = failing_jobs(1)
            s.cmd(ORDER_MARK)
            s.cmd(WAIT, delay)
            s.wr32(qreg(0, ABORT if abort else CONTROL), 1 if abort else 0)
            s.cmd(WAIT, 150)
            s.cmd(SWEEP_ORDER, 4)
            end_state(abort, cpl_error, slots, old)
            restart(abort)
        s.cmd(SWEEP_TALLY)


# CQ_BASE_LO, CQ_SIZE and CQ_BASE_HI written in steps of one cycle over the
# response of the last record of queue 0, once ENABLE was cleared or the queue
# aborted. The write must be ignored with CQ_TAIL past the record, or taken
# with the ring restarted at entry 0, and the record must be in the old ring.
def test_drain_ring_write(s, case):
    rng = s.rng
    mix = RandomMix(s, 0, 12)
    mix.forbid()
    s.setup_queue(0, sq_log=7, cq_log=3, irq_enable=0)
    queue = s.queues[0]
    other = s.buffer(16 << 4)
    s.cfg(rd_latency=20, rd_jitter=0, ar_stall=0, aw_stall=0, w_stall=0, b_latency=60, b_jitter=1,
          lite_delay=0)
    sweeps = ((False, CQ_BASE_LO, queue.cq_base & 0xFFFF_FFFF, other & 0xFFFF_FFFF, 0xFFFF_FFF0),
              (True, CQ_SIZE, queue.cq_log, queue.cq_log + 1, 0xF),
              (False, CQ_BASE_HI, queue.cq_base >> 32, (queue.cq_base >> 32) + 1, 0xFFFF_FFFF))
    for abort, register, old, new, mask in sweeps:
        for delay in range(44, 74):
            # One record consumed, so a restarted ring shows in CQ_HEAD
            s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 0)])
            s.wait_done(0)
            head = queue.cq_tail
            s.submit(0, [mix.bad_job(rng.randrange(1 << 32), 1)])
            s.cmd(WAIT_RECORD, 2000)
            s.wr32(qreg(0, ABORT if abort else CONTROL), 1 if abort else 0)
            s.cmd(WAIT, delay)
            s.wr32(qreg(0, register), new)
            s.cmd(WAIT, 100)
            s.cmd(SWEEP_READ, qreg(0, register), old, mask)
            s.cmd(SKIP_UNLESS_STEP, 0)
            s.rd32(qreg(0, register), new, mask)
            s.check_queue(0)
            s.rd32(qreg(0, STATUS), 2 if abort else 0, 0x703)
            s.rd32(qreg(0, IRQ_STATUS), 3 if abort else 1)
            s.rd32(qreg(0, CONTROL), 0, 1)
            s.rd32(qreg(0, CPL_ERROR), 0)
            s.cmd(SKIP_UNLESS_STEP, 1)
            s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
            s.cmd(SKIP_UNLESS_STEP, 1)
            s.rd32(qreg(0, CQ_HEAD), head)
            s.cmd(SKIP_UNLESS_STEP, 0)
            s.rd32(qreg(0, CQ_TAIL), 1 << 16)
            s.cmd(SKIP_UNLESS_STEP, 0)
            s.rd32(qreg(0, CQ_HEAD), 0)

            # The old ring again for the next step
            s.wr32(qreg(0, register), old)
            queue.cq_tail, queue.phase = 0, 1
            s.rd32(qreg(0, CQ_TAIL), 1 << 16)
            s.wr32(qreg(0, IRQ_STATUS), 7)
            s.wr32(qreg(0, CONTROL), 1)
        s.cmd(SWEEP_TALLY)
    s.submit(0, [s.product(8, 16, 0xD0E1, flags=1, full_size=False)])
    s.wait_done(0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# A read and a write of one register presented in the same cycle, over the
# registers of two idle queues. The read must return the value from before or
# after the write, which must take effect.
def test_access_same_register(s, case):
    rng = s.rng
    s.cfg(lite_delay=0)

    def pair(high):
        return rng.sample(range(high), 2)

    for _ in range(2):
        for q in (2, 3):
            # Sizes before the tail and head, which must be below them
            cases = [(SQ_BASE_LO, 0xFFFF_FFC0, [rng.randrange(1 << 32) for _ in range(2)]),
                     (SQ_BASE_HI, 0xFFFF_FFFF, [rng.randrange(1 << 32) for _ in range(2)]),
                     (SQ_SIZE, 0xF, [5, 7]),
                     (CQ_BASE_LO, 0xFFFF_FFF0, [rng.randrange(1 << 32) for _ in range(2)]),
                     (CQ_BASE_HI, 0xFFFF_FFFF, [rng.randrange(1 << 32) for _ in range(2)]),
                     (CQ_SIZE, 0xF, [6, 8]),
                     (SQ_TAIL, 0xFFFF, pair(1 << 7)),
                     (CQ_HEAD, 0xFFFF, pair(1 << 8)),
                     (CONTROL, 0xF00, [weight << 8 for weight in pair(16)]),
                     (IRQ_ENABLE, 0x7, pair(8))]
            for offset, mask, (old, new) in cases:
                s.wr32(qreg(q, offset), old)
                s.rd32(qreg(q, offset), old & mask, mask)
                s.cmd(ACCESS_SAME, qreg(q, offset), new, old & mask, new & mask, mask)
                s.rd32(qreg(q, offset), new & mask, mask)
                if offset in (SQ_BASE_LO, SQ_BASE_HI, SQ_SIZE):
                    s.rd32(qreg(q, SQ_TAIL), 0)
                    s.rd32(qreg(q, SQ_HEAD), 0)

            # A set bit of IRQ_STATUS, from an abort of the idle queue
            s.wr32(qreg(q, ABORT), 1)
            s.rd32(qreg(q, STATUS), 2, 0x703)
            s.cmd(ACCESS_SAME, qreg(q, IRQ_STATUS), 2, 2, 0, 7)
            s.rd32(qreg(q, IRQ_STATUS), 0)
            s.cmd(ACCESS_SAME, ECC_COUNT, 0, 0, 0, 0xFFFF_FFFF)
    s.cmd(IRQ_EXPECT, 0)


# Abort and reset sweeps

RECORD_FILL = b"\xee" * 16
NO_STEP = (1 << 64) - 1


class SweepJob:
    """A job whose operands stay in place and that every step of a sweep submits again.

    The result buffer is filled again before each step, so that an earlier
    step's result cannot pass for this one's.
    """

    def __init__(self, s, desc):
        self.s, self.desc = s, desc
        _, status, writes = m.run_job(desc.pack(), s.mem, s.build)
        if status != m.OK:
            sys.exit(f"mk_gen: {s.name}: sweep job ends with status {status}")
        s.allow_job_reads(desc)
        self.r_addr, self.length = m.result_range(desc)
        around = s.mem.read(self.r_addr - 64, self.length + 128)
        self.fill = s.staged(around)
        self.expected = s.staged(around[:64] + writes[self.r_addr] + around[-64:])
        s.cmd(ALLOW, self.r_addr, self.length)

    def refill(self):
        self.s.cmd(LOAD, self.r_addr - 64, self.fill, self.length + 128)

    def check_result(self):
        self.s.cmd(CHECK, self.r_addr - 64, self.expected, self.length + 128)

    def allow(self):
        self.s.cmd(ALLOW, self.r_addr, self.length)

    def check_guards(self):
        """The line's worth of bytes on either side of the result, whatever the job's status."""
        self.s.cmd(CHECK, self.r_addr - 64, self.fill, 64)
        self.s.cmd(CHECK, self.r_addr + self.length, self.fill + 64 + self.length, 64)


class SweepEntry:
    def __init__(self, job, tag, sq_index, slot, phase):
        self.job, self.tag, self.sq_index, self.slot, self.phase = job, tag, sq_index, slot, phase

    def record(self, status=m.OK):
        return m.pack_record(self.tag, self.sq_index, status, self.phase)


def sweep_submit(s, q, job, tag, flags):
    """Puts a descriptor in the next slot of queue q without a doorbell. The rings never wrap."""
    queue = s.queues[q]
    if queue.sq_tail + 1 >= 1 << queue.sq_log or queue.cq_tail + 1 >= 1 << queue.cq_log:
        sys.exit(f"mk_gen: {s.name}: sweep rings of queue {q} too small")
    raw = dataclasses.replace(job.desc, tag=tag, flags=flags).pack()
    s.cmd(LOAD, queue.sq_base + 64 * queue.sq_tail, s.staged(raw), 64)
    entry = SweepEntry(job, tag, queue.sq_tail, queue.cq_base + 16 * queue.cq_tail, queue.phase)
    queue.sq_tail += 1
    queue.cq_tail += 1
    return entry


def check_aborted_or_own(s, entry):
    """A record that an abort may have reached: OK with its tag and result, or
    ABORTED with its tag or, where the descriptor had not arrived, zero."""
    record = entry.record()
    s.check_bytes(entry.slot + 4, record[4:6])
    s.check_bytes(entry.slot + 7, record[7:16])
    s.cmd(BYTE_IN, entry.slot + 6, m.OK, m.ABORTED)
    s.cmd(SKIP_UNLESS, entry.slot + 6, m.OK)
    s.check_bytes(entry.slot, record[:4])
    s.cmd(SKIP_UNLESS, entry.slot + 6, m.ABORTED)
    s.cmd(WORD_IN, entry.slot, entry.tag, 0)
    s.cmd(SKIP_UNLESS, entry.slot + 6, m.OK)
    entry.job.check_result()


def sweep_delays(step, span):
    """Waits of the early steps, which write the other queue's doorbell after the
    abort or reset, and of the later ones, which write it before."""
    return [(True, wait) for wait in range(1, 13, step)] + [(False, wait) for wait in range(1, span, step)]


def sweep_tag(label, index):
    # The low byte is never zero, so that it tells a record's tag from a zero tag
    return (index + 1) << 28 | label << 8 | 0x5A


def sweep_settings(s):
    s.cfg(rd_latency=30, rd_jitter=0, b_latency=10, b_jitter=0, lite_delay=0, oldest_first=1)


# Waits up to which a sweep runs, past the job's record in both builds
SWEEP_SPANS = {"poly": 900, "int_mul": 700, "ntt": 850}


def sweep_jobs(s, kind):
    n = 256
    if kind == "poly":
        return [SweepJob(s, s.point_job(m.POLY_NEGACYCLIC, 8, s.points(n), s.points(n), 0))]
    if kind == "int_mul":
        return [SweepJob(s, s.product(8, 28, 0))]
    return [SweepJob(s, s.point_job(m.NTT_FWD, 8, s.points(n), b"", 0)),
            SweepJob(s, s.point_job(m.NTT_INV, 8, s.points(n), b"", 0))]


# One step of an abort sweep: queue 0's jobs, queue 1's job behind them, and
# the abort. Every accepted job of queue 0 ends OK or ABORTED, and a later one
# can only be ABORTED after an earlier one was. A job that the abort kept from
# being accepted stays in the ring and runs once ENABLE is set again. Each
# branch below starts from the CQ_TAIL that one count of accepted jobs gives.
def abort_step(s, jobs, other, wait, other_after, flags, label, deadline):
    q0, q1 = s.queues[0], s.queues[1]
    s.cmd(STEP, label, deadline)
    for job in jobs + [other]:
        job.refill()
    first_sq, first_cq = q0.sq_tail, q0.cq_tail
    entries = [sweep_submit(s, 0, job, sweep_tag(label, index), flags) for index, job in enumerate(jobs)]
    behind = sweep_submit(s, 1, other, sweep_tag(label, 3), 0)
    stop_watch(s, [job.desc for job in jobs])
    s.wr32(qreg(0, SQ_TAIL), q0.sq_tail)
    s.cmd(SWEEP, SWEEP_ORIGIN)
    if not other_after:
        s.wr32(qreg(1, SQ_TAIL), q1.sq_tail)
    s.cmd(WAIT, wait)
    abort_queue(s, 0)
    s.cmd(SWEEP, SWEEP_MARK, 0)
    if other_after:
        s.wr32(qreg(1, SQ_TAIL), q1.sq_tail)

    # STOPPED with no job left
    s.poll(qreg(0, STATUS), 2, 0x703)
    s.cmd(STOP_CHECK, STOP_ABORTED)
    s.rd32(qreg(0, CONTROL), 0, 1)
    s.rd32(qreg(0, CPL_ERROR), 0)
    count = len(entries)
    for accepted in range(count, -1, -1):
        branch = len(s.cmds)
        s.cmd(SKIP_UNLESS_REG)
        s.rd32(qreg(0, SQ_HEAD), first_sq + accepted, 0xFFFF)
        if accepted == 0:
            s.rd32(qreg(0, IRQ_STATUS), 2)
        elif flags & 1:
            s.rd32(qreg(0, IRQ_STATUS), 3)
        else:
            # COMPLETION without the IRQ flag only for a descriptor that never arrived
            slot = entries[0].slot
            s.cmd(SKIP_UNLESS, slot, entries[0].tag & 0xFF)
            s.rd32(qreg(0, IRQ_STATUS), 2)
            s.cmd(SKIP_UNLESS, slot, 0)
            s.rd32(qreg(0, IRQ_STATUS), 3)
        s.cmd(IRQ_EXPECT, 1)
        for entry in entries[:accepted]:
            check_aborted_or_own(s, entry)
        for entry, later in zip(entries[:accepted], entries[1:accepted]):
            s.cmd(SKIP_UNLESS, entry.slot + 6, m.ABORTED)
            s.cmd(BYTE_IN, later.slot + 6, m.ABORTED, m.ABORTED)
        if accepted == count:
            s.cmd(SWEEP, SWEEP_OUTCOME, entries[-1].slot, m.OK)
        else:
            s.cmd(SWEEP, SWEEP_FIXED, 0)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)
        s.wr32(qreg(0, CONTROL), 1)
        if accepted < count:
            s.poll(qreg(0, CQ_TAIL), (first_cq + count) | 1 << 16, 0x1FFFF)
            for entry in entries[accepted:]:
                s.check_bytes(entry.slot, entry.record())
                entry.job.check_result()
            s.rd32(qreg(0, IRQ_STATUS), flags & 1)
            s.wr32(qreg(0, IRQ_STATUS), 7)
        s.cmds[branch] = (SKIP_UNLESS_REG, qreg(0, CQ_TAIL), (first_cq + accepted) | 1 << 16, 0x1FFFF,
                          len(s.cmds) - branch - 1, 0)

    # Exactly one record per job, and the queue running again
    s.rd32(qreg(0, CQ_TAIL), q0.cq_tail | 1 << 16)
    s.rd32(qreg(0, SQ_HEAD), q0.sq_tail, 0xFFFF)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.check_bytes(q0.cq_base + 16 * q0.cq_tail, RECORD_FILL)

    # The other queue's job
    s.poll(qreg(1, CQ_TAIL), q1.cq_tail | 1 << 16, 0x1FFFF)
    s.check_bytes(behind.slot, behind.record())
    other.check_result()
    s.check_bytes(q1.cq_base + 16 * q1.cq_tail, RECORD_FILL)
    s.rd32(qreg(1, SQ_HEAD), q1.sq_tail, 0xFFFF)
    s.rd32(qreg(1, STATUS), 1, 0x703)
    s.rd32(qreg(1, IRQ_STATUS), 0)
    s.wr32(qreg(0, CQ_HEAD), q0.cq_tail)
    s.wr32(qreg(1, CQ_HEAD), q1.cq_tail)


def abort_sweep_test(kinds, step):
    def run(s, case):
        sweep_settings(s)
        s.setup_queue(0, sq_log=12, cq_log=12, irq_enable=7)
        s.setup_queue(1, sq_log=12, cq_log=12)
        label = 0
        for kind in kinds:
            jobs = sweep_jobs(s, kind)
            other = SweepJob(s, s.product(8, 24, 0, full_size=False))
            s.cmd(SWEEP, SWEEP_START, step)
            for other_after, wait in sweep_delays(step, SWEEP_SPANS[kind]):
                # With one job the IRQ flag alternates. Two jobs always ask for
                # the interrupt, because either descriptor may miss the abort.
                flags = label & 1 if len(jobs) == 1 else 1
                abort_step(s, jobs, other, wait, other_after, flags, label, wait + 4000)
                label += 1
            s.cmd(SWEEP, SWEEP_COUNT)
        s.cmd(STEP, NO_STEP, 200_000)
    return run


# Abort of a queue with the job table full while its record writes wait for
# their B responses

# B settings of each sweep: a long fixed latency, then responses held back for
# most of every period
HELD_RECORD_ROUNDS = [
    dict(b_latency=300, b_period=0, b_hold=0),
    dict(b_latency=20, b_period=500, b_hold=420),
]

# Abort waits after the fourth acceptance, past the last record in both rounds,
# by build datapath count
HELD_RECORD_STEP = 23
HELD_RECORD_SPANS = {1: 5000, 2: 3400}


def held_record_jobs(s):
    """Four jobs for queue 0 that fill the job table, short ones first so that
    their records are waiting when the abort retires the rest, and two for
    queue 1."""
    table = [SweepJob(s, s.product(8, 24, 0, full_size=False)),
             SweepJob(s, s.point_job(m.POLY_NEGACYCLIC, 8, s.points(256), s.points(256), 0)),
             SweepJob(s, s.point_job(m.NTT_FWD, 9, s.points(512), b"", 0)),
             SweepJob(s, s.product(10, 27, 0))]
    others = [SweepJob(s, s.product(8, 16, 0, full_size=False)),
              SweepJob(s, s.point_job(m.NTT_INV, 10, s.points(1024), b"", 0))]
    return table, others


# One step: the four jobs of queue 0 accepted, queue 1's doorbell, and the
# abort after the wait. Every job that queue 0 accepted gets exactly one
# record, in its own slot, and queue 1's jobs complete with theirs.
def held_record_step(s, table, others, settings, wait, label):
    q0, q1 = s.queues[0], s.queues[1]
    s.cmd(STEP, label, (wait or 0) + 20_000)
    for job in table + others:
        job.refill()
    entries = [sweep_submit(s, 0, job, sweep_tag(label, index), 1) for index, job in enumerate(table)]
    behind = [sweep_submit(s, 1, job, sweep_tag(label, 4 + index), 0) for index, job in enumerate(others)]
    s.cfg(**settings)
    stop_watch(s, [job.desc for job in table])
    s.wr32(qreg(0, SQ_TAIL), q0.sq_tail)
    s.cmd(SWEEP, SWEEP_ORIGIN)
    s.poll(qreg(0, SQ_HEAD), q0.sq_tail, 0xFFFF)
    s.wr32(qreg(1, SQ_TAIL), q1.sq_tail)
    if wait is None:
        s.poll(qreg(0, CQ_TAIL), q0.cq_tail | 1 << 16, 0x1FFFF)
        for entry in entries:
            s.check_bytes(entry.slot, entry.record())
            entry.job.check_result()
        s.rd32(qreg(0, IRQ_STATUS), 1)
    else:
        s.cmd(WAIT, wait)
        abort_queue(s, 0)
        s.cmd(SWEEP, SWEEP_MARK, 0)
        s.poll(qreg(0, STATUS), 2, 0x703)
        s.cmd(STOP_CHECK, STOP_ABORTED)
        s.rd32(qreg(0, CONTROL), 0, 1)
        s.rd32(qreg(0, CPL_ERROR), 0)
        s.rd32(qreg(0, CQ_TAIL), q0.cq_tail | 1 << 16)
        s.rd32(qreg(0, IRQ_STATUS), 3)
        for entry in entries:
            check_aborted_or_own(s, entry)
        for entry, later in zip(entries, entries[1:]):
            s.cmd(SKIP_UNLESS, entry.slot + 6, m.ABORTED)
            s.cmd(BYTE_IN, later.slot + 6, m.ABORTED, m.ABORTED)
        for entry in entries:
            entry.job.check_guards()
        s.cmd(SWEEP, SWEEP_OUTCOME, entries[-1].slot, m.OK)
        s.wr32(qreg(0, CONTROL), 1)
    s.wr32(qreg(0, IRQ_STATUS), 7)

    # Queue 1's jobs, then one record per job on each queue and nothing past them
    s.poll(qreg(1, CQ_TAIL), q1.cq_tail | 1 << 16, 0x1FFFF)
    for entry in behind:
        s.check_bytes(entry.slot, entry.record())
        entry.job.check_result()
    s.rd32(qreg(0, CQ_TAIL), q0.cq_tail | 1 << 16)
    for queue in (q0, q1):
        s.rd32(qreg(queue.q, SQ_HEAD), queue.sq_tail, 0xFFFF)
        s.rd32(qreg(queue.q, STATUS), 1, 0x703)
        s.check_bytes(queue.cq_base + 16 * queue.cq_tail, RECORD_FILL)
        s.wr32(qreg(queue.q, CQ_HEAD), queue.cq_tail)


def test_abort_held_records(s, case):
    s.cmd(BUDGET, 8_000_000)
    s.cfg(**{**STORE_BASE, "b_jitter": 0, "oldest_first": 1, "lite_delay": 0})
    s.setup_queue(0, sq_log=12, cq_log=12, irq_enable=7, weight=4)
    s.setup_queue(1, sq_log=12, cq_log=12)
    table, others = held_record_jobs(s)
    label = 0
    for settings in HELD_RECORD_ROUNDS:
        held_record_step(s, table, others, settings, None, label)
        label += 1
        s.cmd(SWEEP, SWEEP_START, HELD_RECORD_STEP + 16)
        for wait in range(0, HELD_RECORD_SPANS[s.build.num_datapaths], HELD_RECORD_STEP):
            held_record_step(s, table, others, settings, wait, label)
            label += 1
        s.cmd(SWEEP, SWEEP_COUNT)
    s.cmd(STEP, NO_STEP, 200_000)
    s.cfg(**STORE_BASE)


RESET_VALUES = [(ID, 0x4D4B4E54), (VERSION, 0x00010000), (ECC_COUNT, 0)]
RESET_VALUES += [(qreg(q, offset), 0) for q in range(4) for offset in range(0, 0x40, 4)]


def sweep_rings(s, q, irq_enable=0):
    """Programs queue q's rings again after a reset, with an empty completion ring."""
    queue = s.queues[q]
    s.cmd(LOAD, queue.cq_base, queue.fill, 16 << queue.cq_log)
    s.cmd(ALLOW, queue.cq_base, 16 << queue.cq_log)
    for offset, value in [(SQ_BASE_LO, queue.sq_base & 0xFFFF_FFFF), (SQ_BASE_HI, queue.sq_base >> 32),
                          (SQ_SIZE, queue.sq_log), (CQ_BASE_LO, queue.cq_base & 0xFFFF_FFFF),
                          (CQ_BASE_HI, queue.cq_base >> 32), (CQ_SIZE, queue.cq_log),
                          (IRQ_ENABLE, irq_enable), (CONTROL, 1)]:
        s.wr32(qreg(q, offset), value)
    queue.sq_tail = queue.cq_tail = 0
    queue.phase = 1


def fresh_job(s, job, label):
    """A job on queue 0 that must run to the end with its own record, result and interrupt."""
    q0 = s.queues[0]
    entry = sweep_submit(s, 0, job, sweep_tag(label, 2), 1)
    s.wr32(qreg(0, SQ_TAIL), q0.sq_tail)
    s.poll(qreg(0, CQ_TAIL), q0.cq_tail | 1 << 16, 0x1FFFF)
    s.check_bytes(entry.slot, entry.record())
    job.check_result()
    s.rd32(qreg(0, SQ_HEAD), q0.sq_tail, 0xFFFF)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.wr32(qreg(0, IRQ_STATUS), 7)
    s.wr32(qreg(0, CQ_HEAD), q0.cq_tail)


# One step of a reset sweep. Queue 0 holds a finished job at entry 0, so the
# swept job is at entry 1, with queue 1's job at its entry 0. After the reset
# every register must hold its reset value except the one that the first
# write set, nothing may appear on the AXI4 port, and each record entry holds
# its fill or the whole record, in which case the result must be in memory
# too. The rings are then programmed again and a fresh job must complete.
def reset_step(s, job, other, wait, other_after, label, deadline):
    q0, q1 = s.queues[0], s.queues[1]
    s.cmd(STEP, label, deadline)
    for queue in (q0, q1):
        s.cmd(LOAD, queue.cq_base + 16 * queue.cq_tail, queue.fill, 16)
    job.refill()
    other.refill()
    swept = sweep_submit(s, 0, job, sweep_tag(label, 0), 1)
    behind = sweep_submit(s, 1, other, sweep_tag(label, 3), 1)
    s.wr32(qreg(0, SQ_TAIL), q0.sq_tail)
    s.cmd(SWEEP, SWEEP_ORIGIN)
    if not other_after:
        s.wr32(qreg(1, SQ_TAIL), q1.sq_tail)
    s.cmd(WAIT, wait)
    first_write = qreg(3, IRQ_ENABLE)
    s.cmd(RESET_ACCESS, 2, ID, 0x4D4B4E54, first_write, 5)
    s.cmd(SWEEP, SWEEP_MARK, 1)
    # Cleared only once the reset is in, because the memory model may take a
    # beat of the edge at which the reset falls after this command has run.
    # BUS_IDLE below covers the cycles in between.
    s.cmd(ALLOW_CLEAR)

    s.cmd(IRQ_EXPECT, 0)
    s.rd32(first_write, 5)
    for addr, value in RESET_VALUES:
        if addr != first_write:
            s.rd32(addr, value)
    s.rd32(CAPABILITY, capability(s.build))
    s.cmd(BUS_IDLE)
    s.cmd(CHECK_EITHER, swept.slot, q0.fill, s.staged(swept.record()), 16)
    s.cmd(SWEEP, SWEEP_OUTCOME, swept.slot, m.OK)
    s.cmd(SKIP_UNLESS, swept.slot + 6, m.OK)
    job.check_result()
    if other_after:
        s.check_bytes(behind.slot, RECORD_FILL)
    else:
        s.cmd(CHECK_EITHER, behind.slot, q1.fill, s.staged(behind.record()), 16)
        s.cmd(SKIP_UNLESS, behind.slot + 6, m.OK)
        other.check_result()
    s.wr32(first_write, 0)

    # A fresh job on the programmed rings
    sweep_rings(s, 0, irq_enable=7)
    sweep_rings(s, 1)
    job.allow()
    other.allow()
    job.refill()
    fresh_job(s, job, label)


def reset_sweep_test(kinds, step):
    def run(s, case):
        sweep_settings(s)
        label = 0
        for kind in kinds:
            s.cmd(ALLOW_CLEAR)
            s.setup_queue(0, sq_log=2, cq_log=2, irq_enable=7)
            s.setup_queue(1, sq_log=2, cq_log=2)
            for queue in s.queues.values():
                queue.fill = s.staged(b"\xee" * (16 << queue.cq_log))
            job = sweep_jobs(s, kind)[0]
            other = SweepJob(s, s.product(8, 24, 0, full_size=False))
            fresh_job(s, job, label)
            s.cmd(SWEEP, SWEEP_START, step)
            for other_after, wait in sweep_delays(step, SWEEP_SPANS[kind]):
                reset_step(s, job, other, wait, other_after, label, wait + 4000)
                label += 1
            s.cmd(SWEEP, SWEEP_COUNT)
            s.cmd(RESET, 2)
        s.cmd(STEP, NO_STEP, 200_000)
    return run


# Store phase under backpressure

# Memory settings that every store round starts from
STORE_BASE = dict(rd_latency=20, rd_jitter=0, ar_stall=0, aw_stall=0, w_stall=0, r_gap=0, b_gap=0, b_latency=0,
                  b_jitter=4, interleave=0, w_period=0, w_hold=0, b_period=0, b_hold=0)

# A period and a hold keep WREADY low, or the B responses back, for the first
# cycles of every period
STORE_PATTERNS = {
    None: {},
    "w_alternate": dict(w_period=2, w_hold=1),
    "w_long": dict(w_period=300, w_hold=260),
    "w_random": dict(w_stall=60),
    "b_alternate": dict(b_period=2, b_hold=1),
    "b_long": dict(b_period=500, b_hold=420),
    "b_random": dict(b_gap=50, b_latency=250, b_jitter=200),
    "w_third": dict(w_period=3, w_hold=2),
    "w_pairs": dict(w_period=4, w_hold=2),
    "w_gaps": dict(w_period=17, w_hold=1),
    "b_third": dict(b_period=3, b_hold=2),
}

# W pattern, B pattern and read settings of each round
STORE_ROUNDS = [
    ("w_alternate", None, dict(rd_latency=1)),
    ("w_long", "b_alternate", dict(rd_latency=40, rd_jitter=20)),
    ("w_random", "b_long", dict(rd_latency=200, rd_jitter=100)),
    ("w_alternate", "b_alternate", dict(rd_latency=80, interleave=1, aw_stall=30)),
    ("w_long", "b_long", dict(rd_latency=12, r_gap=30)),
    ("w_random", "b_random", dict(rd_latency=150, rd_jitter=60, interleave=1)),
]

# Short periods in other phases against the store's own rate, for the longer list
STORE_ROUNDS_SHORT = [
    ("w_third", "b_third", dict(rd_latency=30)),
    ("w_pairs", None, dict(rd_latency=5, r_gap=10)),
    ("w_gaps", "b_alternate", dict(rd_latency=100, rd_jitter=40)),
]


def store_settings(store_round):
    w, b, reads = store_round
    return {**STORE_BASE, **reads, **STORE_PATTERNS[w], **STORE_PATTERNS[b]}


def store_jobs(s, log_n, tag, kinds=(m.INT_MUL, m.POLY_CYCLIC, m.POLY_NEGACYCLIC, m.NTT_FWD, m.NTT_INV)):
    """One job of each kind at N, with full operands apart from a short B and a
    short inverse transform input, so that the store also writes zero-padded
    products. INT_MUL takes b_max, odd addresses and an odd result length."""
    n = 1 << log_n
    bits = m.b_max(log_n)
    full = (n // 2) * bits // 8
    jobs = []
    for index, kind in enumerate(kinds):
        if kind == m.INT_MUL:
            desc = s.int_mul(log_n, bits, s.rng.randbytes(full), s.rng.randbytes(full - 5), tag + index,
                             offsets=(3, 17, 29))
        elif kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC):
            desc = s.point_job(kind, log_n, s.points(n), s.points(n - 3 * index), tag + index)
        else:
            desc = s.point_job(kind, log_n, s.points(n - (n // 3 if kind == m.NTT_INV else 0)), b"", tag + index)
        jobs.append(desc)
    return jobs


# Every job type's store under each round's W and B backpressure and read
# latency, on one queue with the job table full. Each log2 N of sizes runs in
# every round, and each (log2 N, rounds) pair of extra in the rounds it names.
def store_backpressure_test(sizes, extra, rounds=STORE_ROUNDS):
    def run(s, case):
        s.cmd(BUDGET, 8_000_000)
        s.cfg(lite_delay=0)
        s.setup_queue(0, sq_log=6, cq_log=6)
        for index, store_round in enumerate(rounds):
            s.cfg(**store_settings(store_round))
            jobs = []
            for log_n in sizes + [log_n for log_n, rounds in extra if index in rounds]:
                jobs += store_jobs(s, log_n, 0x57000 | index << 8 | log_n << 4)
            s.submit(0, jobs)
            s.wait_done(0)
        s.cfg(**STORE_BASE)
        s.rd32(qreg(0, STATUS), 1, 0x703)
    return run


# Back-to-back jobs of two queues, mixed types and sizes, so that one job's
# store runs beside the next job's load, under W backpressure. Operand beats
# must arrive while a result write is open at some point of the test.
def store_overlap_test(rounds, max_log_n):
    def run(s, case):
        rng = s.rng
        s.cmd(BUDGET, 8_000_000)
        s.cfg(lite_delay=0)
        s.setup_queue(0, sq_log=6, cq_log=6, weight=2)
        s.setup_queue(1, sq_log=6, cq_log=6, weight=3)
        s.cmd(OVERLAP, 0)
        kinds = list(OPCODE_WEIGHTS)
        for index in range(rounds):
            s.cfg(**store_settings(STORE_ROUNDS[index % len(STORE_ROUNDS)]))
            for q in (0, 1):
                jobs = []
                for position in range(rng.randint(3, 5)):
                    log_n = rng.randint(8, max_log_n)
                    n = 1 << log_n
                    tag = 0x5B0000 | index << 12 | q << 8 | position
                    kind = rng.choice(kinds)
                    if kind == m.INT_MUL:
                        jobs.append(s.random_int_mul(log_n, rng.randint(8, m.b_max(log_n)), tag))
                    elif kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC):
                        jobs.append(s.point_job(kind, log_n, s.points(rng.randint(1, n)), s.points(rng.randint(1, n)),
                                                tag))
                    else:
                        jobs.append(s.point_job(kind, log_n, s.points(rng.randint(n // 2, n)), b"", tag))
                s.submit(q, jobs)
            s.wait_done(0)
            s.wait_done(1)
        s.cmd(OVERLAP, 1, 1)
        s.cfg(**STORE_BASE)
    return run


# Stores that change route from job to job. An INT_MUL result leaves through
# carry resolution and a point result straight from the scratchpad, and a
# product's result and a transform's can sit in different scratchpads, so every
# change of job type or size hands the result writer another source.

ROUTE_KINDS = (m.POLY_CYCLIC, m.NTT_FWD, m.POLY_NEGACYCLIC, m.NTT_INV)

# W pattern, B pattern and read settings of each round
ROUTE_ROUNDS = [
    ("w_random", "b_random", dict(rd_latency=1)),
    ("w_long", "b_alternate", dict(rd_latency=20)),
    ("w_alternate", "b_long", dict(rd_latency=60, rd_jitter=30, interleave=1)),
    ("w_third", "b_random", dict(rd_latency=5, r_gap=10)),
    ("w_gaps", "b_third", dict(rd_latency=100, rd_jitter=40, interleave=1)),
    ("w_pairs", None, dict(rd_latency=1)),
]


def case_numbers(case, key, default):
    return [int(value) for value in case.get(key, default)]


def route_int_mul(s, log_n, bits, shape, tag):
    """INT_MUL at N in one of three shapes: operands of the full N/2 digits, one
    to three bytes each with the result across a line boundary, or random
    lengths. Every address is odd apart from the short result's."""
    rng = s.rng
    bits = min(bits, m.b_max(log_n))
    full = (1 << (log_n - 1)) * bits // 8
    if shape == 0:
        return s.int_mul(log_n, bits, rng.randbytes(full), rng.randbytes(full - rng.randrange(4)), tag,
                         offsets=(rng.randrange(1, 64, 2), rng.randrange(1, 64, 2), rng.randrange(1, 64, 2)))
    if shape == 1:
        a_len, b_len = rng.randint(1, 3), rng.randint(1, 3)
        return s.int_mul(log_n, bits, rng.randbytes(a_len), rng.randbytes(b_len), tag,
                         offsets=(rng.randrange(1, 64, 2), rng.randrange(1, 64, 2), 64 - (a_len + b_len) // 2))
    return s.random_int_mul(log_n, bits, tag)


def route_point_job(s, kind, log_n, short, tag):
    """A point job at N with full operands, or one to seven points where short."""
    n = 1 << log_n

    def count():
        return s.rng.randint(1, 7) if short else n

    b = s.points(count()) if kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC) else b""
    return s.point_job(kind, log_n, s.points(count()), b, tag)


def ring_doorbells(s, queues):
    for q in queues:
        s.wr32(qreg(q, SQ_TAIL), s.queues[q].sq_tail)


# Small jobs whose routes alternate, under each round's W and B patterns. Even
# rounds run queue 0 alone, so the routes alternate in job order. Odd rounds
# ring three queues at weight 1 at once, queue 0 alternating, queue 1 with
# point jobs and queue 2 with INT_MUL alone. The test must see compute cycles
# and operand beats while a result write is open, so results wait to be stored
# behind the one in progress.
def store_route_mix_test(rounds):
    def run(s, case):
        rng = s.rng
        sizes = case_numbers(case, "sizes", ["8", "9", "8", "10", "8", "11"])
        widths = case_numbers(case, "digit_bits", ["28"])
        s.cmd(BUDGET, 8_000_000)
        s.cfg(lite_delay=0)
        for q in (0, 1, 2):
            s.setup_queue(q, sq_log=5, cq_log=5)
        s.cmd(OVERLAP, 0)
        carry = point = 0

        def job(route, tag):
            nonlocal carry, point
            log_n = sizes[rng.randrange(len(sizes))]
            if route:
                carry += 1
                return route_int_mul(s, log_n, widths[carry % len(widths)], carry % 3, tag)
            point += 1
            return route_point_job(s, ROUTE_KINDS[point % len(ROUTE_KINDS)], log_n, point % 5 == 0, tag)

        for index in range(rounds):
            s.cfg(**store_settings(ROUTE_ROUNDS[index % len(ROUTE_ROUNDS)]))
            tag = 0x5F0000 | index << 12
            if index % 2 == 0:
                s.submit(0, [job((position + index // 2) % 2 == 0, tag | position) for position in range(10)])
                s.wait_done(0)
                continue
            s.submit(0, [job(position % 2 == 0, tag | position) for position in range(4)], doorbell=False)
            s.submit(1, [job(False, tag | 0x100 | position) for position in range(4)], doorbell=False)
            s.submit(2, [job(True, tag | 0x200 | position) for position in range(4)], doorbell=False)
            ring_doorbells(s, (0, 1, 2))
            for q in (0, 1, 2):
                s.wait_done(q)
        s.cmd(OVERLAP, 1, 1, 1)
        s.cfg(**STORE_BASE)
        for q in (0, 1, 2):
            s.rd32(qreg(q, STATUS), 1, 0x703)
    return run


# Jobs whose size changes at every step, so the result comes from another
# scratchpad or other lanes than the one before. The first round alternates the
# route as well, the second runs the point jobs and then the INT_MUL jobs, so
# the size alone changes, and the third puts the INT_MUL jobs on queue 0 and
# the point jobs, in the reverse size order, on queue 1 at weight 1. Point jobs
# at 256 and 512 points take short operands after a larger job, so its words
# would show in the zero padding.
def test_store_route_sizes(s, case):
    rng = s.rng
    sizes = [min(log_n, s.build.max_log_n) for log_n in
             case_numbers(case, "sizes", ["12", "8", "11", "8", "9", "12", "10", "8", "11", "9", "8", "10"])]
    widths = case_numbers(case, "digit_bits", ["28"])
    patterns = [("w_long", "b_random", dict(rd_latency=20)),
                ("w_random", "b_alternate", dict(rd_latency=40, rd_jitter=20, interleave=1)),
                ("w_third", "b_long", dict(rd_latency=1))]
    s.cmd(BUDGET, 8_000_000)
    s.cfg(lite_delay=0)
    s.setup_queue(0, sq_log=5, cq_log=5)
    s.setup_queue(1, sq_log=5, cq_log=5)

    def carry_job(position, log_n, tag):
        return route_int_mul(s, log_n, widths[position % len(widths)], position % 3, tag)

    def point_job(position, log_n, previous, tag):
        short = log_n <= 9 and previous > log_n
        return route_point_job(s, ROUTE_KINDS[position % len(ROUTE_KINDS)], log_n, short, tag)

    for index, pattern in enumerate(patterns):
        s.cfg(**store_settings(pattern))
        tag = 0x5F8000 | index << 12
        if index == 0:
            jobs = [carry_job(position // 2, log_n, tag | position) if position % 2 == 0 else
                    point_job(position // 2, log_n, sizes[position - 1], tag | position)
                    for position, log_n in enumerate(sizes)]
            s.submit(0, jobs)
            s.wait_done(0)
        elif index == 1:
            jobs = [point_job(position, log_n, sizes[position - 1], tag | position)
                    for position, log_n in enumerate(sizes)]
            jobs += [carry_job(position, log_n, tag | 0x100 | position) for position, log_n in enumerate(sizes)]
            s.submit(0, jobs)
            s.wait_done(0)
        else:
            s.submit(0, [carry_job(position, log_n, tag | position) for position, log_n in enumerate(sizes)],
                     doorbell=False)
            reverse = sizes[::-1]
            s.submit(1, [point_job(position, log_n, reverse[position - 1], tag | 0x100 | position)
                         for position, log_n in enumerate(reverse)], doorbell=False)
            ring_doorbells(s, (0, 1))
            s.wait_done(0)
            s.wait_done(1)
        rng.shuffle(widths)
    s.cfg(**STORE_BASE)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.rd32(qreg(1, STATUS), 1, 0x703)


# Failing job, failing line (first, middle or last of the result), response,
# and the two jobs behind it, each a kind and log2 N. A job of the other route
# always comes next, except in the last case, where a point job at another size
# follows a failed point job.
ROUTE_ERROR_CASES = [
    ((m.INT_MUL, 10), 0, WR_SLVERR, (m.NTT_FWD, 8), (m.INT_MUL, 8)),
    ((m.INT_MUL, 12), 1, WR_SLVERR, (m.POLY_NEGACYCLIC, 9), (m.NTT_INV, 11)),
    ((m.INT_MUL, 8), 2, WR_DECERR, (m.POLY_CYCLIC, 10), (m.INT_MUL, 9)),
    ((m.INT_MUL, 11), 2, WR_SLVERR, (m.NTT_INV, 8), (m.POLY_CYCLIC, 12)),
    ((m.POLY_NEGACYCLIC, 11), 0, WR_DECERR, (m.INT_MUL, 10), (m.NTT_FWD, 9)),
    ((m.NTT_INV, 9), 2, WR_SLVERR, (m.INT_MUL, 8), (m.POLY_CYCLIC, 8)),
    ((m.NTT_FWD, 12), 1, WR_SLVERR, (m.INT_MUL, 12), (m.POLY_NEGACYCLIC, 8)),
    ((m.POLY_CYCLIC, 8), 1, WR_DECERR, (m.NTT_FWD, 12), (m.INT_MUL, 11)),
]


# A result write fails on one route and the next store takes the other, under
# W backpressure and slow B responses. The failed store must stop within the
# bound of its write error, and the jobs behind it must give the model's
# results. The INT_MUL jobs take full operands at b_max, so their stores are
# long, and queue 1 has a short job of each route waiting beside each case.
def test_store_route_errors(s, case):
    s.cmd(BUDGET, 8_000_000)
    s.cfg(lite_delay=0)
    s.setup_queue(0, sq_log=5, cq_log=5)
    s.setup_queue(1, sq_log=5, cq_log=5)

    def make(kind, log_n, tag):
        if kind == m.INT_MUL:
            return route_int_mul(s, log_n, m.b_max(log_n), 0, tag)
        return route_point_job(s, kind, log_n, False, tag)

    for index, (failing, line, response, second, third) in enumerate(ROUTE_ERROR_CASES):
        s.cfg(**store_settings(ROUTE_ROUNDS[index % len(ROUTE_ROUNDS)]))
        tag = 0x5FC000 | index << 8
        first = make(*failing, tag)
        lo, hi = m.lines_of(*m.result_range(first))
        s.error_range((lo, lo + (hi - lo) // m.BEAT // 2 * m.BEAT, hi - m.BEAT)[line], m.BEAT, response)
        jobs = [first, make(*second, tag | 1), make(*third, tag | 2)]
        stop_watch(s, jobs)
        s.submit(0, jobs, doorbell=False)
        s.submit(1, [route_int_mul(s, 8, 16, 1, tag | 0x10), route_point_job(s, ROUTE_KINDS[index % 4], 8, True,
                                                                             tag | 0x11)], doorbell=False)
        ring_doorbells(s, (0, 1))
        s.wait_done(0)
        s.wait_done(1)
        s.cmd(STOP_CHECK, STOP_WRITE_ERROR)
        s.cmd(ERR_CLEAR)
        s.write_errors = []
    s.cfg(**STORE_BASE)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.rd32(qreg(1, STATUS), 1, 0x703)


# Aborts around the store

# Fixed settings, so that every step of a sweep repeats cycle for cycle up to
# its abort
STORE_SWEEP_BASE = {**STORE_BASE, "b_jitter": 0, "b_latency": 10, "rd_latency": 30, "oldest_first": 1}

# The record must say OK where it went out before the abort's AW handshake,
# and ABORTED where it went out more than STATUS_MARGIN cycles after it. The
# cycles in between leave the register write time to reach the queue.
STATUS_MARGIN = 16

# Where an abort must have met the store in some step of every sweep: before
# any result write, during the store and after the record (classes 0, 2 and 4
# of tb_top's watch)
SWEEP_CLASSES = 0b10101


def store_sweep_job(s, kind, log_n):
    n = 1 << log_n
    if kind == m.INT_MUL:
        desc = s.product(log_n, m.b_max(log_n), 0)
    elif kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC):
        desc = s.point_job(kind, log_n, s.points(n), s.points(n), 0)
    else:
        desc = s.point_job(kind, log_n, s.points(n), b"", 0)
    return SweepJob(s, desc)


def store_window(s, job, log_n, settings):
    """Offsets from the first result burst that reach from before the last
    transform pass to past the record, with room for the patterns."""
    lo, hi = m.lines_of(job.r_addr, job.length)
    beats = (hi - lo) // m.BEAT
    if settings["w_period"]:
        open_cycles = settings["w_period"] - settings["w_hold"]
        beats += -(-beats // open_cycles) * settings["w_hold"]
    per_pass = (1 << log_n) // 16 + 48
    return -(per_pass + 80), beats + settings["b_hold"] + settings["b_latency"] + 60


def store_step_allow(s, job, other):
    """Only the rings and the two results of the step are open to writes."""
    s.cmd(ALLOW_CLEAR)
    for queue in s.queues.values():
        s.cmd(ALLOW, queue.cq_base, 16 << queue.cq_log)
    job.allow()
    other.allow()


# One step: queue 0's job with queue 1's behind it, and the abort the given
# number of cycles after the first result burst of the run without one. With no
# offset the step is that run, and it sets the anchors.
def store_abort_step(s, job, other, settings, offset, label):
    q0, q1 = s.queues[0], s.queues[1]
    s.cmd(STEP, label, 400_000)
    job.refill()
    other.refill()
    store_step_allow(s, job, other)
    entry = sweep_submit(s, 0, job, sweep_tag(label, 0), 1)
    behind = sweep_submit(s, 1, other, sweep_tag(label, 3), 0)
    s.cfg(**settings)
    s.cmd(WATCH, job.r_addr, job.length, entry.slot)
    stop_watch(s, [job.desc])
    s.wr32(qreg(0, SQ_TAIL), q0.sq_tail)
    s.cmd(SWEEP, SWEEP_ORIGIN)
    s.wr32(qreg(1, SQ_TAIL), q1.sq_tail)
    if offset is None:
        s.poll(qreg(0, CQ_TAIL), q0.cq_tail | 1 << 16, 0x1FFFF)
        s.check_bytes(entry.slot, entry.record())
        job.check_result()
        s.rd32(qreg(0, IRQ_STATUS), 1)
    else:
        s.cmd(WAIT_ANCHOR, offset % (1 << 64))
        abort_queue(s, 0)
        s.cmd(WATCH_ABORT)
        s.cmd(SWEEP, SWEEP_MARK, 0)
        s.poll(qreg(0, STATUS), 2, 0x703)
        s.cmd(STOP_CHECK, STOP_ABORTED)
        s.rd32(qreg(0, CONTROL), 0, 1)
        s.rd32(qreg(0, CQ_TAIL), q0.cq_tail | 1 << 16)
        s.rd32(qreg(0, SQ_HEAD), q0.sq_tail, 0xFFFF)
        s.rd32(qreg(0, IRQ_STATUS), 3)
        check_aborted_or_own(s, entry)
        job.check_guards()
        s.cmd(SWEEP, SWEEP_OUTCOME, entry.slot, m.OK)
        s.wr32(qreg(0, CONTROL), 1)
    s.wr32(qreg(0, IRQ_STATUS), 7)

    # Queue 1's job, which waited behind the aborted one
    s.poll(qreg(1, CQ_TAIL), q1.cq_tail | 1 << 16, 0x1FFFF)
    s.check_bytes(behind.slot, behind.record())
    other.check_result()
    s.rd32(qreg(1, STATUS), 1, 0x703)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.cmd(WATCH_ANCHOR if offset is None else WATCH_CHECK, STATUS_MARGIN)
    for queue in (q0, q1):
        s.check_bytes(queue.cq_base + 16 * queue.cq_tail, RECORD_FILL)
        s.wr32(qreg(queue.q, CQ_HEAD), queue.cq_tail)


# Abort sweeps over the end of the last transform pass, the store and the
# record, for each (job type, log2 N, pattern, step) of the list. Queue 1's
# job waits behind each one and must complete, and each sweep ends with a run
# without an abort on queue 0. Offsets in the dense range, taken from the
# first result burst, step by one cycle, so that a coarse sweep still meets
# the hand-over from the last pass to the store in every cycle.
def store_abort_sweep_test(sweeps, dense=(0, 0)):
    def run(s, case):
        s.cmd(BUDGET, 4_000_000)
        s.cfg(lite_delay=0)
        s.setup_queue(0, sq_log=12, cq_log=12)
        s.setup_queue(1, sq_log=12, cq_log=12)
        label = 0
        for kind, log_n, pattern, step in sweeps:
            job = store_sweep_job(s, kind, log_n)
            other = SweepJob(s, s.product(8, 24, 0, full_size=False))
            settings = {**STORE_SWEEP_BASE, **STORE_PATTERNS[pattern]}
            store_abort_step(s, job, other, settings, None, label)
            label += 1
            s.cmd(SWEEP, SWEEP_START, step)
            first, last = store_window(s, job, log_n, settings)
            for offset in sorted(set(range(first, last, step)) | set(range(*dense))):
                store_abort_step(s, job, other, settings, offset, label)
                label += 1
            s.cmd(SWEEP, SWEEP_COUNT)
            s.cmd(WATCH_TALLY, SWEEP_CLASSES)
            store_abort_step(s, job, other, settings, None, label)
            label += 1
        s.cmd(STEP, NO_STEP, 200_000)
        s.cfg(**STORE_BASE)
    return run


class LargeSweepJob(SweepJob):
    """A large job of a sweep, whose scratch area is open to writes in every step."""

    def allow(self):
        super().allow()
        self.s.cmd(ALLOW, self.desc.scratch_addr, m.scratch_size(self.desc))


# Abort sweeps over the last pass of a large product at 2^(MaxLogN + 1), from
# before its first result burst to past its record: the carry pass of an
# INT_MUL, the inverse cross pass of a cyclic product without carry
# resolution. Queue 1's product waits behind every step and must complete,
# and each sweep starts and ends with a run without an abort. The step should
# not divide the 32 cycles of a burst under alternating W backpressure, so
# that the steps meet every phase of a burst.
def large_store_abort_sweep_test(step, dense=(-16, 8)):
    def run(s, case):
        rng = s.rng
        log_n = s.build.max_log_n + 1
        n = 1 << log_n
        first, last = -n // 32, n // 8 + n // 32
        s.cmd(BUDGET, 40_000_000)
        s.cfg(lite_delay=0)
        s.setup_queue(0, sq_log=10, cq_log=10)
        s.setup_queue(1, sq_log=10, cq_log=10)
        if s.build.carry_support:
            bits = m.b_max(log_n)
            full = (n // 2) * bits // 8
            desc = large_int_mul(s, log_n, bits, rng.randbytes(full), rng.randbytes(full - 11), 0,
                                 offsets=(5, 19, 33))
        else:
            desc = large_point_job(s, m.POLY_CYCLIC, log_n, s.points(n), s.points(n - 5), 0)
        job = LargeSweepJob(s, desc)
        other = SweepJob(s, s.product(8, 24, 0, full_size=False))
        settings = {**STORE_SWEEP_BASE, **STORE_PATTERNS["w_alternate"]}
        label = 0
        store_abort_step(s, job, other, settings, None, label)
        label += 1
        s.cmd(SWEEP, SWEEP_START, step)
        for offset in sorted(set(range(first, last, step)) | set(range(*dense))):
            store_abort_step(s, job, other, settings, offset, label)
            label += 1
        s.cmd(SWEEP, SWEEP_COUNT)
        s.cmd(WATCH_TALLY, SWEEP_CLASSES)
        store_abort_step(s, job, other, settings, None, label)
        s.cmd(STEP, NO_STEP, 400_000)
        s.cfg(**STORE_BASE)
    return run


class StressMix(RandomMix):
    """The job mix under heavy stalls on every channel, long and jittered
    latencies, and more aborts, resets and record errors. The memory settings
    are drawn again while each round's jobs run."""

    def __init__(self, s, rounds, max_log_n):
        super().__init__(s, rounds, max_log_n)
        self.event_weights = [25, 30, 10, 15, 20]

    def random_memory(self):
        rng = self.rng
        stall = lambda: rng.choice([0, 10, 30, 60, 85])
        self.s.cfg(rd_latency=rng.choice([1, 2, 40, 150, 400]), rd_jitter=rng.choice([0, 30, 200]),
                   ar_stall=stall(), aw_stall=stall(), w_stall=stall(), r_gap=stall(), b_gap=stall(),
                   b_latency=rng.choice([0, 1, 50, 300, 700]), commit_at_b=rng.randint(0, 1),
                   interleave=rng.randint(0, 1), lite_delay=rng.randint(0, 10))

    def in_flight(self):
        self.s.cmd(WAIT, self.rng.randint(0, 800))
        self.random_memory()


def stress_test(seed):
    def run(s, case):
        s.rng = random.Random(1_000_000 + seed)
        StressMix(s, 8, 12).run()
    return run


# Arithmetic at the edges of the specification

# Words at or above p, which a point load must refuse. The first and the last
# sit next to a guarded operand.
HIGH_WORDS = [m.P, m.P + 1, m.P + (1 << 31), (1 << 64) - 2, m.P + 2, (1 << 64) - (1 << 31), m.P + 0xFFFF,
              (1 << 64) - 1]
ODD_WIDTHS = {8: 13, 9: 17, 10: 21, 11: 11, 12: 15, 13: 19, 14: 9, 15: 13, 16: 17}


def guarded(s, data, offset, fill):
    """Loads data at offset into a fresh buffer with a line of fill bytes on each side.

    The engine reads whole lines, so the bytes around an operand reach it and
    must be dropped.
    """
    addr = s.buffer(len(data) + 64, 64 + offset)
    s.load(addr - 64, fill[:64] + data + fill[:64])
    return addr


def words(values):
    return b"".join(v.to_bytes(8, "little") for v in values)


HIGH_FILL = words(HIGH_WORDS)


def int_mul_edge_jobs(s, log_n, bits, tag, keep=None):
    """INT_MUL operands at the edges of the digit bound, with 0xFF bytes around every operand.

    keep selects patterns by index, the last being a result written over its
    own operand A. At N = 65,536 only the jobs with the longest carries run,
    to keep the staged bytes within the testbench's store.
    """
    rng = s.rng
    full = (1 << (log_n - 1)) * bits // 8
    digit = max(1, bits // 8)
    ones = b"\xff" * full
    low = rng.randbytes(max(1, full // 4))
    operands = [
        (ones, ones),
        (rng.randbytes(full), b"\x01" + bytes(full - 1)),
        (low + bytes(full - len(low)), rng.randbytes(full // 2) + bytes(full - full // 2)),
        (ones, b"\xff"),
        (b"\xff" * digit, b"\xff" * digit),
        (b"\xff" * digit, rng.randbytes(full)),
        (bytes(full), rng.randbytes(full)),
        (ones, b"\x01" + bytes(full - 2) + b"\x01"),
        (bytes(full - 1) + b"\x80", bytes(full - 1) + b"\x80"),
        (rng.randbytes(full), rng.randbytes(rng.randint(1, max(1, full // 7)))),
        (rng.randbytes(1), rng.randbytes(2)),
        (rng.randbytes(full - 1), b"\xff" * (full - 2)),
    ]
    in_place = len(operands)
    if keep is None:
        keep = (2, 3, 7, 8, 11) if log_n == 16 else range(in_place + 1)
    descs = []
    for index in keep:
        tag_index = tag + len(descs)
        if index == in_place:
            # Result over its own operand A, which the engine must have read whole before the first write
            a, b = rng.randbytes(full), rng.randbytes(rng.randint(1, full))
            a_addr = guarded(s, a + rng.randbytes(len(b)), rng.randrange(64), b"\xff" * 64)
            b_addr = guarded(s, b, rng.randrange(64), b"\xff" * 64)
            descs.append(m.Desc(m.INT_MUL, 0, log_n, bits, tag_index, a_addr, b_addr, a_addr, len(a), len(b)))
            continue
        a, b = operands[index] if index % 2 == 0 else operands[index][::-1]
        a_addr = guarded(s, a, rng.randrange(64), b"\xff" * 64)
        b_addr = guarded(s, b, rng.randrange(64), b"\xff" * 64)
        r_addr = s.result_buffer(len(a) + len(b), rng.randrange(64))
        descs.append(m.Desc(m.INT_MUL, 0, log_n, bits, tag_index, a_addr, b_addr, r_addr, len(a), len(b)))
    return descs


# INT_MUL at the smallest and largest digit width and one odd width for each
# N: all-ones and single-digit operands, leading zero digits, unequal
# lengths, a zero operand, a long carry ripple and the top bit alone, every
# full operand at the largest length that the digit bound allows
def int_mul_edges(log_n):
    def run(s, case):
        s.cfg(rd_latency=30, r_gap=3, w_stall=3, interleave=1, lite_delay=0)
        s.cmd(BUDGET, 6_000_000)
        s.setup_queue(0, sq_log=5, cq_log=5)
        for bits in sorted({8, ODD_WIDTHS[log_n], m.b_max(log_n)}):
            s.submit(0, int_mul_edge_jobs(s, log_n, bits, log_n << 16 | bits << 8))
            s.wait_done(0)
        s.rd32(qreg(0, STATUS), 1, 0x703)
    return run


# The patterns above at N = 256, short enough for CI: each pattern once, at
# b = 8, 13 and 28 in turn
def test_int_mul_edges(s, case):
    s.cfg(rd_latency=30, r_gap=3, w_stall=3, interleave=1, lite_delay=0)
    s.setup_queue(0, sq_log=5, cq_log=5)
    for turn, bits in enumerate((8, 13, 28)):
        s.submit(0, int_mul_edge_jobs(s, 8, bits, 0x80000 | bits << 8, keep=range(turn, 13, 3)))
    s.wait_done(0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# Every digit width at N = 256 and 1,024: all-ones operands at the largest
# length, and random operands a few bytes shorter at odd addresses
def test_int_mul_widths(s, case):
    s.cfg(rd_latency=30, r_gap=3, w_stall=3, interleave=1, lite_delay=0)
    s.cmd(BUDGET, 6_000_000)
    s.setup_queue(0, sq_log=6, cq_log=6)
    for log_n in (8, 10):
        descs = []
        for bits in range(8, m.b_max(log_n) + 1):
            full = (1 << (log_n - 1)) * bits // 8
            tag = 0xB0000 | log_n << 8 | bits
            descs.append(s.int_mul(log_n, bits, b"\xff" * full, b"\xff" * full, tag, offsets=(0, 1, 2)))
            short = full - s.rng.randrange(1, 8)
            descs.append(s.int_mul(log_n, bits, s.rng.randbytes(short), s.rng.randbytes(full), tag | 0x80,
                                   offsets=(bits, 63 - bits, 2 * bits + 1)))
        s.submit(0, descs)
        s.wait_done(0)


# Operands that end at a page boundary, with DECERR on the next page, or in
# the middle of a line, with DECERR from the next line on. A read past the
# operand's last line ends the job READ_ERROR, besides failing the line check.
def page_end_operand(s, data):
    base = s.buffer(len(data) + 8192)
    end = base + (len(data) + 4095) // 4096 * 4096
    s.load(end - len(data), data)
    s.error_range(end, 4096, RD_DECERR)
    return end - len(data)


def mid_line_operand(s, data, end_offset):
    addr = s.buffer(len(data) + 64 + 4096, (end_offset - len(data)) % 64)
    s.load(addr, data)
    s.error_range(m.lines_of(addr, len(data))[1], 4096, RD_DECERR)
    return addr


def partial_digit_length(limit, bits):
    """An odd length up to limit whose last b-bit digit is partial (for b = 8, any odd length)."""
    length = limit - (1 - limit % 2)
    while bits != 8 and 8 * length % bits == 0:
        length -= 2
    return length


def top_byte_set(data):
    return data[:-1] + bytes([data[-1] | 0x80])


def operand_end_jobs(s, log_n, tag):
    n = 1 << log_n
    rng = s.rng
    jobs = []
    for bits in (8, 17, m.b_max(log_n)):
        full = (n // 2) * bits // 8
        long = top_byte_set(rng.randbytes(partial_digit_length(full, bits)))
        short = top_byte_set(rng.randbytes(partial_digit_length(full * 3 // 4, bits)))
        for a, b in ((page_end_operand(s, long), mid_line_operand(s, short, 29)),
                     (mid_line_operand(s, long, 37), page_end_operand(s, short))):
            r_addr = s.result_buffer(len(long) + len(short), rng.randrange(1, 64, 2))
            jobs.append(m.Desc(m.INT_MUL, 0, log_n, bits, tag + len(jobs), a, b, r_addr, len(long),
                               len(short)))
    point_operands = [
        (m.POLY_CYCLIC, page_end_operand(s, s.points(n)), n, mid_line_operand(s, s.points(n // 2 + 3), 24),
         n // 2 + 3),
        (m.POLY_NEGACYCLIC, mid_line_operand(s, s.points(n - 1), 40), n - 1,
         page_end_operand(s, s.points(n // 4 + 1)), n // 4 + 1),
        (m.NTT_FWD, page_end_operand(s, s.points(n)), n, 0, 0),
        (m.NTT_FWD, mid_line_operand(s, s.points(n // 2 + 5), 16), n // 2 + 5, 0, 0),
        (m.NTT_INV, page_end_operand(s, s.points(n - 3)), n - 3, 0, 0),
        (m.NTT_INV, mid_line_operand(s, s.points(n), 56), n, 0, 0),
    ]
    for opcode, a, a_points, b, b_points in point_operands:
        r_addr = s.result_buffer(8 * n, 8 * rng.randrange(8))
        jobs.append(m.Desc(opcode, 0, log_n, 0, tag + len(jobs), a, b, r_addr, 8 * a_points, 8 * b_points))
    for desc in jobs:
        _, status, _ = m.run_job(desc.pack(), s.mem, s.build, read_error=s.read_error,
                                 write_error=s.write_error)
        unsupported = desc.opcode == m.INT_MUL and not s.build.carry_support
        if status != (m.UNSUPPORTED if unsupported else m.OK):
            sys.exit(f"mk_gen: {s.name}: job {desc.tag:#x} ends with status {status}")
    return jobs


def operand_ends_test(log_n):
    def run(s, case):
        s.cfg(rd_latency=60, rd_jitter=20, ar_stall=10, r_gap=10, w_stall=10, interleave=1)
        s.setup_queue(0, sq_log=5, cq_log=5)
        s.submit(0, operand_end_jobs(s, log_n, 0xD0000 | log_n << 8))
        s.wait_done(0)
        s.rd32(qreg(0, STATUS), 1, 0x703)
    return run


# One INT_MUL at N = 65,536 and b = 24 with A ending at a page boundary and B
# in the middle of a line, both with a partial last digit
def test_int_mul_ends_65536(s, case):
    s.cfg(rd_latency=60, r_gap=5, interleave=1, lite_delay=0)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    full = (1 << 15) * 24 // 8
    a = top_byte_set(s.rng.randbytes(partial_digit_length(full, 24)))
    b = top_byte_set(s.rng.randbytes(partial_digit_length(full - 300, 24)))
    a_addr = page_end_operand(s, a)
    b_addr = mid_line_operand(s, b, 21)
    r_addr = s.result_buffer(len(a) + len(b), 11)
    s.submit(0, [m.Desc(m.INT_MUL, 0, 16, 24, 0xD1000, a_addr, b_addr, r_addr, len(a), len(b))])
    s.wait_done(0)


def point_edge_jobs(s, log_n, tag, compact=False):
    """Point jobs whose coefficients are 0, 1 and p - 1, and loads that meet a word at or above p.

    Each operand has a line of words at or above p on either side, so the
    engine must drop what it reads past the operand. From 32,768 points on the
    list is shorter, to keep the staged bytes within the testbench's store, and
    the compact list leaves out the all-one and all-zero operands.
    """
    rng = s.rng
    n = 1 << log_n
    mixed = guarded(s, words(rng.choice([0, 1, m.P - 1]) for _ in range(n)), 8 * rng.randrange(8), HIGH_FILL)
    minus = guarded(s, words([m.P - 1] * n), 8 * rng.randrange(8), HIGH_FILL)
    full = 8 * n

    # A load that meets a word at or above p writes nothing, so its result range stays unloaded
    plan = [(m.NTT_FWD, (mixed, full), None, False),
            (m.NTT_INV, (minus, full), None, False),
            (m.POLY_CYCLIC, (minus, full), (mixed, full), False),
            (m.POLY_NEGACYCLIC, (mixed, full), (mixed, full), False),
            (m.NTT_FWD, (minus, 8), None, False),
            (m.NTT_INV, (mixed + full, 8), None, True),
            (m.POLY_CYCLIC, (minus, full), (mixed + 8, full), True)]
    if log_n <= 15 and not compact:
        ones = guarded(s, words([1] * n), 8 * rng.randrange(8), HIGH_FILL)
        zero = s.buffer(full)
        plan += [(m.NTT_FWD, (minus, full), None, False),
                 (m.NTT_INV, (mixed, full), None, False),
                 (m.NTT_INV, (ones, full), None, False),
                 (m.NTT_FWD, (zero, full), None, False),
                 (m.POLY_CYCLIC, (minus, full), (minus, full), False),
                 (m.POLY_NEGACYCLIC, (minus, full), (ones, full), False),
                 (m.POLY_NEGACYCLIC, (minus, 8), (mixed, full - 8), False),
                 (m.POLY_CYCLIC, (ones, 8), (zero, 8), False)]
    if log_n <= 15:
        plan += [(m.NTT_FWD, (mixed + 8, full), None, True),
                 (m.POLY_NEGACYCLIC, (mixed - 8, 16), (minus, full), True)]
    jobs = []
    for opcode, (a_addr, a_len), b, refused in plan:
        b_addr, b_len = b if b else (0, 0)
        r_addr = s.buffer(full) if refused else s.result_buffer(full, 8 * rng.randrange(8))
        jobs.append(m.Desc(opcode, 0, log_n, 0, tag + len(jobs), a_addr, b_addr, r_addr, a_len, b_len))

    # Results over their own operands: an inverse transform in place, and a
    # negacyclic product written over B
    if log_n <= 14:
        own = guarded(s, words(rng.choice([0, 1, m.P - 1]) for _ in range(n)), 8 * rng.randrange(8), HIGH_FILL)
        jobs.append(m.Desc(m.NTT_INV, 0, log_n, 0, tag + len(jobs), own, 0, own, full, 0))
    if log_n <= 14 and not compact:
        other = guarded(s, words(rng.choice([0, 1, m.P - 1]) for _ in range(n // 2)) + HIGH_FILL * (n // 16),
                        8 * rng.randrange(8), HIGH_FILL)
        jobs.append(m.Desc(m.POLY_NEGACYCLIC, 0, log_n, 0, tag + len(jobs), minus, other, other, full, full // 2))
    return jobs


def point_edges(log_n, compact=False):
    def run(s, case):
        s.cfg(rd_latency=40, r_gap=3, w_stall=3, interleave=1, lite_delay=0)
        s.cmd(BUDGET, 6_000_000)
        s.setup_queue(0, sq_log=5, cq_log=5)
        s.submit(0, point_edge_jobs(s, log_n, 0xE0000 | log_n << 8, compact))
        s.wait_done(0)
        s.rd32(qreg(0, STATUS), 1, 0x703)
    return run


def limit_refusals(s, log_n):
    """Descriptors one step past a limit at N = 2^log_n, or with a field whose low bits look legal."""
    n = 1 << log_n
    base = FORBIDDEN_BASE + 0x1000 * s.rng.randrange(64)
    bits = m.b_max(log_n)
    full = (n // 2) * bits // 8
    mul = dict(opcode=m.INT_MUL, log_n=log_n, digit_bits=bits, a_addr=base + 1, b_addr=base + 0x3_0003,
               r_addr=base + 0x6_0005, a_len=full, b_len=full)
    point = dict(mul, opcode=m.POLY_NEGACYCLIC, digit_bits=0, a_addr=base, b_addr=base + 0x8_0000,
                 r_addr=base + 0x10_0000, a_len=8 * n, b_len=8 * n)
    ntt = dict(point, opcode=m.NTT_INV, b_addr=0, b_len=0)
    nine = (n // 2) * 9 // 8
    return [
        dict(mul, digit_bits=bits + 1), dict(mul, digit_bits=7), dict(mul, digit_bits=0),
        dict(mul, digit_bits=0xFF), dict(mul, digit_bits=0x80 | 8), dict(mul, digit_bits=0x20 | bits),
        dict(mul, a_len=full + 1), dict(mul, b_len=full + 1), dict(mul, digit_bits=8, a_len=n // 2 + 1, b_len=1),
        dict(mul, digit_bits=9, a_len=1, b_len=nine + 1), dict(mul, a_len=1 << 29), dict(mul, b_len=(1 << 29) + 16),
        dict(mul, a_len=0xFFFF_FFFF), dict(mul, b_len=0x8000_0000 | full),
        dict(point, a_len=8 * n + 8), dict(point, b_len=8 * n + 1), dict(point, a_len=0xFFFF_FFF8),
        dict(point, b_len=0x8000_0000 | 8 * n), dict(point, a_len=8 * n | 1 << 20), dict(ntt, a_len=1 << 31),
        dict(ntt, a_len=8 * n + 64), dict(point, log_n=log_n + 0x10), dict(point, log_n=log_n | 0x80),
        dict(mul, log_n=log_n + 0x20), dict(ntt, r_addr=TOP - 8 * n + 8), dict(point, r_addr=TOP - 8 * n + 64),
        dict(mul, r_addr=TOP - 2 * full + 1), dict(mul, a_addr=TOP - full + 1), dict(mul, b_addr=(1 << 64) - 8),
        dict(point, a_addr=(1 << 64) - 8 * n), dict(point, b_addr=1 << 63), dict(ntt, a_addr=TOP),
        dict(mul, opcode=m.INT_MUL | 0x80), dict(mul, opcode=m.INT_MUL | 0x08),
        dict(point, opcode=m.NTT_INV | 0x10),
    ]


# Descriptor fields at their limits. Each refused descriptor points into a
# range whose reads fail the test and must complete with the status of the
# first failing check. Accepted jobs sit at the limits: the largest lengths,
# the smallest N, operands and results that end exactly at the top of the
# address space or start at address zero, and an all-ones tag.
def test_desc_limits(s, case):
    s.cfg(rd_latency=20, r_gap=2, lite_delay=0)
    s.error_range(FORBIDDEN_BASE, 1 << 22, RD_FORBIDDEN)
    s.setup_queue(0, sq_log=6, cq_log=6, irq_enable=1)
    for log_n in range(8, 17):
        # The large sizes of the build have their own checks, in large_checks
        if s.build.max_log_n < log_n <= s.build.max_log_n + 2:
            continue
        descs = []
        for index, fields in enumerate(limit_refusals(s, log_n)):
            desc = m.Desc(**dict(fields, tag=0xD0000 | log_n << 8 | index, flags=index & 1))
            assert m.check(desc, s.build) != m.OK, (log_n, index)
            descs.append(desc)
        s.submit(0, descs)
        s.wait_done(0)

    rng = s.rng
    n = 256
    full = 128 * 28 // 8
    a, b = b"\xff" * full, rng.randbytes(full - 5)
    s.load(TOP - full, a)
    s.load(TOP - full - 64 - len(b) - 3, b)
    r_addr = TOP - 4096 - len(a) - len(b)
    s.load(r_addr - 64, rng.randbytes(len(a) + len(b) + 128))
    top_mul = m.Desc(m.INT_MUL, 1, 8, 28, 0xFFFF_FFFF, TOP - full, TOP - full - 64 - len(b) - 3, r_addr, full, len(b))
    points = words(rng.choice([0, 1, m.P - 1]) for _ in range(n))
    s.load(0, points)
    s.load(TOP - 8 * n - 64, rng.randbytes(64))
    top_poly = m.Desc(m.POLY_CYCLIC, 1, 8, 0, 0, 0, 0, TOP - 8 * n, 8 * n, 8 * n)
    s.load(TOP - 0x2_0000, points)
    top_ntt = m.Desc(m.NTT_FWD, 1, 8, 0, 0x8000_0000, TOP - 0x2_0000, 0, 0x1_0000, 8 * n, 0)
    s.load(0x1_0000 - 64, rng.randbytes(8 * n + 128))
    jobs = [top_mul, top_poly, top_ntt]
    for desc in jobs:
        assert m.check(desc, s.build) == m.OK or not s.build.carry_support
    s.submit(0, jobs)
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# Large jobs: one and two sizes past MaxLogN, which the engine runs in four
# steps through a scratch area of the host's memory. Each scratch area has a
# random guard line on both sides that must keep its bytes, and only the area
# itself is open to writes. The area starts filled with 0xFF bytes, which are
# not canonical points, so a step that read scratch before writing it would
# end the job NONCANONICAL.
SCRATCH_FILL = b"\xff" * 4096

# The plan's estimate for an INT_MUL at 2^18 points, printed beside the
# measured cycles; the mission sets no cycle figure for large jobs
PLAN_LARGE_MUL_CYCLES = 345_000


def large_sizes(s):
    return (s.build.max_log_n + 1, s.build.max_log_n + 2)


def lines(addr, length):
    lo, hi = m.lines_of(addr, length)
    return (hi - lo) // m.BEAT


def scratch_area(s, opcode, log_n, addr=None):
    size = (8 if opcode in m.NTT_JOBS else 16) << log_n
    if addr is None:
        addr = s.buffer(size + 64, 64)
    if addr >= 64:
        s.load(addr - 64, s.rng.randbytes(64))
    for start in range(0, size, len(SCRATCH_FILL)):
        s.cmd(LOAD, addr + start, s.staged(SCRATCH_FILL, share=True), len(SCRATCH_FILL))
    if addr + size < TOP:
        s.load(addr + size, s.rng.randbytes(64))
    return addr


def large_result_buffer(s, length, offset=0):
    """A result range with random guard lines, its body from one staged block when it is long."""
    if length < 1 << 20:
        return s.result_buffer(length, offset)
    addr = s.buffer(length + 64, offset + 64)
    s.load(addr - 64, s.rng.randbytes(64))
    s.fill(addr, length, s.rng.randbytes(1 << 16))
    s.load(addr + length, s.rng.randbytes(64))
    return addr


def large_int_mul(s, log_n, bits, a, b, tag, flags=0, offsets=(0, 0, 0)):
    desc = s.int_mul(log_n, bits, a, b, tag, flags, offsets)
    desc.scratch_addr = scratch_area(s, m.INT_MUL, log_n)
    return desc


def large_point_job(s, opcode, log_n, a, b, tag, flags=0):
    rng = s.rng
    a_addr = s.operand(a, 8 * rng.randrange(8))
    b_addr = s.operand(b, 8 * rng.randrange(8)) if b else 0
    r_addr = large_result_buffer(s, 8 << log_n, 8 * rng.randrange(8))
    return m.Desc(opcode, flags, log_n, 0, tag, a_addr, b_addr, r_addr, len(a), len(b) if b else 0,
                  scratch_area(s, opcode, log_n))


def large_product(s, log_n, tag, flags=0):
    """Full random INT_MUL at b_max, or a full cyclic product in a build without carry resolution."""
    n = 1 << log_n
    if s.build.carry_support:
        bits = m.b_max(log_n)
        full = (n // 2) * bits // 8
        return large_int_mul(s, log_n, bits, s.rng.randbytes(full), s.rng.randbytes(full), tag, flags, (3, 5, 7))
    return large_point_job(s, m.POLY_CYCLIC, log_n, s.points(n), s.points(n), tag, flags)


def next_record_clean(s, q):
    """The ring entry after the newest record must still hold its fill, so no record came twice."""
    queue = s.queues[q]
    s.check(queue.cq_base + 16 * queue.cq_tail, 16)


# Every job type at both large sizes, with short operands, odd widths and
# byte offsets among them
def test_large_jobs(s, case):
    rng = s.rng
    s.cfg(rd_latency=60, rd_jitter=8, r_gap=5, w_stall=5, b_latency=20, interleave=1)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0, sq_log=4, cq_log=4)
    jobs = []
    for log_n in large_sizes(s):
        n = 1 << log_n
        tag = 0xF000 | log_n << 4
        bits = rng.randint(9, m.b_max(log_n) - 1)
        full = (n // 2) * bits // 8
        if s.build.carry_support:
            jobs.append(large_int_mul(s, log_n, bits, rng.randbytes(full), rng.randbytes(full - rng.randrange(1, 500)),
                                      tag, offsets=(1, 33, 63)))
        jobs += [large_point_job(s, m.POLY_CYCLIC, log_n, s.points(n), s.points(n), tag + 1),
                 large_point_job(s, m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n - 9), tag + 2),
                 large_point_job(s, m.NTT_FWD, log_n, s.points(n), b"", tag + 3, flags=1),
                 large_point_job(s, m.NTT_INV, log_n, s.points(n // 2 + 5), b"", tag + 4)]
    s.submit(0, jobs)
    s.wait_done(0)
    next_record_clean(s, 0)


# All-ones INT_MUL operands of N/2 digits each at b_max, the largest product
# that the digit bound allows, at both large sizes
def test_large_int_mul_ones(s, case):
    s.cfg(rd_latency=80, r_gap=5, w_stall=5, interleave=1)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0, irq_enable=1)
    jobs = []
    for log_n in large_sizes(s):
        bits = m.b_max(log_n)
        full = (1 << (log_n - 1)) * bits // 8
        jobs.append(large_int_mul(s, log_n, bits, b"\xff" * full, b"\xff" * full, 0x1E00 + log_n, flags=1))
    s.submit(0, jobs)
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 1)


# Negacyclic products at 4·N1 and 2·N1, full and zero-padded
def test_large_negacyclic(s, case):
    s.cfg(rd_latency=100, r_gap=10, w_stall=10, interleave=1)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    jobs = []
    for log_n in reversed(large_sizes(s)):
        n = 1 << log_n
        tag = 0x4E00 | log_n << 4
        jobs += [large_point_job(s, m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n), tag),
                 large_point_job(s, m.POLY_NEGACYCLIC, log_n, s.points(n // 2 + 3), s.points(17), tag + 1),
                 large_point_job(s, m.POLY_NEGACYCLIC, log_n, s.points(1), s.points(n - 1), tag + 2),
                 large_point_job(s, m.POLY_NEGACYCLIC, log_n, s.points(n // 4), s.points(n), tag + 3)]
    s.submit(0, jobs)
    s.wait_done(0)


# Aborts of queue 0 while its large job runs a given kind of step, with a job
# of queue 1 accepted behind the barrier. The abort is written once the
# operand read beats since the doorbell reach the count of the steps before
# it plus half of the step's own reads: A and B of the forward and
# de-interleave passes, N1 points of each scratch segment that a sub-job
# loads, and N points for an inverse pass, a reorder or the carry pass. Reads of a step before its last
# are still under way then, so the job must end ABORTED. In a last step the
# record may already have been issued, and then the job keeps OK and its
# result.
def test_large_abort(s, case):
    s.cfg(rd_latency=40, lite_delay=0)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0, irq_enable=2)
    s.setup_queue(1, irq_enable=1)
    low, high = large_sizes(s)
    segment = (8 << s.build.max_log_n) // m.BEAT

    def operand_lines(desc):
        return sum(lines(a, n) for a, n in m.operand_ranges(desc))

    rounds = []
    n = 1 << high
    desc = large_point_job(s, m.POLY_CYCLIC, high, s.points(n), s.points(n), 0xAB10)
    rounds.append(("forward cross pass", desc, lines(desc.a_addr, desc.a_len) // 2, [m.ABORTED]))
    desc = large_point_job(s, m.NTT_INV, high, s.points(n), b"", 0xAB18)
    rounds.append(("de-interleave pass", desc, lines(desc.a_addr, desc.a_len) // 2, [m.ABORTED]))
    desc = large_product(s, high, 0xAB20)
    rounds.append(("sub-product", desc, operand_lines(desc) + 2 * segment, [m.ABORTED]))
    desc = large_point_job(s, m.NTT_FWD, low, s.points(1 << low), b"", 0xAB28)
    rounds.append(("sub-transform", desc, operand_lines(desc) + segment // 2, [m.ABORTED]))
    n = 1 << low
    desc = large_point_job(s, m.POLY_NEGACYCLIC, low, s.points(n), s.points(n), 0xAB30)
    rounds.append(("inverse cross pass", desc, operand_lines(desc) + 2 * 2 * segment + n // 16, [m.OK, m.ABORTED]))
    n = 1 << high
    desc = large_point_job(s, m.NTT_FWD, high, s.points(n), b"", 0xAB40)
    rounds.append(("reorder", desc, operand_lines(desc) + 4 * segment + n // 16, [m.OK, m.ABORTED]))
    if s.build.carry_support:
        n = 1 << low
        desc = large_product(s, low, 0xAB50)
        rounds.append(("carry pass", desc, operand_lines(desc) + 2 * 2 * segment + n // 8 + n // 16,
                       [m.OK, m.ABORTED]))

    for label, desc, beats, statuses in rounds:
        s.log.append(f"abort in the {label} after {beats} operand beats\n")
        s.cmd(ARM)
        stop_watch(s, [desc])
        s.submit(0, [desc])
        s.submit(1, [s.product(8, 16, desc.tag + 1, flags=1, full_size=False)])
        s.expect_status(0, statuses)
        s.cmd(WAIT_BEATS, beats, 400_000, 10)
        abort_queue(s, 0)
        s.poll(qreg(0, STATUS), 2, 0x703)
        s.cmd(STOP_CHECK, STOP_ABORTED)
        s.rd32(qreg(0, IRQ_STATUS), 2, 2)
        s.rd32(qreg(0, CQ_TAIL), s.cq_tail_value(0))
        s.check_deferred(0)
        s.check_queue(0)
        s.wait_done(1)
        s.wr32(qreg(0, CQ_HEAD), s.queues[0].cq_tail)
        s.wr32(qreg(0, IRQ_STATUS), 7)
        s.wr32(qreg(1, IRQ_STATUS), 7)
        s.cmd(IRQ_EXPECT, 0)
        s.wr32(qreg(0, CONTROL), 1)
        s.rd32(qreg(0, STATUS), 1, 0x703)

    # Queue 0 runs again
    s.submit(0, [s.product(8, 20, 0xAB60, full_size=False)])
    s.wait_done(0)


# Aborts that meet a large job from the other side of its barrier. First
# queue 1 is aborted while its job waits behind queue 0's large job. The large
# job must run on to OK, the waiting job must end ABORTED without an operand
# read, and queue 1 may enter STOPPED only once every write of the large job
# has its B response, so the large job's whole result is in memory by then
# (writes are committed at B). Then queue 0 is aborted while its large job
# waits behind a job of queue 1 that was accepted first, so the large job must
# end ABORTED without an operand read, and queue 1's job must complete.
def test_large_abort_other(s, case):
    s.cfg(rd_latency=40, b_latency=60, commit_at_b=1, lite_delay=0)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    s.setup_queue(1)
    low = large_sizes(s)[0]

    def forbid_reads(desc):
        for addr, length in m.operand_ranges(desc):
            lo, hi = m.lines_of(addr, length)
            s.error_range(lo, hi - lo, RD_FORBIDDEN)

    big = large_product(s, low, 0xA0E0)
    waiting = s.product(8, 16, 0xA0E1, full_size=False)
    forbid_reads(waiting)
    s.cmd(ARM)
    s.submit(0, [big])
    s.submit(1, [waiting])
    s.expect_status(1, [m.ABORTED])
    s.poll(qreg(1, SQ_HEAD), 1, 0xFFFF)
    s.cmd(WAIT_BEATS, lines(big.a_addr, big.a_len) // 2, 400_000, 0)
    s.wr32(qreg(1, ABORT), 1)
    s.poll(qreg(1, STATUS), 2, 0x703)
    r_addr, length = m.result_range(big)
    s.check(r_addr, length)
    s.rd32(qreg(1, IRQ_STATUS), 2, 2)
    s.check_deferred(1)
    s.wait_done(0)

    s.wr32(qreg(1, IRQ_STATUS), 7)
    s.wr32(qreg(1, CONTROL), 1)
    s.rd32(qreg(1, STATUS), 1, 0x3)
    ahead = s.product(12, 20, 0xA0E2)
    big = large_product(s, low, 0xA0E3)
    s.cmd(ARM)
    s.submit(1, [ahead])
    s.submit(0, [big])
    s.expect_status(0, [m.ABORTED])
    forbid_reads(big)
    s.poll(qreg(0, SQ_HEAD), s.queues[0].sq_tail, 0xFFFF)
    s.wr32(qreg(0, ABORT), 1)
    s.cmd(NO_STORE)
    s.poll(qreg(0, STATUS), 2, 0x703)
    s.rd32(qreg(0, IRQ_STATUS), 2, 2)
    s.check_deferred(0)
    s.wait_done(1)

    # Queue 0 runs again
    s.wr32(qreg(0, CONTROL), 1)
    s.submit(0, [s.product(8, 20, 0xA0E4, full_size=False)])
    s.wait_done(0)


# Bus errors on each kind of traffic of a large job, each followed by a good
# job: an operand read, a scratch read in a sub-product, a scratch write of
# the first pass and a result write. Two jobs have two errors, and the one
# of the earlier step must win. No step runs after the failing one, so a job
# that fails before its last step must leave its result range untouched.
def test_large_bus_errors(s, case):
    rng = s.rng
    s.cfg(rd_latency=40, r_gap=5, b_latency=30, b_gap=5)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0, sq_log=5, cq_log=5)
    s.setup_queue(1)
    low, high = large_sizes(s)
    n1 = 1 << s.build.max_log_n

    def line_in(addr, length, fraction):
        return (addr + int(length * fraction)) // m.BEAT * m.BEAT

    def good(tag):
        return s.product(8, 16, tag, full_size=False)

    jobs = []
    desc = large_product(s, low, 0xBE10)
    s.error_range(line_in(desc.a_addr, desc.a_len, 0.6), 64, RD_SLVERR)
    jobs += [desc, good(0xBE11)]

    n = 1 << high
    desc = large_point_job(s, m.POLY_CYCLIC, high, s.points(n), s.points(n), 0xBE20)
    r1 = desc.scratch_addr + 8 * n
    s.error_range(r1 + 8 * n1 + 64 * 5, 64, RD_DECERR)
    jobs += [desc, good(0xBE21)]

    n = 1 << low
    desc = large_point_job(s, m.NTT_INV, low, s.points(n), b"", 0xBE30)
    s.error_range(desc.scratch_addr + 8 * n1 + 64 * 3, 64, WR_SLVERR)
    jobs += [desc, good(0xBE31)]

    desc = large_product(s, high, 0xBE40)
    s.error_range(line_in(desc.r_addr, m.result_range(desc)[1], 0.5), 64, WR_DECERR)
    jobs += [desc, good(0xBE41)]

    # Operand B of the second pass fails before the result write of the last step
    n = 1 << low
    desc = large_point_job(s, m.POLY_NEGACYCLIC, low, s.points(n), s.points(n), 0xBE50)
    s.error_range(line_in(desc.b_addr, desc.b_len, 0.25), 64, RD_SLVERR)
    s.error_range(line_in(desc.r_addr, 8 * n, 0.75), 64, WR_SLVERR)
    jobs += [desc, good(0xBE51)]

    # A scratch write of the first pass fails before a sub-job reads that line
    n = 1 << high
    desc = large_point_job(s, m.NTT_FWD, high, s.points(n), b"", 0xBE60)
    line = desc.scratch_addr + 8 * n1 * 3 + 64 * rng.randrange(n1 // 8)
    s.error_range(line, 64, WR_DECERR)
    s.error_range(line, 64, RD_DECERR)
    jobs += [desc, good(0xBE61)]

    expected = [m.READ_ERROR, m.OK, m.READ_ERROR, m.OK, m.WRITE_ERROR, m.OK, m.WRITE_ERROR, m.OK,
                m.READ_ERROR, m.OK, m.WRITE_ERROR, m.OK]
    before = len(s.log)
    s.submit(0, jobs)
    got = [int(line.split("status ")[1]) for line in s.log[before:]]
    assert got == expected, got
    s.submit(1, [good(0xBE70), s.point_job(m.NTT_FWD, s.build.max_log_n, s.points(n1), b"", 0xBE71)])
    s.wait_done(0)
    s.wait_done(1)
    next_record_clean(s, 0)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# A double-bit error in every scratchpad word once the first sub-product has
# loaded its two segments: the sub-product's transform meets it, and the job
# must end ECC_ERROR. The operands are whole lines, so the read beats up to
# that point are A, B and two segments of N1 points. Clean jobs follow and
# must correct nothing.
def test_large_ecc_double(s, case):
    s.cfg(rd_latency=40)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    s.setup_queue(1)
    s.rd32(ECC_COUNT, 0)
    log_n = s.build.max_log_n + 1
    n = 1 << log_n
    a_addr = s.operand(s.points(n))
    b_addr = s.operand(s.points(n))
    r_addr = s.result_buffer(8 * n)
    desc = m.Desc(m.POLY_CYCLIC, 0, log_n, 0, 0xECD0, a_addr, b_addr, r_addr, 8 * n, 8 * n,
                  scratch_area(s, m.POLY_CYCLIC, log_n))
    s.cmd(ARM)
    s.submit(0, [desc])
    s.submit(1, [s.product(8, 16, 0xECD1, full_size=False)])
    s.expect_status(0, [m.ECC_ERROR])
    segment = (8 << s.build.max_log_n) // m.BEAT
    s.cmd(WAIT_BEATS, 2 * n // 8 + 2 * segment, 400_000, 20)
    s.cmd(FLIP_ALL, 3, 40)
    s.wait_done(0)
    s.check_deferred(0)
    s.wait_done(1)
    s.rd32(qreg(0, STATUS), 1, 0x703)
    s.wr32(ECC_COUNT, 0)
    s.rd32(ECC_COUNT, 0)
    s.submit(0, [large_point_job(s, m.NTT_FWD, log_n, s.points(n), b"", 0xECD2),
                 s.product(10, 20, 0xECD3, full_size=False)])
    s.wait_done(0)
    s.rd32(ECC_COUNT, 0)


# One flipped bit in every scratchpad word once the first sub-product has
# loaded its two segments. The job must end OK with its result, and its
# record's ecc_count and ECC_COUNT must be at least one. How many corrections
# the flips give depends on the scratchpad layout, which is not specified.
def test_large_ecc_single(s, case):
    s.cfg(rd_latency=40)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    s.rd32(ECC_COUNT, 0)
    log_n = s.build.max_log_n + 1
    n = 1 << log_n
    a_addr = s.operand(s.points(n))
    b_addr = s.operand(s.points(n))
    desc = m.Desc(m.POLY_NEGACYCLIC, 0, log_n, 0, 0xECE0, a_addr, b_addr, s.result_buffer(8 * n), 8 * n, 8 * n,
                  scratch_area(s, m.POLY_NEGACYCLIC, log_n))
    s.cmd(ARM)
    s.submit(0, [desc])
    slot, record = s.last_record(0)
    s.queues[0].unchecked.remove(("record", slot, 16))
    segment = (8 << s.build.max_log_n) // m.BEAT
    s.cmd(WAIT_BEATS, 2 * n // 8 + 2 * segment, 400_000, 20)
    s.cmd(FLIP_ALL, 7, 7)
    s.wait_done(0)
    s.check_bytes(slot, record[:8])
    s.check_bytes(slot + 12, record[12:16])
    s.cmd(MEM_GE, slot + 8, 1)
    s.cmd(RD32_GE, ECC_COUNT, 1, 0xFFFF_FFFF)
    s.wr32(ECC_COUNT, 0)
    s.submit(0, [s.product(8, 16, 0xECE1, full_size=False)])
    s.wait_done(0)
    s.rd32(ECC_COUNT, 0)


# Operand points at or above p in each pass that reads a point operand: A of
# a cyclic product, the last point of B of a negacyclic product, the first
# point of a forward transform and a middle point of an inverse transform.
# Each must end NONCANONICAL with its result range untouched, because no step
# after the failing pass runs, and a good job follows each.
def test_large_noncanonical(s, case):
    rng = s.rng
    s.cfg(rd_latency=40, r_gap=5)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0, sq_log=4, cq_log=4)
    low, high = large_sizes(s)

    def with_point(count, index, value):
        points = bytearray(s.points(count))
        points[8 * index:8 * index + 8] = value.to_bytes(8, "little")
        return bytes(points)

    def good(tag):
        return s.product(8, 16, tag, full_size=False)

    n = 1 << low
    jobs = [large_point_job(s, m.POLY_CYCLIC, low, with_point(n, rng.randrange(n), m.P), s.points(n), 0x9C10),
            good(0x9C11)]
    n = 1 << high
    jobs += [large_point_job(s, m.POLY_NEGACYCLIC, high, s.points(n), with_point(n - 5, n - 6, (1 << 64) - 1),
                             0x9C20), good(0x9C21)]
    jobs += [large_point_job(s, m.NTT_FWD, high, with_point(n, 0, m.P + 1), b"", 0x9C30), good(0x9C31)]
    n = 1 << low
    a_addr = s.operand(with_point(n, n // 2 + 3, m.P + (1 << 31)))
    jobs += [m.Desc(m.NTT_INV, 0, low, 0, 0x9C40, a_addr, 0, s.result_buffer(8 * n), 8 * n, 0,
                    scratch_area(s, m.NTT_INV, low)), good(0x9C41)]
    before = len(s.log)
    s.submit(0, jobs)
    got = [int(line.split("status ")[1]) for line in s.log[before:]]
    assert got == [m.NONCANONICAL, m.OK] * 4, got
    s.wait_done(0)
    next_record_clean(s, 0)


# Reset while a large product runs its first sub-product, with a job of queue
# 1 waiting behind it. No record or write may follow the reset, every
# register must read its reset value, and once the rings are programmed again
# a large job and an ordinary one must complete correctly.
def test_large_reset(s, case):
    s.cfg(rd_latency=50, lite_delay=0)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    s.setup_queue(1)
    low = large_sizes(s)[0]
    n = 1 << low
    desc = large_point_job(s, m.POLY_CYCLIC, low, s.points(n), s.points(n), 0x8E00)
    s.cmd(ARM)
    s.submit(0, [desc])
    s.submit(1, [s.product(8, 16, 0x8E01, full_size=False)])
    segment = (8 << s.build.max_log_n) // m.BEAT
    s.cmd(WAIT_BEATS, 2 * n // 8 + segment, 400_000, 0)
    s.cmd(ALLOW_CLEAR)
    s.cmd(RESET, 10)
    s.drop_jobs(0)
    s.drop_jobs(1)
    s.cmd(WAIT, 500)
    s.cmd(IRQ_EXPECT, 0)
    s.rd32(qreg(0, STATUS), 0)
    s.rd32(qreg(1, STATUS), 0)
    s.rd32(ECC_COUNT, 0)
    s.check_queue(0)
    s.check_queue(1)
    s.setup_queue(0)
    s.submit(0, [large_point_job(s, m.NTT_FWD, low, s.points(n), b"", 0x8E02),
                 s.product(8, 20, 0x8E03, full_size=False)])
    s.wait_done(0)


def large_check_refusals(s):
    """Descriptors of large sizes that fail one of the checks, or two in a known order."""
    top = 1 << s.build.axi_addr_width
    base = FORBIDDEN_BASE + 0x1000 * s.rng.randrange(16)
    scratch = FORBIDDEN_BASE + 0x80_0000
    descs = []
    for log_n in large_sizes(s):
        n = 1 << log_n
        bits = m.b_max(log_n)
        full = (n // 2) * bits // 8
        mul = dict(opcode=m.INT_MUL, log_n=log_n, digit_bits=bits, a_addr=base + 1, b_addr=base + 0x4_0003,
                   r_addr=base + 0x8_0005, a_len=full, b_len=full, scratch_addr=scratch)
        point = dict(mul, opcode=m.POLY_CYCLIC, digit_bits=0, a_addr=base, b_addr=base + 0x4_0000,
                     r_addr=base + 0x8_0000, a_len=8 * n, b_len=8 * n)
        ntt = dict(point, opcode=m.NTT_FWD, b_addr=0, b_len=0)
        descs += [
            dict(mul, digit_bits=bits + 1), dict(mul, digit_bits=7),
            dict(mul, digit_bits=bits + 1, scratch_addr=scratch + 8),
            dict(mul, a_len=full + 1), dict(point, b_len=8 * n + 8), dict(ntt, a_len=8 * n + 8),
            dict(mul, scratch_addr=scratch + 32), dict(point, scratch_addr=scratch + 8),
            dict(ntt, scratch_addr=scratch + 1),
            dict(point, opcode=m.POLY_NEGACYCLIC, scratch_addr=scratch + 0x40_0020),
            dict(point, a_addr=base + 4), dict(point, a_addr=base + 4, scratch_addr=scratch + 16),
            dict(mul, scratch_addr=top - (16 << log_n) + 64), dict(point, scratch_addr=top - (16 << log_n) + 8),
            dict(ntt, scratch_addr=top - (8 << log_n) + 64), dict(point, scratch_addr=top - (8 << log_n)),
            dict(ntt, scratch_addr=top), dict(mul, scratch_addr=(1 << 64) - 64), dict(point, scratch_addr=1 << 63),
            dict(point, reserved=b"\x01" + bytes(15)), dict(ntt, reserved=bytes(15) + b"\x80"),
            dict(mul, reserved=bytes(7) + b"\x10" + bytes(8), digit_bits=bits + 1),
            dict(point, digit_bits=8), dict(ntt, b_len=8), dict(mul, opcode=6),
        ]
    m3 = s.build.max_log_n + 3
    descs += [dict(mul, log_n=m3, scratch_addr=0), dict(point, log_n=m3, scratch_addr=0),
              dict(ntt, opcode=m.NTT_INV, log_n=m3, scratch_addr=0), dict(point, log_n=0x80 | (m3 - 2), scratch_addr=0),
              dict(mul, log_n=s.build.max_log_n, digit_bits=m.b_max(s.build.max_log_n), a_len=64, b_len=64),
              dict(point, log_n=s.build.max_log_n, scratch_addr=64), dict(ntt, log_n=8, a_len=64, scratch_addr=1 << 40)]
    return descs


# The descriptor checks that large jobs add, each alone and with another
# check in priority order, with every buffer and scratch area in a range whose
# reads fail the test. Then accepted large jobs at the limits: a scratch area
# at address zero and one that ends exactly at the top of the address space.
def test_large_checks(s, case):
    s.cfg(rd_latency=20, r_gap=2, lite_delay=0)
    s.cmd(BUDGET, 4_000_000)
    s.error_range(FORBIDDEN_BASE, 1 << 24, RD_FORBIDDEN)
    top = 1 << s.build.axi_addr_width
    near_top = (16 << large_sizes(s)[1]) + 4096
    s.error_range(top - near_top, near_top, RD_FORBIDDEN)
    s.setup_queue(0, sq_log=7, cq_log=7, irq_enable=1)
    descs = []
    for index, fields in enumerate(large_check_refusals(s)):
        desc = m.Desc(**dict(fields, tag=0xC4000 + index, flags=index & 1))
        assert m.check(desc, s.build) != m.OK, (index, fields)
        descs.append(desc)
    s.submit(0, descs)
    s.wait_done(0)
    s.cmd(ERR_CLEAR)

    low, high = large_sizes(s)
    n = 1 << high
    at_zero = large_point_job(s, m.NTT_FWD, high, s.points(n), b"", 0xC4100)
    at_zero.scratch_addr = scratch_area(s, m.NTT_FWD, high, 0)
    n = 1 << low
    at_top = large_point_job(s, m.POLY_CYCLIC, low, s.points(n), s.points(n - 1), 0xC4101, flags=1)
    at_top.scratch_addr = scratch_area(s, m.POLY_CYCLIC, low, top - (16 << low))
    for desc in (at_zero, at_top):
        assert m.check(desc, s.build) == m.OK
    s.submit(0, [at_zero, at_top])
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.rd32(qreg(0, STATUS), 1, 0x703)


def refusals_at_large_sizes(s):
    """Refusals of large descriptors that come from checks ahead of the size check,
    and sizes past the largest large job, with a zero scratch address."""
    base = FORBIDDEN_BASE + 0x1000 * s.rng.randrange(16)
    descs = []
    m3 = s.build.max_log_n + 3
    for log_n in large_sizes(s) + (m3, m3 + 1, 0xFF):
        n = 1 << min(log_n, 20)
        mul = dict(opcode=m.INT_MUL, log_n=log_n, digit_bits=16, a_addr=base + 1, b_addr=base + 0x4_0003,
                   r_addr=base + 0x8_0005, a_len=64, b_len=64)
        point = dict(mul, opcode=m.POLY_NEGACYCLIC, digit_bits=0, a_addr=base, b_addr=base + 0x4_0000,
                     r_addr=base + 0x8_0000, a_len=8 * n, b_len=8 * n)
        ntt = dict(point, opcode=m.NTT_INV, b_addr=0, b_len=0)
        descs += [dict(mul), dict(point), dict(ntt), dict(mul, opcode=0), dict(point, opcode=7),
                  dict(point, reserved=bytes(15) + b"\x01"), dict(ntt, reserved=b"\x20" + bytes(15)),
                  dict(mul, reserved=bytes(8) + b"\x04" + bytes(7)), dict(point, digit_bits=9), dict(ntt, b_len=8),
                  dict(ntt, flags=2)]
    for log_n in (8, 12, s.build.max_log_n):
        n = 1 << log_n
        mul = dict(opcode=m.INT_MUL, log_n=log_n, digit_bits=16, a_addr=base + 1, b_addr=base + 0x4_0003,
                   r_addr=base + 0x8_0005, a_len=64, b_len=64)
        point = dict(mul, opcode=m.POLY_CYCLIC, digit_bits=0, a_addr=base, b_addr=base + 0x4_0000,
                     r_addr=base + 0x8_0000, a_len=8 * n, b_len=8 * n)
        ntt = dict(point, opcode=m.NTT_FWD, b_addr=0, b_len=0)
        for byte in range(8):
            descs.append(dict((mul, point, ntt)[byte % 3], scratch_addr=0x40 << (8 * byte)))
        descs += [dict(point, scratch_addr=FORBIDDEN_BASE + 0x80_0000), dict(mul, scratch_addr=1),
                  dict(ntt, reserved=bytes(3) + b"\x02" + bytes(12))]
    return [fields for fields in descs if m.check(m.Desc(**fields), s.build) != m.OK]


# Descriptors at the large sizes, and ordinary ones with a scratch address,
# that fail checks which come before the size check or lie past the large
# sizes: BAD_OPCODE, BAD_RESERVED for bytes 48 to 63 and for a non-zero
# scratch address on an ordinary job, UNSUPPORTED for INT_MUL without carry
# resolution and BAD_SIZE from MaxLogN + 3 on. Good jobs are interleaved, and
# no refused descriptor may touch memory.
def test_large_refusals(s, case):
    s.cfg(rd_latency=30, r_gap=10)
    s.error_range(FORBIDDEN_BASE, 1 << 24, RD_FORBIDDEN)
    s.setup_queue(0, sq_log=7, cq_log=7, irq_enable=1)
    descs = []
    for index, fields in enumerate(refusals_at_large_sizes(s)):
        descs.append(m.Desc(**dict(fields, tag=0x5C000 + index)))
        if index % 4 == 3:
            descs.append(s.product(8, 16, 0x5C800 + index, full_size=False))
    descs.append(s.product(8, 16, 0x5CFFF, flags=1, full_size=False))
    s.submit(0, descs)
    s.wait_done(0)
    s.rd32(qreg(0, IRQ_STATUS), 1)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# A large product between two chained ordinary jobs: its operand A is the
# result of the job before it, and the job after it reads its result. Writes
# are committed at their B response with slow responses, so a job that read
# before the writes it depends on had landed would see the old bytes. Once
# for point jobs and once for INT_MUL.
def test_large_chained(s, case):
    rng = s.rng
    s.cfg(rd_latency=150, b_latency=200, b_gap=20, commit_at_b=1)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    top = s.build.max_log_n
    n1 = 1 << top
    first = s.point_job(m.NTT_FWD, top, s.points(n1), b"", 0xC600)
    n = 2 * n1
    big = m.Desc(m.POLY_CYCLIC, 0, top + 1, 0, 0xC601, first.r_addr, s.operand(s.points(n)),
                 s.result_buffer(8 * n, 24), 8 * n1, 8 * n, scratch_area(s, m.POLY_CYCLIC, top + 1))
    last = m.Desc(m.NTT_INV, 0, top, 0, 0xC602, big.r_addr + 8 * n1, 0, s.result_buffer(8 * n1), 8 * n1, 0)
    jobs = [first, big, last]
    if s.build.carry_support:
        bits = 16
        small = s.int_mul(top, bits, rng.randbytes(n1 * bits // 16), rng.randbytes(n1 * bits // 16 - 3), 0xC610,
                          offsets=(1, 2, 3))
        small_len = small.a_len + small.b_len
        n = 4 * n1
        other = rng.randbytes((n // 2) * bits // 8)
        big = m.Desc(m.INT_MUL, 0, top + 2, bits, 0xC611, small.r_addr, s.operand(other, 9),
                     s.result_buffer(small_len + len(other), 11), small_len, len(other),
                     scratch_area(s, m.INT_MUL, top + 2))
        tail = rng.randbytes(40)
        part = (n1 // 2) * bits // 8
        after = m.Desc(m.INT_MUL, 0, top, bits, 0xC612, s.operand(tail, 5), big.r_addr + 7,
                       s.result_buffer(len(tail) + part, 13), len(tail), part)
        jobs += [small, big, after]
    s.submit(0, jobs)
    s.wait_done(0)


# Large jobs whose result is written over their own operand: a forward
# transform in place, a negacyclic product over its B, and an INT_MUL over
# its A with the product running on past A's end. Every operand read must end
# before the first result write, so each result must match the model, which
# reads the operands before it writes.
def test_large_in_place(s, case):
    rng = s.rng
    s.cfg(rd_latency=60, b_latency=40, commit_at_b=1)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    low, high = large_sizes(s)

    def over(data, length, offset):
        addr = large_result_buffer(s, length, offset)
        s.load(addr, data)
        return addr

    n = 1 << high
    x_addr = over(s.points(n), 8 * n, 16)
    jobs = [m.Desc(m.NTT_FWD, 0, high, 0, 0x1F00, x_addr, 0, x_addr, 8 * n, 0, scratch_area(s, m.NTT_FWD, high))]
    n = 1 << low
    b_addr = over(s.points(n - 3), 8 * n, 40)
    jobs.append(m.Desc(m.POLY_NEGACYCLIC, 0, low, 0, 0x1F01, s.operand(s.points(n), 8), b_addr, b_addr, 8 * n,
                       8 * (n - 3), scratch_area(s, m.POLY_NEGACYCLIC, low)))
    if s.build.carry_support:
        bits = m.b_max(low)
        full = (n // 2) * bits // 8
        a, b = rng.randbytes(full - 7), rng.randbytes(full)
        a_addr = over(a, len(a) + len(b), 5)
        jobs.append(m.Desc(m.INT_MUL, 0, low, bits, 0x1F02, a_addr, s.operand(b, 3), a_addr, len(a), len(b),
                           scratch_area(s, m.INT_MUL, low)))
    s.submit(0, jobs)
    s.wait_done(0)


# N = 256 jobs right behind large jobs, with short operands, so stale
# scratchpad contents from a sub-product would show in the zero padding
def test_large_then_256(s, case):
    s.cfg(rd_latency=60)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    low, high = large_sizes(s)

    def short_jobs(tag):
        jobs = [s.point_job(m.NTT_FWD, 8, s.points(3), b"", tag),
                s.point_job(m.POLY_NEGACYCLIC, 8, s.points(5), s.points(7), tag + 1)]
        return jobs + [s.product(8, 16, tag + 2, full_size=False)]

    s.submit(0, [large_point_job(s, m.NTT_FWD, high, s.points(1 << high), b"", 0x2500)] + short_jobs(0x2510))
    s.submit(0, [large_product(s, low, 0x2520)] + short_jobs(0x2530))
    s.submit(0, [large_point_job(s, m.NTT_INV, low, s.points(1 << low), b"", 0x2540),
                 s.point_job(m.NTT_INV, 8, s.points(2), b"", 0x2541)])
    s.wait_done(0)


# Order around a large job on two queues. Queue 1's job and queue 0's first
# two jobs come before the large job, so their results must be in memory,
# with writes committed at their B response, at the first beat that the
# large job reads from its operands. Their records are left out of that order
# and may still be on their way. Queue 1's later jobs, submitted once the large job
# reads its operands, must wait for its record, and so must queue 0's job
# behind it.
def test_large_barrier(s, case):
    s.cfg(rd_latency=40, lite_delay=0, commit_at_b=1)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    s.setup_queue(1)
    _, high = large_sizes(s)
    before = s.product(8, 16, 0xBA10, full_size=False)
    early = [s.product(8, 20, 0xBA00, full_size=False), s.point_job(m.NTT_FWD, 9, s.points(300), b"", 0xBA01)]
    big = large_product(s, high, 0xBA02)
    s.cmd(ARM)
    for index, (addr, length) in enumerate(m.operand_ranges(big)):
        lo, hi = m.lines_of(addr, length)
        s.cmd(PERF_REGION, index, lo, hi - lo)
    s.submit(1, [before])
    s.submit(0, early + [big])
    s.cmd(WAIT_REGION, 0b11, 200_000)
    for desc in early + [before]:
        s.check(*m.result_range(desc))
    s.submit(1, [s.product(8, 24, 0xBA11, full_size=False), s.point_job(m.POLY_CYCLIC, 8, s.points(9),
                                                                         s.points(4), 0xBA12)])
    s.submit(0, [s.product(8, 12, 0xBA03, full_size=False)])
    s.cmd(WAIT, 2000)
    s.rd32(qreg(1, CQ_TAIL), 1 | 1 << 16)
    s.rd32(qreg(0, CQ_TAIL), 2 | 1 << 16)
    s.wait_done(0)
    s.wait_done(1)


def perf_large(s, name, estimate=0):
    s.perf(PERF_LARGE, name, estimate)


def perf_regions(s, desc):
    """Operands, scratch area and result of a large job, whose beats the perf line counts apart."""
    regions = [(desc.a_addr, desc.a_len), (desc.b_addr, desc.b_len), (desc.scratch_addr, m.scratch_size(desc)),
               m.result_range(desc)]
    for index, (addr, length) in enumerate(regions):
        if length:
            lo, hi = m.lines_of(addr, length)
            s.cmd(PERF_REGION, index, lo, hi - lo)


# Large jobs whose passes are bound by their stores: short operands, one-cycle
# reads and WREADY low in one cycle of three, so that each chunk has loaded
# before the chunk ahead of it has stored, and the chunk stores of the two
# scratchpads follow back to back. One job at a time, each timed with the
# beats of its regions. At 2^(MaxLogN + 2) the inverse transform is left out
# to keep the staged bytes within the testbench's buffer.
def large_store_test(steps):
    def run(s, case):
        rng = s.rng
        log_n = s.build.max_log_n + steps
        n = 1 << log_n
        s.cfg(rd_latency=1, r_gap=0, w_period=3, w_hold=1, b_latency=8, lite_delay=0)
        s.cmd(BUDGET, 8_000_000)
        s.setup_queue(0)
        bits = m.b_max(log_n)
        a, b = s.points(n // 16), s.points(n // 16 + 3)
        jobs = []
        if s.build.carry_support:
            length = (n // 16) * bits // 8
            jobs.append(("int_mul", large_int_mul(s, log_n, bits, rng.randbytes(length), rng.randbytes(length - 7),
                                                  0x7A00 | log_n, offsets=(7, 21, 45))))
        jobs += [("cyclic", large_point_job(s, m.POLY_CYCLIC, log_n, a, b, 0x7A10 | log_n)),
                 ("negacyclic", large_point_job(s, m.POLY_NEGACYCLIC, log_n, b, a, 0x7A20 | log_n)),
                 ("ntt_fwd", large_point_job(s, m.NTT_FWD, log_n, a, b"", 0x7A30 | log_n))]
        if steps == 1:
            jobs.append(("ntt_inv", large_point_job(s, m.NTT_INV, log_n, b, b"", 0x7A40 | log_n)))
        for name, desc in jobs:
            s.cmd(ARM)
            perf_regions(s, desc)
            s.submit(0, [desc])
            s.wait_done(0)
            perf_large(s, f"st_{name}_{steps}")
        s.cfg(**STORE_BASE)
        next_record_clean(s, 0)
    return run


# INT_MUL at 2^(MaxLogN + 2) points: random operands of N/2 digits at b = 9,
# then all-ones operands at b_max, each timed from its doorbell to its record
def test_perf_large_mul(s, case):
    rng = s.rng
    log_n = s.build.max_log_n + 2
    s.cfg(rd_latency=200, lite_delay=0)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    for bits, ones in ((9, False), (m.b_max(log_n), True)):
        full = (1 << (log_n - 1)) * bits // 8
        a, b = (b"\xff" * full, b"\xff" * full) if ones else (rng.randbytes(full), rng.randbytes(full))
        desc = large_int_mul(s, log_n, bits, a, b, 0x7700 + bits)
        s.cmd(ARM)
        perf_regions(s, desc)
        s.submit(0, [desc])
        s.wait_done(0)
        perf_large(s, f"large_mul_{'ones' if ones else 'b'}{bits}", PLAN_LARGE_MUL_CYCLES)


def test_perf_large_negacyclic(s, case):
    log_n = s.build.max_log_n + 2
    n = 1 << log_n
    s.cfg(rd_latency=200, lite_delay=0)
    s.cmd(BUDGET, 3_000_000)
    s.setup_queue(0)
    desc = large_point_job(s, m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n), 0x7800)
    s.cmd(ARM)
    perf_regions(s, desc)
    s.submit(0, [desc])
    s.wait_done(0)
    perf_large(s, "large_negacyclic")


# NTT_FWD of random points, then NTT_INV of its result, which must give the
# points back. Both operands are staged once, so the test fits the testbench.
def test_perf_large_ntt(s, case):
    log_n = s.build.max_log_n + 2
    n = 1 << log_n
    s.cfg(rd_latency=200, lite_delay=0)
    s.cmd(BUDGET, 3_000_000)
    s.setup_queue(0)
    x = s.points(n)
    a_addr = s.buffer(8 * n)
    s.load(a_addr, x, share=True)
    forward = m.Desc(m.NTT_FWD, 0, log_n, 0, 0x7900, a_addr, 0, large_result_buffer(s, 8 * n), 8 * n, 0,
                     scratch_area(s, m.NTT_FWD, log_n))
    s.cmd(ARM)
    perf_regions(s, forward)
    s.submit(0, [forward])
    s.wait_done(0)
    perf_large(s, "large_ntt_fwd")
    inverse = m.Desc(m.NTT_INV, 0, log_n, 0, 0x7901, forward.r_addr, 0, large_result_buffer(s, 8 * n), 8 * n, 0,
                     scratch_area(s, m.NTT_INV, log_n))
    s.cmd(ARM)
    perf_regions(s, inverse)
    s.submit(0, [inverse])
    s.wait_done(0)
    perf_large(s, "large_ntt_inv")



# Every job type at 2·N1, with full operands but for the inverse transform,
# on the builds whose large jobs take too long for CI. The two polynomial
# products read the same operands, so that each test fits the testbench's
# staged bytes. Without carry resolution the INT_MUL completes UNSUPPORTED.
def large_long_test(products):
    def test(s, case):
        rng = s.rng
        s.cfg(rd_latency=80, rd_jitter=8, r_gap=3, w_stall=3, b_latency=30, interleave=1)
        s.cmd(BUDGET, 4_000_000)
        s.setup_queue(0, irq_enable=1)
        log_n = s.build.max_log_n + 1
        n = 1 << log_n
        if products:
            bits = m.b_max(log_n)
            full = (n // 2) * bits // 8
            jobs = [large_int_mul(s, log_n, bits, rng.randbytes(full), rng.randbytes(full - 13), 0x1700,
                                  offsets=(5, 18, 29))]
            cyclic = large_point_job(s, m.POLY_CYCLIC, log_n, s.points(n), s.points(n), 0x1701)
            negacyclic = m.Desc(m.POLY_NEGACYCLIC, 1, log_n, 0, 0x1702, cyclic.a_addr, cyclic.b_addr,
                                large_result_buffer(s, 8 * n, 16), 8 * n, 8 * n,
                                scratch_area(s, m.POLY_NEGACYCLIC, log_n))
            jobs += [cyclic, negacyclic]
        else:
            a_addr = s.operand(s.points(n), 8)
            forward = m.Desc(m.NTT_FWD, 1, log_n, 0, 0x1703, a_addr, 0, large_result_buffer(s, 8 * n, 8), 8 * n, 0,
                             scratch_area(s, m.NTT_FWD, log_n))
            inverse = m.Desc(m.NTT_INV, 0, log_n, 0, 0x1704, s.operand(s.points(n // 2 + 7), 24), 0,
                             large_result_buffer(s, 8 * n, 40), 8 * (n // 2 + 7), 0,
                             scratch_area(s, m.NTT_INV, log_n))
            jobs = [forward, inverse]
        s.submit(0, jobs)
        s.wait_done(0)
        s.rd32(qreg(0, IRQ_STATUS), 1)
        s.rd32(qreg(0, STATUS), 1, 0x703)
    return test

# Operand reads through the DMA

# Settings that every read round starts from
READ_BASE = dict(rd_latency=20, rd_jitter=0, ar_stall=0, r_gap=0, r_period=0, r_hold=0, interleave=1)

# R beats held back for most of a long period and then sent at full rate,
# every other cycle, two cycles of three and eight of nine, long and jittered
# latencies, random gaps, full rate from the cycle after the AR handshake, and
# one cycle of 17, which moves the gap along the beats of a burst
READ_PATTERNS = [
    dict(rd_latency=1, r_period=256, r_hold=200),
    dict(rd_latency=4, r_period=2, r_hold=1, interleave=0),
    dict(rd_latency=20, r_period=3, r_hold=2),
    dict(rd_latency=700, rd_jitter=300),
    dict(rd_latency=8, r_period=9, r_hold=8, ar_stall=20),
    dict(rd_latency=30, rd_jitter=60, r_gap=85, ar_stall=30),
    dict(rd_latency=2, rd_jitter=400),
    dict(rd_latency=0),
    dict(rd_latency=10, r_period=17, r_hold=1),
]


def read_rounds(s, jobs, per_round, first_pattern=0):
    """Sends the jobs in rounds over all four queues, one read pattern a round."""
    for index, start in enumerate(range(0, len(jobs), per_round)):
        s.cfg(**{**READ_BASE, **READ_PATTERNS[(first_pattern + index) % len(READ_PATTERNS)]})
        batch = jobs[start:start + per_round]
        for q in range(4):
            if batch[q::4]:
                s.submit(q, batch[q::4])
        for q in range(4):
            if batch[q::4]:
                s.wait_done(q)
    s.cfg(**READ_BASE)


def page_end_addr(s, length, offset):
    """Address at the given byte offset of a page's last line, with the next page free."""
    return s.buffer(length, 4096 - 64 + offset)


def offset_int_mul(s, offset, bits, tag):
    """INT_MUL at N = 256 whose A starts at byte offset of the last line of a
    page. The variant, offset % 6, picks A's length and where B lies: a full
    or random A, an A that ends on the page's last byte or one byte past it,
    a B that starts in A's last line or right after A, and a B inside A, or
    on exactly A's bytes at every twelfth offset."""
    rng = s.rng
    full = 128 * bits // 8
    variant = offset % 6
    a_len = {0: full, 1: rng.randint(1, full), 2: 64 - offset, 3: 65 - offset}.get(variant, rng.randint(66, full))
    a_addr = page_end_addr(s, a_len, offset)
    s.load(a_addr, rng.randbytes(a_len))
    if variant == 4:
        b_addr = a_addr + a_len - rng.randint(0, min(a_len, (a_addr + a_len) % 64))
        b_len = rng.randint(1, full)
        s.load(b_addr, rng.randbytes(b_len))
        s.next_buffer += (b_len + 8191) // 4096 * 4096
    elif offset % 12 == 5:
        b_addr, b_len = a_addr, a_len
    elif variant == 5:
        start = rng.randrange(a_len)
        b_addr, b_len = a_addr + start, rng.randint(1, a_len - start)
    else:
        b_len = rng.randint(1, full)
        b_addr = s.operand(rng.randbytes(b_len), rng.randrange(4096 - 64))
    r_addr = s.result_buffer(a_len + b_len, rng.randrange(64))
    return m.Desc(m.INT_MUL, 0, 8, bits, tag, a_addr, b_addr, r_addr, a_len, b_len)


def offset_point_job(s, offset, tag):
    """A point job at N = 256 with A at an 8-byte offset of a page's last line,
    in the variants of offset_int_mul, of type by offset."""
    rng = s.rng
    n = 256
    opcode = (m.POLY_CYCLIC, m.POLY_NEGACYCLIC, m.NTT_FWD, m.NTT_INV)[offset // 8 % 4]
    point = offset // 8 * 8
    variant = offset % 6
    a_count = {0: n, 1: rng.randint(1, n), 2: 8 - point // 8, 3: 9 - point // 8}.get(variant, rng.randint(9, n))
    a_addr = page_end_addr(s, 8 * a_count, point)
    s.load(a_addr, s.points(a_count))
    b_addr = b_len = 0
    if opcode in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC):
        if variant == 4:
            b_addr, b_count = a_addr + 8 * a_count, rng.randint(1, n)
            s.load(b_addr, s.points(b_count))
            s.next_buffer += (8 * b_count + 8191) // 4096 * 4096
        elif offset % 12 == 5:
            b_addr, b_count = a_addr, a_count
        elif variant == 5:
            start = rng.randrange(a_count)
            b_addr, b_count = a_addr + 8 * start, rng.randint(1, a_count - start)
        else:
            b_count = rng.randint(1, n)
            b_addr = s.operand(s.points(b_count), 8 * rng.randrange(504))
        b_len = 8 * b_count
    r_addr = s.result_buffer(8 * n, 8 * rng.randrange(8))
    return m.Desc(opcode, 0, 8, 0, tag, a_addr, b_addr, r_addr, 8 * a_count, b_len)


# Operands that start at every byte offset of the last line of a page, at
# several digit widths, with lengths that end on either side of the page end
# and second operands that share lines with the first. The first line is a
# burst of its own and the next one opens a page, so the DMA must join beats
# of two bursts into one operand. Point jobs take every 8-byte offset, and a
# build without carry resolution runs them in place of the INT_MUL jobs. The
# test prints the R beats that came inside a burst of the other ID.
def read_offsets_test(widths):
    def run(s, case):
        s.cmd(BUDGET, 4_000_000)
        s.cfg(lite_delay=0)
        for q in range(4):
            s.setup_queue(q, sq_log=5, cq_log=5, weight=q + 1)
        s.cmd(READ_MIX, 0)
        jobs = []
        for bits in widths:
            for offset in range(64):
                tag = 0x0FF0000 | bits << 8 | offset
                if s.build.carry_support:
                    jobs.append(offset_int_mul(s, offset, bits, tag))
                elif offset % 8 == 0:
                    jobs.append(offset_point_job(s, offset + bits % 6, tag))
        jobs += [offset_point_job(s, offset, 0x0FF8000 | offset) for offset in range(0, 64, 4)]
        read_rounds(s, jobs, 16)
        s.cmd(READ_MIX, 1, 0, 0)
    return run


def read_stall_jobs(s, sizes, tag):
    """One job of each type at each size: INT_MUL at b_max with odd addresses,
    full products with a short B, and transforms of a short input."""
    rng = s.rng
    jobs = []
    for log_n in sizes:
        n = 1 << log_n
        bits = m.b_max(log_n)
        full = (n // 2) * bits // 8
        if s.build.carry_support:
            jobs.append(s.int_mul(log_n, bits, rng.randbytes(full - rng.randrange(64)),
                                  rng.randbytes(rng.randint(1, full)), tag,
                                  offsets=[rng.randrange(1, 64, 2) for _ in range(3)]))
        else:
            jobs.append(s.point_job(m.POLY_CYCLIC, log_n, s.points(n), s.points(n - 1), tag))
        jobs.append(s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(rng.randint(1, n)), tag + 1))
        jobs.append(s.point_job(m.POLY_CYCLIC, log_n, s.points(rng.randint(1, n)), s.points(n), tag + 2))
        jobs.append(s.point_job(m.NTT_INV, log_n, s.points(rng.randint(n // 2, n)), b"", tag + 3))
        tag += 4
    return jobs


# Every read pattern in turn, with jobs of every type on all four queues, so
# that descriptor reads land inside operand bursts and loads run beside the
# store of the job before. Some R beat must come inside a burst of the other
# ID and some operand beat while a result write is open.
def read_stalls_test(sizes, repeats):
    def run(s, case):
        s.cmd(BUDGET, 8_000_000)
        s.cfg(lite_delay=0)
        for q in range(4):
            s.setup_queue(q, sq_log=5, cq_log=5, weight=1 + 2 * q)
        s.cmd(READ_MIX, 0)
        s.cmd(OVERLAP, 0)
        for index in range(repeats * len(READ_PATTERNS)):
            s.rng.shuffle(sizes)
            jobs = read_stall_jobs(s, sizes, 0x0A50000 | index << 8)
            s.rng.shuffle(jobs)
            read_rounds(s, jobs, len(jobs), index)
        s.cmd(READ_MIX, 1, 1, 0)
        s.cmd(OVERLAP, 1, 1)
    return run


# SLVERR and DECERR on single lines of unaligned operands that start five
# lines before a page end: the first line, the middle and the last line of
# the first burst, the first line of the next page, a middle line and the
# last, partial line, in A and in B, on both at once and on a one-line B.
# Each failing job is followed by a good one, in three rounds of R patterns,
# and the loads must stop within the bound of "Stop bound".
def test_read_error_beats(s, case):
    rng = s.rng
    s.setup_queue(0, sq_log=6, cq_log=6)
    s.setup_queue(1, sq_log=4, cq_log=4)
    log_n = 10
    n = 1 << log_n
    bits = m.b_max(log_n)
    full = (n // 2) * bits // 8
    kinds = [RD_SLVERR, RD_DECERR]

    def failing(tag, a_len, b_len):
        if s.build.carry_support:
            a_addr = page_end_addr(s, a_len, 3 - 4 * 64)
            s.load(a_addr, rng.randbytes(a_len))
            b_addr = s.operand(rng.randbytes(b_len), 61)
            r_addr = s.result_buffer(a_len + b_len, 5)
            return m.Desc(m.INT_MUL, 0, log_n, bits, tag, a_addr, b_addr, r_addr, a_len, b_len)
        a_len, b_len = a_len // 8 * 8 or 8, b_len // 8 * 8 or 8
        a_addr = page_end_addr(s, a_len, 8 - 4 * 64)
        s.load(a_addr, s.points(a_len // 8))
        b_addr = s.operand(s.points(b_len // 8), 56)
        return m.Desc(m.POLY_CYCLIC, 0, log_n, 0, tag, a_addr, b_addr, s.result_buffer(8 * n), a_len, b_len)

    def good(tag):
        if tag % 2:
            return s.point_job(m.NTT_FWD, 8, s.points(rng.randint(1, 256)), b"", tag)
        return s.product(8, rng.randint(8, 28), tag, full_size=False)

    cases = [("a", "first"), ("a", 2), ("a", 4), ("a", 5), ("a", "middle"), ("a", "last"),
             ("b", "first"), ("b", "middle"), ("b", "last"), ("both", None), ("one_line", None)]
    patterns = [READ_PATTERNS[0], dict(rd_latency=0), dict(rd_latency=24, rd_jitter=16, r_gap=10, ar_stall=5)]
    for round_index, pattern in enumerate(patterns):
        s.cfg(**{**READ_BASE, **pattern, "lite_delay": 2})
        jobs = []
        for index, (operand, line) in enumerate(cases):
            tag = 0x0E10000 | round_index << 12 | index << 4
            desc = failing(tag, full - rng.randrange(8), 3 if operand == "one_line" else full - 2)
            kind = kinds[(index + round_index) % 2]
            for name, addr, length in (("a", desc.a_addr, desc.a_len), ("b", desc.b_addr, desc.b_len)):
                lo, hi = m.lines_of(addr, length)
                count = (hi - lo) // 64
                where = {"first": 0, "middle": count // 2, "last": count - 1}.get(line, line)
                if operand == name:
                    s.error_range(lo + 64 * where, 64, kind)
                elif operand == "both":
                    s.error_range(lo + 64 * (count - 1 if name == "a" else 0), 64, kinds[1 - kinds.index(kind)])
                elif operand == "one_line" and name == "b":
                    s.error_range(lo, 64, kind)
            jobs += [desc, good(tag | index % 2)]
        stop_watch(s, jobs)
        s.submit(1, [good(0x0E1F000 | round_index << 4 | i) for i in range(4)])
        s.submit(0, jobs)
        s.wait_done(0)
        s.wait_done(1)
        s.cmd(STOP_CHECK, STOP_READ_ERROR)
    s.cfg(**READ_BASE)
    s.rd32(qreg(0, STATUS), 1, 0x703)


# ABORT of queue 0 while its INT_MUL loads, under every R pattern, with a
# product of queue 1 loading beside it. The abort follows a share of the two
# jobs' operand beats (none to all) and some cycles more. The aborted job
# ends OK or ABORTED and its bursts stop within the bound, queue 1's products
# must be right, and a job of queue 0 after each pattern must read its own
# operands.
def read_abort_test(steps):
    def run(s, case):
        s.cmd(BUDGET, 8_000_000)
        s.cfg(lite_delay=0)
        s.setup_queue(0, sq_log=4, cq_log=4)
        s.setup_queue(1, sq_log=4, cq_log=4)
        for index, pattern in enumerate(READ_PATTERNS):
            s.cfg(**{**READ_BASE, **pattern})
            for number, (share, delay) in enumerate(steps):
                tag = 0x0AB0000 | index << 8 | number
                other = s.product(10, 27, tag | 0x80, full_size=False)
                desc = s.product(10, 27, tag)
                s.cmd(ARM)
                s.submit(1, [other])
                job = submit_tracked(s, 0, desc)
                stop_watch(s, [desc])
                s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
                beats = s.operand_beats(desc) + s.operand_beats(other)
                s.cmd(WAIT_BEATS, int(share * beats), 100_000, delay)
                abort_queue(s, 0)
                s.poll(qreg(0, STATUS), 2, 0x703)
                s.cmd(STOP_CHECK, STOP_ABORTED)
                s.rd32(qreg(0, IRQ_STATUS), 2, 2)
                check_abortable(s, 0, [job])
                s.check_queue(0)
                s.wr32(qreg(0, CQ_HEAD), s.queues[0].cq_tail)
                s.wr32(qreg(0, IRQ_STATUS), 7)
                s.wr32(qreg(0, CONTROL), 1)
                s.wait_done(1)
            s.submit(0, [s.product(10, 27, 0x0ABF000 | index)])
            s.wait_done(0)
        s.cfg(**READ_BASE)
        s.rd32(qreg(0, STATUS), 1, 0x703)
    return run


# Hand-overs between jobs of the datapath

# Sizes of queue 0 in ring order, so that next to every job in acceptance
# order sits one of another N and last-stage radix (16 at 256 and 4,096, 2 at
# 512, 4 at 1,024 and 8 at 2,048). Queue 1 takes them in reverse.
WALK_SIZES = [8, 12, 8, 9, 11, 10, 12, 9, 8, 11]
# The same up to 65,536 points, for the longer list
WALK_SIZES_LARGE = [8, 14, 9, 16, 8, 13, 10, 15, 8, 12]
WALK_KINDS = [m.NTT_FWD, m.NTT_INV, m.POLY_NEGACYCLIC, m.POLY_CYCLIC, m.INT_MUL]

# Memory settings of each round: one-cycle reads, W held back for most of a
# long period so that stores wait while later jobs transform, and slow reads
WALK_ROUNDS = [
    dict(rd_latency=1),
    dict(rd_latency=20, w_period=2400, w_hold=2000, b_latency=60),
    dict(rd_latency=150, rd_jitter=60, interleave=1, w_stall=30, b_period=3, b_hold=2),
]


def walk_job(s, kind, log_n, short, tag):
    """A job at N. A short one takes one to seven points, so that the words of
    a larger job before it would show in the zero padding."""
    n = 1 << log_n
    rng = s.rng

    def count():
        return rng.randint(1, 7) if short else rng.randint(n // 2, n)

    if kind == m.INT_MUL:
        return s.product(log_n, rng.randint(8, m.b_max(log_n)), tag, full_size=False)
    if kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC):
        return s.point_job(kind, log_n, s.points(count()), s.points(count()), tag)
    return s.point_job(kind, log_n, s.points(count()), b"", tag)


# Both queues at weight 1, so that acceptance alternates between them and
# every job follows one of another size and type. Small jobs take short
# operands in every other round. The round that holds W back must see compute
# cycles while a result write is open, which only a later job's transform
# can give.
def size_walk_test(rounds, walk=WALK_SIZES, first=0):
    def run(s, case):
        s.cmd(BUDGET, 8_000_000)
        s.cfg(lite_delay=0)
        s.setup_queue(0, sq_log=5, cq_log=5)
        s.setup_queue(1, sq_log=5, cq_log=5)
        for index in range(first, first + rounds):
            settings = WALK_ROUNDS[index % len(WALK_ROUNDS)]
            s.cfg(**{**STORE_BASE, **settings})
            s.cmd(OVERLAP, 0)
            for q, sizes in ((0, walk), (1, walk[::-1])):
                jobs = []
                for position, log_n in enumerate(sizes):
                    kind = WALK_KINDS[(position + q + index) % len(WALK_KINDS)]
                    short = log_n <= 9 and (index + position) % 2 == 0
                    jobs.append(walk_job(s, kind, log_n, short, 0x5C0000 | index << 12 | q << 8 | position))
                s.submit(q, jobs, doorbell=False)
            s.wr32(qreg(0, SQ_TAIL), s.queues[0].sq_tail)
            s.wr32(qreg(1, SQ_TAIL), s.queues[1].sq_tail)
            s.wait_done(0)
            s.wait_done(1)
            s.cmd(OVERLAP, 1, 0, int("w_hold" in settings))
        s.cfg(**STORE_BASE)
        s.rd32(qreg(0, STATUS), 1, 0x703)
        s.rd32(qreg(1, STATUS), 1, 0x703)
    return run


def pass_locations(log_n, field):
    """loc of each read of a pass whose switcher field is field, in read order."""
    width = log_n - 4
    order = []
    for i in range(1 << width):
        gray = i ^ (i >> 1)
        order.append(sum(1 << ((b + field) % width) for b in range(width) if gray >> b & 1))
    return order


# Last passes that ecc_last_stage flips words for: a product's last inverse
# pass, its last forward stage, which reads both operands and writes the
# pointwise product, and the last stage of a transform
INVERSE_LAST, FORWARD_LAST, TRANSFORM_LAST = range(3)


def last_passes(log_n, mode):
    """Switcher fields of the last pass and of the pass before it on the same words."""
    width = log_n - 4
    stages = -(-log_n // 4)
    rest = log_n % 4
    forward_before = 0 if rest else width - 4 - 4 * (stages - 2)
    if mode == INVERSE_LAST:
        return 0 if stages == 2 else (rest or 4) + 4 * (stages - 3), 0
    if mode == FORWARD_LAST:
        return forward_before, 0
    return forward_before, width - 4


def last_pass_words(log_n, mode, late=80, early=96):
    """Locations that the last pass reads after its first late reads and the
    pass before it reads more than early reads before its end. A flip made
    from the tail of the pass before to a few dozen reads into the last pass
    finds each of them after its earlier write-back and before its last-pass
    read."""
    words = 1 << (log_n - 4)
    before, last = last_passes(log_n, mode)
    earlier = {loc: i for i, loc in enumerate(pass_locations(log_n, before))}
    return [loc for i, loc in enumerate(pass_locations(log_n, last)) if i >= late and earlier[loc] < words - early]


def last_pass_start(s, log_n, mode):
    """Compute cycles before the last pass, at N/16 + 41 cycles a pass. With
    one datapath operand B's forward passes follow A's, and B's last one is
    the fused pass that reads both."""
    stages = -(-log_n // 4)
    passes = {INVERSE_LAST: 2 * stages - 1, FORWARD_LAST: stages - 1, TRANSFORM_LAST: stages - 1}[mode]
    if s.build.num_datapaths == 1 and mode != TRANSFORM_LAST:
        passes += stages
    return passes * ((1 << log_n) // 16 + 41)


# Scratchpad ECC in the last pass of a job, after the stages before it have
# run: a product's last inverse pass (TwShift, the untwist of a negacyclic
# product), the last forward stage of a negacyclic product with a radix-2
# last stage, which reads the words of both operands, and the final
# transposition of NTT_FWD with a radix-8 last stage and of NTT_INV with a
# radix-2 one. One bit of one point is flipped in words that the last pass
# reads after its first 80 reads, 10 cycles into it by the pass length
# N/16 + 41. Each flip must be corrected and counted exactly once, in the
# record and in ECC_COUNT, and the result must be right. A product runs its
# inverse phase in scratchpad 0 and its last forward stage reads the same
# locations in both, while a lone transform may run in either, so the
# transforms get the same flips in both and count them once. Then two bits of
# one point in the last inverse pass of a product and in the last forward
# stage of another, each with a job of queue 1 behind it. The product must
# end ECC_ERROR while the job behind completes with its result and no
# correction, and a clean job follows.
LAST_PASS_CASES = [(m.POLY_NEGACYCLIC, 12, INVERSE_LAST), (m.POLY_CYCLIC, 11, INVERSE_LAST),
                   (m.POLY_NEGACYCLIC, 13, FORWARD_LAST), (m.NTT_FWD, 11, TRANSFORM_LAST),
                   (m.NTT_INV, 13, TRANSFORM_LAST)]


def test_ecc_last_stage(s, case):
    s.cfg(rd_latency=30, lite_delay=0)
    s.cmd(BUDGET, 4_000_000)
    s.setup_queue(0)
    s.setup_queue(1)
    s.rd32(ECC_COUNT, 0)
    for index, (kind, log_n, mode) in enumerate(LAST_PASS_CASES):
        n = 1 << log_n
        product = kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC)
        desc = s.point_job(kind, log_n, s.points(n), s.points(n - 5 * index) if product else b"", 0xEC50 + index)
        spms = (0,) if mode == INVERSE_LAST else (0, 1)
        words = last_pass_words(log_n, mode)
        count = len(words) * (2 if mode == FORWARD_LAST else 1)
        start = last_pass_start(s, log_n, mode) + 10
        s.cmd(ARM)
        s.submit(0, [desc])
        s.cmd(WAIT_COMPUTE, start, 400_000)
        s.cmd(IN_COMPUTE, start)
        for loc in words:
            lane, bit = s.rng.randrange(16), s.rng.randrange(64)
            for spm in spms:
                s.cmd(FLIP, spm, bin(loc).count("1") & 1, loc >> 1, lane, bit)
        s.cmd(NO_STORE)
        slot, record = s.last_record(0)
        s.mem.write(slot, record[:8] + count.to_bytes(4, "little") + record[12:])
        s.wait_done(0)
        s.rd32(ECC_COUNT, count)
        s.wr32(ECC_COUNT, 0)

    # Double-bit errors in the last inverse pass, in scratchpad 0, and in
    # operand B's word of the last forward stage, in scratchpad 1, each with
    # a job of queue 1 behind
    doubles = [(11, INVERSE_LAST, 0, s.point_job(m.NTT_FWD, 9, s.points(300), b"", 0xEC61)),
               (13, FORWARD_LAST, 1, s.product(9, 20, 0xEC63, full_size=False))]
    for log_n, mode, spm, behind in doubles:
        n = 1 << log_n
        desc = s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(n), s.points(n), 0xEC70 | mode)
        start = last_pass_start(s, log_n, mode) + 10
        loc = last_pass_words(log_n, mode)[-1]
        s.cmd(ARM)
        s.submit(0, [desc])
        s.submit(1, [behind])
        s.expect_status(0, [m.ECC_ERROR])
        s.cmd(WAIT_COMPUTE, start, 400_000)
        lane = s.rng.randrange(16)
        s.cmd(FLIP, spm, bin(loc).count("1") & 1, loc >> 1, lane, 7)
        s.cmd(FLIP, spm, bin(loc).count("1") & 1, loc >> 1, lane, 50)
        s.cmd(NO_STORE)
        s.wait_done(0)
        s.check_deferred(0)
        s.wait_done(1)
        s.rd32(qreg(0, STATUS), 1, 0x703)
        s.rd32(ECC_COUNT, 0)
    s.submit(0, [s.point_job(m.NTT_INV, 11, s.points(1 << 11), b"", 0xEC62)])
    s.wait_done(0)
    s.rd32(ECC_COUNT, 0)


# Aborts of queue 0 over every phase of a job at N = 512, 1,024 and 2,048,
# each with a job of queue 1 of another type and size behind it, whose
# result must be right whatever state the abort left in the datapaths. Each
# pair is swept as in abort_sweep, up to a span past the record in each
# build.
ABORT_MIX_PAIRS = [
    ((m.NTT_INV, 9, False), (m.POLY_NEGACYCLIC, 11, False), {2: 800, 1: 1400}),
    ((m.POLY_NEGACYCLIC, 11, False), (m.NTT_FWD, 8, True), {2: 2600, 1: 3700}),
    ((m.NTT_FWD, 10, False), (m.NTT_INV, 9, True), {2: 1000, 1: 1100}),
    ((m.POLY_CYCLIC, 9, False), (m.POLY_NEGACYCLIC, 10, True), {2: 1100, 1: 1500}),
]


def abort_mix_job(s, kind, log_n, short):
    n = 1 << log_n
    a = s.points(7 if short else n)
    b = s.points(3 if short else n - 1) if kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC) else b""
    return SweepJob(s, s.point_job(kind, log_n, a, b, 0))


def abort_mix_test(step):
    def run(s, case):
        sweep_settings(s)
        s.cmd(BUDGET, 20_000_000)
        s.setup_queue(0, sq_log=12, cq_log=12, irq_enable=7)
        s.setup_queue(1, sq_log=12, cq_log=12)
        label = 0
        for aborted, behind, span in ABORT_MIX_PAIRS:
            job = abort_mix_job(s, *aborted)
            other = abort_mix_job(s, *behind)
            s.cmd(SWEEP, SWEEP_START, step)
            for other_after, wait in sweep_delays(step, span[s.build.num_datapaths]):
                abort_step(s, [job], other, wait, other_after, label & 1, label, wait + 8000)
                label += 1
            s.cmd(SWEEP, SWEEP_COUNT)
        s.cmd(STEP, NO_STEP, 200_000)
    return run


# Negacyclic products back to back on one queue at changing N, with an
# NTT_INV after every third, so that a job's twisted load runs beside the
# previous job's inverse phase and the twist's factor requests meet those of
# the passes. The rounds take one-cycle reads, R gaps that spread a load over
# many passes, long jittered reads with interleaving, and AR stalls. With two
# datapaths every round must see operand beats in the compute state, which
# only a later job's load can give. One datapath starts a twisted load only
# while no pass runs, so there the twist meets no pass.
TWIST_SIZES = [11, 9, 12, 10, 8, 11, 12, 9, 10, 8, 12, 11]
TWIST_ROUNDS = [
    dict(rd_latency=1),
    dict(rd_latency=10, r_gap=60),
    dict(rd_latency=300, rd_jitter=200, interleave=1),
    dict(rd_latency=40, ar_stall=50, w_stall=20),
]


def twist_overlap_test(rounds):
    def run(s, case):
        s.cmd(BUDGET, 8_000_000)
        s.cfg(lite_delay=0)
        s.setup_queue(0, sq_log=5, cq_log=5)
        for index in range(rounds):
            s.cfg(**{**STORE_BASE, **TWIST_ROUNDS[index % len(TWIST_ROUNDS)]})
            s.cmd(OVERLAP, 0)
            jobs = []
            for position, log_n in enumerate(TWIST_SIZES):
                n = 1 << log_n
                tag = 0x5D0000 | index << 8 | position
                if position % 4 == 3:
                    jobs.append(s.point_job(m.NTT_INV, log_n, s.points(n), b"", tag))
                else:
                    short = (position + index) % 3 == 0
                    jobs.append(s.point_job(m.POLY_NEGACYCLIC, log_n, s.points(s.rng.randint(1, 9) if short else n),
                                            s.points(n - position), tag))
            s.submit(0, jobs)
            s.wait_done(0)
            s.cmd(OVERLAP, 1, 0, 0, int(s.build.num_datapaths == 2))
        s.cfg(**STORE_BASE)
        s.rd32(qreg(0, STATUS), 1, 0x703)
    return run



# Large jobs under read patterns and bus errors, each followed at once by
# ordinary jobs of every type from the other queues

def small_jobs(s, tag, top=12):
    """One ordinary job of each type at up to 2^top points, with short
    operands, odd addresses for INT_MUL and the IRQ flag on some."""
    rng = s.rng
    top = min(s.build.max_log_n, top)
    sizes = [rng.randint(8, top) for _ in range(5)]
    jobs = [s.product(sizes[0], rng.randint(8, m.b_max(sizes[0])), tag, flags=rng.randrange(2), full_size=False)]
    for index, opcode in enumerate((m.POLY_CYCLIC, m.POLY_NEGACYCLIC, m.NTT_FWD, m.NTT_INV)):
        n = 1 << sizes[index + 1]
        b = s.points(rng.randint(1, n)) if opcode in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC) else b""
        jobs.append(s.point_job(opcode, sizes[index + 1], s.points(rng.randint(1, n)), b, tag + index + 1,
                                flags=rng.randrange(2)))
    return jobs


def submit_behind(s, jobs):
    """Spreads jobs over queues 1 to 3 with one doorbell each."""
    for q in (1, 2, 3):
        if jobs[q - 1::3]:
            s.submit(q, jobs[q - 1::3])


def large_read_job(s, kind, log_n, tag, operands):
    """A large job of the given type whose point operands are staged once per
    size. INT_MUL runs at b_max with odd addresses, or as a cyclic product
    without carry resolution."""
    rng = s.rng
    n = 1 << log_n
    if kind == m.INT_MUL and s.build.carry_support:
        bits = m.b_max(log_n)
        full = (n // 2) * bits // 8
        return large_int_mul(s, log_n, bits, rng.randbytes(full - rng.randrange(64)), rng.randbytes(full), tag,
                             offsets=(rng.randrange(1, 64, 2), rng.randrange(1, 64, 2), rng.randrange(1, 64, 2)))
    if kind == m.INT_MUL:
        kind = m.POLY_CYCLIC
    if log_n not in operands:
        operands[log_n] = (s.points(n), s.points(n))
    a, b = operands[log_n]
    if kind == m.NTT_INV:
        a = a[:8 * (n // 2 + 5)]

    def place(data):
        addr = s.buffer(len(data), 8 * rng.randrange(8))
        s.load(addr, data, share=True)
        return addr

    a_addr = place(a)
    b_addr, b_len = (place(b), len(b)) if kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC) else (0, 0)
    r_addr = large_result_buffer(s, 8 * n, 8 * rng.randrange(8))
    return m.Desc(kind, rng.randrange(2), log_n, 0, tag, a_addr, b_addr, r_addr, len(a), b_len,
                  scratch_area(s, kind, log_n))


LARGE_KINDS = (m.INT_MUL, m.POLY_CYCLIC, m.POLY_NEGACYCLIC, m.NTT_FWD, m.NTT_INV)


# One large job under each of the R patterns first to first + count - 1 of
# read_stalls, so its operand and scratch reads take every pattern. The type
# moves on with the pattern and the size alternates where both sizes are
# taken. An ordinary job of queue 1 comes just before each, and one job of
# every type from queues 1 to 3 right after it, under the same pattern.
def large_read_test(first, count, both_sizes):
    def run(s, case):
        s.cmd(BUDGET, 12_000_000)
        s.cfg(lite_delay=0)
        for q in range(4):
            s.setup_queue(q, sq_log=4, cq_log=4, weight=1 + q)
        low, high = large_sizes(s)
        operands = {}
        for index in range(first, first + count):
            pattern = READ_PATTERNS[index % len(READ_PATTERNS)]
            log_n = high if both_sizes and index % 2 else low
            tag = 0x1AD0000 | index << 8
            s.log.append(f"pattern {pattern} N {1 << log_n}\n")
            s.cfg(**{**READ_BASE, **pattern})
            s.submit(1, [s.product(8, 16, tag | 0x80, full_size=False)])
            s.submit(0, [large_read_job(s, LARGE_KINDS[index % len(LARGE_KINDS)], log_n, tag, operands)])
            submit_behind(s, small_jobs(s, tag | 0x90))
            for q in range(4):
                s.wait_done(q)
        s.cfg(**READ_BASE)
        for q in range(4):
            next_record_clean(s, q)
            s.rd32(qreg(q, STATUS), 1, 0x703)
    return run


def expect_large_error(s, q, slot, desc, status, last_step, old_result):
    """Sets a record of queue q to a step error that the model was not told of.
    The result is undefined where the last step fails, and must keep its old
    bytes where an earlier one does."""
    queue = s.queues[q]
    s.mem.write(slot + 6, bytes([status]))
    r_addr, length = m.result_range(desc)
    entry = next(entry for entry in queue.unchecked if entry[1:] == (r_addr, length) and "result" in entry[0])
    queue.unchecked.remove(entry)
    if last_step:
        s.undefined.append((r_addr, r_addr + length))
    else:
        s.mem.write(r_addr, old_result)
        queue.unchecked.append(entry)


# Bus errors that the memory raises on a large job's scratch area once the
# job has reached a given point of a given step, so that the step that meets
# them does not depend on where the engine places its points in the area.
# Reads of the area fail from the first result beat on (the last pass) or
# from the middle of the INT_MUL inverse cross pass or of a sub-transform,
# and writes to it from the middle of a forward cross pass, a sub-product,
# a sub-transform or the INT_MUL inverse cross pass. Every case runs under
# the next R pattern, with a good job of queue 0 and a job of every type
# from queues 1 to 3 behind it. A job that fails before its last step must
# leave its result range as it was.
def large_scratch_error_test(both_sizes, errors=(m.READ_ERROR, m.WRITE_ERROR)):
    def run(s, case):
        rng = s.rng
        s.cmd(BUDGET, 12_000_000)
        s.cfg(lite_delay=0)
        for q in range(4):
            s.setup_queue(q, sq_log=5, cq_log=5, weight=2)
        low, high = large_sizes(s)
        high = high if both_sizes else low
        segment = (8 << s.build.max_log_n) // m.BEAT

        def point_count(n):
            return n if s.build.max_log_n <= 12 else n // 8

        def job(kind, log_n, tag):
            n = 1 << log_n
            if kind == m.INT_MUL and s.build.carry_support:
                return large_product(s, log_n, tag)
            kind = m.POLY_CYCLIC if kind == m.INT_MUL else kind
            b = s.points(point_count(n)) if kind in (m.POLY_CYCLIC, m.POLY_NEGACYCLIC) else b""
            return large_point_job(s, kind, log_n, s.points(point_count(n)), b, tag, flags=rng.randrange(2))

        def operand_lines(desc):
            return sum(lines(a, n) for a, n in m.operand_ranges(desc))

        def subjobs(desc):
            return 1 << (desc.log_n - s.build.max_log_n)

        def inverse_cross(desc):
            return operand_lines(desc) + 2 * subjobs(desc) * segment + (1 << desc.log_n) // 16

        # Case: label, type, size, error kind, trigger, whether the step that
        # meets it is the last
        cases = [
            ("inverse cross pass reads", m.POLY_CYCLIC, low, RD_SLVERR, "result", True),
            ("interleave pass reads", m.NTT_FWD, high, RD_DECERR, "result", True),
            ("carry pass reads", m.INT_MUL, high, RD_SLVERR, "result", True),
            ("INT_MUL inverse cross pass reads", m.INT_MUL, low, RD_DECERR, inverse_cross, False),
            ("second sub-transform reads", m.NTT_INV, high, RD_SLVERR,
             lambda d: operand_lines(d) + segment + segment // 2, False),
            ("forward cross pass of B writes", m.POLY_CYCLIC, high, WR_SLVERR,
             lambda d: lines(d.a_addr, d.a_len) + lines(d.b_addr, d.b_len) // 2, False),
            ("first sub-product writes", m.POLY_NEGACYCLIC, low, WR_DECERR,
             lambda d: operand_lines(d) + segment, False),
            ("first sub-transform writes", m.NTT_FWD, low, WR_SLVERR,
             lambda d: operand_lines(d) + segment // 2, False),
            ("INT_MUL inverse cross pass writes", m.INT_MUL, high, WR_DECERR,
             lambda d: inverse_cross(d) - (1 << d.log_n) // 32, False),
        ]
        for index, (label, kind, log_n, error, trigger, last_step) in enumerate(cases):
            tag = 0x5E0000 | index << 8
            if kind == m.INT_MUL and not s.build.carry_support:
                # A cyclic product stands in, whose inverse cross pass is its
                # last step and writes no scratch
                if error in (WR_SLVERR, WR_DECERR):
                    continue
                last_step = True
            desc = job(kind, log_n, tag)
            status = m.READ_ERROR if error in (RD_SLVERR, RD_DECERR) else m.WRITE_ERROR
            if status not in errors:
                continue
            s.log.append(f"{label}: N {1 << log_n} opcode {desc.opcode} status {status}\n")
            s.cfg(**{**READ_BASE, **READ_PATTERNS[index % len(READ_PATTERNS)]})
            s.cmd(ARM)
            perf_regions(s, desc)
            r_addr, length = m.result_range(desc)
            old_result = s.mem.read(r_addr, length)
            slot = s.queues[0].cq_base + 16 * s.queues[0].cq_tail
            s.submit(0, [desc, s.product(8, 16, tag | 0x80, full_size=False)])
            expect_large_error(s, 0, slot, desc, status, last_step, old_result)
            submit_behind(s, small_jobs(s, tag | 0x90))
            if trigger == "result":
                s.cmd(WAIT_REGION, 0b1000, 2_000_000)
            else:
                s.cmd(WAIT_BEATS, trigger(desc), 2_000_000, 0)
            s.error_range(desc.scratch_addr, m.scratch_size(desc), error)
            for q in range(4):
                s.wait_done(q)
            s.rd32(qreg(0, STATUS), 1, 0x703)
        s.cfg(**READ_BASE)
        next_record_clean(s, 0)
    return run



def expect_large_either(s, q, slot, desc, old_result):
    """Takes a large job's record and result off the queue's checks, for
    check_large_either once the job is done. Returns the record, and the
    model's result and the old bytes of the result range."""
    queue = s.queues[q]
    r_addr, length = m.result_range(desc)
    queue.unchecked.remove(("record", slot, 16))
    entry = next(entry for entry in queue.unchecked if entry[1:] == (r_addr, length) and "result" in entry[0])
    queue.unchecked.remove(entry)
    record = s.mem.read(slot, 16)
    expected = s.mem.read(r_addr, length)
    s.mem.write(r_addr, old_result)
    return record, expected


def check_large_either(s, slot, record, statuses, r_addr, expected, old):
    """The record holds one of the statuses (OK or an error). With OK the
    result must be the model's, and with the error the old bytes where old
    is given. The guard lines around the result must keep theirs."""
    s.check_bytes(slot, record[:6])
    s.check_bytes(slot + 7, record[7:16])
    s.cmd(BYTE_IN, slot + 6, statuses[0], statuses[-1])
    s.check(r_addr - 64, 64)
    s.check(r_addr + len(expected), 64)
    if m.OK in statuses:
        s.cmd(SKIP_UNLESS, slot + 6, m.OK)
        s.check_bytes(r_addr, expected, share=True)
    if old is not None:
        s.cmd(SKIP_UNLESS, slot + 6, statuses[-1])
        s.check_bytes(r_addr, old, share=True)


def shared_buffer(s, data, offset):
    """A buffer whose bytes are staged once however often the test places them."""
    addr = s.buffer(len(data), offset)
    s.load(addr, data, share=True)
    return addr


# Bus errors on the whole scratch area, raised at a point swept over a large
# job: once its operand and scratch read beats reach a share of the count of
# all its steps, and some cycles more, so that the error meets every step and
# the hand-over between them. Read errors must give READ_ERROR while beats
# remain, and write errors WRITE_ERROR while a sub-product or the INT_MUL
# inverse cross pass still has its write-back ahead of it. Near the end either
# the error or OK with the model's result is right. A job whose error came
# before the reads of its last step must leave its result range as it was.
# Each step runs under the next R pattern, with a good job of queue 0 and a
# job of two other queues behind it.
def large_error_sweep_test(steps):
    def run(s, case):
        rng = s.rng
        s.cmd(BUDGET, 20_000_000)
        s.cfg(lite_delay=0)
        for q in range(4):
            s.setup_queue(q, sq_log=5, cq_log=5, weight=2)
        low = large_sizes(s)[0]
        n = 1 << low
        segment = (8 << s.build.max_log_n) // m.BEAT
        subjobs = n >> s.build.max_log_n
        sweeps = [(m.POLY_CYCLIC, RD_SLVERR), (m.NTT_INV, RD_DECERR), (m.POLY_NEGACYCLIC, WR_DECERR),
                  (m.NTT_FWD, WR_SLVERR)]
        if s.build.carry_support:
            sweeps += [(m.INT_MUL, RD_DECERR), (m.INT_MUL, WR_SLVERR)]
        pattern = 0
        for sweep, (kind, error) in enumerate(sweeps):
            read = error in (RD_SLVERR, RD_DECERR)
            status = m.READ_ERROR if read else m.WRITE_ERROR
            for step in range(steps + 1):
                tag = 0x5F0000 | sweep << 12 | step << 4
                if step == 0:
                    # Operands and the result's fill are staged once a sweep
                    if kind == m.INT_MUL:
                        full = (n // 2) * m.b_max(low) // 8
                        operands = (rng.randbytes(full), rng.randbytes(full - 21))
                    else:
                        operands = (s.points(n), s.points(n - 3) if kind not in m.NTT_JOBS else b"")
                    fill = rng.randbytes(8 * n + 64)
                a, b = operands
                offsets = (5, 22, 41) if kind == m.INT_MUL else (8 * rng.randrange(8), 8 * rng.randrange(8), 0)
                a_addr = shared_buffer(s, a, offsets[0])
                b_addr = shared_buffer(s, b, offsets[1]) if b else 0
                r_length = len(a) + len(b) if kind == m.INT_MUL else 8 * n
                r_addr = s.buffer(r_length + 64, 64 + offsets[2])
                s.load(r_addr - 64, s.rng.randbytes(64))
                s.load(r_addr, fill[:r_length], share=True)
                s.load(r_addr + r_length, s.rng.randbytes(64))
                desc = m.Desc(kind, rng.randrange(2), low, m.b_max(low) if kind == m.INT_MUL else 0, tag, a_addr,
                              b_addr, r_addr, len(a), len(b), scratch_area(s, kind, low))
                operand = sum(lines(a, length) for a, length in m.operand_ranges(desc))
                sub = (1 if kind in m.NTT_JOBS else 2) * subjobs * segment
                passes = n // 8 * (2 if kind == m.INT_MUL else 1)
                total = operand + sub + passes
                # Beats before the reads of the last step, and before the last
                # write-back into the area
                before_last = total - n // 8
                last_write = operand + sub + (n // 8 if kind == m.INT_MUL else 0)
                beats = total * step // steps
                delay = rng.randrange(40)
                if read:
                    certain = beats + 16 < total
                    untouched = beats + 8 < before_last
                else:
                    certain = beats < last_write
                    untouched = True
                statuses = [status] if certain else [m.OK, status]
                s.log.append(f"sweep {sweep} step {step}: beats {beats} of {total} statuses {statuses}\n")
                s.cfg(**{**READ_BASE, **READ_PATTERNS[pattern % len(READ_PATTERNS)]})
                pattern += 1
                s.cmd(ARM)
                r_addr, length = m.result_range(desc)
                old_result = s.mem.read(r_addr, length)
                slot = s.queues[0].cq_base + 16 * s.queues[0].cq_tail
                s.submit(0, [desc, s.product(8, 16, tag | 0x8, full_size=False)])
                record, expected = expect_large_either(s, 0, slot, desc, old_result)
                behind = small_jobs(s, tag | 0x9, 9)
                s.submit(1 + step % 3, behind[:2])
                s.submit(1 + (step + 1) % 3, behind[2:])
                s.cmd(WAIT_BEATS, beats, 2_000_000, delay)
                s.error_range(desc.scratch_addr, m.scratch_size(desc), error)
                for q in range(4):
                    s.wait_done(q)
                check_large_either(s, slot, record, statuses, r_addr, expected, old_result if untouched else None)
                s.rd32(qreg(0, STATUS), 1, 0x703)
        s.cfg(**READ_BASE)
        # The entry after the last record was last written by a swept job,
        # whose status is one of two, so only its tag and index are checked
        queue = s.queues[0]
        slot = queue.cq_base + 16 * queue.cq_tail
        s.check_bytes(slot, s.mem.read(slot, 6))
    return run



# Large INT_MUL jobs under every R pattern, with digit widths from 8 to
# b_max, A starting at any byte of a page's last line or at an odd offset,
# and lengths that end anywhere in a line, so the forward cross passes join
# digits across bursts, pages and chunks. Sizes alternate, and ordinary jobs
# of every type from queues 1 to 3 follow each. Without carry resolution
# cyclic products at odd point offsets stand in.
def test_large_int_mul_reads(s, case):
    rng = s.rng
    s.cmd(BUDGET, 12_000_000)
    s.cfg(lite_delay=0)
    for q in range(4):
        s.setup_queue(q, sq_log=4, cq_log=4, weight=3)
    low, high = large_sizes(s)
    widths = [8, m.b_max(high)] + [rng.randint(9, m.b_max(high)) for _ in range(len(READ_PATTERNS) - 2)]
    for index, pattern in enumerate(READ_PATTERNS):
        log_n = high if index % 2 else low
        n = 1 << log_n
        tag = 0x1B0000 | index << 8
        s.cfg(**{**READ_BASE, **pattern})
        if s.build.carry_support:
            bits = widths[index]
            full = (n // 2) * bits // 8
            a_len = full - rng.randrange(3) if index % 3 else rng.randint(full // 2, full)
            b_len = rng.randint(1, full) if index % 4 == 3 else full - rng.randrange(70)
            a_addr = page_end_addr(s, a_len, rng.randrange(64)) if index % 2 == 0 else s.buffer(a_len,
                                                                                             rng.randrange(64))
            s.load(a_addr, rng.randbytes(a_len))
            b_addr = s.operand(rng.randbytes(b_len), rng.randrange(1, 64, 2))
            r_addr = s.result_buffer(a_len + b_len, rng.randrange(64))
            desc = m.Desc(m.INT_MUL, 1, log_n, bits, tag, a_addr, b_addr, r_addr, a_len, b_len,
                          scratch_area(s, m.INT_MUL, log_n))
        else:
            count = rng.randint(n // 2, n)
            a_addr = page_end_addr(s, 8 * count, 8 * rng.randrange(8))
            s.load(a_addr, s.points(count))
            b_addr = s.operand(s.points(n - index), 8 * rng.randrange(8))
            desc = m.Desc(m.POLY_CYCLIC, 1, log_n, 0, tag, a_addr, b_addr, large_result_buffer(s, 8 * n, 8),
                          8 * count, 8 * (n - index), scratch_area(s, m.POLY_CYCLIC, log_n))
        s.log.append(f"pattern {pattern} N {n} b {desc.digit_bits} a {desc.a_addr:#x}+{desc.a_len} "
                     f"b {desc.b_addr:#x}+{desc.b_len}\n")
        s.submit(0, [desc])
        submit_behind(s, small_jobs(s, tag | 0x90, 10))
        for q in range(4):
            s.wait_done(q)
    s.cfg(**READ_BASE)
    s.rd32(qreg(0, IRQ_STATUS), 1, 1)
    for q in range(4):
        next_record_clean(s, q)


TESTS = {
    "regs": lambda s, case: test_regs(s),
    "int_mul_256_ones": test_int_mul_256_ones,
    "int_mul_256_rand": test_int_mul_256_rand,
    "two_queues": test_two_queues,
    "bad_desc": test_bad_desc,
    "reset_midflight": test_reset_midflight,
    "desc_error": test_desc_error,
    "cpl_visible": test_cpl_visible,
    "chained": test_chained,
    "op_errors": test_op_errors,
    "poly_256": poly_test(8),
    "poly_512": poly_test(9),
    "poly_4096": poly_test(12),
    "ntt_256": ntt_test(8),
    "ntt_512": ntt_test(9),
    "ecc_single": ecc_test([5]),
    "ecc_double": ecc_test([3, 40]),
    "abort_running": test_abort_running,
    "reset_inverse": test_reset_inverse,
    "abort_inverse": test_abort_inverse,
    "ecc_scrub": test_ecc_scrub,
    "poly_65536": test_poly_65536,
    "job_types_65536": test_job_types_65536,
    "abort_phases": test_abort_phases,
    "abort_compute": test_abort_compute,
    "store_stall": test_store_stall,
    "load_errors": test_load_errors,
    "store_error_late": test_store_error_late,


    "abort_store_wait": test_abort_store_wait,
    "hazard_entry": test_hazard_entry,
    "store_write_error": test_store_write_error,
    "twist_read_errors": test_twist_read_errors,
    "cq_head_past_tail": test_cq_head_past_tail,
    "abort_record": test_abort_record,
    "abort_table_stall": test_abort_table_stall,
    "store_depth": test_store_depth,
    "store_backpressure": store_backpressure_test([8, 9], [(11, (0, 2)), (12, (5,))]),
    "store_backpressure_long": store_backpressure_test([9, 11], [(12, range(9))], STORE_ROUNDS + STORE_ROUNDS_SHORT),
    "store_overlap": store_overlap_test(4, 11),
    "store_overlap_long": store_overlap_test(24, 12),
    "store_route_mix": store_route_mix_test(6),
    "store_route_sizes": test_store_route_sizes,
    "store_route_errors": test_store_route_errors,
    "abort_store_sweep": store_abort_sweep_test([(m.INT_MUL, 8, "w_alternate", 5), (m.POLY_CYCLIC, 9, "w_long", 9),
                                                 (m.POLY_NEGACYCLIC, 8, "b_alternate", 5),
                                                 (m.NTT_FWD, 9, "b_long", 9), (m.NTT_INV, 8, "w_alternate", 5)],
                                                (-24, 8)),
    **{f"abort_store_sweep_{kind_name}": store_abort_sweep_test(
        [(kind, 8, "w_alternate", 1), (kind, 9, "w_long", 1), (kind, 11, "b_alternate", 3)]
        + ([(kind, 12, "w_alternate", 7)] if kind == m.POLY_NEGACYCLIC else []))
       for kind_name, kind in (("int_mul", m.INT_MUL), ("cyclic", m.POLY_CYCLIC), ("negacyclic", m.POLY_NEGACYCLIC),
                               ("ntt_fwd", m.NTT_FWD), ("ntt_inv", m.NTT_INV))},
    "regs_map": regs_map_test(2, 16, 6),
    "regs_map_all": regs_map_test(4, 160, 24),
    "ring_wrap": ring_wrap_test(3, 0.1),
    "ring_wrap_long": ring_wrap_test(10, 0.35),
    "wrr_weights": wrr_test(2, 24),
    "wrr_weights_all": wrr_test(4, 63),
    "error_abort": test_error_abort,
    "wrr_sole": test_wrr_sole,
    "wrr_refill": test_wrr_refill,
    "cpl_error_ring": test_cpl_error_ring,
    "cpl_error_restart": test_cpl_error_restart,
    "reset_lite": test_reset_lite,
    "irq_race": test_irq_race,
    "accept_race": test_accept_race,
    "wrr_reweight": test_wrr_reweight,
    "memory_overlap": test_memory_overlap,
    "error_doorbell": test_error_doorbell,
    "reset_held": test_reset_held,
    "irq_enable_race": test_irq_enable_race,
    "ecc_count_race": test_ecc_count_race,
    "drain_enable_abort": drain_enable_test(True),
    "drain_enable_clear": drain_enable_test(False),
    "drain_error": test_drain_error,
    "drain_ring_write": test_drain_ring_write,
    "access_same_register": test_access_same_register,
    "abort_held_records": test_abort_held_records,
    "abort_sweep": abort_sweep_test(["poly", "int_mul", "ntt"], 47),
    "reset_sweep": reset_sweep_test(["poly", "int_mul"], 47),
    **{f"abort_sweep_{kind}": abort_sweep_test([kind], 1) for kind in ("poly", "int_mul", "ntt")},
    **{f"reset_sweep_{kind}": reset_sweep_test([kind], 1) for kind in ("poly", "int_mul")},
    **{f"ones_{1 << log_n}": ones_test(log_n) for log_n in (10, 12, 14, 15, 16)},
    "mixed_512": mixed_test(9),
    "mixed_2048": mixed_test(11),
    "mixed_8192": mixed_test(13),
    "mixed_16384": mixed_test(14),
    "mixed_32768": mixed_test(15),
    "stale_256": test_stale_256,
    "perf_mul_65536": test_perf_mul_65536,
    **{f"perf_ntt_{1 << log_n}": perf_ntt_test(log_n) for log_n in range(8, 17)},
    "int_mul_edges": test_int_mul_edges,
    **{f"int_mul_edges_{1 << log_n}": int_mul_edges(log_n) for log_n in range(8, 17)},
    **{f"point_edges_{1 << log_n}": point_edges(log_n) for log_n in range(8, 17)},
    "point_edges": point_edges(9, compact=True),
    "desc_limits": test_desc_limits,
    "int_mul_widths": test_int_mul_widths,
    "operand_ends_256": operand_ends_test(8),
    "operand_ends_4096": operand_ends_test(12),
    "int_mul_ends_65536": test_int_mul_ends_65536,
    "large_jobs": test_large_jobs,
    "large_int_mul_ones": test_large_int_mul_ones,
    "large_negacyclic": test_large_negacyclic,
    "large_abort": test_large_abort,
    "large_abort_other": test_large_abort_other,
    "large_bus_errors": test_large_bus_errors,
    "large_ecc_double": test_large_ecc_double,
    "large_ecc_single": test_large_ecc_single,
    "large_noncanonical": test_large_noncanonical,
    "large_reset": test_large_reset,
    "large_checks": test_large_checks,
    "large_refusals": test_large_refusals,
    "large_chained": test_large_chained,
    "large_in_place": test_large_in_place,
    "large_then_256": test_large_then_256,
    "large_barrier": test_large_barrier,
    "large_abort_store_sweep": large_store_abort_sweep_test(29),
    "large_stores_2n1": large_store_test(1),
    "large_stores_4n1": large_store_test(2),
    "perf_large_mul": test_perf_large_mul,
    "perf_large_negacyclic": test_perf_large_negacyclic,
    "perf_large_ntt": test_perf_large_ntt,
    "large_long_products": large_long_test(True),
    "large_long_ntt": large_long_test(False),
    "read_offsets": read_offsets_test((8, 17, 28)),
    "read_offsets_long": read_offsets_test(range(8, 29)),
    "read_stalls": read_stalls_test([8, 10], 1),
    "read_stalls_long": read_stalls_test([9, 11, 12], 1),
    "read_error_beats": test_read_error_beats,
    "read_abort_long": read_abort_test([(0, 0), (0, 30), (1 / 16, 0), (1 / 4, 0), (1 / 2, 0), (3 / 4, 3), (1, 0),
                                        (1, 400)]),
    "size_walk": size_walk_test(3),
    "size_walk_long": size_walk_test(9),
    "size_walk_large": size_walk_test(1, WALK_SIZES_LARGE, first=1),
    "ecc_last_stage": test_ecc_last_stage,
    "abort_mix": abort_mix_test(53),
    "abort_mix_long": abort_mix_test(3),
    "twist_overlap": twist_overlap_test(4),
    "large_read_patterns": large_read_test(0, len(READ_PATTERNS), True),
    **{f"large_read_patterns_{part + 1}": large_read_test(3 * part, 3, False) for part in range(3)},
    "large_scratch_errors": large_scratch_error_test(True),
    "large_error_sweep": large_error_sweep_test(12),
    "large_int_mul_reads": test_large_int_mul_reads,
    "large_scratch_reads_2n1": large_scratch_error_test(False, (m.READ_ERROR,)),
    "large_scratch_writes_2n1": large_scratch_error_test(False, (m.WRITE_ERROR,)),
}


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    out_dir = sys.argv[1]
    build = m.Build()
    names = []
    for word in sys.argv[2:]:
        if word.startswith("--build="):
            key, value = word[len("--build="):].split("=", 1)
            if not hasattr(build, key):
                sys.exit(f"mk_gen: unknown build parameter {key}")
            setattr(build, key, int(value))
        else:
            names.append(word)
    for name in names or TESTS:
        case = read_case("poly_ntt" if name[:4] in ("poly", "ntt_") else name)
        scenario = Scenario(name, int(case.get("seed", ["1"])[0]), build)
        if name.startswith("random_") and name[7:].isdigit():
            test = random_test(int(name[7:]))
        elif name.startswith("stress_") and name[7:].isdigit():
            test = stress_test(int(name[7:]))
        elif name.startswith("chain_") and name[6:].isdigit():
            test = random_test(int(name[6:]), rounds=6, max_log_n=12, chain=True)
        elif name in TESTS:
            test = TESTS[name]
        else:
            sys.exit(f"mk_gen: unknown test {name}")
        test(scenario, case)
        scenario.finish(out_dir)
        print(f"{name}: {len(scenario.cmds)} commands, {len(scenario.stage)} staged bytes")


if __name__ == "__main__":
    main()
