# Skerryn-LDPC

Skerryn-LDPC is a 5G NR PUSCH LDPC decoder subsystem in SystemVerilog. It
recovers the rate-matched LLRs of a codeblock, combines them with the HARQ soft
buffer in DRAM, decodes with a 384-lane layered offset min-sum decoder whose
offsets and weights are trained per edge and per iteration, and streams the
hard decisions. A soft buffer is kept at one byte a position or, at half the
size and DRAM traffic, at 4 bits a position as codes of a level table that the
descriptor carries. Codeblocks marked as parts of a transport block stream only
their share of its payload, and the transport-block CRC is checked across
them. Every decode ends on a cycle given in advance by a published formula,
also when a descriptor lets it stop after any row of its schedule. On request
a job also writes a convergence trace of its decode to DRAM, and block
counters sum decodes, iterations, terminations, CRC failures, skips, caps and
decoder busy cycles over all jobs.

## Block diagram

```
             APB4                          LLR stream (256 bit)
              |                                 |
   +----------v---------------------------------v------------+
   | job front end: registers and counters, descriptor ring, |
   | packet matching, completion ring with trace queue,      |
   | interrupt, offset loader                                |
   +-----+---------------------------------------------------+
         | job + beats
   +-----v-----------+   cbuf    +------------------------+
   | rate recovery   |---------->| HARQ combiner and      |<--> soft buffers
   | 2 deinterleave  |  sums     | soft-buffer DMA        |     (AXI, ID 2)
   | stores          |           | APP column loader      |
   +-----------------+           +-----------+------------+
                                             | APP columns, job
   +-----------------------------------------v------------+
   | decoder core: 4 APP half banks, layer scheduler with |
   | column scoreboard, cyclic shifter, 384-lane check-   |<-- offset banks
   | node array with own-lane count trees, C2V and offset |<-- deadline scheduler
   | side stores, termination, trace statistics           |    and time base
   +-----------------------------------------+------------+
                                             | hard decisions, trace words, job
   +-----------------------------------------v------------+
   | output stage: 2 split hard-decision buffers with     |--> hard-decision
   | trace slots, CRC, 64-bit stream, TB check with 4     |    stream (64 bit)
   | contexts and TB CRC                                  |
   +------------------------------------------------------+
   AXI4 arbiter (256-bit data, 40-bit address): descriptors, offsets,
   soft buffers, completion records and traces
```

## Features

- Both base graphs and all 51 lifting sizes up to the build's largest
  (384 lanes in the product build, 32 in the layout build).
- Rate recovery for Qm 1, 2, 4, 6 and 8, every redundancy version, limited
  buffers, fillers and repetition.
- HARQ soft combining with a soft-buffer header, eight outstanding 16-beat
  reads and ordered write-back.
- Non-uniform 4-bit soft-buffer storage: a descriptor can keep its soft buffer
  at 4 bits a position, a sign and an index into seven magnitudes
  L1 < ... < L7 of its own. The combine, the APP load and the decode still
  work on 6-bit values, and only the stored form is quantized, to the nearest
  level with ties away from zero. A buffer then spans 1 + ceil(Ncb / 64)
  beats instead of 1 + ceil(Ncb / 32), and a load reads and writes half as
  many data beats. The header records the format and levels, and a
  retransmission with another format or table rejects it. The recommended
  table is 1, 2, 3, 6, 10, 17, 31 (Numerics Specification, section 3.9).
- Layered offset min-sum with per-edge, per-iteration offsets from two resident
  offset banks loaded from DRAM with a CRC-32 check.
- Per-edge multiplicative weights beside the offsets: each table entry holds a
  4-bit offset o and a weight w of 0 to 15 eighths, and the check-node
  magnitude is min(max(((w m + 4) >> 3) - o, 0), 31). A format-0 image (5,152
  bytes, offsets only) loads every weight as 1.0, and a format-1 image (10,272
  bytes, one byte an entry) carries both. OFS_CTRL.format selects the format
  of a load, and STATUS shows the format of each valid bank. Decode timing is
  unchanged.
- Transport-block desegmentation: a descriptor can mark its job as codeblock
  r of a transport block of C codeblocks on one of four TB contexts. The
  packet of a marked job carries only its share of the TB payload, without
  the codeblock CRC and, on the last codeblock, without the TB CRC. The TB
  CRC is checked across the codeblocks, and the last codeblock's record and
  TLAST status carry TB_CLOSED, TB_CRC_FAIL and TB_INCOMPLETE. Every job
  still sends its own packet and writes its own record.
- Exact decode time T(bg, R, I) = T_START + I x P(bg, R) + T_TAIL(bg, R),
  with an iteration cap from the job's deadline and early termination at
  iteration boundaries.
