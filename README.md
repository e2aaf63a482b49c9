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

This is not yet release 1.0. The section "Known issues" lists what stands
between main and the release: the clock of the reduced builds, the layout of
the larger units, two undecided proofs, the coverage figures and the test
failures listed there.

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
- Two single-port scratchpad banks per datapath with Hsiao SECDED per point
  and scrubbing on write-back, conflict-free merged-bank addressing, and a
  switcher whose group store and write-back FIFOs sit in RAMs. The address
  generator issues a stage read only while the switcher has room for it, so
  no write-back FIFO can overflow.
- Build parameters `NumDatapaths` (2 or 1), `CarrySupport` (1 or 0) and
  `MaxLogN` (16, or 12 for the layout build).

The interface is specified in [doc/interface.rst](doc/interface.rst), the
transform schedule and the pipelines in [doc/datapath.rst](doc/datapath.rst),
and the reviews of the plan and of later changes in
[doc/design_review.rst](doc/design_review.rst). Software takes the register
map from [sw/mk_ntt_regs.h](sw/mk_ntt_regs.h).

## Layout

| folder | contents |
|---|---|
| rtl/ | SystemVerilog sources, one module per file, the `.f` lists of the four builds, and the models of the kit's RAM macros (rtl/asap7/) |
| dv/ | reference model, testbenches, test inputs (dv/tests/cases/), proofs (dv/formal/), coverage lists (dv/coverage/), mutation table (dv/mutants/), lint waivers |
| doc/ | specification and design notes |
| sw/ | C register header |
| syn/ | constraints, layout settings, synthesis and layout results (syn/README.rst) |
| tools/ | rules and scripts for the synthesis tool, the router, the event simulator and the equivalence checker, with their versions (tools/README.rst) |

## Building and testing

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on each of the four builds (waivers with reasons in dv/lint/) |
| `make elab` | the synthesis tool reads each build whole and refuses latches, loops, undriven and multiply driven nets |
| `make test` | reference model self-check, the nine unit testbenches, the top-level tests of dv/tests/top_tests.txt on the default, one-datapath and no-carry builds under Verilator and on the default build in the event simulator, each from a random initial state, and the performance tests of dv/tests/perf_tests.txt, which check the cycle and bus targets |
| `make coverage` | line and branch coverage of rtl/ per unit and the test plan's cover points, merged from the coverage files that `make test` leaves (dv/tests/README.rst) |
| `make formal` | the CI set of proofs of dv/formal/, three at a time, each with its own time limit |
| `make mutants` | the mutation table of dv/mutants/ |
| `make top-verilator`, `make top-event`, `make perf-event` | parts of `make test` on their own |
| `make top-event-dp1`, `make top-event-nocarry` | the top-level tests on a reduced build in the event simulator |
| `make random-long` | the longer list of seeds of the random job mix (dv/tests/random_long.txt) |
| `make formal-deep`, `make formal-sim` | the proofs of dv/formal/deep.txt; the proof harnesses' properties as concurrent assertions in the event simulator |
| `make synth BUILD_SEL=default\|dp1\|nocarry\|layout`, `make synth-units` | synthesis and timing at the slow corner of a build or of each unit |
| `make pnr`, `make equiv` | layout of units of the layout build, and equivalence of each routed netlist with its RTL |
| `make gate-top`, `make gate-reset` | a top-level test on the synthesized netlist of the layout build, and its reset from unknown values |

Top-level tests that fail as known issues are listed with their reasons in
dv/tests/known_failures.txt; the runner reports them and does not count them.

CI runs `bash .ci/run`, which installs what it uses and then runs
`make lint elab test coverage formal mutants`, with lint, elab and formal
beside the tests. The tool versions and which tool runs each step are in
[tools/README.rst](tools/README.rst).

## Measured results

Only figures that a make target measured are listed. Cycle counts are at the
400 MHz clock, with the memory model's read latency at 200 cycles where the
figure says so.

