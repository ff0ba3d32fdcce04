..
   ============================================================================
   verification.rst : test plan, reference model and cover points
   ============================================================================

================================
Skerryn-LDPC Verification Plan
================================

1. Approach
===========

The block is verified against one bit-true transaction-level model written in
C from the Skerryn-LDPC Interface and Numerics Specifications. The top-level
testbench calls it over DPI-C. Where the model and the RTL disagree, the
specification decides which one is fixed. Expected values come from the model
or from an independent implementation, never from the design. py3gpp supplies
codewords, rate matching and rate recovery for the test vectors in
``dv/tests/cases``, and NumPy supplies the channel and the floating-point
decoder.

The testbench is SystemVerilog with behavioural models of the outside devices:
a demapper stream source with backpressure, a DRAM model behind the AXI port
with random latency of 60 to 200 cycles and injected error responses, a host
model that writes the rings and offset tables over APB, and a frame timer. The
unit testbenches cover only the hardest units. Tests must run on fixed seeds
with assertions on, from a random initial state, with backpressure on both
streams.

Whether a test currently passes is recorded in the known-issues list
(``dv/known_failures.txt``), not in this document.

2. Bit-True Model
=================

2.1 What is compared
--------------------

The scoreboard compares the items below with the model. Any difference fails
the test.

=============================  ==================================================
Item                           Comparison
=============================  ==================================================
APP column writes              every write of every iteration: job, iteration,
                               row, column and all Zc values after un-rotation
output stream                  every bit, TLAST position and TUSER of every beat
completion records             every field, in order
soft buffers in DRAM           header and every position after each job's
                               write-back
decode time                    t_finish - t_start = T(bg, R, iters) exactly
iteration cap                  cap is the largest count that fits, so no job is
                               capped when the uncapped count would fit
deadline                       t_finish <= deadline unless LATE after a time load
=============================  ==================================================

2.2 Observation points
----------------------

The APP-write compare reads the internal signals below of ``sk_ldpc_top``,
reached as ``<testbench>.<instance>.mon_app_wr_*``.

====================  ===========  ==================================================
Signal                Width        Meaning
====================  ===========  ==================================================
mon_app_wr_valid      1            an APP column write of the running decode
mon_app_wr_job        16           job ID of the running decode
mon_app_wr_iter       6            iteration, from 1
mon_app_wr_row        6            base-graph row being updated
mon_app_wr_col        7            base-graph column written
mon_app_wr_rot        9            rotation s of the written column
mon_app_wr_data       LANES x 8    written APP values, lane i in bits 8i+7:8i
====================  ===========  ==================================================

The written column is stored in rotation s, so lane i holds the APP value of
lane (i + s) mod Zc. The monitor un-rotates it before the compare.

3. Unit Tests
=============

The unit testbenches and script checks below exist and are run by
``make test``.

==============  ================================================================
Test            Unit and reference
==============  ================================================================
cnu             check-node array against a lane reference
shift           cyclic shifter against a reference rotation
ram             RAM wrappers in flops and tiled over macros
dec_core        decoder core against a layered reference model
dec_mem         APP banks, C2V store and offset side store
deadline        time base, iteration cap and boundary checks against a reference
front_end       job front end with the AXI arbiter and a memory model
harq_dma        HARQ combiner and soft-buffer DMA
rate_recovery   rate recovery
check schedule  cycle re-simulation of the committed schedule tables
check regs      software register header against the RTL register map
==============  ================================================================

4. Top-Level Tests
==================

The top-level tests below exist in the top-level testbench. The last column
names the target or requirement each one measures.

====================  ========================================================  ======================
Test                  Stimulus                                                  Measures
====================  ========================================================  ======================
smoke_bg1, smoke_bg2  one job per graph, descriptor to output                   exact timing
back_to_back          BG1 at the largest Zc, 8 iterations, full-rate stream     throughput
random_jobs           random jobs and tables, random per-edge offsets           exact timing, model
repetition            E = 3 Ncb on a buffer with a saturated old value          combining
min_zc                Zc = 2 and random small jobs                              model compare
retx_outstanding      retransmission while the previous write-back is in        read ordering
                      flight, 150 to 200 cycle latency
bank_swap             offset load into the running decode's bank                table change between
                                                                                jobs