- Layer-level early termination: with the descriptor bits et_enable and
  et_layer set, a decode stops after any row once its last R rows in schedule
  order were all clean (even parity, no sign changed) and min_iter full
  iterations are done. The job's APP and hard-decision writes end with that
  row, the record gives its schedule position b in stop_pos, and the job
  finishes exactly at t_s + T(bg, R, k, b) = t_s + T_START + (k - 1) P(bg, R)
  + W(bg, R, b) + 1, with W published per graph, R and position (Decode
  timing, sections 4.1 and 9). The two modes guarantee the following:

  | et_layer | termination acts | finish cycle | guarantee |
  | --- | --- | --- | --- |
  | 0 | at iteration boundaries only | t_s + T(bg, R, k) | everything exactly as without the option, cycle for cycle |
  | 1 | after any row | t_s + T(bg, R, k, b), which equals T(bg, R, k) at a boundary | never later than with et_layer 0 on the same job, so no deadline is missed that et_layer 0 meets |

  The test is sufficient, not necessary: a decode that reaches a codeword
  through a row that is not clean goes on to the next clean window or its
  cap. The cap, the deadline scheduler and the boundary check after a time
  load act at iteration boundaries in both modes. In a pair, each job keeps
  its own counter and stop.
- Codeblock CRC check (24A, 24B, 16) and a 64-bit hard-decision stream.
- Decode of a stored soft buffer: a descriptor with the bit stored decodes
  the soft buffer that DRAM holds, as the last write-back left it, under its
  own offset bank, iteration limits, termination settings and deadline. It
  takes no stream packet and writes nothing to the buffer, and a later job's
  first write to that buffer waits for its last read beat. A header that is
  not usable, or a read error, ends the job NO_BUFFER without a decode. In
  the byte format a stored job with the writer's settings repeats the
  writer's decode exactly, given a deadline that leaves the same cap; in the
  4-bit format it decodes the stored levels
  (Interface Specification, section 19).
- Convergence trace: a descriptor with the bit trace set gets, before its
  record, 128 bytes at its own trace_addr with one word per iteration: the
  number of (row, lane) pairs with odd parity and the number of (edge, lane)
  sign flips, the two quantities behind the termination test, over the job's
  own lanes. The record writer keeps a queue of four handed-on jobs, so a
  slow trace response holds later records only, and holds packets and decode
  starts only when the queue is full. Jobs without the bit run, write and
  report exactly as before (Interface Specification, section 20, and
  Numerics Specification, section 7).
- Decode counters: DECODE_COUNT, ITER_COUNT, ET_COUNT, CRC_FAIL_COUNT,
  SKIP_COUNT and CAPPED_COUNT count at each record's write response, and
  BUSY_CYCLES counts the decoder's busy cycles live, T(bg, R, k, b) for every
  decode start that decodes. CTRL.count_clear zeroes them together with
  STRAY_COUNT and JOB_COUNT (Interface Specification, sections 4.4 and 20.5).
