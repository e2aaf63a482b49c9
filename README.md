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

`make lint` runs Verilator -Wall and slang on each build. `make test` runs the
reference model's self-check, the unit testbenches and the top-level tests
under Verilator. `make elab` has the synthesis tool read each build whole and
refuse latches, loops and undriven or multiply driven nets. CI runs
`bash .ci/run`, which installs what it needs and then runs
`make lint test elab`.

## Measured results

Only figures that a make target measured are listed here.

| figure | target | measured | make target |
|---|---|---|---|

## Known issues

- The mixed-radix cycle figure read literally, 2·log16 N·(N/16 + 48) with
  log16 N = m/4, is below the time needed to stream N points through a stage
  at 16 points per cycle (at N = 32,768 it allows 15,720 cycles for 16,384
  cycles of streaming), so it cannot be met. The design is built to
  2·⌈m/4⌉·(N/16 + 48).
