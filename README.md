# Makiling-NTT

Makiling-NTT is a multiplication engine over the prime field
p = 2^64 − 2^32 + 1. It computes exact products of unsigned integers up to
786,432 bits, cyclic and negacyclic polynomial products, and forward and
inverse NTTs of 256 to 65,536 points. A host queues 64-byte descriptors in
memory; the engine reads the operands over a 512-bit AXI4 port, runs the
transforms on two radix-16 NTT datapaths, writes the result and then a
completion record. The arithmetic and memory scheme follow "Low-Complexity
VLSI Design of Large Integer Multipliers for Fully Homomorphic Encryption"
(Ye and Shieh), sections II to IV.

```
   AXI4-Lite ──► mk_jobq ──jobs──► mk_seq ──passes──► mk_agu[0], mk_agu[1]
                   │  ▲              │                      │
              rings│  │records       │ loads, stores        │ addresses, modes, tags
                   ▼  │              ▼                      ▼
   AXI4 512 ◄──► mk_dma ──words──► mk_spm[0], mk_spm[1] ──► mk_bu ─► 16 × mk_mulmod ─► mk_swr ─┐
                   ▲                    ▲      (one datapath per scratchpad)  ▲                 │
                   │ result bytes       └──────────── stage writes ───────────┼─────────────────┘
                 mk_crr ◄── store reads                               mk_twg (shared)
```

## Features

- Four submission and completion rings in memory, weighted round robin,
  per-queue abort and interrupt, completion records with a phase bit.
- Jobs: `INT_MUL` (b-bit digits, 8 ≤ b ≤ 28 within the exactness bound),
  `POLY_CYCLIC`, `POLY_NEGACYCLIC`, `NTT_FWD`, `NTT_INV`, N = 2^8 to 2^16.
- Merged-operand radix-16 butterfly with radix-2, -4 and -8 modes, sixteen
  pipelined Goldilocks multipliers per datapath, on-the-fly twiddles from two
  64-entry tables.
- Two single-port scratchpad banks per datapath with Hsiao SECDED per point,
  conflict-free merged-bank addressing and a reorder buffer.
- Build parameters `NumDatapaths` (2 or 1), `CarrySupport` (1 or 0) and
  `MaxLogN` (16, or 12 for the layout build).

The interface is specified in [doc/interface.rst](doc/interface.rst), the
transform schedule in [doc/datapath.rst](doc/datapath.rst), and the review of
the plan in [doc/design_review.rst](doc/design_review.rst). Software takes the
register map from [sw/mk_ntt_regs.h](sw/mk_ntt_regs.h).

## Layout

| folder | contents |
|---|---|
| rtl/ | SystemVerilog sources, one module per file, and the `.f` lists of the four builds |
| dv/ | reference model, testbenches, test inputs (dv/tests/cases/), lint waivers |
| doc/ | specification and design notes |
| sw/ | C register header |
| syn/ | constraints |
| tools/ | rules for the synthesis tool and the event simulator, with their versions (tools/README.rst) |

## Building and testing

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on each of the four builds (waivers with reasons in dv/lint/) |
| `make test` | reference model self-check, the nine unit testbenches, the top-level tests of dv/tests/top_tests.txt on the default, one-datapath and no-carry builds under Verilator and in the event simulator, each from a random initial state, and the performance tests |
| `make coverage` | line and branch coverage of rtl/ per unit and the test plan's cover points, merged from the coverage files that `make test` leaves (dv/tests/README.rst) |
| `make top-verilator` | the top-level tests under Verilator, one binary per build |
| `make elab` | the synthesis tool reads each build whole and refuses latches, loops, undriven and multiply driven nets |
| `make perf-event` | the performance tests of dv/tests/perf_tests.txt, which check the cycle and bus targets |
| `make top-event-dp1`, `make top-event-nocarry` | the top-level tests against a reduced build |
| `make formal` | the CI set of proofs of dv/formal/, three at a time, each with its own time limit |
| `make formal-deep` | the proofs listed in dv/formal/deep.txt, outside CI |
| `make formal-sim` | the proof harnesses' properties as concurrent assertions in the event simulator |
| `make mutants` | the mutation table of dv/mutants/ |