- Pair decoding: two adjacent codeblocks with Zc up to half the lanes (192 in
  the product build) and the same graph, Zc, row count and offset bank decode
  at once, one in each lane half, each finishing exactly at its own
  t_s + T(bg, R, k). On after reset, off with CTRL.pair_disable.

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
make lint mutants coverage formal checker-faults test elab
```

`.ci/run` installs what the checks use and runs that command. On a clean
clone of commit 6a7e331 with an empty HOME it passed in 16 minutes (932 s)
on eight cores, within the half-hour aim ("test: 279 passed, 0 failed").
Every mutant row, proof of a row and checker-fault row is a make target of
its own, so they run beside the tests.
`make model`, `make synth`, `make pnr`, `make gatesim` and `make accuracy` run
outside CI. The targets and the tools behind them are
listed in tools/README.rst.

| target | what it does |
| --- | --- |
| lint | Verilator -Wall and slang on the product and layout builds, each with sk_ldpc_top as its top |
| test | unit tests, script checks and top-level tests in the simulator |
| elab | synthesis lint: no latch, loop, undriven or multiply driven net |
| model | Murphi models of the soft-buffer protocol and the layer pipeline |
| coverage | line and branch coverage of the Verilator builds of every test, gate 90% |
| formal | proofs of the APP half banks and offset banks, soft-buffer order, deinterleave stores, column scoreboard, AXI arbiter, output stage, C2V store write buffer and the decode slot's stop rules |
| mutants | 115 one-line faults on copies of the RTL, each against the test that should catch it, and the proofs of the rows proved equivalent |
| checker-faults | 106 planted faults, one per output-stage, statistics-unit, record-writer and stored-job checker assertion and more, each of which must make its assertion fire |
| soak | the cross-feature regression on 50 seeds of 300 jobs, outside CI |
| accuracy | gap of the bit-true model to the floating-point model at 10% BLER, and the mean decode cycles of both termination modes |
| synth | synthesis and timing of the 384-lane product build |
| pnr | synthesis, layout and equivalence of the whole 32-lane layout build |
| gatesim | smoke test on the synthesized layout-build netlist, from unknown state |

## Releases

A clone carries no tags, so each release is recorded here with its VERSION
value and the subject of the commit that holds it (`git log --grep` finds
it). Release 1.0 has no VERSION register, and a read of 0x018 there ends
with PSLVERR and returns 0, as for any unmapped address.

| release | VERSION | commit subject |
| --- | --- | --- |
| 1.0 | none | README: release 1.0, with every figure measured on the release tree and the known issues it keeps |
| 1.1 | 0x00000101 | README: release 1.1, with every figure measured on the release tree and the known issues it keeps |

Pair decoding, the first feature of the requirements' later work, followed
release 1.0. The Interface Specification, section 17, gives its rules, and the descriptor queue grew from four to eight
entries for it. Per-edge weights, the second feature, came next: the
Numerics Specification, section 4.3, gives the arithmetic and the Interface
Specification, section 8, the two image formats. Transport-block
desegmentation, the third, followed: the Interface Specification, section
18, gives its rules. Non-uniform 4-bit soft-buffer storage, the fourth, came
next: the Interface Specification, section 10, and the Numerics
Specification, sections 3.8 and 3.9, give its layout, code and quantizer.
Layer-level early termination, the fifth and last, followed: the Numerics
Specification, section 5.3, gives the stop rule, the Interface Specification,
section 11.1, the modes and the record field, and the Decode timing document,
sections 4.1 and 9, the W table. With it, the specification also states that
EARLY_TERM is set when the termination test passes at the boundary at which
a time-load check ends the decode, as the RTL has done since release 1.0; the
bit-true model had left the flag clear there, and no test had reached the
case.

The five features were then tested together. A cross-feature random
regression (xfeat_random, Verification Plan section 18) draws every
descriptor choice, the soft-buffer formats, both termination modes, pairs,
marked jobs and both image formats, with errors, time loads, bank reloads,
backpressure and resets in the same runs. It found no fault in the RTL. A
reading of the RTL where the features meet found one: a job on an invalid
offset bank ended before a hard-decision buffer was free, so its record took
a start time that no decode start would have had (Interface Specification,
section 11). The decode control now waits for a free buffer there, and the
test bank_invalid_hd_wait covers it. The specification now also states the
outcome of an error response on the header read, on the final header write
and on a flush header (sections 10.3 and 10.5).

The decode of a stored soft buffer followed (Interface Specification, section
19, and Numerics Specification, section 3.10). Its tests found two faults in
the soft-buffer DMA. A stored job whose header was rejected could still issue
one or two read bursts when a fast read returned the header before the later
bursts were issued (section 19.3). A stored job's read issue now holds from
the header beat until its check, which also keeps the header compare off the
read address path. A header written by the host with a covered column past the
graph's last gave more active rows than the graph has and a decode far past
its published time. That fault dates from release 1.0 and hit stream
retransmissions too. The DMA now limits R to the graph's row count (Numerics
Specification, section 3.7).

The convergence trace and the decode counters came next (Interface
Specification, section 20, Numerics Specification, section 7, and Decode
timing, section 10). Four pipelined adder trees beside the check-node lanes
count each side's flips and odd row parities over the job's own lanes, a
statistics unit in the decoder core writes the running word of the iteration
into the job's trace slot Λ = 5 cycles after each row's last write, and the
output stage hands the words on with the job. The record writer keeps a queue
of four jobs, writes each trace as one 4-beat burst and the record only after
the trace's write response. D, P, T_START, T_TAIL and W are unchanged. The
busy-cycle counter runs five cycles behind the decode, because whether a
decode start decodes is known only with its caps, and still adds exactly
T(bg, R, k, b) per decode start. The feature's tests found no fault in the
RTL.

Release 1.1 holds all of the above and closes the layout, which the tree of
the convergence trace had missed by 24.5 ps of setup slack on two paths from
input ports. Rate recovery now registers each stream beat before its scaling
arithmetic, so the LLR port feeds registers only. A beat reaches its
deinterleave store one cycle later, and the stream still runs at one beat a
cycle. The port rst_n now drives one register, and every unit is reset from
that register's output, so the reset tree has a whole cycle. The block is
therefore in reset one cycle longer: the first cycle after reset, the first
in which a port accepts a transfer, is the second cycle with rst_n high
(Interface Specification, section 3.1). A read-only VERSION register at
0x018 tells release 1.1 from 1.0 (section 4.3). Decode timing is unchanged
from every decode start. The cross-feature regression's walk now picks each
job's draws, its planted events and its traces from the bins still unhit, so
that its bins no longer depend on the ingest latency (Verification Plan,
section 18), and stored_pair_toggle builds its lone stored job with pairing
held off. The registered reset made the bound checkers check the last reset
cycle, at whose closing edge the internal reset is already released, and two
assertions fired there. Every checker is now disabled by the reset as its
unit's registers sampled it. A mutant of the top level's count of jobs
between the hand-off and the completion writer survived every test, also a
new one that reads STATUS.idle back to back (idle_until_record), because
each such job holds a descriptor reader entry, which STATUS.idle already
waits for. The count was removed. No fault was found in the RTL.

Repairs followed release 1.1 on this tree, with no new release, so VERSION
still reads 0x00000101. In a one-cycle reset the output stage offered a
waiting hard-decision beat in the internal reset cycle. Its own reset now
closes m_hd_tvalid. Two outputs followed inputs within a cycle: m_axi_rready
followed m_axi_rid, and s_llr_tready followed s_llr_tvalid and s_llr_tid at
an idle packet matcher. The AXI arbiter now passes R beats and B responses
through a one-entry skid whose register drives RREADY and BREADY, which adds
no latency, and the matcher registers its stray decision, so a stray packet's
first beat is taken in the cycle after the decision (Interface Specification,
sections 2 and 9.2). Synthesis timing and sign-off now fail on a path from an
input port to an output port outside two allowed sets, the reset gating of
the handshakes and the APB read data and error. Two checker properties fired
on legal resets, one cutting a decode short and one in which the stream
source withdrew its beat in the first reset cycle, and now accept them. make
lint now takes sk_ldpc_top as the top of each build, so the waivers for
modules outside a top are gone, and the interfaces' unused clock and reset
ports and two unused signals were removed. The tests hd_valid_one_cycle_reset,
no_comb_path, reset_cuts_decode and llr_withdraw_in_reset cover the four
faults, and back_to_back also runs with the testbench's path probe. The
documents now state several cycles exactly, among them the descriptor read
that can follow a fatal error or a cleared enable, the no-data count and the
pairing of loaded jobs, and the Decode timing document lists the row order of
both schedules.

Two more properties of the front-end checker, a_job_stable and a_beat_stable,
fired when the stream source withdrew a waiting beat in the first reset
cycle, because the packet matcher's job offer and forwarded beat follow the
stream within the cycle. They now decide a failure one cycle later unless the
registered reset follows, as a_llr_source_stable does. The test
withdraw_waiting_beat and three cross-feature runs that place their resets at
a waiting beat (the word withdraw in dv/top/tests.txt) cover it. The
Interface Specification, section 10.3, now states which read bursts can
follow a read error on a data beat of a stream job.

The figures below were measured on this tree. make synth, make pnr and make
gatesim ran on commit 471735a, whose synthesized RTL is this tree's. Since
then the RTL differs only in the bound checker rtl/front/sk_front_end_chk.sv,
which synthesis, the layout and the gate-level run do not read, and the
synthesis timing script changed only for tops other than sk_ldpc_top. make
synth TOP=sk_cnu_lane ran on commit 5492578. make test, coverage, mutants,
checker-faults and formal ran in a clean clone of commit 6a7e331, make soak
and make accuracy on the same commit.

## Measured results

Each figure names the make target that measured it. The layout runs the whole
32-lane build in one piece (410,248 cells after synthesis) from the same
config.mk and SDC, and make synth times the full 384-lane build.

| quantity | target | measured | measured by |
| --- | --- | --- | --- |
| P(BG1, 46), cycles per full BG1 iteration | at most 363 (1.15 per edge) | 361 (1.14 per edge) | make test (schedule check, throughput) |
| P(BG2, 42) | | 243 | make test (schedule check) |
| spacing of the finish cycles (t_finish) of consecutive jobs, back-to-back BG1 at Zc 384, 8 iterations | at most T + 64 (T = 2,908) | T + 8 (2,916) | make test (throughput, 384-lane build) |
| the same with the jobs marked as one transport block | at most T + 64 | T + 8 (2,916) | make test (throughput_tb, 384-lane build) |
| the same with 4-bit soft buffers, retransmissions from the third job on | at most T + 64 | T + 8 (2,916) | make test (throughput_sb4, 384-lane build) |
| the same with back-to-back stored jobs on buffers that earlier retransmissions wrote, byte format | at most T + 64 | T + 8 (2,916) | make test (throughput_stored, 384-lane build) |
| the same with stored jobs on 4-bit buffers | at most T + 64 | T + 8 (2,916) | make test (throughput_stored_sb4, 384-lane build) |
| the same with every job traced | at most T + 64 | T + 8 (2,916) | make test (throughput_trace, 384-lane build) |
| the same with back-to-back stored jobs, every job traced | at most T + 64 | T + 8 (2,916) | make test (throughput_stored_trace, 384-lane build) |
| spacing of the finish cycles of consecutive pairs (the later t_finish of each pair), back-to-back BG1 pairs at Zc 192, 8 iterations | at most T + 64 (T = 2,908) | T + 9 (2,917), every job after the first paired | make test (pair_throughput, 384-lane build) |
| pair finish spacing at Zc 16 | at most T + 64 | T + 9 (2,917) | make test (pair_throughput, layout build) |
| pair finish spacing at Zc 192 with the jobs marked as one transport block | at most T + 64 | T + 9 (2,917) | make test (pair_throughput_tb, 384-lane build) |
| pair finish spacing at Zc 192 with 4-bit soft buffers | at most T + 64 | T + 9 (2,917) | make test (pair_throughput_sb4, 384-lane build) |
| pair finish spacing at Zc 192 with every job traced | at most T + 64 | T + 9 (2,917) | make test (pair_throughput_trace, 384-lane build) |
| 160 back-to-back smallest stream jobs (BG2, Zc 2, R 4, one iteration), every job traced, against the same run untraced, default memory latency | within 10% of the untraced cycles | 76,795 against 73,931 cycles (+3.8%) | make test (trace_rate, 384-lane build) |
| the same with 160 stored jobs | within 10% of the untraced cycles | 34,618 against 34,184 cycles (+1.2%) | make test (trace_rate_stored, 384-lane build) |
| traces of every traced job against the bit-true model, and the nine counters against the records at every idle test end | every byte and counter equal | equal in every run of make test (28 directed trace and counter runs, 12 cross-feature runs drawing traces) | make test |
| decode finish cycle against the formula | zero deviation | zero deviation on every job of the regression, paired or not, every lifting size on the 384-lane build | make test (top-level and dec_core tests, all_zc) |
| finish cycle with layer-level termination against t_s + T(bg, R, k, b) and the published W table | zero deviation | zero deviation on every job of the et_layer tests, stops after every position of R = 4 and after positions 0 and R - 1 of R = 46 (BG1) and 42 (BG2), in pairs, and on every lifting size of the 384-lane build | make test (et_layer and dec_core tests, all_zc_layer) |
| mean decode cycles at 10% BLER with early termination, min_iter 1, cap 8, T = 908 without termination | a measurement, no target | 671.2 with iteration-level termination (et_layer 0), 619.4 with layer-level termination (et_layer 1), BG2, Zc 16, R 9, Es/N0 3.21 dB, 2,000 codeblocks a point | make accuracy |
| gap to the floating-point model at 10% BLER, uniform offset table | at most 0.3 dB | 0.05 dB (BG2, Zc 16, QPSK, 8 iterations, 2,000 codeblocks a point) | make accuracy |
| gap to the floating-point weighted model at 10% BLER, uniform weight 0.75 and offset 0 | at most 0.3 dB | 0.09 dB (same conditions) | make accuracy |
| gap to the floating-point model with unquantized combining at 10% BLER of the second decode (rv 0, then rv 2 with new noise), 4-bit buffers with the recommended table | at most 0.3 dB | 0.10 dB (byte-format buffers 0.07 dB at the same point) | make accuracy |
| one check-node lane of the product build at 2,500 ps, slow corner | no negative setup slack | +935.8 ps worst setup slack with the SDC's port delays, 660 cells | make synth TOP=sk_cnu_lane |
| synthesis of the 384-lane build at 2,500 ps, slow corner | no negative setup slack | +176.9 ps worst setup slack, 0 total negative slack, 604,458 cells (113,904 registers) | make synth |
| layout of the whole 32-lane build at 2,500 ps | every net routed, no router DRC violation, no negative slack at either corner | met: 476,024 of 476,024 nets routed, 0 DRC violations, setup +191.0 ps (WC) and +853.8 ps (BC), hold +30.2 ps (WC) and +5.2 ps (BC); the worst WC setup path runs within the time base (u_time_base.time_now[1] to time_now[58]) | make pnr |
| routed netlist against the RTL | equivalent | equivalent, in 633 s | make pnr |
| combinational paths from an input port to an output port | none outside the reset gating of the handshakes and the APB read data and error (Interface Specification, section 2) | none outside them, 456 inside, in the routed layout and in the synthesized 384-lane netlist | make pnr, make synth |
| synthesized layout-build netlist, smoke test from unknown state | passes, every control output known after reset | passes, 380 checks, every control output known | make gatesim |
| line and branch coverage of rtl/ | at least 90% | 99.2% of lines (3,038 of 3,061), 99.3% of branches (979 of 986), layout-build runs | make coverage |
| mutants killed | 115 rows (30 drawn at release 1.0, 10 over the pair-decoding lines, 8 over the weight lines, 8 over the transport-block lines, 8 over the 4-bit storage lines, 8 over the layer-termination lines, 30 over the whole shipped RTL with all five features in, 8 over the stored-buffer lines and 1 over the two DMA fixes of its tests, 8 over the trace and counter lines, 5 over the rate-recovery input stage and the registered reset, 9 gone with their lines or not built), each killed or proved equivalent, at most 2 waived | 108 killed, 6 proved equivalent (m16 by eqy, m58, m79, m87, m89 and m104 by SymbiYosys miters), 1 waived (m75) | make mutants |
| checker assertions seen to fire on a planted fault | every output-stage, statistics-unit and record-writer assertion, every stored-job assertion, and every other row of the table | 106 of 106 fired (the 60 rows before, 44 on the trace and counter assertions of the statistics unit, decode control, output stage, record writer and front end, and 2 on the front end's job and beat stability) | make checker-faults |
| cross-feature regression, bins of its job cross, of status against each error event and of the trace draws | every run passes, every required bin hit | 15 of 15 runs pass (10 walking the bins, 2 drawing every choice independently, 3 with resets at a waiting stream beat whose bins are not counted), 444 of 444 bins hit (360 job bins, 61 event bins with the trace write errors, 23 trace bins), every job bin at least twice and every event bin at least 10 times | make test (xfeat_random) |
| cross-feature regression, 50 seeds of 300 jobs, every choice drawn independently | every seed passes | 50 of 50 seeds passed, 18,251 records; independent draws reached 360 of 360 job bins, 61 of 61 event bins and 23 of 23 trace bins | make soak |

## Verification

The testbench in dv/top drives the block through its ports with models of
the demapper, the DRAM behind AXI, the host and the frame timer, and compares
every APP write of every iteration, every output bit, every soft buffer,
every trace and every completion record with the bit-true C model in dv/model.
At the end of every test that ends idle it reads the nine counters and checks
them against the records and the published decode times. Test vectors
come from py3gpp (codewords, rate matching and rate recovery) and NumPy (the
channel). py3gpp picks the lifting-size set of BG2 from K = 10 Zc, which is
wrong for K up to 640, and its rate recovery always takes Ncb = N, so the
vector scripts call its encoder and rate recovery with the set of Zc and
with limited buffers directly (dv/tests/cases/gen_cases.py).

The features are also tested together. The cross-feature regression
xfeat_random draws every descriptor choice per job, with errors, time loads,
offset reloads, backpressure and resets between jobs, and its job cross and
error-event cross must hit every bin that the specification allows
(Verification Plan, section 18). Ten of its make test seeds walk the bins,
two draw every choice independently, and three place their resets at a
waiting stream beat, which the source withdraws in the first reset cycle in
most of them. make soak runs 50 independent seeds of 300 jobs. tb_3gpp runs
transport blocks of 3GPP sizes with several codeblocks and random payloads on
the 384-lane build.

The block's own invariants are proved at two lanes with SymbiYosys: APP and
offset bank ownership, soft-buffer read and write order, deinterleave store
ownership, the column scoreboard, the AXI arbiter's write order and the output
stage's buffer ownership. Every proved property is also a concurrent assertion
in the unit's bound checker, so every simulation checks it too. The proofs,
their depths and what they assume are listed in doc/verification.rst. The
half-bank proof covers pair decoding's ownership rules: no half bank held by
two jobs, no load write into a half that a decode holds, every loaded half
decoded or released once, and the claim rule. The soft-buffer order proof
takes each job's storage format, level table and stored bit as free inputs,
and proves that no write reaches a stored job's buffer while its reads are
open beside the order of reads after writes.

## Known issues

- Not built: the soft output, which writes the final APP of every
  information bit of a job to DRAM on request.
- Every bound checker is disabled by the reset that its unit's registers
  sampled at the edge ($sampled), because the registered reset changes on
  the edge itself and a plain disable would check the last reset cycle. The
  output-stage and APP-bank checkers, which proofs also read, take the plain
  reset when the proof tools compile them, since they have no sampled values.
  The simulator and Verilator were seen to differ on the plain form, and only
  the simulator fired on it (output-stage a_queue_ready and decode-control
  a_busy_closes_after_finish, in reset_stream_first_cycle and xfeat_random
  seed 8), so a checker written later with the plain form would pass in
  Verilator alone.
- In the first reset cycle, while rst_n is low but the internal reset is not
  yet asserted, inputs can still change the block's state, which the
  internal reset clears a cycle later. The port handshakes are closed in that
  cycle (Interface Specification, section 3.1), and no test tries to make
  such a change visible after reset.
- A reset that cuts a decode short can still see one APP write in its last
  reset cycle, in which rst_n is high again and the internal reset is
  asserted, because the write comes from a pipeline register that the reset
  clears at the end of that cycle (seen in reset_cuts_decode). The write
  belongs to the dropped job. The testbench compares no APP
  write in a reset cycle, and no test has shown a later decode affected.
- The front-end checker's a_apb_access_stable cannot fire, because its
  antecedent needs apb_pready low, which happens only in reset cycles, where
  the checker is disabled. An access phase that waits in the last reset
  cycle is therefore not checked for a stable address and data.
- No test lets the memory withdraw a waiting R beat or B response in the
  first reset cycle. The testbench's memory model drives those valids from a
  process whose order against the reset helper at that edge is free, so the
  case arises only by chance. No checker states a stability rule for the
  memory's R and B valids, so none would fire on such a withdrawal, while the
  stream source's rule and the rules on the job offer and beat that follow
  it accept it (llr_withdraw_in_reset, withdraw_waiting_beat).
- The stream withdrawal tests reset the block at a waiting first beat, either
  before its job is handed on or in the packet matcher's forward state. No
  run made a later beat of a packet wait, because rate recovery took every
  later beat at once, so no run has shown a_beat_stable accepting a
  withdrawal at a later beat.
- The rate recovery proof assumes that a job offered and not taken stays
  offered, which a stream source withdrawing its beat in the first reset
  cycle does not keep. The proof resets only at its first step, so it never
  meets that cycle. A trial copy of the proof without the assumption, with
  the reset registered as at the top and free at every step, also passed
  (not kept in the tree).
- The B skid of the AXI arbiter never fills in simulation, because every
  requester takes its responses at once. Only the arbiter proof covers it.
- The port path check of make synth and make pnr searches the timing
  graph, so a path under a timing exception would not be seen. The SDC has
  none.
- The scoreboard's BUSY_CYCLES expectation at an idle test end leaves out
  the decode starts of jobs that expect no record and that a later record
  passed over, because the record matcher drops them from its pending jobs.
  No test on this tree reaches that case with the counters checked (every
  run of make test passes). The case came up in a test of the soft output,
  which is not built in this tree, with a completion write error and later
  jobs decoding.
- BUSY_CYCLES counts from five cycles after a decode start to four cycles
  after its finish, not from the start to the cycle before the finish,
  because whether a start decodes is known only when its caps arrive. Each decode start still adds exactly T(bg, R, k, b), and the
  Interface Specification, section 20.5, states the window. A count_clear
  inside a window counts only the window's cycles after it.
- The record writer's rule that a record and a trace ready in the same cycle
  issue the record first, and that a trace issues as soon as the write
  channel is free, are checked by the record writer's checker and its unit
  test. No top-level test can force that collision from the ports.
- The statistics unit's checker recounts each word from the lane flags of the
  design itself. The independent checks of the counts are the decoder-core
  unit test, which compares every slot write with the bit-true model, and the
  top-level comparison of every traced job's 128 bytes with the model.
- A trace that counted the rows after a layer-level stop would read the same
  as a correct one, because the rows after a stop are clean. Only the
  decoder-core unit test, which compares every slot write row by row, sees
  such a fault.
- The check-node unit test leaves the new lane mask unconnected and does not
  check the count trees, which are checked through the decoder core.
- The assertion a_trace_index of the output-stage checker cannot fire with
  the shipped package, whose 5-bit index always fits the 32 words. Its
  checker-fault row (c65) shrinks the package's trace length to show the
  assertion compares against it. Rows c94 and c95 plant their faults in the
  AXI arbiter, because the record writer's assertions on write data and
  responses watch signals that the arbiter drives.
- The counters' 32-bit wrap is not simulated. The testbench's expected
  STRAY_COUNT is an estimate when a stray packet drains across a count_clear
  (a range is accepted), and the gate-level run cannot date a decode that has
  no record, so its BUSY_CYCLES check is skipped there and the log says so.
- The record writer does not zero the words of jobs that are not DECODED. It
  relies on the output stage, whose checker asserts it (a_trace_masked).
- The testbench's own check that no write reaches a stored job's buffer
  starts at the job's header read, because earlier write-backs on the buffer
  may run until then. A write of the bytes already there between the job's
  posting and its header read would pass the byte compare, and only the
  soft-buffer DMA checker, which asserts that the DMA issues no write while a
  stored job is in hand, would catch it.
- In mixed traffic, rate recovery keeps its flag of a stored job in the load
  stage until the next hand-off, so the stream job after a stored job can be
  taken a cycle earlier than after a stream job. No rule covers that cycle,
  and stream-only traffic runs cycle for cycle as before (main's testbench on
  six tests gave identical logs, record times included).
- Three guards cannot act where they stand: the soft-buffer DMA's wait for an
  idle reader at the end of a stored walk (the walk takes in every read beat
  first), its header conditions in the pending and flush states, and rate
  recovery's test of a full hand-off queue during a hand-off. They are kept
  as synthesized and laid out. The write-after-read rows of make
  checker-faults therefore plant a walk that ends with reads open, and make
  coverage counts the last two as unreached branches.
- Coverage is measured on the layout-build runs only. The Verilator
  coverage build of the 384-lane testbench takes over half an hour to
  compile, so its runs (throughput, smoke_zc384, all_zc) stay in make test
  (in the simulator) but not in make coverage.
- The AXI arbiter's grant bounds are proved for 30 cycles from reset only,
  and its AW bound counts only cycles in which the W order queue has room,
  because a full queue waits on the W drain (a request waited 23 cycles in
  simulation). The progress assertions in its checker hold only under the
  proof's rules for the subordinate and the requesters.
- The soft-buffer order is proved at two lanes with Ncb up to 992, so a walk
  has at most two read bursts. Longer walks are checked by the same checker
  assertions in simulation only.
- The layer scheduler's commit check is proved for 24 cycles from reset only
  (the first commits of the first row), and that every read is committed in
  time is checked in simulation only. An unbounded proof split into three
  levels did not decide its second level within 8 minutes.
- The offset bank proof assumes the decode start rule of the decode control,
  which its checker asserts in every test but no proof covers.
- The DMA checker's assertion that every stored code is the code of its
  combined value uses the package's quantizer, the function the RTL uses. The
  quantizer is checked independently by the HARQ unit test's reference, the
  top-level testbench's second reference and the model check.
- Mutant m58 is proved equivalent by a SymbiYosys miter of the code stages,
  not by eqy, which cut the designs at matched registers and lost the walk
  order. The miter assumes that the walk steps one beat a fire and keeps its
  format, which the DMA checker asserts in simulation but no proof of the
  DMA covers.
- The layout build (Zc at most 32) cannot hold a transport block that 3GPP
  segmentation splits into several codeblocks, because that needs Zc of 208
  or more, which is also above the largest pair size of 192. The layout
  build's multi-codeblock tests and the paired transport block of tb_3gpp
  therefore segment by the same rules with a smaller largest codeblock, with
  both CRCs from py3gpp. Transport blocks of 3GPP sizes with several
  codeblocks and random payloads run only in tb_3gpp on the 384-lane build,
  which, like every product run, is outside make coverage.
- The output-stage proof assumes that marked jobs reaching it meet the
  descriptor validity rules, which the front end's checker asserts in every
  simulation but no proof covers.
- The C2V store and the offset side store are read a cycle ahead of the APP
  word since weights came in. The rules this relies on (no C2V write while the
  store's write buffer is full, no read of a row before its own write, no
  side-store read of an edge before its previous write) are checker
  assertions of the layer scheduler, checked in every simulation, but no
  proof covers them.
- The half-bank proof shows that a claim is granted in the first cycle the
  claim rule allows it, but not that a waiting claim is granted at all, since
  that needs the decode holding the halves to end. Decodes ending by their cap
  is checked in simulation only.
- The load stage loads one job at a time, so pairs of large half jobs with
  short decodes can be load-bound: at Zc 176 to 192, E = 1.125 Ncb and 20%
  gaps in the stream, a load takes about 2,100 cycles, longer than an
  8-iteration BG2 decode (about 1,960). The second job is then not loaded
  when the first can start, and both decode alone, as the specification
  allows (seen in an earlier form of pair_sizes on the product build). The
  pair throughput target (BG1 at Zc 192, 8 iterations) is met.
- The testbench maps a record's start time back to a cycle through the
  recorded time loads, which is ambiguous after a load that moves the time
  backward during a decode. No test does that, and pair_stop_time_load fails
  itself if one of its loads would.
- The decode slot proof assumes that the decision falls on the last write
  of position R - 1 and that row_pos counts the positions of an iteration.
  Both rest on the datapath's write timing, which the decode-control checker
  asserts in every simulation (a_last_position_offset, a_offset_repeats) but
  no proof covers.
- A hard-decision write of a job after its layer-level stop carries the
  signs already written, so no compare of hard decisions can see it. Tried
  by hand on a copy of the RTL in the decoder-core unit test, such a fault
  was caught only by the checker assertion a_layer_no_hd_after_stop.
- The layer-level tests draw their noise on the bit-true model until the
  wanted stop appears, and the accuracy target reads T(bg, R, k, b) from the
  model's own tables. A fault that the model shared with the RTL would go
  unseen there. The W table itself is checked against a simulation of the
  schedule by the schedule check.
- Mutant m75 (the C2V write enable without its running term) is waived
  without a proof. A C2V word written after a stop is written again in the
  next decode's first iteration before any read of it, but a proof needs the
  whole decoder-core schedule.
- The equivalence proofs of mutants m79 and m87 rest on assumptions: m79 that
  the offset loader's write channels behave as the loader drives them, m87
  (on the two-lane proof build, about 11 minutes) that both copies leave
  reset in the same state and that a job holding one side has a lifting size
  that fits it.
- A flush whose pending header gets an error response leaves the earlier
  header and data in place, and a retransmission without new_data then
  combines with them. The job reports WRITE_ERROR, and the host must post the
  next job on that buffer with new_data (Interface Specification, section
  10.5).
- The cross-feature regression loads a new offset image only into a bank
  that no queued job can still start on, and otherwise loads the bank's own
  image again, so a table change seen by a queued job is covered only by
  bank_swap_start. Its backward time loads fall only where a decode is
  certain to continue.
- A half job handed on by the load stage in the very cycle in which the job
  before it starts is not taken along as its partner (Interface
  Specification, section 17.3). No test places that cycle.
- The equivalence step of make pnr takes 10 to 25 minutes on the whole
  layout build and can use up its 3,600 s budget, undecided, on a machine
  loaded by other runs. It did so once on the tree of the cross-feature
  regression (tools/README.rst, section 5). On this tree it passed at the
  first run, in 633 s beside a CI command.
- The formatter does not align the values of package constants in columns,
  so rtl/sk_pkg.sv follows the formatter rather than the aligned style.
