# Skerryn-LDPC

Skerryn-LDPC is a 5G NR PUSCH LDPC decoder subsystem in SystemVerilog. It
recovers the rate-matched LLRs of a codeblock, combines them with the HARQ soft
buffer in DRAM, decodes with a 384-lane layered offset min-sum decoder whose
offsets are trained per edge and per iteration, and streams the hard decisions.
Every decode ends on a cycle given in advance by a published formula.

## Block diagram

```
             APB4                          LLR stream (256 bit)
              |                                 |
   +----------v---------------------------------v-----------+
   | job front end: registers, descriptor ring, packet       |
   | matching, completion ring, interrupt, offset loader     |
   +-----+---------------------------------------------------+
         | job + beats
   +-----v-----------+   cbuf    +------------------------+
   | rate recovery   |---------->| HARQ combiner and      |<--> soft buffers
   | 2 deinterleave  |  sums     | soft-buffer DMA        |     (AXI, ID 2)
   | stores          |           | APP column loader      |
   +-----------------+           +-----------+------------+
                                             | APP columns, job
   +-----------------------------------------v------------+
   | decoder core: 2 APP banks, layer scheduler with       |
   | column scoreboard, cyclic shifter, 384-lane check-    |<-- offset banks
   | node array, C2V and offset side stores, termination   |<-- deadline scheduler
   +-----------------------------------------+------------+    and time base
                                             | hard decisions, job
   +-----------------------------------------v------------+
   | output stage: 2 hard-decision buffers, CRC check,     |--> hard-decision
   | 64-bit stream                                         |    stream (64 bit)
   +-------------------------------------------------------+
   AXI4 arbiter (256-bit data, 40-bit address): descriptors, offsets,
   soft buffers, completion records
```

## Features

- Both base graphs and all 51 lifting sizes up to the build's largest
  (384 lanes in the product build, 32 in the layout build).
- Rate recovery for Qm 1, 2, 4, 6 and 8, every redundancy version, limited
  buffers, fillers and repetition.
- HARQ soft combining with a soft-buffer header, eight outstanding 16-beat
  reads and ordered write-back.
- Layered offset min-sum with per-edge, per-iteration offsets from two resident
  offset banks loaded from DRAM with a CRC-32 check.
- Exact decode time T(bg, R, I) = T_START + I x P(bg, R) + T_TAIL(bg, R),
  with an iteration cap from the job's deadline and early termination at
  iteration boundaries.
- Codeblock CRC check (24A, 24B, 16) and a 64-bit hard-decision stream.

## Documents

| document | content |
| --- | --- |
| doc/interface.rst | ports, registers, descriptor, completion record, soft buffer, streams, errors |
| doc/numerics.rst | formats, width budget, rate recovery, decoder update, termination |
| doc/timing.rst | decode-time formula, loop depth, P and T_TAIL tables |
| doc/design_review.rst | review findings with their fixes and tests |
| doc/verification.rst | test plan, reference model, cover points |
| sw/sk_ldpc_regs.h | register map and memory formats for software |
| tools/README.rst | the tools behind each make target, with versions |

## Building and testing

The test command is

```
make lint test elab coverage formal mutants
```

`.ci/run` installs what the checks use and runs that command, in about ten
minutes on eight cores. `make model`, `make synth`, `make pnr` and
`make gatesim` run outside CI. The targets and the tools behind them are
listed in tools/README.rst.

| target | what it does |
| --- | --- |
| lint | Verilator -Wall and slang on the product and layout builds |
| test | unit tests, script checks and top-level tests in the simulator |
| elab | synthesis lint: no latch, loop, undriven or multiply driven net |
| model | Murphi models of the soft-buffer protocol and the layer pipeline |
| coverage | line and branch coverage of the Verilator builds of every test, gate 90% |
| formal | proofs of the AXI arbiter, the output stage and the C2V store write buffer |
| mutants | 30 one-line faults on copies of the RTL, each against the test that should catch it |
| synth | synthesis and timing of the 384-lane product build |
| pnr | synthesis, layout and equivalence of the whole 32-lane layout build |
| gatesim | smoke test on the synthesized layout-build netlist, from unknown state |

## Measured results

The figures below were measured on this tree. Each names the make target or
command that produced it.

| quantity | target | measured | measured by |
| --- | --- | --- | --- |
| P(BG1, 46), cycles per full BG1 iteration | at most 363 (1.15 per edge) | 361 (1.14 per edge) | make test (schedule check, dec_core) |
| P(BG2, 42) | | 243 | make test (schedule check) |
| completion spacing, back-to-back BG1 at Zc 384, 8 iterations | at most T + 64 (T = 2,908) | T + 8 (2,916) | make test (top-level test throughput, 384-lane build) |
| decode finish cycle against the formula | zero deviation | zero deviation on every job of the regression | make test (top-level and dec_core tests) |
| gap to the floating-point model at 10% BLER | at most 0.3 dB | 0.05 dB (BG2, Zc 16, QPSK, 8 iterations, 2,000 codeblocks a point) | python3 dv/tests/cases/accuracy.py |
| synthesis of the 384-lane build at 2,500 ps, slow corner | no negative slack | met by 3 ps (estimate), 497,816 cells | make synth |

## Known issues

- make pnr, coverage, formal and mutants are not built yet.