CI runs `bash .ci/run`, which installs what it uses and then runs
`make lint elab test coverage formal mutants`. The tool versions and which tool runs each step are in
[tools/README.rst](tools/README.rst).

## Measured results

Only figures that a make target measured are listed. Cycle counts are at the
400 MHz clock, with the memory model's read latency at 200 cycles where the
figure says so.

| figure | target | measured | make target |
|---|---|---|---|
| NTT + INTT phases, N = 65,536 | 33,152 cycles | 33,079 | `make perf-event` (perf_ntt_65536) |
| NTT + INTT phases, N = 256 / 1,024 / 4,096 / 16,384 | 256 / 672 / 1,824 / 8,576 | 219 / 595 / 1,771 / 8,479 | `make perf-event` |
| NTT + INTT phases, N = 512 / 2,048 / 8,192 / 32,768, against 2·⌈m/4⌉·(N/16 + 48) | 480 / 1,056 / 4,480 / 16,768 | 396 / 987 / 4,379 / 16,679 | `make perf-event` |
| the same against the literal 2·(m/4)·(N/16 + 48) | 360 / 968 / 3,640 / 15,720 | missed, see known issues | `make perf-event` |
| 786,432-bit INT_MUL, doorbell to completion record, 200-cycle reads | 43,225 cycles | 41,378 | `make perf-event` (perf_mul_65536) |
| operand read bus use, one point operand, N = 65,536, 200-cycle reads | 90 % | 97.6 % | `make unit-dma` |
| operand read bus use, two point operands, N = 65,536, 200-cycle reads | 90 % | 95.5 % | `make perf-event` (perf_ntt_65536), `make unit-dma` |
| operand read bus use, two integer operands, b = 24, N = 65,536 | none given | 86.6 % | `make unit-dma` |
| result write bus use, N = 65,536 points | 90 % | 94.1 % | `make perf-event` (perf_ntt_65536) |
| clock period, ASAP7 slow corner, whole engine after synthesis | 2,500 ps | worst slack −294 ps; layout estimate 2,680 ps (missed) | `make synth` |
| cells and area after synthesis, RAMs as black boxes | none given | 1,931,411 cells, 273,852 µm² | `make synth` |
| mutation table, 30 rows | every survivor killed, proved or waived (two waivers at most) | not measured whole: 7 rows run, 5 killed, 2 survived (1 proved, 1 waived); about 70 minutes estimated for the whole table with three rows at once | `make mutants` |

## Proofs

The proofs and their harnesses are described in
[dv/formal/README.rst](dv/formal/README.rst). `make formal` (in CI) runs the
first group below, `make formal-deep` the second. An induction proof holds
for every reachable state; a bounded proof holds for the stated number of
cycles from reset. Times are wall-clock with two proofs at once on a shared
machine (load average 30 to 60).

| proof | property | size | engine | depth | last result |
|---|---|---|---|---|---|
| agu_n16_full | address generator: every bank address read once per stage pass, no bank read and written in one cycle, store reads of points 0 to N − 1 in order | N = 16 | abc pdr | unbounded | PASS, 90 s |
| agu_n16_ind to agu_n4096_ind | the same | N = 16, 64, 256, 512 (radix-2 last stage), 2,048 (radix-8 last stage), 4,096 | smtbmc yices | induction, k = 2 | PASS, 16 to 200 s each |
| jobq_bmc16 | job queues: one completion per accepted descriptor, in order per queue, across aborts and DMA errors | four queues, rings of up to 4 entries | smtbmc yices | 16 cycles | PASS, 34 s; the first completion needs 20 cycles, so this checks the hand-over to the sequencer only |
| swr_counts_ind | switcher: word count conserved, no write-back to the bank being read | every mode | smtbmc yices | induction, k = 4 | PASS, 193 s |
| agu_n64_full | address generator, as above, with a read bitmap | N = 64 | abc pdr | unbounded | PASS, 1,370 s, before the write-back model was changed; not rerun |
| agu_n64_bmc40, agu_n64_cover40 | as above, with the backlog bound of 4; reachability of a whole stage and store pass | N = 64 | smtbmc bitwuzla | 40 cycles | PASS, 717 s; both passes reached, at cycles 29 and 9 |
| jobq_bmc24 | job queues, as above | as above | smtbmc yices | 24 cycles | TIMEOUT at 1,501 s with cycles 0 to 22 clean |
| jobq_cover24 | reachability of a first completion, a retired job and a second record of an aborted queue | as above | smtbmc yices | 24 cycles | PASS, 145 s: reached at cycles 20, 22 and 23 |
| jobq_ind | job queues, as above | as above | smtbmc bitwuzla | induction, k = 2 | undecided: stopped after 12 minutes (yices at k = 4 and 2 stopped after 10 and 8) |
| swr_ind_fifo32 | switcher: every location written back exactly once | every mode, 32-entry bank FIFOs | smtbmc yices | induction, k = 2 | undecided: timeout at 900 s (also at k = 4) |