| figure | target | measured | make target |
|---|---|---|---|
| NTT + INTT phases, N = 65,536 | 33,152 cycles | 33,086 | `make perf-event` (perf_ntt_65536) |
| NTT + INTT phases, N = 256 / 1,024 / 4,096 / 16,384 | 256 / 672 / 1,824 / 8,576 | 223 / 600 / 1,776 / 8,486 | `make perf-event` |
| NTT + INTT phases, N = 512 / 2,048 / 8,192 / 32,768, against 2·⌈m/4⌉·(N/16 + 48) | 480 / 1,056 / 4,480 / 16,768 | 401 / 992 / 4,386 / 16,686 | `make perf-event` |
| the same against the literal 2·(m/4)·(N/16 + 48) | 360 / 968 / 3,640 / 15,720 | missed, see known issues | `make perf-event` |
| 786,432-bit INT_MUL, doorbell to completion record, 200-cycle reads | 43,225 cycles | 41,388 | `make perf-event` (perf_mul_65536) |
| operand read bus use, one point operand, N = 65,536, 200-cycle reads | 90 % | 97.6 % | `make unit-dma` |
| operand read bus use, two point operands, N = 65,536, 200-cycle reads | 90 % | 95.5 % | `make perf-event` (perf_ntt_65536), `make unit-dma` |
| operand read bus use, two integer operands, b = 24, N = 65,536 | none given | 86.6 % | `make unit-dma` |
| result write bus use, N = 65,536 points | 90 % | 94.1 % | `make perf-event` (perf_ntt_65536) |
| worst setup slack, whole default build, ASAP7 slow corner, 2,500 ps | ≥ 0 ps | +105.3 ps (layout estimate +135 ps), RTL of commit 2eccb75; not run on the carry-resolution change of dba50a0 | `make synth BUILD_SEL=default` |
| worst setup slack, layout build | ≥ 0 ps | +70.5 ps (layout estimate +37 ps), RTL of commit dba50a0 (−98.8 ps on 2eccb75, −17.5 ps on d620091) | `make synth BUILD_SEL=layout` |
| worst setup slack, one-datapath and no-carry builds | ≥ 0 ps | −140.9 / −235.8 ps, measured before the third round of timing fixes and not run again since | `make synth BUILD_SEL=dp1`, `nocarry` |
| worst setup slack of each unit on its own | ≥ 0 ps | +10.8 ps (mk_crr) to +634.9 ps (mk_spm), every unit met (syn/README.rst) | `make synth-unit-<unit>` |
| units laid out at 2,500 ps, every net routed, no DRC, WC and BC corners | every unit | 6 of 10 units laid out (mk_agu, mk_jobq, mk_seq, mk_mulmod, mk_crr, mk_spm), every net routed and no DRC; mk_spm misses hold (−83.4 ps at WC, −48.1 ps at BC); four of the six are from RTL before the third round (syn/README.rst) | `make pnr` |
| routed netlists equal to their RTL | every laid-out unit | the six laid-out units proved equal | `make equiv` |
| top-level test and reset from X on the synthesized layout build | pass | pass, on the layout build's netlist of commit dba50a0 (and of 2eccb75 and d620091) | `make gate-top`, `make gate-reset` |
| line and branch coverage of rtl/ | 90 % / 90 % | 99.4 % / 98.9 % over rtl/, every unit at 90 % or more (lowest: the register FIFO's branches, 90.0 %), with the exclusions of dv/coverage/exclusions.txt | `make coverage` |
| cover points of the test plan | all hit | 148 of 168 hit; the 20 missed are in dv/coverage/known_issues.txt | `make coverage` |
| mutation table, 30 rows | every survivor killed, proved or waived (two waivers at most) | not run whole on the final RTL: of the 19 rows run on it, 15 killed, 1 waived (17), 3 proved (23, 24, 32) | `make mutants` |

## Proofs

The proofs and their harnesses are described in
[dv/formal/README.rst](dv/formal/README.rst). `make formal` (in CI) runs the
first group below, `make formal-deep` the second. An induction proof holds
for every reachable state; a bounded proof holds for the stated number of
cycles from reset. Times are wall-clock with two proofs at once on a shared
machine (load average 30 to 60). On the final RTL every proof of the CI set
passed: nine in one `make formal` run, and `agu_n4096_ind` (185 s) and
`swr_counts_ind` (199 s) run again on their own after they reached the
15-minute limit of that run under a load of 30; their limit is now 30
minutes.

| proof | property | size | engine | depth | last result |
|---|---|---|---|---|---|
| agu_n16_full | address generator: every bank address read once per stage pass, no bank read and written in one cycle, store reads of points 0 to N − 1 in order | N = 16 | abc pdr | unbounded | PASS, 90 s |
| agu_n16_ind to agu_n4096_ind | the same | N = 16, 64, 256, 512 (radix-2 last stage), 2,048 (radix-8 last stage), 4,096 | smtbmc yices | induction, k = 2 | PASS, 16 to 200 s each |
| backlog_n512, backlog_n4096 | write-back: stage reads only with room, at most 32 words waiting in a switcher's bank FIFOs, no FIFO overflow, with free twiddle stalls and aborts | N = 512, 4,096 | smtbmc | induction, k = 12 | PASS, 108 to 143 s each |
| jobq_bmc16 | job queues: one completion per accepted descriptor, in order per queue, across aborts and DMA errors | four queues, rings of up to 4 entries | smtbmc yices | 16 cycles | PASS, 34 s; the first completion needs 20 cycles, so this checks the hand-over to the sequencer only |
| swr_counts_ind | switcher: word count conserved, no write-back to the bank being read | every mode | smtbmc yices | induction, k = 4 | PASS, 193 s |
| agu_n64_full | address generator, as above, with a read bitmap | N = 64 | abc pdr | unbounded | PASS, 1,370 s, before the write-back model was changed; not rerun |
| agu_n64_bmc40, agu_n64_cover40 | as above, with the backlog bound of 4; reachability of a whole stage and store pass | N = 64 | smtbmc bitwuzla | 40 cycles | PASS, 717 s; both passes reached, at cycles 29 and 9 |
| jobq_bmc24 | job queues, as above | as above | smtbmc yices | 24 cycles | TIMEOUT at 1,501 s with cycles 0 to 22 clean |
| jobq_cover24 | reachability of a first completion, a retired job and a second record of an aborted queue | as above | smtbmc yices | 24 cycles | PASS, 145 s: reached at cycles 20, 22 and 23 |
| jobq_ind | job queues, as above | as above | smtbmc bitwuzla | induction, k = 2 | undecided: stopped after 12 minutes (yices at k = 4 and 2 stopped after 10 and 8) |
| swr_ind_fifo32 | switcher: every location written back exactly once | every mode, 32-entry bank FIFOs | smtbmc yices | induction, k = 2 | undecided: timeout at 900 s (also at k = 4) |

## Known issues

What stands between main and release 1.0 is marked (release).

- (release) 400 MHz is met in synthesis at the slow corner by the whole
  layout build on the final RTL (+70.5 ps, `make synth BUILD_SEL=layout`,
  commit dba50a0) and by the default build one commit earlier (+105.3 ps,
  2eccb75). The default build has not been synthesized on dba50a0, which
  takes the split mask off carry resolution's low add. The one-datapath and
  no-carry builds were last synthesized before the third round of timing
  fixes (−140.9 and −235.8 ps).
- (release) Only six units have been laid out (`make pnr`). `mk_spm` misses
  hold after layout by 83 ps at WC and 48 ps at BC, because the flow's hold
  repair stops at its buffer limit on its 3,137 input bits. `mk_agu`,
  `mk_jobq`, `mk_seq` and `mk_crr` pass on RTL from before the third round
  of timing fixes and have not been laid out again. `mk_bu`, `mk_swr`,
  `mk_dma`, `mk_twg` and the whole engine have not been laid out: the larger
  ones take more than an hour each on this machine. The gate-level
  test and reset check (`make gate-top`, `make gate-reset`) pass on the
  layout build's netlist of the final RTL (commit dba50a0).
- (release) Two proofs are undecided (`make formal-deep`): the induction
  proof of the job queues and the per-location induction proof of the
  switcher. The queue proof in CI holds for 16 cycles, which is before the
  first completion (cycle 20). The 24-cycle proof outside CI timed out after
  25 minutes with cycles 0 to 22 clean, so the queue ordering is proved for
  23 cycles from reset only. The switcher's CI proof covers the word count
  only. Both properties are checked in the event simulator
  (`make formal-sim`).
- Twenty cover points of the test plan are missed and listed with their
  reasons in dv/coverage/known_issues.txt: jobs at N = 65,536 and most job
  types at 16,384 and 32,768 (these sizes run in the performance list, in
  the event simulator, which counts no coverage), an abort during the record
  write, 16 writes outstanding, backpressure on B and R, and queue weights 5
  and 11 (`make coverage`).
- The random job mix runs seeds 1 to 3 in CI. Of the longer list
  (`make random-long`, seeds 4 to 33), seeds 4 to 13 were run before the
  latest DMA and abort fixes and seed 13 then failed on the switcher's
  assertion `LastEndsGroup`; the list has not been run whole since the
  fixes.
- CI has not been timed whole on a quiet machine. On this machine under the
  load of other runs, lint, elab, test and coverage took about 40 minutes,
  so CI is expected to take longer than the 30 minutes aimed at.
- The mutation table (`make mutants`, 30 rows, dv/mutants/) has not been
  run whole on the final RTL. The rows run on it so far were killed (1, 2,
  3, 5, 7, 12, 13, 16, 20, 21, 26, 30, 31, 33, 34), waived (17) or proved
  equivalent (23, 24, 32). Rows 6, 8 to 11, 14, 15, 18, 22, 25 and 28 have
  not run on it. The equivalence proofs of rows 18, 22 and 25 in
  dv/mutants/proved.tsv date from before the RTL changes of this round and
  have not been run again, and `make mutants` does not rerun them. Row 3
  had been relocated onto a new line with the same text (an abort clear
  added beside its reset clear), where it survived; it is back on the line
  it was drawn on, where it is killed.
- The mixed-radix cycle figure read literally, 2·log16 N·(N/16 + 48) with
  log16 N = m/4, is below the time needed to stream N points through a stage
  at 16 points per cycle (at N = 32,768 it allows 15,720 cycles for 16,384
  cycles of streaming), so it cannot be met. The design is built to
  2·⌈m/4⌉·(N/16 + 48), which it meets at every N (`make perf-event`).
- Two register arrays over 4,096 bits are not behind the RAM wrappers,
  because every cycle reads all of their entries at once, which no macro
  port can do: the lane windows of the two unpackers of the DMA (16,384 bits
  each), written as packed registers. The synthesis logs of the units show
  no inferred memory over the flow's limit of 4,096 bits. The switcher's
  group store uses sixteen 32 × 64 RAMs per switcher, a size the kit does
  not have, so layout would place them on 64 × 64 register files with half
  of each unused. Synthesis does not time paths into and out of the RAM
  wrappers.
- Found by review or by reading the code, without a failing test yet:
  - a store pass that has issued all its reads and is ended at once by a
    write error could give the next integer job a late scratchpad word
    within about three cycles;
  - the DMA's point packer counts on exactly four cycles from its ready to
    the point word (the address generator's read register and three cycles
    of scratchpad); a register added on that path would bring back an
    overflow;
  - the load address generator's `Ld0Hold`/`Ld1Hold` checks expect a load
    word to stay offered until an abort, while the DMA withdraws it when it
    stops on an error during a twisted load (not seen in any run);
  - a `CQ_HEAD` written past the tail with a job in flight trips the
    assertion `InflightWithinReservation` instead of being ignored;
  - no test aborts a job in its store while a job of another queue waits on
    its result range (design review row R16), and the one-cycle wait of a
    job entering the job table before its hazard flags are used has no
    directed test;
  - the random job mix never chains one job's result into another's
    operand, and `abort_inverse` places its abort in the inverse phase by the
    forward phase's cycle count, as no port shows the phase.
