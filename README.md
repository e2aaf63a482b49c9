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

Release 1.0 is commit 1e056b7. Every feature of 1.0 is in its RTL, and its
sign-off runs were made on it. The address generator's checks at N = 64 are
proved on it by induction in `agu_n64_ind` and `backlog_n64` (section
"Proofs"). Since then main runs large jobs: every job type at
2^(MaxLogN+1) and 2^(MaxLogN+2) points, as four-step transforms through a
scratch area in memory that the descriptor names (doc/interface.rst,
section "Large jobs"). On commit 9f5000f most signals between the units
that are laid out apart were moved onto registers at their senders, with
split budgets for the few that stay selects (syn/README.rst, section "Unit
borders"). The load control's plan and burst outputs (commit 40e446f) and
the switcher's write port (commit 4dcf899) followed, and two groups still
leave logic (Known issues). The section "Known issues" marks what stands
between main and release 1.1, which adds large jobs, with (1.1). Each
figure under "Measured results" names the commit whose RTL it was taken on.

```
   AXI4-Lite ──► mk_jobq ─► mk_fstep ─► mk_seq ──passes──► mk_agu[0], mk_agu[1]
                   │  ▲                    │                      │
              rings│  │records             │ loads, stores        │ addresses, modes, tags
                   ▼  │                    ▼                      ▼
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
- Large jobs of every type at N = 2^17 and 2^18 (2^13 and 2^14 in the layout
  build): the step expander `mk_fstep` turns each into cross, reorder and
  carry passes, which the sequencer runs in chunks of up to 16,384 points
  through datapath 0 and both scratchpads, and two or four sub-jobs of
  2^MaxLogN points. An `INT_MUL` at 2^18 takes two operands of up to 131,072
  digits of up to 23 bits.
- Merged-operand radix-16 butterfly with radix-2, -4 and -8 modes, sixteen
  pipelined Goldilocks multipliers per datapath, on-the-fly twiddles from a
  64-entry and a 128-entry table.
- Two single-port scratchpad banks per datapath with Hsiao SECDED per point
  and scrubbing on write-back, conflict-free merged-bank addressing, and a
  switcher whose group store and write-back FIFOs sit in RAMs. The address
  generator issues a stage read only while the switcher has room for it, so
  no write-back FIFO can overflow.
- Build parameters `NumDatapaths` (2 or 1), `CarrySupport` (1 or 0) and
  `MaxLogN` (16, or 12 for the layout build).

The interface is specified in [doc/interface.rst](doc/interface.rst), the
transform schedule and the pipelines in [doc/datapath.rst](doc/datapath.rst),
the step expander of large jobs in [doc/fstep.rst](doc/fstep.rst), and the reviews of the plan and of later
changes in [doc/design_review.rst](doc/design_review.rst). Software takes the register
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
| `make lint` | Verilator -Wall and slang on each of the four builds and on the step expander mk_fstep alone (waivers with reasons in dv/lint/) |
| `make elab` | the synthesis tool reads each build whole and refuses latches, loops, undriven and multiply driven nets |
| `make test` | reference model self-check, the quick run of the four-step schedule model, the ten unit testbenches, the top-level tests of dv/tests/top_tests.txt on the default, one-datapath and no-carry builds in the event simulator, the large-job list of dv/tests/fstep_tests.txt on the layout build in the event simulator, the same tests under Verilator for coverage (the whole list on the default build, dv/tests/reduced_tests.txt on the two reduced builds, which reaches the code only they have, and the large-job list on the layout build), each from a random initial state, and the performance tests of dv/tests/perf_tests.txt, which check the cycle and bus targets. One job of each type at N = 16,384, 32,768 and 65,536 (dv/tests/large_tests.txt) runs under Verilator on the default build so that coverage counts it, and the performance tests of that list run only there |
| `make coverage` | line and branch coverage of rtl/ per unit and the test plan's cover points, merged from the coverage files that `make test` leaves (dv/tests/README.rst) |
| `make formal` | the CI set of proofs of dv/formal/, three at a time, each with its own time limit |
| `make mutants` | the mutation table of dv/mutants/ |
| `make top-verilator`, `make top-event`, `make perf-event` | parts of `make test` on their own; `make top-verilator-dp1 TOP_TESTS="$(cat dv/tests/top_tests.txt)"` runs the whole list on a reduced build under Verilator |
| `make top-event-dp1`, `make top-event-nocarry` | the top-level tests on a reduced build in the event simulator, or those named in `TOP_TESTS` |
| `make unit-spm-macros`, `make unit-dma-macros`, `make top-event-macros` | the scratchpad's and the DMA's unit tests, and the top-level tests of the layout build, on the simulation models of the RAM macros |
| `make unit-dma-layout` | the DMA's unit test at the layout build's MaxLogN of 12, outside CI |
| `make random-long` | the longer list (dv/tests/random_long.txt): seeds of the random, chained and stress job mixes, the compute-phase abort sweep, the abort sweeps over the store and the longer store backpressure tests, and the full register, ring and round robin tests |
| `make top-event-fstep`, `make perf-large` | the top-level tests of large jobs on the layout build (dv/tests/fstep_tests.txt), and the performance tests of large jobs at 2^18 points on the default build (dv/tests/perf_large_tests.txt), which report cycles and bus use beside the plan's estimate |
| `make fstep-model` | the four-step chunk schedule model: every large job type against direct results at N1 = 256 and at 4,096 with chunks of N1 and of N1/4, and the cycle model of its passes (doc/datapath.rst, section "Four-step transforms"), in about a minute. `make test` runs its quick form (`make fstep-model-quick`, N1 = 256 only, a few seconds) |
| `make edge-long` | the arithmetic edge tests at every N from 256 to 65,536 (dv/tests/edge_long.txt) |
| `make random-long-dp1`, `make random-long-nocarry`, `make edge-long-dp1`, `make edge-long-nocarry` | the same two lists on a reduced build |
| `make formal-deep`, `make formal-sim` | the proofs of dv/formal/deep.txt; the proof harnesses' properties as concurrent assertions in the event simulator |
| `make synth BUILD_SEL=default\|dp1\|nocarry\|layout`, `make synth-flat BUILD_SEL=...`, `make synth-units` | synthesis and timing at the slow corner of a build with its laid-out units kept apart, of a build flat, or of each unit alone |
| `make unit-borders BUILD_SEL=...` | logic depth of every signal between units, from the netlist of `make synth` |
| `make pnr`, `make equiv` | layout of units of the layout build, and equivalence of each routed netlist with its RTL |
| `make gate-top`, `make gate-reset` | a top-level test on the synthesized netlist of the layout build, and its reset from unknown values |

Top-level tests that fail as known issues are listed with their reasons in
dv/tests/known_failures.txt; the runner reports them and does not count them.
A check of a unit testbench can be listed there too, as
`TARGET:CHECK`, and that testbench then reports it as a known failure. At
present the list is empty.

CI runs `bash .ci/run`, which installs what it uses and then runs
`make lint elab test coverage formal mutants`, with lint, elab and formal
beside the tests, and prints the time of each target. The tool versions and
which tool runs each step are in [tools/README.rst](tools/README.rst).

## Measured results

Only figures that a make target measured are listed. Release 1.0's
sign-off runs were made on the RTL of commit 1e056b7, before large jobs were
connected; the rows of large jobs and of the connected engine name their own
commits. The cycle figures of ordinary jobs were measured on the RTL of
commit 4dcf899, the performance tests up to N = 8,192 in the event simulator
(`make perf-event`) and those at 16,384 to 65,536 under Verilator, as `make
test` runs them. Before the registered unit borders (commit 3fb3489) they
were 224, 1,777 and 33,087 cycles at N = 256, 4,096 and 65,536, and the
multiply took 41,400 cycles in the event simulator. The bus figures,
coverage, the mutation run and CI are from a `.ci/run` on a clean clone of
commit 28dee20, and the large-job figures from `make perf-large` on the same
commit. None of these was repeated after 40e446f and 4dcf899 changed the
load control, the switcher, the scratchpad, the address generator and the
route of datapath 0. Cycle counts are at the 400 MHz clock, with the memory
model's read latency at 200 cycles where the figure says so. Synthesis and
layout figures name the commit whose RTL they were run on; syn/README.rst
has the details.

The NTT + INTT phase figures are counted inside the engine, where the ports do
not show them. The testbench counts the cycles of the sequencer's compute
phase for one `POLY_CYCLIC` job, from its first cycle, once both operands are
loaded, to the cycle in which the address generator reports the last inverse
pass done, after its last point is written back. Read bus use is R beats per
cycle from the first operand AR handshake to the last operand R beat, so it
includes one read latency, and write bus use is W beats per cycle from the
first result AW handshake to the last result W beat. Each bus row gives where
its operands or result start within their 64-byte lines. In `perf_ntt_65536`
the memory model's write-response latency is its default of 0 cycles with up
to 3 cycles of random delay.

| figure | target | measured | make target |
|---|---|---|---|
| NTT + INTT phases, N = 65,536 | 33,152 cycles | 33,111 on 4dcf899 | `make test` (perf_ntt_65536) |
| NTT + INTT phases, N = 256 / 4,096 | 256 / 1,824 | 236 / 1,795 on 4dcf899 | `make perf-event` |
| NTT + INTT phases, N = 512 / 1,024 / 2,048 / 8,192 / 16,384 / 32,768, the last stage counted as one stage at its radix, 2·⌈m/4⌉·(N/16 + 48) | 480 / 672 / 1,056 / 4,480 / 8,576 / 16,768 | 420 / 619 / 1,011 / 4,411 / 8,511 / 16,711 on 4dcf899 | `make perf-event` |
| the same against the formula read literally, 2·(m/4)·(N/16 + 48) | 360 / 560 / 968 / 3,640 / 7,504 / 15,720 | missed at every mixed-radix size, see known issues | `make perf-event` |
| 786,432-bit INT_MUL, doorbell to completion record, 200-cycle reads | 43,225 cycles | 41,390 on 4dcf899 (41,379 on 28dee20, 41,425 on 9f5000f, before the unpacker's carry register, and 41,391 on 1e056b7) | `make test` (perf_mul_65536) |
| operand read bus use, one point operand, N = 65,536, 200-cycle reads | 90 % | 97.6 % on 28dee20 at each point offset from 0 to 56 bytes into its first line (97.4 % in operand bytes per bus byte off the line grid); on 9f5000f, before the unpacker's carry register, 88.5 % at 8, 24, 40 and 56 bytes | `make unit-dma` |
| operand read bus use, two point operands, N = 65,536, 200-cycle reads | 90 % | 97.8 % on 28dee20, A 8 and B 56 bytes into their lines in both tests (94.8 % on 9f5000f) | `make test` (perf_ntt_65536), `make unit-dma` |
| operand read bus use, two integer operands, b = 24, N = 65,536 | none given | 87.3 % on 28dee20, A on the line grid and B 5 bytes into its line (86.3 % on 9f5000f) | `make unit-dma` |
| result write bus use, N = 65,536 points | 90 % | on 28dee20, 100.0 %, result 48 bytes into its line (perf_ntt_65536), and 100.0 % for a point store on the line grid with 100-cycle write responses (`make unit-dma`) | `make test` (perf_ntt_65536), `make unit-dma` |
| large jobs at 2^18, default build, first read to last write response, 200-cycle reads | none given (the plan's estimate for the multiply: about 345,000 cycles) | `INT_MUL` of two 1,179,648-bit operands 351,097 (all-ones at b = 23: 351,294), `POLY_NEGACYCLIC` 332,107, `NTT_FWD` 212,255, `NTT_INV` 216,831, RTL of 28dee20 (on 9f5000f, before the unpacker's carry register, the same but `POLY_NEGACYCLIC` 335,520; on aa857c8, before the registered unit borders, 350,968, 351,165, 335,024, 212,158 and 216,727) | `make perf-large` |
| worst setup slack, whole default build, ASAP7 slow corner, 2,500 ps | ≥ 0 ps | +102.0 ps (layout estimate +20 ps), commit 1e056b7 | `make synth BUILD_SEL=default`, flat (now `make synth-flat`) |
| worst setup slack, whole layout build (N ≤ 4,096) | ≥ 0 ps | +38.5 ps (layout estimate +7 ps), commit 1e056b7 | `make synth BUILD_SEL=layout`, flat (now `make synth-flat`) |
| worst setup slack, one-datapath and no-carry builds | ≥ 0 ps | one-datapath +62.2 ps (layout estimate +9 ps), no-carry +143.6 ps (layout estimate +6 ps), commit 1e056b7 | `make synth BUILD_SEL=dp1`, `nocarry`, flat (now `make synth-flat`) |
| worst setup slack, whole builds with the registered unit borders, units kept apart | ≥ 0 ps in every build on one commit | missed: on the RTL of 9f5000f with the exception list of 73f80af, layout −4.6 ps, default −154.1 ps, one-datapath +4.2 ps, no-carry −19.7 ps with ideal clocks, each miss inside the sequencer and none between units; by the layout estimate −132.2 to −155.1 ps on two exceptions (store select, store command). The layout build met by +97.0 ps with the exception list of 9f5000f. See known issues | `make synth BUILD_SEL=<build>` |
| worst setup slack of each unit on its own | ≥ 0 ps | against the registered-border budgets, on 73f80af: `mk_bu`, `mk_mulmod`, `mk_twg` and `mk_dma_unpack` meet; eight units miss by 0.5 to 140.3 ps on registered outputs whose port driver synthesis leaves to layout (their estimates meet); `mk_swr` (−1,292.5 ps), `mk_dma_rd` (−351.7 ps) and `mk_dma_issue` (−268.5 ps) miss on border logic (syn/README.rst, section "Builds from units built alone") | `make synth-units` |
| units of the layout build laid out at 2,500 ps: every net routed, no DRC, no negative setup or hold slack at WC and BC | every unit | all 13 runs of release 1.0 meet every check, nine units and the DMA's four sub-units, each on the commit that syn/README.rst gives for it (section Unit results); the whole engine and the DMA's own top were not laid out | `make pnr-unit-<unit>` |
| units laid out again on the RTL of large jobs and of the border registers, 2,500 ps, every net routed, no DRC, no negative setup or hold at WC and BC, and proved equal | every changed unit | met by every unit on its RTL of that time, before the registered unit borders: `mk_swr`, `mk_bu`, `mk_twg`, `mk_spm`, `mk_mulmod` on f19a332, `mk_crr` and `mk_dma_wr` on c0cd792, `mk_seq`, `mk_jobq`, `mk_fstep` and `mk_dma_rd` on a47195c, `mk_agu`, `mk_dma_issue` and `mk_dma_unpack` on aa857c8 (syn/README.rst, sections "Units changed for large jobs" and "Units changed for the border registers") | `make pnr-unit-<unit>`, `make equiv-unit-<unit>` |
| units laid out again on the hold budgets (unit outputs held 100 ps after the clock edge), 2,500 ps, every net routed, no DRC, no negative setup or hold at WC and BC, and proved equal | every unit | all 14 runs routed with no DRC, hold met at WC and BC, and proved equal, on the RTL of 9f5000f (the job queue's on ab10276, the unpacker's on 836c0d6); ten meet setup, and `mk_dma_issue` (−68.7 ps), `mk_dma_rd` (−359.2 ps), `mk_swr` (−1,282.5 ps, and −1,054.7 ps at BC) and `mk_twg` (−46.9 ps) miss setup at WC. The switcher, the scratchpad, the address generator and the load control, laid out again after 40e446f and 4dcf899 changed them, meet setup and hold and are proved equal (tables below, known issues) | `make pnr-unit-<unit>`, `make equiv-unit-<unit>` |
| routed netlists equal to their RTL | every laid-out unit | all 14 layouts on the hold budgets and the six later layouts proved equal; mk_twg by parts, because its flat proof had no answer: its synthesized netlist keeps four submodules, proved in six proofs of its modules with a cover check, and its routed netlist against that netlist (syn/README.rst, section Equivalence) | `make equiv-unit-<unit>` (`equiv-syn-unit-<unit>`, `equiv-route-unit-<unit>`) |
| top-level test and reset from X on the synthesized layout build | pass | not run on the registered unit borders; passed on the netlist of `make synth BUILD_SEL=layout` of commit aa857c8, with the units kept apart (`gate-top`: 21 checks in 57 s on eight simulator threads; `gate-reset` passes); likewise on the flat netlist of 1e056b7 | `make gate-top`, `make gate-reset` |
| line and branch coverage of rtl/ | 90 % / 90 % | 98.4 % (2,209 of 2,246) / 98.8 % (1,358 of 1,374), every unit at 90 % or more (lowest: the lines of `mk_twg`, 92.9 %, and the branches of the two FIFOs, 90.0 %), with the exclusions of dv/coverage/exclusions.txt, on the data of the `.ci/run` of commit 28dee20; 99.3 % / 99.2 % on 1e056b7 | `make coverage` |
| cover points of the test plan | all hit | 183 of 183 hit on the same data, among them every large job type at both sizes; 166 of 166 on 1e056b7 | `make coverage` |
| mutation table, 45 rows | every survivor killed, proved or waived (two waivers at most) | run whole in a `.ci/run` on a clean clone of 28dee20, eight rows at once, in 813 s: 35 killed, 8 survivors proved equivalent (18, 23, 24, 25, 32, 39, 46, 58), 2 waived (17, 55); rows 23, 25 and 58, whose units changed, were proved again on the new RTL (dv/mutants/README.rst). Rows 12 and 13 were moved with their lines in the switcher (96069c3) and have not been run at their new lines | `make mutants` |
| CI, `bash .ci/run` on a clean clone with an empty HOME | half an hour aimed at | passed in 1,883 s on commit 28dee20 (test 1,064 s, formal 23 of 23 in 945 s beside it, mutants 813 s), with the long test lists running beside it | `.ci/run` |

Layout of each unit of the layout build on the hold budgets (`make
pnr-unit-<unit>`, then `make equiv-unit-<unit>`), at 2,500 ps at the WC and
BC corners, with the constraints of commit 753fe54 and the layout settings
of the commit given. Every row has every net routed, no DRC violation, hold
met at both corners and a passing equivalence proof. The DMA is laid out
as its four sub-units, the read path, the write path with the point packer,
and one of its two alike load controls and unpackers (syn/README.rst,
section The DMA). The release 1.0 layouts and each later round are in
syn/README.rst, but for the runs on eb1fc17 and 9d9c184 below.

| unit | commit | cells (macros) | area (um²) | setup WC / BC (ps) | hold WC / BC (ps) | equivalence |
|---|---|---|---|---|---|---|
| mk_agu | 2a0daa9 | 25,000 | 3,146 | +101.1 / +273.6 | +42.3 / +25.5 | proved |
| mk_jobq | ab10276 | 17,005 | 2,328 | +133.3 / +287.0 | +44.6 / +33.9 | proved |
| mk_seq | 2a0daa9 | 28,303 | 3,903 | +97.4 / +272.7 | +43.3 / +33.6 | proved |
| mk_fstep | 2a0daa9 | 19,204 | 2,640 | +141.3 / +291.6 | +35.4 / +31.8 | proved |
| mk_mulmod | 2a0daa9 | 18,564 | 2,428 | +149.3 / +277.1 | +54.5 / +22.1 | proved |
| mk_crr | 753fe54 | 64,335 (12) | 9,688 | +124.0 / +311.6 | +65.3 / +17.8 | proved |
| mk_spm | 753fe54 | 56,016 (36) | 19,078 | +100.5 / +323.2 | +70.7 / +20.9 | proved |
| mk_swr | 753fe54 | 47,448 (80) | 13,934 | −1,282.5 / −1,054.7 | +84.6 / +33.5 | proved |
| mk_bu | 753fe54 | 133,234 | 18,808 | +153.7 / +354.6 | +45.3 / +18.8 | proved |
| mk_twg | f8267ed | 585,648 (62) | 84,107 | −46.9 / +419.4 | +9.9 / +3.9 | proved, by parts |
| mk_dma_rd | 2a0daa9 | 32,046 (96) | 25,711 | −359.2 / +192.0 | +78.5 / +24.1 | proved |
| mk_dma_wr | 753fe54 | 50,298 (36) | 9,755 | +71.9 / +291.8 | +70.1 / +14.6 | proved |
| mk_dma_issue | 753fe54 | 7,181 | 1,036 | −68.7 / +160.9 | +28.8 / +30.2 | proved |
| mk_dma_unpack | 836c0d6 | 133,183 | 17,835 | +126.9 / +315.5 | +70.3 / +29.8 | proved |

After 40e446f and 4dcf899 changed their RTL, the switcher, the scratchpad
and the address generator were laid out again on eb1fc17 and the load
control on 9d9c184, with the same constraints. The RTL of these units in
4dcf899 is that of those commits, but for a comment in the scratchpad. The
route of datapath 0 and the second address generator (`mk_agu` with
`Index` = 1) were laid out for the first time on bdeff54 (syn/README.rst,
section "The route and the second address generator"). That was before
4dcf899 gave stage reads their extra cycle in the route and the address
generator, so neither has been laid out on the RTL of 4dcf899. Every run
below has hold met at both corners and a passing equivalence proof. The DRC
count is given where it was recorded, and the area of the runs on eb1fc17
and 9d9c184 was not recorded.

| unit | commit | cells (macros) | area (um²) | setup WC / BC (ps) | hold WC / BC (ps) | DRC violations | equivalence |
|---|---|---|---|---|---|---|---|
| mk_swr | eb1fc17 | 49,271 (80) | not recorded | +79.7 / +409.8 | +79.8 / +26.1 | 0 | proved |
| mk_spm | eb1fc17 | 55,085 (36) | not recorded | +100.1 / +316.4 | +61.2 / +21.1 | not recorded | proved |
| mk_agu | eb1fc17 | 24,033 | not recorded | +109.5 / +275.9 | +39.3 / +26.0 | not recorded | proved |
| mk_dma_issue | 9d9c184 | 7,261 | not recorded | +114.8 / +255.0 | +30.8 / +26.1 | 0 | proved |
| mk_dp_route | bdeff54 | 63,436 | 6,303 | +44.2 / +213.4 | +55.9 / +46.6 | 0 | proved |
| mk_agu (`Index` = 1) | bdeff54 | 24,010 | 3,095 | +109.9 / +275.3 | +45.5 / +26.0 | not recorded | proved |

## Proofs

The proofs and their harnesses are described in
[dv/formal/README.rst](dv/formal/README.rst). `make formal` (in CI) runs the
first group below, `make formal-deep` the second. An induction proof holds
for every reachable state; a bounded proof holds for the stated number of
cycles from reset. The times in the table are wall-clock with two proofs at
once on a loaded machine (load average 30 to 60). In the run of `.ci/run` on
commit c0b0277, the fourteen proofs of the CI set passed in 1,342 s, three
at a time beside the tests, and in the run on commit d68be14 the twenty of
the present set passed in 895 s, beside the tests and other work. In the run on
commit b6075a8, whose RTL has the registered unit borders, the 23 proofs of
the CI set passed in 1,186 s; their harnesses follow the new port timing
(dv/formal/README.rst). `make formal-deep` was not run on the merged RTL. The
deep proofs of the job queue and the step expander, `seq_bmc17`,
`seq_dp1_bmc17`, `seq_cover16`, `agu_chunk_cover28` and `agu_n64_cover40`
passed on the branch of their own unit's change, before the branches were
merged. The deep
proofs of this round ran on 0e270a5 and on bcb8988, three at a time beside
other work (load average 10 to 30). The address generator and the DMA of
0e270a5 are older than those of bcb8988, so its results are given for the
step expander and the sequencer only. `agu_n64_full` was not run again.

The proofs of the address generator, the backlog and the switcher in the
first group ran again on 840a82f, whose RTL of these units is that of
4dcf899, through SymbiYosys alone, three at a time under a load average of
about 9. The other proofs of the first group read none of the units that
4dcf899 changed and were not run again. The deep proofs of the address
generator (`agu_n64_full`, `agu_n64_bmc40`, `agu_n64_cover40` and
`agu_chunk_cover28`) have not been run on the RTL of 4dcf899.

The harnesses of the address generator, the backlog and the switcher state
their checks as clocked assertions, which the proof tool checks one cycle
late, so in their induction proofs the first cycle of the step is
unconstrained and a stated k works as k − 1. The queue harness uses
immediate assertions, so its k = 1 is exact. The switcher proofs assume that
no bank FIFO is written when full, which the backlog proofs show.

| proof | property | size | engine | depth | last result |
|---|---|---|---|---|---|
| agu_n16_full | address generator: every bank address read once per stage pass, no bank read and written in one cycle, store reads of points 0 to N − 1 in order | N = 16 | abc pdr | unbounded | PASS, 66 s, on 840a82f |
| agu_n16_ind to agu_n4096_ind | the same | N = 16, 64, 256, 512 (radix-2 last stage), 2,048 (radix-8 last stage), 4,096 | smtbmc yices | induction, k = 2 | PASS, 11 to 93 s each, on 840a82f |
| backlog_n64 | address generator, as above, with the backlog bound of 4 words in its write-back model, the bound that agu_n64_full states | N = 64 | smtbmc bitwuzla | induction, k = 2 | PASS, 12 s, on 840a82f; 3 s on 1e056b7 and on bfacc8d (agu_n64_ind 2 s and 3 s), and 14 s in `make formal` on bfacc8d, whose 20 proofs passed in 385 s |
| backlog_n512, backlog_n4096 | write-back: stage reads only with room, at most 32 words waiting in a switcher's bank FIFOs, no FIFO overflow, with free twiddle stalls and aborts | N = 512, 4,096 | smtbmc | induction, k = 12 | PASS, 50 s and 54 s, on 840a82f |
| jobq_bmc16 | job queues: one completion per accepted descriptor, in order per queue, across aborts and DMA errors | four queues, rings of up to 4 entries | smtbmc yices | 16 cycles | PASS, 28 s; the first completion needs 20 cycles, so this checks the hand-over to the sequencer only |
| jobq_ind | job queues, as above | as above | smtbmc bitwuzla | induction, k = 1 | PASS, 159 s |
| jobq_cover24 | reachability of a second completion of every queue, a second record of an aborted queue, a retired job, and completions after a descriptor and a record error | as above | smtbmc yices | 24 cycles | PASS, 123 s: reached at cycles 20 to 23 |
| swr_counts_ind | switcher: word count conserved, no write-back to the bank being read | every mode | smtbmc yices | induction, k = 4 | PASS, 28 s, on 840a82f |
| swr_ind_fifo32 | switcher: every location written back exactly once | every mode, 32-entry bank FIFOs | smtbmc bitwuzla | induction, k = 2 | PASS, 100 s, on 840a82f |
| agu_chunk_ind, agu_chunk_gen1_ind | address generator, chunk passes of large jobs on either generator: a chunk load writes every location of its chunk once and tags word k with row k, a chunk store reads every location once in the order of its pass, no bank read and written in one cycle | log_n = 12 (chunks of 256 words), every chunk pass, N2 = 2 and 4 | smtbmc bitwuzla | induction, k = 2 | PASS, 54 s and 55 s, on 840a82f (35 s and 56 s on 6d74f0c, 865 s and 891 s in the CI run of fa2ff35 under a load average of about 35) |
| fstep_bmc10 | step expander: items, steps and records against the step table, one record per job in order, first error wins, aborts retire the steps | `MaxLogN` = 12, free environment | abc bmc3 | 10 cycles | PASS, 70 s, on c8d5cf7, and in the CI run of fa2ff35; the first step goes out at cycle 8, so no large job completes within the bound |
| fstep_ports_full | step expander: abort of the sequencer's queue only while a large job's steps are there, records held until taken, never more than JobSlots items in the sequencer | `MaxLogN` = 12, free environment | abc pdr | unbounded | PASS, 43 s, on c8d5cf7, and in the CI run of fa2ff35 |
| fstep_cover12 | reachability of a step, a failed job's record, records in consecutive cycles and the unit's own abort | `MaxLogN` = 12, free environment | smtbmc yices | 12 cycles | PASS, 24 s, on c8d5cf7, and in the CI run of fa2ff35 |
| seq_chunk_quiet_full | the sequencer's chunk engine, alone under free inputs: idle, with no request, pulse, or load or store abort, from reset up to its first start | `MaxLogN` = 8 | abc pdr | unbounded | PASS, 2 s, on 3701498 |
| seq_offers_full, seq_dp1_offers_full | sequencer: a pass offer not taken stays the same, and every offer is a legal pass, for ordinary jobs, with the chunk engine replaced by a free stand-in (dv/formal/seq/chunk_free.sv, read by these two proofs alone) that keeps only the rule of seq_chunk_quiet_full | `MaxLogN` = 8, two datapaths and one | abc pdr | unbounded | PASS on 3701498, 61 s and 44 s in `make formal` (25 s each alone); undecided at 3,000 s on bcb8988 with the whole chunk engine in place |
| agu_n64_full | address generator, as above, with a read bitmap and the backlog bound of 4 | N = 64 | abc pdr | unbounded | undecided: timed out at its limit of 3,600 s on 3701498 (3,840 s on 1e056b7); its checks are proved by agu_n64_ind and backlog_n64, see known issues |
| agu_n64_bmc40, agu_n64_cover40 | as above, with the backlog bound of 4; reachability of a whole stage and store pass | N = 64 | smtbmc bitwuzla | 40 cycles | PASS on 3701498, 99 s and 50 s (on bcb8988 881 s and 443 s under more load); both passes reached |
| jobq_bmc24 | job queues, as above | four queues, rings of up to 4 entries | smtbmc yices | 24 cycles | PASS on 1f5ca4e, 354 s (on 3701498, before the round robin's grant fix, 312 s) |
| seq_bmc17, seq_dp1_bmc17 | sequencer: completions in acceptance order across aborts and load, store and ECC errors, scratchpad owners, the offer checks, offers taken at once and lockstep stages together | `MaxLogN` = 8, two datapaths and one | abc bmc3 | 17 cycles | PASS on 0e270a5 and bcb8988, 107 s and 87 s (on 1e056b7 517 s and 549 s); the first good completion needs 30 cycles, so only failed and aborted jobs complete |
| seq_cover16 | reachability of an aborted job after its load, completions in consecutive cycles and a job failed by a read error | `MaxLogN` = 8, two datapaths | smtbmc yices | 16 cycles | PASS on 0e270a5, 43 s (on 1e056b7 95 s; reached at cycles 12, 9 and 14 on 0226e67) |
| seq_cover56 | reachability of good completions in a directed environment: one, two in a row, one after an aborted job | `MaxLogN` = 8, two datapaths | smtbmc bitwuzla | 56 cycles | PASS on bcb8988, 807 s (on 1e056b7 1,408 s; reached at cycles 31, 53 and 32 on 0226e67) |
| agu_chunk_cover28 | reachability of chunk load tags, write-backs and store reads of every chunk pass | log_n = 12 | smtbmc yices | 28 cycles | PASS on 3701498, 22 s (183 s on bcb8988) |
| fstep_bmc12, fstep_fair_bmc30, fstep_directed_bmc16, fstep_directed_steps_bmc14 | step expander: as fstep_bmc10 to 12 cycles; no stall and records that do not wait in a fair environment to 30; the record checks and the item, step field and abort checks of whole large jobs in a directed environment to 16 and 14 | `MaxLogN` = 12 | abc bmc3 | 12, 30, 16 and 14 cycles | PASS on 0e270a5, 262 s, 141 s, 295 s and 141 s (on c8d5cf7 302 s, 188 s, 667 s and 203 s) |
| fstep_cover16 | reachability, in the directed environment, of a large job that completes OK, one with a step error, one aborted after a step, a job passed through after a large one and the last of six steps | `MaxLogN` = 12 | smtbmc bitwuzla | 16 cycles | PASS on 0e270a5, 144 s (on c8d5cf7 287 s, reached at cycles 12 to 15) |

## Known issues

What stands between main and release 1.1, which adds large jobs, is marked
(1.1).

- (1.1) Large jobs run on the RTL with registered unit borders, but the
  closure runs of release 1.1 are not complete on it. Every job type passed
  at both large sizes on the layout build (dv/tests/fstep_tests.txt, in
  `make test` in the event simulator and under Verilator) and at 2^18 on the
  default build (`make perf-large`), both on 28dee20. In the event simulator
  `random_long.txt` (with the abort and reset sweeps) passed 141 of 141,
  `edge_long.txt` 19 of 19 and `large_long.txt` 4 of 4 on each of the
  default, one-datapath and no-carry builds on 28dee20. On the RTL of
  4dcf899 we have measured the cycle figures of ordinary jobs, laid out the
  switcher, the scratchpad, the first address generator and the load
  control, and run the proofs of the address generator, the backlog and the
  switcher. We have not run `.ci/run`, the long lists, `make perf-large`,
  `make formal-deep`, `make synth`, `make synth-flat`, `make synth-units`,
  `make gate-top` or `make gate-reset` on it, nor laid out the route of
  datapath 0 or the second address generator.
- (1.1) The four builds do not meet 2,500 ps with the registered unit
  borders, in the first set of runs on the RTL of 9f5000f (with the
  exception list of 73f80af). With ideal clocks the one-datapath build
  meets by +4.2 ps, and the layout, no-carry and default builds miss by
  −4.6, −19.7 and −154.1 ps inside the sequencer (`u_table.head_q` to
  `load_cmd_q`, on nets of 70 to 122 pins that the whole run leaves
  unbuffered for layout; the sequencer's own layout meets by +114.9 ps at
  WC). No path between units misses with ideal clocks, and the layout build
  met by +97.0 ps with the exception list of 9f5000f. By the layout estimate
  every build misses by 126 to 155 ps on two exceptions, the engine's store
  select from the sequencer's `st_spm_o` copies into the write path's
  `pts_data_i` and the sequencer's store command from `u_chunk.active_q`,
  and by 89.6 ps on the multipliers' `factor_i`, not yet traced
  (syn/README.rst, section "Builds from units built alone"). Before this
  round the builds missed by 178 to 482 ps with ideal clocks (commit
  3701498). Two earlier attempts registered single paths and modelled port
  buffers, and this redesign is the third, so the misses are listed here.
- (1.1) Not every border group leaves a register yet. The load control's
  `chunk_open_o`, `plan_rounds_o`, `plan_spread_o` and `burst_addr_o` leave
  registers since 40e446f, and the switcher's write port into the route
  since 4dcf899. Two groups still leave logic: the read path's
  `gather_data_o`, the gather RAM's output through the slot select
  (−351.7 ps in its own run on 73f80af, −359.2 ps at WC in its layout on
  2a0daa9), and carry resolution's `out_valid_o` with the write path's
  `res_ready_o`. The sequencer's store command, valid and runs leave one
  cell after their registers, and the route's selects and the engine's store
  and datapath-1 selects are exceptions with split budgets (syn/README.rst,
  section "Unit borders"). The twiddle generator's `avail_o` drives both
  address generators from one register. Of the last layout of each unit, the
  read path's misses setup on its group, and that of `mk_twg` on the route's
  inputs (next item).
- (1.1) `mk_twg` misses setup at WC in its layout on f8267ed by 46.9 ps, in
  the better of two attempts (−100.5 ps in the first, on 753fe54), on 13
  endpoints fed by the route's `req_i`, `pop_i`, `req_valid_i` and
  `ld_flush_i`, whose split budget leaves the unit 1,400 ps. Hold buffers
  that the repair put on these inputs before detailed routing leave them
  over 100 ps more hold slack than they need (syn/README.rst, section
  "Layouts on the hold budgets"). Behind the worst figures of two other
  units, the read path's `round_active_i[1]` reaches `alloc_tag_q[1]`
  55.0 ps late through hold buffers (2a0daa9), and the switcher's `empty_o`
  missed by 16.9 ps on 753fe54, before it left a register.
- Units synthesized alone against the new budgets on 73f80af miss by up to
  140.3 ps where a registered output's port driver is left to layout. Their
  layout estimates, which count that buffer, meet, and their layouts meet.
- The weighted round robin of the job queues is checked in simulation only:
  by its assertions, the job queue's unit test and the top-level tests
  `wrr_weights`, `wrr_sole` and `wrr_refill`. The job queue proofs cover
  completions, not the arbitration bound.
- The stop bound of the interface specification (no burst of an aborted or
  failed job starts more than 8 cycles after the abort's B handshake or the
  error, but one read per operand load that waits for a busy AR channel) is
  checked in the directed abort and error tests and the abort sweeps
  (dv/tests/README.rst, section "Stop bound"), not in the aborts of the
  random and stress mixes. For a large job with an error, and for a
  non-canonical point, the specification gives no cycle bound, so
  `large_bus_errors` checks none.
- The offer proofs `seq_offers_full` and `seq_dp1_offers_full` are
  unbounded for ordinary jobs only, as they were on 1e056b7: their harness
  gives the sequencer no large job, and the chunk engine stands in as a
  free model that keeps only the rule proved by `seq_chunk_quiet_full`
  (quiet from reset up to its first start). The offers of chunk passes are
  checked by assertions in simulation and for 17 cycles from reset
  (`seq_bmc17`), not unbounded. `make formal-deep` fails on `agu_n64_full`
  alone.
- (1.1) An `INT_MUL` of two 1,179,648-bit operands at 2^18 takes 351,097
  cycles from its first read to its last write response in the default build
  (351,294 with all-ones operands at b = 23, `make perf-large`, RTL of
  28dee20), 1.5 % above the schedule model's 345,899 and 1.8 % above the
  plan's estimate of about 345,000. A chunk step waits until the step before
  it has retired, where the model lets a pass start while the previous one
  drains. `NTT_FWD`, `NTT_INV` and `POLY_NEGACYCLIC` at 2^18 take 212,255,
  216,831 and 332,107 cycles against the model's 211,284, 209,366 and
  323,067.
- The sequencer's split into `mk_seq` and `mk_seq_table` (commit b18ceea)
  is carried by the tests: its eqy proof against the sequencer before it
  (dv/equiv/split_seq_table.eqy) proved 3,603 of 3,605 partitions and left
  two undecided, those of the two load-done flags, whose nets are named
  differently on the two sides (dv/equiv/README.rst).
- One record per large job across errors and aborts is proved for the step
  expander only to bounded depths (10 cycles in `make formal`, and whole
  large jobs to 14 and 16 cycles in a directed environment in `make
  formal-deep`); the unbounded proof covers the port rules only. The deep
  proofs of the step expander passed again on 0e270a5 (section "Proofs").
- `mk_fstep` acts on the abort level that it sees while a large job waits
  for its barrier or runs, and relies on the job queue holding a queue's
  abort until none of its jobs is in flight, as it does. The assertion
  `AbortHeldInFlight` checks that contract at the expander's port in every
  simulation (doc/fstep.rst, section "Records, errors and aborts"), and the
  proofs of the expander assume it, but no proof shows that `mk_jobq` meets
  it; only the top-level tests check it with the real job queue.
- The top-level tests `large_abort` and `large_ecc_double` place their abort
  and bit flips by counting operand read beats, which assumes that scratch
  reads use the operand read ID and that each pass reads each line about
  once.
- CI took 1,883 s in a run of `.ci/run` on a clean clone of commit 28dee20,
  with other simulations beside it, past the half hour it aims at and under
  the hour. The top-level tests (1,064 s) and the mutation run after them
  (813 s) set its length; the proofs (945 s) run beside the tests.
- The deep proof `agu_n64_full` (the address generator at N = 64 with a
  read bitmap and the backlog bound of 4, by PDR, unbounded, with a limit of
  3,600 s) has no answer, so `make formal-deep` fails on it. It timed out at
  3,840 s on 1e056b7 and at 1,500 s twice and 3,600 s once on aa943bc, whose
  address generator is the same, and a run with a limit of 10,800 s was
  stopped after about two and a half hours. It is no longer a release
  criterion, because `agu_n64_ind` and `backlog_n64` prove the same checks
  at N = 64 for every reachable state, with a probe in place of the bitmap,
  on 1e056b7, on bfacc8d and on 840a82f.
- The whole engine (1.8 million cells) and its top-level wiring have not
  been laid out; `make pnr` lays out its units one at a time, and the DMA
  as its four sub-units, whose own top wiring is not laid out either.
- The DMA's sub-units are laid out alone, and their own top wiring is not.
  Hold between the sub-units, as between the units, rests on the split of
  the early budget: each input is repaired against 100 ps and each output
  held 100 ps after the clock edge at its own unit's clock port. The skew
  between the clock ports is left to the engine's tree, which is not laid
  out.
- Before the clock tree is built, a registered output reaches its port in
  less than the 100 ps that its early budget asks, so the hold repair at the
  floorplan adds buffers that the tree would make unneeded (3,295 in
  `mk_swr` on 753fe54, 524 in `mk_dma_rd`, 10 or fewer elsewhere). They
  stay in the layouts.
- Layout on the hold budgets (first unit table) needed many hold buffers in
  the larger units: 24,183 in `mk_spm`, 12,228 in the DMA's write path and
  14,266 in its read path (their hold repair runs with the flow's cap
  lifted, with the reasons in syn/config.mk), 18,207 in `mk_bu` and 45,329
  in `mk_twg`, because their clock trees are far slower than those of the
  small units. Hold at BC is met but below the flow's 20 ps repair margin in
  `mk_dma_wr` (+14.6 ps), `mk_crr` (+17.8 ps), `mk_bu` (+18.8 ps) and
  `mk_twg` (+3.9 ps). The write path met every check without its extra
  repairs in a trial run on 2a0daa9, which the table does not show.
- The builds' margins in synthesis move from one small change to the next,
  each time on another path: the default build had +99.8 ps on 207ef25,
  +29.2 ps on fc8bc5e, +116.5 ps on aa943bc and +102.0 ps on 1e056b7,
  and the one-datapath build missed by 10.8 ps after the job queue's ENABLE
  fix until the transform control's end of job was taken off the pass
  registers' room (syn/README.rst, section Builds). The layout estimates of
  the runs on 1e056b7 are +6 to +20 ps, so the whole engine has little
  margin once wires and clock tree are in. Those were flat runs. With the units
  kept apart the figures now follow the RTL alone (the (1.1) item on the
  four builds).
- `mk_twg` is synthesized for layout with `mk_twg_base`, `mk_twg_shift`,
  `mk_twg_queue` and `mk_twg_load` kept as modules, so that its netlist can
  be proved module by module. Nothing is optimized across their borders, and
  its own run meets by 12.0 ps with ideal clocks but misses by 6.2 ps by
  the estimate, from a lane's `u_base` into its `u_shift` (73f80af). After
  any change of its RTL the unit has to be laid out again whole (7 to 19
  minutes in its runs on f8267ed and 753fe54); the six part proofs take
  under a minute.
- The random job mix runs seeds 1 to 3 and the chained mix seeds 1 and 2 in
  CI. The longer list (dv/tests/random_long.txt, 133 entries: seeds 4 to 83
  of the mix, 3 to 32 of the chained mix, 1 to 12 of the stress mix,
  `abort_compute`, the abort and reset sweeps and the full register map,
  ring and round robin tests) runs outside CI in the event simulator only,
  so it adds no coverage. On 28dee20 `make random-long`,
  `make random-long-dp1` and `make random-long-nocarry` each passed 141 of
  141. `random_47`, which once took 2,753 s of wall time on the
  one-datapath build (cause not found, the test passed and its cycle
  watchdog did not fire), has not been slow since.
- The arithmetic edge tests at every N (`make edge-long`, `make
  edge-long-dp1`, `make edge-long-nocarry`, outside CI) passed 19 of 19 on
  each build on 28dee20.
- The mixed-radix cycle figure read literally, 2·log16 N·(N/16 + 48) with
  log16 N = m/4, is missed at every mixed-radix size. At N = 8,192, 16,384
  and 32,768 it is below the time needed to stream N points through
  ⌈m/4⌉ passes at 16 points per cycle (at N = 32,768 it allows 15,720
  cycles for 16,384 cycles of streaming), so no design with these passes
  can meet it. At N = 512, 1,024 and 2,048 it would need a pass's fixed
  latency well under the 48 cycles that the formula itself allows. The
  design is built to 2·⌈m/4⌉·(N/16 + 48), the last stage counted as one
  stage at its radix, which it meets at every N (`make perf-event`).
- Two register arrays over 4,096 bits are not behind the RAM wrappers,
  because every cycle reads all of their entries at once, which no macro
  port can do: the lane windows of the two unpackers of the DMA (16,384 bits
  each), written as packed registers. Synthesis does not time paths into
  and out of the RAM wrappers; the layouts do.
- Found by reading the code, without a failing test:
  - the two-port RAM wrapper on macros (`mk_ram_2p_macro`) with a single
    bank indexes its read data by a register that has no value before the
    first read, so its output is undefined until then (as the RAM's is);
  - the synthesis tool warns that the read index of a ten-entry RAM
    (`mk_ram_2p`, the DMA packer's point FIFO) could pass the end of its
    array; the FIFO's pointers wrap at the last entry, so it does not, but
    the array is not a power of two. It warns the same of the room tables
    indexed by the charge count in carry resolution and the point packer,
    whose index is at most the number of readies in flight, the table's
    last entry;
  - `abort_inverse` places its abort in the inverse phase by the forward
    phase's cycle count, as no port shows the phase;
  - the sequencer's pass command registers take one offer per address
    generator by a fixed priority, and the stage sequencer issues only when
    every generator of its pass has room; assertions in simulation check
    that an offer is taken in the next cycle and that both halves of a
    lockstep stage go together; the proofs of `mk_seq` (Proofs) show the
    offers held and legal in every state, but offers taken at once, the
    lockstep and the completion checks only for 17 cycles from reset, too
    few for any job to complete good, so the scratchpad owners are checked
    in simulation only; the abort sweeps of the longer list abort an
    N = 256 job in every cycle of its life, pass offers included, but only
    at N = 256 and outside CI;
  - an abort may withdraw a twiddle request that the twiddle generator is
    holding off, which the assertions allow until the next flush; only the
    unit tests reach it, because the top-level traffic never fills the
    generator's queue past 46 of its 64 words;
  - the DMA's unpacker sums its held and in-flight words per lane in two
    bits, which is enough while the asserted bound of two holds;
  - some registers that are loaded together with a reset valid flag have
    no reset of their own: `is_int_q` and `remaining_q` in the DMA's point
    packer, the load command, output and per-lane beat registers of its
    issue stage, the butterfly's mode pipeline, the job registers of the
    queues and of the sequencer's checks and table, the step registers of
    the twiddle generator and its load stage, and the entry locations of
    the address generator's load stage; every use is qualified by its valid
    flag, so no output depends on them before their first load;
  - a few bare widths remain on lines that the mutation table names (the
    ring fetch address in
    `mk_jobq_queue`, two twiddle constants in `mk_agu_pkg`) and in the
    address generator's size assertion, the packer's fill shift and the
    byte fields of the descriptor type in `mk_pkg`;
  - the shared RAM FIFO keeps two forms of its room test and of its head's
    data select, so that each of its four users keeps the netlist it was
    signed off with; the forms differ only on an illegal pop;
  - each FIFO user was proved equal to its old FIFO module in isolation
    (dv/equiv/README.rst), but not whole against its old RTL, because the
    proof tool splits those units into one partition per RAM bit; each such
    unit was laid out again on the new RTL and proved equal to it instead;
  - the saturation of `CPL_ERROR[31:24]` at 255 cannot be reached at the
    ports, because only the jobs in the four-entry job table are counted in
    one error, so no test checks it;
  - a register write cut by a reset is tested only with its address and
    data accepted together (`reset_lite`), because the engine takes a
    register write's address and data in the same cycle;
    the cycle in which an `IRQ_STATUS` bit is set is not visible at the
    ports, so `irq_race` lands its clear on it by sweeping over fixed
    latencies;
  - the synthesis tool keeps 17,836 register bits as constants, some of them
    registers without reset, so the gate-level start from X does not treat
    them as unknown.