## Known issues

- The mixed-radix cycle figure read literally, 2·log16 N·(N/16 + 48) with
  log16 N = m/4, is below the time needed to stream N points through a stage
  at 16 points per cycle (at N = 32,768 it allows 15,720 cycles for 16,384
  cycles of streaming), so it cannot be met. The design is built to
  2·⌈m/4⌉·(N/16 + 48), which it meets at every N (`make perf-event`).
- 400 MHz is not met in synthesis at the slow corner after two rounds of
  fixes. The best whole-engine figure (`make synth`) is a worst setup slack of −294 ps on the netlist report, and the synthesis tool's layout estimate misses the 2,500 ps clock by 180 ps (about 373 MHz).
  The worst paths are the reduction adders of the butterfly and the request
  stage of the twiddle generator. Layout (`make pnr`), equivalence of the
  routed netlist and the gate-level test have not been built or run.
- Synthesis keeps the flow's memory limit of 4,096 bits, and the switcher's
  transposition buffer (`rows_q` in `mk_swr`, 32,768 bits) is written as an
  unpacked array, so it is taken for a memory and `make synth-unit-swr` and
  `make synth` stop there. It needs to be written as packed registers, as its
  access pattern (all sixteen rows read every cycle) fits no RAM macro.
- Two proofs are undecided (`make formal-deep`): the induction proof of the
  job queues and the per-location induction proof of the switcher. The
  queue proof in CI holds for 16 cycles, which is before the first
  completion (cycle 20). The 24-cycle proof outside CI timed out after 25
  minutes with cycles 0 to 22 clean, so the queue ordering is proved for 23
  cycles from reset only. The switcher's CI proof covers the word count
  only. Both properties are checked in the event simulator
  (`make formal-sim`).
- The switcher's write-back FIFOs have 32 entries per bank. A bounded proof
  shows at most 34 waiting words with adversarial twiddle stalls at
  N ≤ 512, so the depth rests on the twiddle generator running ahead, which
  the assertion `NoOverflow` checks in every simulation.
- `make coverage` has not yet had a complete run: the per-unit line and
  branch figures over the unit and top-level lists together have not been
  measured, so the coverage target stands unmet until they are. The
  top-level lists of the three builds pass under Verilator from a random
  start (`make top-verilator`). Cover points that the present tests miss
  are listed with their reasons in dv/coverage/known_issues.txt: jobs at
  N = 16,384 and above, which run only in the performance list in the event
  simulator, which counts no coverage, some job types at 1,024 to 8,192
  points, aborts outside the forward phase, queues 2 and 3, weights above 1,
  16 writes outstanding, backpressure on B and R, and error responses to
  record writes and SLVERR on result writes.
- The address generator's unit testbench does not drive the single-datapath
  roles. They are covered by the schedule model and the top-level tests of
  the one-datapath build, which reach N = 8,192.
- The mutation table (dv/mutants/mutants.tsv) has not been run whole on the
  RTL after the timing changes. A `make mutants` run with three rows at once
  was stopped after 32 minutes with 7 rows done (5 killed, 2 survived: row 17
  waived, row 18 proved earlier); the whole table is estimated at about 70
  minutes on the loaded machine, longer than the CI budget. The rows open
  before (21, 23 and 24) are closed: row 21 is killed by `make unit-crr`, and
  rows 23 and 24 are proved equivalent (dv/mutants/proved.tsv).