deadline_past         deadline before job start, then a tight deadline          no late job, cap
time_load             time load forward during a decode                         boundary re-check
reset_mid             reset in mid-traffic with the DRAM model reset            reset
apb_first_cycle       APB access in the first cycle after reset                 reset
err_invalid           descriptors breaking each validity rule                   status
err_stray             packet for no queued job                                  packet matching
err_later_packet      dropped packet, then a later job's packet                 packet matching
err_nodata            no packet, no-data timeout                                status
err_length            short and long packets                                    status
err_sb_read           read error inside a soft-buffer walk                      zero-old walk
err_sb_write          write errors on a data beat and on a header               header flags
err_bank_invalid      job naming a bank with a bad CRC                          status
err_fetch             descriptor read error                                     fatal status
====================  ========================================================  ======================

The throughput target is measured in back_to_back: completions must come no
further apart than the decode time plus 64 cycles, and a BG1 iteration at 46
rows must take no more than 1.15 cycles per edge, stalls included. The
accuracy target (0.3 dB against the floating-point model at 10% BLER, QPSK
over AWGN, BG2 at a small Zc, 8 iterations, 2,000 codeblocks per point) is
measured with the C model and the NumPy decoder outside ``make test``. That
run is planned.

5. Cover Points
===============

Every cover point below must be hit in the regression. Each is to be written
as a covergroup or cover property in the top-level testbench or a bound
checker. Only the rate-recovery checker holds cover properties so far, so the
cover points are planned. The tests named in the second column hit them.

=========================================================  =====================
Cover point                                                Hit by
=========================================================  =====================
a position combined twice within one transmission          repetition
the smallest lifting size (Zc = 2)                         min_zc
header read waiting on an outstanding write-back           retx_outstanding
offset load requested while its bank is in use             bank_swap
deadline already past at decode start                      deadline_past
reset with AXI transactions outstanding                    reset_mid
APB access phase in the first cycle after reset            apb_first_cycle
both deinterleave stores in use with a packet waiting      back_to_back
both hard-decision buffers held with a decode waiting      hd_backpressure
speculative reads cancelled by early termination           early_term_cancel
scoreboard stall on a column written in the same cycle     random_jobs
write-port rule delaying a row's last read                 random_jobs
read error restarting a walk after data writes             err_sb_read
pending header with an error response                      pending_header_error
flush header written by a new-data job without a packet    flush_then_retx
time load during a decode that stops at a boundary         time_load
each status code and each flag                             random_jobs and err_*
=========================================================  =====================

6. Tests from the Protocol Models
=================================

Each counterexample of the protocol models (Skerryn-LDPC Interface
Specification, section 16) is a test. All are planned.

=========================  ================================================================
Test                       Case
=========================  ================================================================
writeback_order            a new-data job whose data responses return at once and whose
                           final header is delayed, followed by a retransmission on the
                           same buffer: the header read must follow the final header's
                           response
pending_header_order       the DRAM model holds the pending header write and returns data
                           write responses first: no data write address may be issued
                           before the pending header's response
pending_header_error       the pending header write fails without reaching memory: no
                           data write, final header with write_error, HDR_REJECT on the
                           next job
reset_writeback            reset after the first data write of a retransmission lands:
                           the next job combines with the intact old buffer or rejects it
scoreboard_release         unit test of the decoder core: a column read in the cycle after
                           its write commit, never in the same cycle
write_port_short_row       a row of degree 3 followed by a row of degree 2 with no shared
                           column: the second row's last read waits for the write window
rotation_commit            early termination with the next iteration's first row already
                           read: the rotation registers and APP match the model
early_term_cancel          top-level early termination with speculative reads issued, the
                           finish cycle checked against the formula
=========================  ================================================================

7. Protocol Models
==================

``make model`` runs the two Murphi models in ``model/`` outside CI: the
soft-buffer protocol and the decode pipeline. Both finish in under a minute.
What they cover and leave out is given in the Skerryn-LDPC Interface
Specification, section 16.

8. Planned Tests
================

The planned top-level tests are hd_backpressure, clean_stop,
packet_before_fetch, flush_then_retx, stray_full_queue, early_term_cancel and
those of section 6. The planned unit test case is et_not_confirmed in
dec_core. The accuracy run of section 4 is also planned.
