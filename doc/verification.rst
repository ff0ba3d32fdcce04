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
decode time                    t_finish - t_start = T(bg, R, iters, stop_pos)
                               exactly, which is T(bg, R, iters) when stop_pos
                               is R - 1
iteration cap                  cap is the largest count that fits, so no job is
                               capped when the uncapped count would fit
deadline                       t_finish <= deadline unless LATE after a time load
soft-buffer order              every soft-buffer read and write against the order
                               of the Skerryn-LDPC Interface Specification,
                               sections 10.3 and 10.4 (below)
=============================  ==================================================

The DRAM model checks the soft-buffer order on every run. A read never overlaps
a soft-buffer write without its response, and a header read is issued only when
no write-back on that buffer is open. A pending header is issued only when the
earlier write-back on the buffer has ended, data writes only after the pending
header's OKAY response, and the final header only after every data response. A
pending header with an empty coverage is a flush and opens no data phase.

2.2 Observation points
----------------------

The APP-write compare reads the internal signals below of ``sk_ldpc_top``,
reached as ``<testbench>.<instance>.mon_app_wr_*``.

====================  ===========  ==================================================
Signal                Width        Meaning
====================  ===========  ==================================================
mon_app_wr_valid      2            an APP column write, bit s for lane side s
mon_app_wr_job        2 x 16       job ID on each side
mon_app_wr_iter       6            iteration, from 1
mon_app_wr_row        6            base-graph row being updated
mon_app_wr_col        7            base-graph column written
mon_app_wr_rot        9            rotation s of the written column
mon_app_wr_data       LANES x 8    written APP values, lane i in bits 8i+7:8i
====================  ===========  ==================================================

The written column is stored in rotation s, so lane i holds the APP value of
lane (i + s) mod Zc. The monitor un-rotates it before the compare. A full job
writes both sides with the same job ID. A half job (Zc at most LANES/2) on
side s holds its lanes at LANES/2 x s to LANES/2 x s + Zc - 1, compared with
the model's lanes 0 to Zc - 1, and its side must not change during its
decode.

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
harq_dma        HARQ combiner and soft-buffer DMA, on the 384-lane build
out_stage       output stage: packets, CRC check, shares and TB CRC, split
                buffers, release and hand-off against a reference of the
                interface
rate_recovery   rate recovery
check schedule  cycle re-simulation of the committed schedule tables
check regs      software register header against the RTL register map, the
                descriptor and header fields, the status codes and the
                VERSION value and fields of the package
==============  ================================================================

3.1 Decoder-Core Cases
----------------------

The decoder-core testbench drives the core's ports directly, with a
behavioural deadline scheduler and time base on the cap link. The cap link
carries random caps, skip flags and start times in every cycle without
cap_valid. It compares
every APP write with its layered reference in value, row, column, rotation
and cycle. The expected cycle of each write comes from a replay of the
pipeline rules of the timing document ("Decode timing", section 1.1), counted
from decode start, and every boundary check must come in cycle
t_s + T(bg, R, k) - 2. The cases run in sequence, or one alone with
``+case=NAME``. Each case also checks its premise on the reference and the
replay, for example that a read waits for a busy column, so a changed
schedule or case file fails the case instead of weakening it. The cases are
listed in the following table.

====================  ===============================================  =========================
Case                  Stimulus                                         Checks
====================  ===============================================  =========================
mixed_jobs            both graphs, Zc 2 to 32, zero and random         values, cycles, flags,
                      tables, early termination, skip, boundary        P(BG1, 46), bank swap
                      stop, bank swap, invalid bank, 25 iterations
et_not_confirmed      BG1 at R = 46 and BG2 at R = 20, where a         NOT_CONFIRMED,
                      decode with early termination finds the          EARLY_TERM, CAPPED
                      iteration m that first meets the test. Then
                      cap m - 1 with and without early termination,
                      cap m, termination off up to m + 2, capped
                      below m, min_iter m + 1, and a high-noise
                      decode that never meets the test
scoreboard_release    BG1 at R = 4 and 5, BG2 at R = 4 and 6, random   cycle and value of every
                      table, 3 iterations, 9 to 15 reads per decode    write
                      released in the cycle after a write commit
write_port_short_row  BG1 at R = 17 (row 16 of degree 6 after row 14   write and finish cycles
                      of degree 7), BG2 at R = 26 (row 25 of degree
                      3 after row 16 of degree 5), neither pair
                      sharing a column, and BG1 at R = 12
rotation_commit       early termination of BG1 at R = 46 and BG2 at    rotation, value and cycle
                      R = 42 after 11 and 9 reads of the next          of every later write,
                      iteration, each followed back to back by two     hard decisions
                      decodes, one in the same APP bank
time_load_stop        BG2 at R = 10, time loads in iteration 2 that    iterations, finish cycle
                      put boundary 2 one over its limit, exactly on    and time
                      it, and backwards
late_flag             a time load in the last iteration for a finish   LATE, finish time
                      time of D + 1 and of exactly D, and a load past
                      D in iteration 2 of a decode capped at 4
====================  ===============================================  =========================

In the replay of these schedules, a scoreboard that released a column one
cycle late would move 91 to 93 percent of the writes of each
scoreboard_release decode, and a release in the cycle of the write would move
72 to 78 percent. Without the write-port rule, the write_port_short_row
decodes would put 6 to 15 writes in a cycle already taken.

4. Top-Level Tests
==================

The top-level tests below exist in the top-level testbench and run in
``make test``, each on the seed given in ``dv/top/tests.txt``. They run in the
simulator on the layout build unless marked as product runs, and the
testbench also builds and runs in Verilator. The last column names the target
or requirement each one measures.

========================  ========================================================  ======================
Test                      Stimulus                                                  Measures
========================  ========================================================  ======================
smoke_bg1, smoke_bg2      one job per graph, descriptor to output                   exact timing
back_to_back              eight codeblocks of both graphs, Zc up to 32, output      exact timing, model
                          backpressure
random_jobs               random jobs and tables, random per-edge offsets           exact timing, model
repetition                E = 3 Ncb on a buffer with a saturated old value          combining
min_zc                    Zc = 2 and random small jobs                              model compare
retx_outstanding          retransmission while the previous write-back is in        read ordering
                          flight, 150 to 200 cycle latency
bank_swap                 offset load into the running decode's bank                table change between
                                                                                    jobs
bank_swap_start           offset loads into bank 0 requested 300 and 40 cycles      table at decode start
                          before and after the decode start of a job on that
                          bank and in every cycle from 8 before to 8 after, two
                          random per-edge tables in turn
deadline_past             deadline before job start, then a tight deadline          no late job, cap
deadline_cap_late         a 32-iteration job capped by its deadline, then a time    CAPPED, LATE
                          load past the deadline in the last iteration
time_load                 time load forward during a decode                         boundary re-check
early_term_cancel         five jobs with early termination, min_iter 1 to 3         finish cycle after
                                                                                    speculative reads
hd_backpressure           output held for 30,000 cycles over six decodes, then      decode start, output
                          random backpressure
packet_before_fetch       packet presented before its descriptor is fetched, with   packet matching
                          and without a job awaiting data
stray_full_queue          eight queued jobs without packets, the ninth job's        no-data timeout
                          packet held at the port, NODATA_TIMEOUT of 2,000
flush_then_retx           new-data job without a packet between a write-back and    flush
                          a retransmission on one buffer
clean_stop                CTRL.enable cleared in mid-traffic, STATUS.idle, reset    clean stop
                          with the DRAM model, retransmission after it
reset_mid                 reset in mid-traffic with the DRAM model reset            reset
apb_first_cycle           APB access in the first cycle after reset                 reset
reset_stream_first_cycle  a packet at full rate with rst_n asserted in its middle,  reset port rules,
                          then a packet whose first beat is offered in the first    first-cycle access,
                          cycle after reset, with an APB access in the same cycle   job after reset
                          and both AXI response readies checked high
hd_valid_one_cycle_reset  an output packet waiting with m_hd_tready low, rst_n low  reset port rules
                          in one cycle a and m_hd_tready high in a + 1, then the
                          next job
no_comb_path              the combinational path probe over back-to-back            no combinational
                          descriptors with soft-buffer reads returning, packets     path
                          with the TID of no job at an idle port and while jobs
                          await data, output backpressure and record responses
                          delayed by 400 cycles
reset_cuts_decode         BG1 at Zc 8 with 20 iterations, reset for one to three    reset, counters
                          cycles 300 cycles after the final header's response,
                          halfway through the decode and 300 cycles before its
                          end, then the counters and a later job
llr_withdraw_in_reset     a packet held with no job queued, withdrawn in the        reset port rules
                          first reset cycle for resets of one, two and three
                          cycles, then the job posted and the packet offered
                          again
withdraw_waiting_beat     four queued stream jobs, memory reads of 5 to 60          reset port rules
                          cycles; eight resets of one to three cycles, each at
                          a first beat that waits with s_llr_tready low (held
                          for a deinterleave store, or in the last two cycles
                          before it is taken), withdrawn in the first reset
                          cycle, then two fresh jobs
idle_until_record         STATUS.idle and CRING_TAIL read back to back from a       STATUS.idle
                          job's descriptor fetch until idle, with 50% stream gaps
err_invalid               descriptors breaking each validity rule                   status
err_stray                 packet for no queued job                                  packet matching
err_later_packet          dropped packet, then a later job's packet                 packet matching
err_nodata                no packet, no-data timeout                                status
err_length                short and long packets                                    status
err_sb_read               read error inside a soft-buffer walk                      zero-old walk
err_sb_read_late          read error on a last burst held for 1,500 cycles, after   zero-old walk
                          the data writes of the earlier bursts
hdr_read_error            read error on the header beat, then a retransmission on   zero-old walk in one
                          the same buffer                                           pass
final_header_error        write error on the final header, then two                 pending header left,
                          retransmissions on the same buffer                        HDR_REJECT
flush_header_error        write error on a flush header between a write-back and    old buffer kept
                          a retransmission on the same buffer
err_sb_write              write errors on a data beat and on a header               header flags
err_bank_invalid          job naming a bank with a bad CRC                          status
err_ofs_read              read error in an offset image, then a job on that bank    bank valid, ofs_done
err_fetch                 descriptor read error                                     fatal status
err_cpl_write             completion record write error, then a new descriptor      fatal status
cpl_backpressure          completion ring of four entries left unread for 6,000     record order, queue
                          cycles with eight jobs queued, then record responses      limit, exact timing
                          held for 2,500 cycles and record addresses refused for
                          2,000 cycles, with short jobs queued behind
throughput                product build: six BG1 codeblocks at Zc = 384,            throughput
                          E = 25,344, Qm 2 and 8, 8 iterations, no early
                          termination, full-rate stream, latency 60 to 200
smoke_zc384               product build: BG1 and BG2 at Zc = 384 with the zero      model compare
                          table and a random per-edge table
all_zc                    product build: every Zc above 32 on both graphs, one      model compare,
                          new-data job each plus random retransmissions, random     exact timing
                          weighted format-1 tables in both banks, limited buffers
                          and fillers, Qm, rv and E drawn from the seed
========================  ========================================================  ======================

The throughput target is measured in throughput. The test checks that each
finish cycle comes no later than the decode time T plus 64 cycles after the
previous one, and it takes the period of a full BG1 iteration from the cycles
of the APP writes, which must not exceed 363 cycles (1.15 cycles per edge).
Both figures are printed on lines starting with ``THROUGHPUT``. The results of
the last regression run are listed below.

==================================  ============================  ==============
Quantity                            Measured                      Limit
==================================  ============================  ==============
finish-to-finish spacing            2,916 cycles (T = 2,908)      T + 64 = 2,972
next decode start after a finish    8 cycles                      none
full BG1 iteration at R = 46        361 cycles, 1.142 per edge    363 cycles
completion record spacing           2,855 to 2,942 cycles         none
==================================  ============================  ==============

bank_swap_start runs the DRAM model at a fixed latency of 80 cycles without
backpressure, so that one job takes the same number of cycles from its doorbell
to its decode start every time. Two runs of the job without a load give that
number. A load requested at or after the decode start must leave the decode
on the old table and read its image only from the finish cycle on. A load
requested earlier must hold the decode start past the last beat of the image,
and the decode must use the new table.

reset_stream_first_cycle asserts ``rst_n`` in the middle of a packet sent at
full rate. The testbench checks the port rules of the Interface
Specification, section 3.1, in every reset cycle, including the cycle in which
``rst_n`` is already high again. In the first cycle after reset it offers the
first beat of the next packet and an APB access phase, and m_axi_bready and
m_axi_rready must be 1 there. No AXI response can be due in that cycle,
because the memory model is reset with the block, so none is offered. The
access must complete with reset values, and the job of that packet must
complete like any other, with its APP writes, output packet and record
matching the model.

hd_valid_one_cycle_reset holds ``rst_n`` low in one cycle a, with an output
packet waiting, and offers ``m_hd_tready`` in a + 1. Both cycles are reset
cycles, so ``m_hd_tvalid`` must be 0 in them and no beat may be taken. The
testbench counts a cycle as a reset cycle when ``rst_n`` is low in it or in
the cycle before, so its port check covers a reset of one cycle as well.
llr_withdraw_in_reset and withdraw_waiting_beat drop ``s_llr_tvalid`` in cycle
a, as a demapper reset with the block may, and the bound checkers must accept
that, also while a job offer or a forwarded beat inside the block waits on
it.

no_comb_path switches on the combinational path probe, which any test can
switch on with ``+comb_probe`` (the word probe after the seed in
``dv/top/tests.txt``, as in the run back_to_back 3 probe). One time unit after the falling edge of every cycle
from the first reset on, when the models have driven the cycle's inputs, the
probe takes every output and then applies three sets of other input values
for one unit each: every AXI, stream, time and ``m_hd_tready`` input changed
at once, every APB input changed at once, and one input alone, chosen in turn
from cycle to cycle (``m_axi_rid`` swapped between 0 and 2 or 1 and 3, the TID
of a queued job with ``s_llr_tvalid`` high, and others). Any output that
changes fails the test, except ``apb_prdata`` and ``apb_pslverr`` under a
change of the APB inputs. The inputs are restored one unit before the rising
edge, so the traffic is not disturbed. ``rst_n`` is not probed. The test
fails unless the probe saw ``m_axi_rid`` 2 offered while a descriptor read
was outstanding, a packet with the TID of no queued job both held and drained,
``m_hd_tvalid`` held and completion responses.

reset_cuts_decode reads every counter in the first cycles after each reset and
BUSY_CYCLES again 200 cycles later, and all must read 0. Each case fails
unless the decode was running at the reset, with APP writes seen and no
record.

The host model reads ID and VERSION at the start of every test and checks
them against 0x534B4C44 and 0x00000101 (Interface Specification, sections
4.1 and 4.3). The register header check (check regs of section 3,
``scripts/check_regs.py``) compares the value of SK_VERSION_VALUE and the
major and minor fields read back through SK_VERSION_MAJOR and
SK_VERSION_MINOR with VERSION_VALUE, RELEASE_MAJOR and RELEASE_MINOR of the
package.

The accuracy target (0.3 dB against the floating-point model at 10% BLER, QPSK
over AWGN, BG2 at a small Zc, 8 iterations, 2,000 codeblocks per point) is
measured with the C model and the NumPy decoder outside ``make test``.

5. Cover Points
===============

The top-level testbench counts every cover point below. Verilator reports no
covergroup coverage, so the hits are counted by the testbench itself and
printed at the end of each run as lines ``COVER name hits``. The check
``cover_summary`` of ``make test`` sums them over every run of
``dv/top/tests.txt`` and fails when a cover point has no hit. Points inside the
block are seen from the ports or from the model, as the second column says.
The third column lists the tests that hit each point in the last regression
run.

====================================  ============================================  ========================
Cover point                           Counted when                                  Hit by
====================================  ============================================  ========================
a position combined twice within one  a combined job has E above Ncb minus the      repetition, min_zc,
transmission (repeat_position)        fillers                                       random_jobs and others
the smallest lifting size (min_zc)    a job with Zc = 2 is decoded                  min_zc, random_jobs
header read waiting on an             a header read follows the final header's      retx_outstanding,
outstanding write-back                response on that buffer within 32 cycles      writeback_order and
(header_read_waits)                                                                 others
offset load requested while its bank  an offset load starts between the decode      bank_swap,
is in use (ofs_load_bank_busy)        start and finish of a job on that bank        bank_swap_start
deadline already past at decode       a DEADLINE_SKIP record has t_start after the  deadline_past
start (deadline_past_at_start)        deadline
reset with AXI transactions           the DRAM model holds transactions when reset  reset_mid,
outstanding (reset_axi_outstanding)   is asserted                                   reset_writeback
APB access phase in the first cycle   the access phase check after a reset passes   apb_first_cycle,
after reset (apb_first_cycle)                                                       reset_mid
both deinterleave stores in use with  the ingest head's packet is held 16 cycles    back_to_back,
a packet waiting                      in a row, starting 16 cycles or more after    hd_backpressure and
(stores_full_packet_waits)            its descriptor arrived                        others
both hard-decision buffers held with  a decode starts within 16 cycles of an        hd_backpressure
a decode waiting                      earlier job's TLAST while the next earlier
(hd_buffers_full_decode_waits)        job also holds its output, more than 16
                                      cycles after that job finished
speculative reads cancelled by early  a decode ends with EARLY_TERM, so the next    early_term_cancel and
termination (et_speculative_cancel)   iteration's first read at S(k+1) precedes     most others
                                      the finish
scoreboard stall on a column written  the model's replay of a decoded job holds a   random_jobs and most
in the same cycle                     read on a busy column until the cycle after   others
(scoreboard_stall_same_cycle)         its write
write-port rule delaying a row's      the model's replay of a decoded job holds a   random_jobs and most
last read (write_port_delay)          row's last read for the previous row's write  others
                                      window
read error restarting a walk after    a read error response arrives after a data    err_sb_read_late
data writes                           write of the same walk was issued
(read_error_after_writes)
pending header with an error          a pending header's write response is an       err_sb_write,
response (pending_header_error)       error                                         pending_header_error
flush header written by a new-data    a NO_DATA or LENGTH_ERROR job with new_data   flush_then_retx,
job without a packet                  had its flush header checked in DRAM          err_nodata and others
(flush_without_packet)
time load during a decode that stops  a decode ends at a boundary that no longer    time_load
at a boundary (time_load_stop)        fits after a time load
each status code and each flag        a record carries the code or flag             random_jobs, err_*,
(code_*, flag_*)                                                                    deadline_cap_late
each lifting-size set above Zc 32 in  a job with Zc above 32 in that set is         all_zc
the product build (zc_set0_above_32   decoded, reported by all_zc runs only
to zc_set7_above_32)
====================================  ============================================  ========================

6. Tests from the Protocol Models
=================================

Each counterexample of the protocol models (Skerryn-LDPC Interface
Specification, section 16) is a test. Every test of the table below exists,
either at the top level or as a case of the decoder-core unit test.

========================  ==============================================================  ==========
Test                      Case                                                            State
========================  ==============================================================  ==========
writeback_order           a new-data job whose data responses return in one cycle and     top level
                          whose final header response is held for 600 cycles, followed
                          by a retransmission on the same buffer: the header read must
                          follow the final header's response
pending_header_order      the DRAM model holds both pending header responses for 600      top level
                          cycles and returns data responses in one cycle: no data write
                          address may be issued before the pending header's response
pending_header_error      the pending header write fails without reaching memory: no      top level
                          data write, final header with write_error, HDR_REJECT on the
                          next job
reset_writeback           reset after the first data write of a retransmission lands:     top level
                          the header left in DRAM is either unusable or lies over the
                          intact old data, and the next job combines with the buffer as
                          left
early_term_cancel         top-level early termination with speculative reads issued, the  top level
                          finish cycle checked against the formula
scoreboard_release        unit test of the decoder core: a column read in the cycle       dec_core
                          after its write commit, never in the same cycle
write_port_short_row      a short row after a longer one with no shared column (degree    dec_core
                          3 after 5, and 6 after 7): the second row's last read waits
                          for the write window
rotation_commit           early termination with the next iteration's first row already   dec_core
                          read: the rotation registers and APP match the model
stored_flush_order        a stored job on a written buffer whose read bursts the DRAM     top level
                          model returns 600 cycles after their addresses and the last
                          one 1,200 cycles after it, followed by a new-data job that
                          ends NO_DATA on the same buffer: the flush's pending header
                          address must follow the stored job's last read beat, and the
                          stored job decodes (not NO_BUFFER)
stored_newdata_order      as stored_flush_order with a new-data job that has its packet   top level
                          in place of the flush, the stored job's header beat returned
                          at once and its data beats 600 cycles later, and write
                          responses in one cycle: no write address before the stored
                          job's last read beat, and the stored job's APP writes match
                          the model
========================  ==============================================================  ==========

7. Protocol Models
==================

``make model`` runs the two Murphi models in ``model/`` outside CI: the
soft-buffer protocol and the decode pipeline. Their last run is listed below.

================  ==============  ===========
Model             States          Run time
================  ==============  ===========
soft_buffer       5,968,607       243 s
layer_pipe        35,842          1 s
================  ==============  ===========

The soft-buffer model's run time depends on the load of the machine, and it
must stay under five minutes. What the models cover and leave out is given in
the Skerryn-LDPC Interface Specification, section 16.

8. Accuracy
===========

``make accuracy`` runs ``python3 dv/tests/cases/accuracy.py``, which measures
the accuracy target outside ``make test``. It decodes the same QPSK codeblocks
over AWGN with the bit-true model and with a floating-point model of the same
layered offset min-sum (same schedule, same offsets in LLR units, no
quantization), for BG2 at Zc = 16, 8 iterations and a uniform offset table,
with 2,000 codeblocks per point, and interpolates the SNR of 10% BLER for
each. The last run gave a gap of 0.05 dB against the 0.3 dB target. The
``--quick`` option runs a smaller smoke version.

A second point measures the weighted update in the same way. It loads a
uniform format-1 table of weight 0.75 (code 14) and offset 0 into the
bit-true model and compares it with a floating-point model of the same
weighted min-sum, in which the C2V magnitude is max(w m - o, 0) with w = 0.75
and no rounding. Its gap is held to the same 0.3 dB, and the target fails
when either gap is above it. The HARQ point of 4-bit storage is given in
section 16.6.

9. Coverage
===========

``make coverage`` builds every unit test and every top-level run of the
layout build with Verilator line and branch coverage, merges the results and
gates lines and branches of ``rtl/`` at 90%. Exclusions, each with its reason,
are listed in ``dv/coverage_exclusions.txt``. Top-level runs of the 384-lane
build are left out, because their coverage build takes over half an hour to
compile. The HARQ unit test is built for the 384-lane build and is included,
because its coverage build, of the DMA alone, takes about three minutes.
The last run gave 96.5% of lines and 97.2% of branches.

10. Formal Proofs
=================

``make formal`` runs SymbiYosys on the harnesses in ``formal/`` at two lanes.
Each proved property is also a concurrent assertion in the unit's bound
checker, where the simulator runs it in every test. A harness constrains the
unit's inputs only by the rules that its real neighbours keep, and each of
those rules that a neighbour in the block must keep is also a checker
assertion. The proofs and their depths are listed below.

==================  ==========================================  ===========================
Unit                Properties                                  Proof
==================  ==========================================  ===========================
sk_app_banks        each half bank is in one state and granted  k-induction, depth 4
                    only when free, a RAM write comes only
                    from a column of the loading job or a
                    write of the decode that holds the half,
                    every word reads back as its owner last
                    wrote it and a side the decode does
                    not hold reads zero, states step only
                    free, loading, loaded, decoding, free, a
                    release frees exactly the decoding
                    halves, and claims follow the rule table
                    of the Interface Specification, section
                    17.2, with at most two jobs loading or
                    loaded
sk_app_banks        13 cover points, among them a pair          cover, reached within 6
(reach)             acquire, a load behind a load and a full    of 24 steps
                    claim held by two waiting jobs
sk_axi_arbiter      W data in address order, each beat once,    k-induction, depth 8
                    address channels carry the granted
                    requester, responses routed by ID
                    through a one-beat skid with RREADY and
                    BREADY from its register, none lost or
                    duplicated, for every subordinate and W
                    timing
sk_axi_arbiter      the same, and grant within 8 cycles (AR)    bounded, 30 cycles from
(progress)          and within 12 cycles that the W order       reset
                    queue has room (AW), under one-cycle
                    stalls and W offered while owed
sk_c2v_store        a read returns the last word written to     k-induction, depth 8
                    its row, through the write buffer
sk_dec_slot         a stop comes only in a row's last write, a  k-induction, depth 10
                    layer-level stop only with et_enable 1,
                    et_layer 1, the clean-row counter at R
                    after the row and k > min_iter or
                    k = min_iter at position R - 1, and
                    always when these hold, with et_layer 0 a
                    stop only at a decision and there by the
                    iteration-level rule, the cap and a failed
                    boundary check always stop, no write
                    request from the stop to the next load,
                    the counter never above R, and stop_pos,
                    NOT_CONFIRMED and EARLY_TERM of the record
sk_dec_slot         7 cover points, among them layer stops      cover, reached within 9
(reach)             after position 0 and after a middle         of 24 steps
                    position, a stop at a decision and a stop
                    that min_iter deferred
sk_harq_dma         no read is presented over a beat whose      k-induction, depth 4
                    write is open, the header read and the
                    pending header wait for every earlier
                    write-back, data follows the pending
                    header's OKAY, the final header follows
                    every data response
sk_layer_sched      no read of a column between its read and    k-induction, depth 4
                    the commit of its write
sk_layer_sched      every commit of a column follows a read of  bounded, 24 cycles from
(commit)            it not yet committed, so nothing is         reset
                    duplicated
sk_ofs_banks        no load write reaches a bank that a decode  k-induction, depth 8
                    holds, a decode never holds a loading
                    bank, one load at a time, the held bank
                    stays valid
sk_out_stage        buffer ownership exclusive, claims of free  k-induction, depth 16
                    buffers only, writes into claimed ones,
                    two job tokens kept in order, a buffer
                    freed only by the job that carries its
                    release, stream and job outputs stable
                    under backpressure
sk_rate_recovery    a deinterleave store is never written       k-induction, depth 12
                    while a gather reads it, while the load
                    stage holds it or while a request on it is
                    open, and reads touch only the held store
==================  ==========================================  ===========================

The proofs of sk_app_banks and sk_out_stage read the units' bound checkers
and prove the checkers' own assertions, so the harness holds only the rules of
the neighbours and the invariants on the design. Their properties are written
as single expressions, because the proof front end takes no implication
operator. The output-stage check that no stream beat is valid in the cycle
after one in which the unit's own reset is asserted stays out of the proof,
which checks that cycle in its harness.

The AW grant of the arbiter also waits for room in its W order queue, which
only the W drain makes. Counted over every cycle, a 12-cycle AW bound fails at
step 24, with four requesters keeping the queue full of three-beat bursts, so
the bound counts only cycles in which the queue has room. The soft-buffer DMA
proof replaces the coverage scan, the APP column loader and the read data by
free values, which only widens the behaviour, and takes Ncb up to 992, so a
walk has at most two read bursts. It closes by induction once the harness ties
the job state, the write queues, the header phase and the read bookkeeping to
its write record, and every read other than the header read lies at or above
the end of the highest write queued in the job. A bounded run of an earlier
form of the harness found a read issued over an open write after a header read
error, which was fixed in the RTL, and the induction fails on that fault. The offset bank proof takes the decode start rule of the
decode control as an assumption, which its checker asserts in every test.

The decode slot proof drives one slot under the rules of the decode control.
A slot starts only with a load, and a decoded job has R from 4 to the graph's
row count. Every decision falls in a row's last-write cycle, row_pos counts the
rows since the start or the last decision, a running job's decision comes
exactly at position R - 1, and iter is 1 after the start and steps by one at a
decision. The harness keeps its own clean-row counter, iteration test and
boundary-check outcome by the rules of the Numerics Specification, section 5,
and checks the slot's stops, write mask and record against them. Depth 10 is
needed for the base case to reach a stop inside an iteration. That the
decision falls on position R - 1 rests on the datapath's write timing, which
the decode-control checker asserts in simulation only (a_last_position_offset,
a_offset_repeats). The proof front end does not take the slot checker's
implications, so the harness states the properties as immediate assertions.

The scheduler proofs watch one column chosen freely at reset, over the real
schedule tables of both graphs, with any row count, period and stop and an
iteration cap that only rises. The read check closes by induction once the
column's scoreboard bit is tied to the harness's in-flight flag. The commit
check is bounded at 24 cycles, which reaches only the first commits of the
first row. That every read is committed within 13 cycles plus three times the
graph's largest row degree, unless the decode stops, is checked in simulation
only (``a_read_committed``).

11. Mutants
===========

``make mutants`` applies the 115 one-line faults of ``dv/mutants.tsv`` to
copies of the tree and runs the test named for each. Every row, and the
equivalence proof of every row proved equivalent, is a make target of its
own, so ``make -j`` runs them side by side, each in one job slot. The first
30 rows were drawn once with ``shuf`` across the units, half
in control logic, and the table says that they are deliberate test bugs. Rows m31 to m40 were drawn the same
way over the lines added or changed for pair decoding
(``scripts/mutants.py draw --add 10 --since v1.0``). Rows m41 to m48 were
drawn the same way over the lines added or changed for per-edge weights
(``--add 8``, with ``--since`` at the last commit before them). The draw put
all eight in the offset loader and the register file, four in control logic
and four in the data path. Rows m49 to m56 were drawn the same way over the
lines added or changed for transport-block desegmentation, three in the
descriptor check and five in the output stage and its TB check, four in
control logic and four in the data path. The output stage's rows run since
then, because its unit test passes. Rows m01 and
m04 left the table because pair decoding removed their lines, and row m09
because the offset loader's word serializer was rewritten for the two image
formats. Row m30 left when the bit-serial CRC of the output stage moved into
the CRC package shared with the transport-block check, which writes its
polynomial choice differently. Rows m57 to m64 were drawn the same way over
the lines added or changed for 4-bit soft-buffer storage, six in the
soft-buffer DMA and its code stages and two in the descriptor check, four in
control logic and four in the data path. Rows m65 to m72 were drawn the same
way over the lines added or changed for layer-level early termination
(``--since`` at the last commit before it) and committed before any run. The
draw put all eight in the decode slot, four in control logic and four in the
data path, and every one is killed by the decoder-core unit test.

Rows m73 to m102 were drawn over every line of the shipped RTL as it stands
after layer-level early termination (``--add 30``, without ``--since``) and
committed before any run. The draw takes the units, the top level, the RAM
wrappers and the interfaces. It leaves out the bound checkers and their bind
files, the packages, the generated schedule tables, the build configurations
and the RAM models. A module that no unit test names takes the test of the
unit that instances it, so the macro wrappers take the RAM test. The top
level and the interfaces take the top-level test clean_stop, which checks
STATUS.idle with jobs in flight. The top level, the RAM wrappers and the
interfaces hold few lines with an operator to fault, and the draw put none of
its rows there. The 30 rows and their results are listed below.

=====  ===========================  ========  ================  ======================
Row    Line                         Class     Operator          Result
=====  ===========================  ========  ================  ======================
m73    sk_app_banks.sv:186          control   invert-condition  killed
m74    sk_dec_slot.sv:141           control   invert-condition  killed, new stimulus
m75    sk_layer_sched.sv:613        control   drop-term         waived
m76    sk_layer_sched.sv:639        control   drop-term         killed
m77    sk_axi_arbiter.sv:180        control   constant          killed, new case
m78    sk_axi_arbiter.sv:224        control   drop-term         killed
m79    sk_axi_arbiter.sv:324        control   stuck-at-0        proved equivalent
m80    sk_fe_cpl_writer.sv:323      control   swap-and-or       killed
m81    sk_fe_matcher.sv:165         control   invert-condition  killed
m82    sk_ofs_loader.sv:104         control   drop-term         killed
m83    sk_ofs_loader.sv:115         control   drop-term         killed
m84    sk_ofs_loader.sv:235         control   constant          killed
m85    sk_harq_dma.sv:328           control   swap-and-or       killed
m86    sk_harq_dma.sv:587           control   comparison        killed
m87    sk_out_stage.sv:133          control   swap-and-or       proved equivalent
m88    sk_dec_ctrl.sv:154           datapath  comparison        killed
m89    sk_dec_slot.sv:93            datapath  drop-term         proved equivalent
m90    sk_layer_sched.sv:515        datapath  invert-condition  killed
m91    sk_ofs_banks.sv:147          datapath  drop-term         killed
m92    sk_fe_cpl_writer.sv:128      datapath  swap-and-or       killed, left the table
m93    sk_harq_app.sv:130           datapath  constant          killed
m94    sk_harq_cov.sv:124           datapath  stuck-at-0        killed
m95    sk_harq_dma.sv:308           datapath  comparison        killed
m96    sk_harq_dma.sv:309           datapath  stuck-at-0        killed
m97    sk_harq_rd.sv:64             datapath  drop-term         killed
m98    sk_rate_recovery.sv:280      datapath  drop-term         killed
m99    sk_rr_corner.sv:211          datapath  drop-term         killed
m100   sk_rr_gather.sv:133          datapath  drop-term         killed
m101   sk_rr_gather.sv:378          datapath  drop-term         killed
m102   sk_tb_check.sv:169           datapath  comparison        killed
=====  ===========================  ========  ================  ======================

Six of these rows survived their first run. Each was closed by a new check
or a proof, or waived, as the following table gives.

=====  ====================================================================
Row    Closure
=====  ====================================================================
m74    The fault loads the iteration cap in every cycle but the one with
       cap_valid, which is harmless while the cap link holds its value. The
       decoder-core testbench now drives random caps, skip flags and start
       times in every cycle without cap_valid, and the fault runs decodes
       past their cap.
m77    The fault starts the AW round-robin at the completion writer after
       reset. The new front-end case "write address order after reset"
       raises the soft-buffer write address in the same cycle as the first
       completion write and expects the lower ID (2) to be granted first.
m79    The fault clears AWREADY of the offset loader, which only reads and
       holds AWVALID low. ``formal/mutants/m79.sby`` proves the arbiter
       with and without the fault equal in every output, unbounded, with
       the loader's write channels as the loader drives them.
m87    The fault reads the hard-decision store of a side the job holds in
       every cycle, and of a side it does not hold on every column load.
       Only the read of a column load is merged, and lanes past the lifting
       size are masked. ``formal/mutants/m87.sby`` proves the output stage
       with and without the fault equal in every output, unbounded, on the
       two-lane proof build, for copies that leave reset in the same state
       and jobs whose lifting size fits their sides.
m89    The fault lets the clean-row counter of a slot run while the slot is
       not live. Every use of the counter is gated by live, and the load
       that makes a slot live clears it. ``formal/mutants/m89.sby`` proves
       the slot with and without the fault equal in every output.
m75    Waived. The fault writes C2V words after the decode has stopped,
       for the row that is read to its end. Every later decode writes the
       C2V word of each row in its first iteration before it reads it in
       its second, so no such word is read. A proof needs the schedule of
       the whole decoder core and was not made.
=====  ====================================================================

Every survivor is listed in ``dv/mutants_waivers.txt`` with its reason. A
row whose reason begins with "equivalent" and that has its own eqy script or
SymbiYosys miter in ``formal/mutants/`` is proved equivalent, and
``make mutants`` runs its proof through ``formal/mutants/run.sh``. Every
other listed row is a waiver, and at most two are allowed, so a third
survivor without a proof fails the target. Of the 115 rows, 108 are killed,
six are proved equivalent (m16, m58, m79, m87, m89 and m104) and one is
waived (m75).

Mutant m16 survives and is proved equivalent to the shipped RTL with eqy
(``formal/mutants/run.sh m16``). Mutant m58 survives as well. It
writes the register that holds a lower half's codes also on an upper half,
which no later beat reads. ``formal/mutants/run.sh m58``
proves the code stages with and without the fault equal in every output they
present as valid, unbounded by k-induction of depth 4, in a SymbiYosys miter
whose walk steps one beat a fire and keeps its format during a walk. eqy
could not prove it, because it cuts both designs at the matched registers and
so loses the walk order. The DMA checker asserts that order in every
simulation (a_walk_steps, a_walk_format_held). The miters of m79, m87 and
m89 are unbounded proofs by k-induction of depth 4 as well. The m87 proof
takes about 11 minutes, and those of m79 and m89 under a minute each.

The HARQ unit test moved to the 384-lane build with its read ahead case
(section 16.3). The thirteen rows that name it were run again there with the
same outcome: twelve are killed and m58 survives.

Rows m103 to m110 were drawn the same way over the lines that stored jobs
added or changed (``--add 8``, with ``--since`` at the last commit before the
feature) and committed before any run. Row m108 left the table because its
fault did not build. The rows and their results are given in section 20.6.
Rows m08 and m61 left the table because stored jobs changed their lines (the
packet matcher's idle test now follows the stray-packet branch, and the
descriptor check's field rule takes qm and e through the stored job's mode
check).

Rows m112 to m119 were drawn the same way over the lines that the convergence
trace and decode counters added or changed and committed before any run. All
eight are killed, as section 21.7 gives. Row m92 left the table because the
record writer now counts record responses apart from trace responses, so its
line is gone. The rows whose lines the feature moved were run again on their
new lines and gave their earlier results. The tables of this section and of
section 20.7 give every row's line as it now stands.

Rows m120 to m123 were drawn the same way (``--add 4``, with ``--since`` at
the last commit before them) over the lines that the registered input stage
of rate recovery, the registered top-level reset, the VERSION register and
the decode control's full-job flag added or changed, and committed before any
run. The draw skips lines that name rst_n, among them the top level's port
gating, and the package is not drawn from. The register file's VERSION read
and the decoder core's port connections give none of the draw's operators a
fault. The draw put three rows in rate recovery and one in the top
level, two in control logic and two in the data path. The rows and their
results are listed below.

=====  ===========================  ========  ================  ==================  =======
Row    Line                         Class     Operator          Test                Result
=====  ===========================  ========  ================  ==================  =======
m120   sk_rate_recovery.sv:86       control   swap-and-or       unit rate_recovery  killed
m121   sk_rate_recovery.sv:345      control   invert-condition  unit rate_recovery  killed
m122   sk_rate_recovery.sv:347      datapath  stuck-at-0        unit rate_recovery  killed
m123   sk_ldpc_top.sv:208           datapath  invert-condition  clean_stop 1        survived, left the table
m124   sk_rate_recovery.sv:330      control   swap-and-or       unit rate_recovery  killed
=====  ===========================  ========  ================  ==================  =======

The rate-recovery testbench kills all three of its rows in its compare of
every combined position with the expected sum. In m120 the ingest counts as
done as soon as the input register is empty, so it can end while beats are
still being scaled and stored. In m121 the scaling register loads in
every cycle but the one after a beat, and in m122 it scales zero in place of
the registered beat. Row m123 inverted the reset branch of the top level's
count of jobs between the hand-off to rate recovery and the completion
writer, so that the count stayed 0. It survived clean_stop and the new test
idle_until_record, which reads STATUS.idle back to back from a job's
descriptor fetch to its record. The count turned out to repeat the
descriptor reader's entries, which every such job holds and STATUS.idle
already waits for, so the count was removed from the top level and m123 left
the table with its line. Row m124 was then drawn the same way (``--add 2``,
one row a class, no data-path line being left) and committed before its run.
In m124 the input register loads in every cycle of the data state, and the
rate-recovery testbench kills it in its compare of combined positions.
The rows whose lines these changes moved (m14, m29, m98, m105,
and checker faults c34, c35, c66 and c67) now name their new lines, were run
again there, and gave their earlier results.

12. Gate-Level Simulation
=========================

``make gatesim`` runs smoke_bg2 on the synthesized netlist of ``make pnr``,
with the kit's cell models and the project's macro models, from unknown
register values. The testbench checks every port-level result and requires
every control output to be known from the first cycle in which ``rst_n`` is
high.

13. Pair Decoding
=================

The checks and tests of this section cover pair decoding (Skerryn-LDPC
Interface Specification, section 17). They run in ``make test`` like those of
the sections above.

13.1 Checks
-----------

The scoreboard checks every rule of pair decoding from the completion records
and the output stream. A record with the paired bit must have a partner
record with the paired bit next to it in job order. Both records must carry
the same t_start, bg and rows, both jobs must be half jobs with the same zc
and ofs_bank, and neither may end with a code other than DECODED or
DEADLINE_SKIP. Every job, paired or not, must finish at
t_start + T(bg, R, iters, stop_pos) exactly, and packets and records must keep
job order. The model compare of section 2 is unchanged, because each job of a
pair computes what it would compute alone.

The APP-write compare observes each half of the lanes on its own, with a
valid bit, a job ID and the written lanes per half (section 2.2), and compares
each half with the model of its job. A job must keep its side for the whole
decode, and a full job must write both sides. With CTRL.pair_disable set, no
record may carry the paired bit. A test can also require that given jobs pair
or decode alone.

Two existing tests changed with the feature, because the descriptor queue
grew to eight entries. stray_full_queue fills the queue with eight jobs
before the held packet of the ninth, and cpl_backpressure queues eight jobs
behind the unread completion ring to reach the queue limit. The host model
keeps the test's setting of pair_disable on every CTRL write, and reads CTRL
back after reset. Existing tests whose adjacent half jobs match will
decode them as pairs, and the checks above apply to them.

13.2 Top-level tests
--------------------

The top-level tests of pair decoding are listed below. They run on the layout
build unless marked as product runs.

=====================  =======================================================  ======================
Test                   Stimulus                                                 Checks
=====================  =======================================================  ======================
pair_sizes             pairs at several half sizes on both graphs, Zc = 2 and   pairing, model
                       Zc = H, with all-zero, uniform and random per-edge
                       tables, and two product runs with a Zc of every set
                       from 36 to 192 on each graph, each pair behind a
                       full job of 16 iterations
pair_differ_bg         adjacent half jobs with different base graphs            no pair
pair_differ_zc         adjacent half jobs with different Zc                     no pair
pair_differ_rows       adjacent half jobs with different active row counts      no pair
pair_differ_bank       adjacent half jobs naming different offset banks         no pair
pair_not_loaded        the second job's packet sent late, so that its load      no pair, first start
                       ends after the first job can start                       not delayed
pair_partner_invalid   the job after a half job breaks a validity rule          no pair across it
pair_partner_nodata    the job after a half job gets no packet                  no pair across it
pair_partner_length    the job after a half job has a packet of wrong length    no pair across it
pair_bank_invalid      two matching half jobs naming a bank with a bad CRC      BANK_INVALID, no pair
pair_off               matching half jobs with CTRL.pair_disable 1, then        no pair, then pairs
                       cleared again
pair_ctrl_enable_only  CTRL written with 1 only after reset, then matching      pairs form
                       half jobs
pair_stop_term         early termination of one job of a pair while the other   finish cycles, model
                       runs on, in both orders
pair_stop_cap          one job of a pair capped by its deadline while the       finish cycles, CAPPED
                       other runs on, in both orders
pair_stop_time_load    time load that stops one job of a pair at a boundary     finish cycles, LATE
                       while the other runs on, in both orders
pair_skip_second       second job of a pair skipped by its deadline, twice in   no hang, buffer freed
                       a row, then further jobs
pair_skip_first        first job of a pair skipped by its deadline, twice in    no hang, buffer freed
                       a row, then further jobs
pair_early_first       first job stopped at iteration 2 by its cap, and by      first TLAST and record
                       early termination, second job running 32 iterations,     before the second
                       at Zc = H, in a layout and a product run                 finish
pair_upper_alone       a half job loaded in an upper half that finds no         decoded alone
                       partner
pair_load_overlap      a half job decoding alone in an upper half, then two     pairs
                       matching half jobs whose packets come back to back, so
                       the second enters the load stage while the first still
                       loads
pair_full_behind       a full job behind two half jobs, waiting for a lower     no deadlock, model
                       and an upper half
pair_mixed_random      full and half jobs of random sizes in random order,      every check above
                       random stream and output backpressure, three layout
                       and three product runs, three in four product half
                       jobs above Zc = 32
pair_bank_swap         offset load into the bank of a running pair              table change after
                                                                                the later finish
pair_retx_outstanding  retransmission of a paired job's codeblock while its     read ordering
                       write-back is outstanding
pair_hd_backpressure   output held over several pair decodes, so pairs hold     decode start, packets
                       both hard-decision buffers
pair_reset_mid         reset in the middle of a pair decode, then an APB        reset, first cycle
                       access in the first cycle after reset                    access
pair_throughput        back-to-back BG1 pairs at Zc = H, 8 iterations, no       throughput
                       early termination, full-rate stream; a product run at
                       Zc = 192 and a layout run at Zc = 16
=====================  =======================================================  ======================

In pair_early_first the delay from the first job's finish to its TLAST must
not exceed that of an unpaired job of the same size in the same run, with the
sink always ready. In pair_not_loaded the first job's t_start must come
before the write response of the second job's final soft-buffer header.

The pair throughput target is measured in pair_throughput. The first job of
the run starts alone, because the decoder is idle when its load ends, and
every later job must be paired, so the run has an odd number of jobs.
Completions of consecutive pairs must come no further apart than the decode
time T plus 64 cycles, which is 2,972 cycles at T(BG1, 46, 8) = 2,908, so two
codeblocks complete per decode time. The test prints its figures on lines
starting with ``THROUGHPUT``.

13.3 Unit tests and proofs
--------------------------

The shift unit test covers the rotation of both lane halves for every
lifting size up to H, every shift and both directions, with different data in
the two halves, in both builds. The check-node test scores the flags of each
side on its own. The memory test (dec_mem) claims half banks by every rule of
the claim table, including the limit of two jobs loading or loaded and a full
job waiting for a lower and an upper half, and checks load routing, per-side
reads and write masks. The decoder-core test adds half jobs alone on either
side, pairs with equal and different iteration counts, early termination,
caps, boundary stops and skips of either job, and refused pairs, and checks
the hand-on order and cycles. The deadline test starts pairs with a deadline
set per slot.

The proof of sk_app_banks (section 10) shows that no half bank is owned by
two jobs, that the loader never writes a half bank that a decode holds, and
that every loaded half bank is decoded or released exactly once. Each
property is also a concurrent assertion in the unit's checker.

13.4 Cover points
-----------------

The cover points below belong to the list of section 5 and gate
``cover_summary`` like the others. The point pair_upper_alone is seen from
the APP-write observation, and the others from the ports.

================================  =================================================
Cover point                       Counted when
================================  =================================================
pair_formed                       two records with the paired bit are written
pair_refused_<reason>             a half job decodes alone, for each case of the
                                  Skerryn-LDPC Interface Specification, section
                                  17.6 (full, differ, not_loaded, partner_error,
                                  bank_invalid, disabled)
pair_first_out_early              the first job's TLAST comes before the second
                                  job's finish
pair_one_skipped                  a pair has one DEADLINE_SKIP record
pair_upper_alone                  a half job decodes alone in an upper half
pair_full_behind_halves           a full job follows two half jobs that decoded
                                  alone
pair_hd_buffers_full              a pair starts within 16 cycles of an earlier
                                  job's TLAST while the next earlier job also
                                  holds its output
================================  =================================================

14. Per-Edge Weights
====================

The checks and tests of this section cover the weighted check-node update
(Skerryn-LDPC Numerics Specification, section 4.3) and the format-1 offset
tables (Skerryn-LDPC Interface Specification, section 8). They run in
``make test`` like those of the sections above.

14.1 Checks
-----------

The bit-true model applies the weighted magnitude on the write side and on
the rebuilt old C2V, and it loads images of both formats with their CRCs. The
model compare of section 2 is unchanged. The host model writes images of both
formats and computes their CRC-32 on its own, with the format byte after a
format-1 image. After every load it checks STATUS.ofs_busy, the valid and
format bits of both banks and INT_STATUS.ofs_done against the model.

The existing tests keep their format-0 images. A format-0 image loads every
weight code as 0, so their expected results do not change. One existing test
changes with the feature. all_zc loads random weighted format-1 tables into
both banks (section 4).

14.2 Top-level tests
--------------------

The top-level tests of per-edge weights are listed below. They run on the
layout build.

====================  =======================================================  ======================
Test                  Stimulus                                                 Checks
====================  =======================================================  ======================
wgt_same_results      the same jobs on a format-0 image and on a format-1      identical APP writes,
                      image with the same offsets and every weight code 0      packets and records
                                                                               apart from times
ofs_zero_fmt1         jobs on an all-zero format-1 table, then the same jobs   identical results,
                      on an all-zero format-0 table                            plain min-sum
wgt_normalized        a uniform weight below 1.0 with zero offsets             model
                      (normalized min-sum) on both graphs
wgt_uniform           a uniform weight and a uniform offset on both graphs     model
wgt_random            random per-edge weights and offsets, including codes 8   model, iteration 20's
                      (w = 0) and 7 (w = 1.875), on both graphs, with more     entries reused
                      than 20 iterations
ofs_two_formats       a format-0 image in one bank and a format-1 image in     format bits, model
                      the other, jobs alternating between the banks, then
                      the formats exchanged
wgt_bank_swap         a load of the other format into the running decode's     table and format
                      bank, requested mid-decode, in both directions           change between jobs
ofs_fmt_mismatch      a format-1 image loaded as format 0 with its format-1    bank invalid, format
                      CRC, a format-0 image loaded as format 1 with its        bit 0, BANK_INVALID
                      format-0 CRC, each followed by a job on the bank
ofs_fmt1_crc_error    a format-1 load with a wrong OFS_CRC, then a job on the  bank invalid, ofs_done,
                      bank                                                     BANK_INVALID
ofs_fmt1_read_error   a read error response on one burst of a format-1 load,   321 beats read, bank
                      then a job on the bank                                   invalid, ofs_done,
                                                                               BANK_INVALID
ofs_fmt1_reset        reset during a format-1 load, then an APB access in the  reset values, both
                      first cycle after reset                                  banks invalid, first
                                                                               cycle access
pair_weighted         matching half jobs on a bank holding a random format-1   pairing, model
                      table
====================  =======================================================  ======================

Each test checks its premise on the model. In ofs_fmt_mismatch the CRC that
the load computes must differ from the OFS_CRC written, and in
wgt_random the images must hold both codes 8 and 7 and the clamp at 31 must be
reached.

14.3 Unit tests and runs
------------------------

The check-node lane test covers every weight code, every minimum from 0 to 31
and every offset, 8,192 cases, on the write side and on the rebuilt old C2V,
each against the formula of the Skerryn-LDPC Numerics Specification, section
4.2. The decoder-core test runs random weighted tables in its cases. The
front-end test covers a format-1 load, its CRC with the format byte, the
STATUS format bits and the OFS_CTRL format field, including a start written
while a load runs, whose bank and format are kept for the next load.

``make accuracy`` adds the weighted point of section 8. The loop depth is
covered by synthesis of sk_cnu_lane alone at 2,500 ps, by ``make synth`` of the
product build and by the schedule check, which must still give
P(BG1, 46) = 361 and P(BG2, 42) = 243.

14.4 Cover points
-----------------

The cover points below belong to the list of section 5 and gate
``cover_summary`` like the others. The loads and decodes are seen from the
ports, and the weight codes and the clamp from the model.

================================  =================================================
Cover point                       Counted when
================================  =================================================
wgt_fmt1_load_pass                a format-1 load ends with its bank valid
wgt_fmt1_crc_fail                 a format-1 load without a read error ends with
                                  a CRC mismatch
wgt_fmt1_decode                   a job is decoded on a bank holding a format-1
                                  image
wgt_code8_applied                 weight code 8 (w = 0) is applied to an edge of a
                                  decoded job
wgt_code7_applied                 weight code 7 (w = 15/8) is applied to an edge of
                                  a decoded job
wgt_clamp_31                      a weighted magnitude minus its offset is above 31
                                  and is clamped to 31
================================  =================================================

15. Transport-Block Desegmentation
==================================

The checks and tests of this section cover marked jobs, their shares and the
TB CRC (Skerryn-LDPC Interface Specification, section 18). They run in
``make test`` like those of the sections above.

15.1 Checks
-----------

The bit-true model takes the TB step of the Interface Specification, section
18.4, for every marked job that is not INVALID, in job order, on four
contexts of its own that a reset closes. It forms the packet of a marked job
from the job's share and sets the TB flags in its status. The compare of
section 2 is unchanged and covers every beat, TUSER and record field,
including dw3.

TBs are built outside the model. A test draws a random payload, with its
length A from py3gpp's TB size function where the test uses 3GPP sizes,
attaches the TB CRC with py3gpp's CRC function and segments the result with
py3gpp's segmentation function, which also attaches each codeblock's CRC24B.
The codeblocks are then encoded and rate matched like those of unmarked jobs.
Under the codeblock sizes of 3GPP TS 38.212, section 5.2.2, a TB of more than
one codeblock needs a Zc of at least 208, which lies beyond the layout build
and above H. Where a test needs more codeblocks than that allows, such as
every C > 1 in the layout build and pairs inside a TB, the testbench segments
by the same rules with the largest codeblock size lowered to the K of a Zc
that it chooses. It draws A so that every part is a whole number of bytes and
still takes both CRCs from py3gpp. Its segmentation is checked against
py3gpp's on 3GPP sizes. Besides the model compare, the shares of every TB
that closes with TB_CLOSED alone are concatenated and compared with the
payload that was sent.

The existing tests post unmarked jobs with dw5 written as 0, so their
results do not change and their records carry 0 in dw3. The host model
writes dw5 as each test gives it and, in tb_subset_retx, assembles the TB
from shares and unmarked packets as the Interface Specification, section
18.6, describes, then checks the TB CRC on its own.

15.2 Top-level tests
--------------------

The top-level tests of TB desegmentation are listed below. They run on the
layout build unless marked as product runs.

====================  =======================================================  ======================
Test                  Stimulus                                                 Checks
====================  =======================================================  ======================
tb_single             C = 1 with crc_type CRC24A and with CRC16 on both        shares, TB_CLOSED,
                      graphs, with passing and failing CRCs                    TB_CRC_FAIL equal to
                                                                               CRC_FAIL
tb_multi              C = 2 to 9 on both graphs and one TB of C = 255, the     shares, payload,
                      largest count that cb_count holds                        TB_CLOSED
tb_share_lengths      shares of every length modulo 8 bytes, for r < C - 1     beat count, bits past
                      and for r = C - 1 with each L_TB                         S zero
tb_crc_positions      the TB CRC ending at every byte position of a beat,      TLAST, TB CRC result
                      for C > 1 and for C = 1 with each TB CRC, with the
                      sink always ready and with backpressure on the last
                      beat
tb_crc_fail           a payload bit flipped after the TB CRC is attached and   TB_CRC_FAIL without
                      before segmentation, so that every codeblock CRC         CRC_FAIL
                      passes
tb_not_decoded        each not-decoded cause inside a TB (no data, length      no packet,
                      error, deadline skip, bank invalid) at r = 0, at         TB_INCOMPLETE,
                      0 < r < C - 1 and at r = C - 1                           TB_CLOSED without a
                                                                               packet
tb_invalid_inside     an INVALID codeblock at r = 0, inside and at r = C - 1   no step, TB_INCOMPLETE
                      of a TB
tb_out_of_order       r swapped, repeated and skipped, and C or K' changed     TB_INCOMPLETE
                      mid-TB
tb_orphan             an orphan with r < C - 1 and with r = C - 1, on a        TB_INCOMPLETE, abandon
                      context never opened and on one just closed, followed
                      by its next codeblock and by a new TB with r = 0
tb_missing_last       a TB without its last codeblock, followed by unmarked    every packet and
                      jobs, a clean stop and a new TB on the same context      record, abandon flag
tb_two_contexts       two TBs interleaved on different contexts, and on the    flags of the
                      same context with equal and with different K'            Interface
                                                                               Specification,
                                                                               section 18.8
tb_interleaved        four TBs on the four contexts interleaved in job         every TB checked
                      order, with random C and unmarked jobs between
tb_abandon            a job with r = 0 on an open context at every r of the    TB_INCOMPLETE on
                      open TB, with a new TB of C = 1 and of C > 1             r = 0
tb_back_to_back       TBs back to back on one context and on alternating       model
                      contexts, full-rate stream
tb_pairs              codeblocks of a TB decoding as pairs at Zc = H and       step order, flags,
                      below, with the second job finishing first and with      model
                      one job of a pair skipped by its deadline
tb_subset_retx        a TB with two failed codeblocks, which are then          payload, TB CRC of the
                      retransmitted as unmarked jobs, and then the whole TB    host model
                      posted again marked
tb_backpressure       random output backpressure across shares, and the sink   packets, decode start
                      held for 20,000 cycles over the closing jobs of two
                      TBs
tb_reset_mid          a reset in the middle of a TB with two contexts open,    reset, first cycle
                      an APB access in the first cycle after reset, then       access, orphan
                      the rest of the TB and a new TB on the same context
tb_long               C = 20, above the descriptor queue depth of 8, with      record order, no
                      a completion ring of 8 entries that the host reads       hang
                      only when it is full
tb_invalid_marks      marked descriptors breaking each rule of the             INVALID, dw3 copy
                      Interface Specification, section 6.3, and unmarked
                      descriptors with any value in the other dw5 fields
tb_3gpp               product build: a TB of C = 4 (BG1, Zc = 384, A =         iterations, TB_CRC_FAIL
                      31,752) whose codeblocks stop after 4, 5, 3 and 6        after CRC_FAIL,
                      iterations, a TB of C = 3 (BG2, Zc = 288, A = 7,680)     payload bytes against
                      whose codeblock 1 is lost in the channel, and a TB of    py3gpp's, pairs
                      C = 4 at Zc = 192 decoding as two pairs, each pair
                      behind a full-lane job
throughput_tb         product build: the jobs of throughput marked as one      throughput
                      TB of C = 6 (A = 50,520, K' = 8,448)
pair_throughput_tb    pair_throughput with every job marked, a product run     pair throughput
                      at Zc = 192 and a layout run at Zc = 16
====================  =======================================================  ======================

Each test checks its premise on the model. In tb_crc_positions every byte
position of the TB CRC's end must be reached for each TB CRC, and in
tb_crc_fail the TB CRC must fail while no codeblock CRC does. In tb_long the
completion ring must be full at least once while the TB is open.

tb_3gpp takes its first two TBs whole from py3gpp. A comes from the TB size
function, the graph, C, Zc and F from its shared-channel information, and E
from an allocation of 110 and 74 resource blocks at 16QAM, whose symbols
divide evenly among the codeblocks. The third TB is segmented at Zc = 192 as
section 15.1 describes, because 3GPP segmentation gives no C > 1 at a half-lane
size. Every codeblock has an Es/N0 of its own, and with early termination on
the generator checks on the model that the codeblocks of a TB stop at
different iterations, that the lost codeblock fails its CRC and that the TB
CRC over the decoded parts fails. The testbench checks the same on the
records. The lost codeblock is DECODED after its 8 iterations with CRC_FAIL,
so its TB closes complete, and the last codeblock must carry TB_CLOSED and
TB_CRC_FAIL without TB_INCOMPLETE (Interface Specification, section 18.4).
The testbench also forms that TB CRC itself over the parts, taking the lost
one as its packet carries it, and requires it to fail. For every share of a
codeblock whose CRC passes, it places the share at payload byte r (K' - L) / 8,
reverses the bits of each byte and compares the bytes with those that the
generator packed from py3gpp's payload. Over a whole TB it then checks CRC24A
across these bytes and the TB CRC that py3gpp attached.

throughput_tb and pair_throughput_tb keep the limits of throughput and
pair_throughput. Finish cycles of consecutive jobs, and the later finish
cycles of consecutive pairs, must come no further apart than T + 64 cycles, which is 2,972 cycles at
T(BG1, 46, 8) = 2,908, and the TB of throughput_tb must close without
TB_CRC_FAIL or TB_INCOMPLETE. Both print their figures on lines starting with
``THROUGHPUT``.

15.3 Unit tests
---------------

The output-stage unit test adds marked jobs. It checks the share masking for
every share length modulo 64 bits and every beat count up to the largest
K' of the build, with the bits past S zero and TLAST on the right beat. It
checks the TB CRC engine against a bit-serial reference of the CRC of 3GPP TS
38.212, section 5.1, for CRC24A and CRC16, over random parts of every length
modulo 64 bits and ending at every byte position of a beat, with the register
carried between jobs on all four contexts, and the TLAST of each marked packet
against the cycle in which both CRC results are known.

15.4 Cover points
-----------------

The cover points below belong to the list of section 5 and gate
``cover_summary`` like the others. tb_orphan_seen and tb_crc_end_last_byte
are seen from the model, and the others from the records.

================================  =================================================
Cover point                       Counted when
================================  =================================================
tb_closed_pass                    a job with C > 1 closes its TB with TB_CLOSED
                                  and neither TB_CRC_FAIL nor TB_INCOMPLETE
tb_crc_fail_seen                  a job closes its TB with TB_CRC_FAIL, and no
                                  codeblock of the TB has CRC_FAIL
tb_incomplete_seen                a job with C > 1 closes its TB with
                                  TB_INCOMPLETE
tb_abandon_seen                   a job with r = 0 carries TB_INCOMPLETE
tb_orphan_seen                    a marked job with r > 0 finds its context
                                  closed
tb_context_3_used                 a TB on context 3 closes
tb_single_crc16                   a DECODED job with C = 1 and crc_type CRC16
                                  closes its TB without TB_CRC_FAIL
tb_crc_end_last_byte              the part of a DECODED job that closes its TB
                                  ends in the last byte of a beat
================================  =================================================

15.5 Checker assertions and mutants
-----------------------------------

The output-stage checker gains five assertions on marked jobs: a context
closes only on a step with r = C - 1 (``a_tb_close_last``), TB_CLOSED only
when r = C - 1 (``a_tb_closed_last``), TB_CRC_FAIL only with TB_CLOSED
(``a_tb_crc_fail_closed``), no TB flag on an unmarked or INVALID job
(``a_tb_flags_marked``) and exactly ceil(S / 64) beats in a marked packet
(``a_tb_packet_beats``). Each has a planted fault, rows c18 to c22 of the
checker fault table (``dv/checker_faults.tsv``), that must fire in its named
test under ``make checker-faults``. That TLAST comes only after every
soft-buffer write response of its job is checked, as for unmarked jobs, by
``a_packet_of_head`` with the soft-buffer checker, because the output stage
does not see the write responses.

Rows m49 to m56 of the mutant table (section 11) were drawn over the lines
added or changed for this feature and committed before any run.

16. 4-Bit Soft-Buffer Storage
=============================

The checks and tests of this section cover the 4-bit soft-buffer format, its
level tables and the header rules of both formats (Skerryn-LDPC Interface
Specification, sections 6.3 and 10, and Numerics Specification, section 3.8).
They run in ``make test`` like those of the sections above.

16.1 Checks
-----------

The bit-true model takes the format and levels of a job from
``sk_model_job_sb_format``, called after ``sk_model_job_open``, and treats a
job without the call as byte format. It checks the old header by the rule of
the Interface Specification, section 10.3, reads an old 4-bit position as the
value of its code, combines as for byte buffers and stores the combined values
as codes by the Numerics Specification, section 3.8. It gives the expected
buffer image, header and data beats, through the soft-buffer calls that serve
byte buffers. Its store keeps the raw bytes of each address in both formats,
so a format change on one address is checked against the bytes that lie in
DRAM. The compare of section 2 is unchanged. It covers every APP write, and
the header and every byte of each buffer after its write-back, including the
nibbles past Ncb. After a read-error restart the model expects the APP bank
to hold the new values and the buffer their codes (design review, finding
Q1).

The existing tests post byte-format jobs, so their expected results do not
change. The host model writes dw10 and dw11 as each test gives them, and
sb4_byte_levels_ignored fills the level bits of byte-format descriptors.

16.2 Top-level tests
--------------------

The top-level tests of 4-bit storage are listed below. They run on the layout
build unless marked as product runs.

=======================  =======================================================  ======================
Test                     Stimulus                                                 Checks
=======================  =======================================================  ======================
sb4_harq_process         one 4-bit HARQ process of three transmissions (rv 0, 2   model, unsent
                         and 3) with repetition within a transmission, fillers,   positions keep their
                         a limited buffer and punctured columns, every Qm, at     code
                         the smallest Zc, with odd and even walk-beat counts,
                         on seeds 1 and 2
sb4_harq_product         product build: the same at Zc = 384 with Ncb = 25,344    model
sb4_tables               level tables at their extremes (1 to 7 packed, 25 to     model
                         31 packed, wide tables up to 31) and random valid
                         tables
sb4_ties                 combined values exactly on each threshold of several     ties away from zero
                         tables
sb4_retx_outstanding     a retransmission arriving while the previous 4-bit       read ordering
                         write-back is outstanding
sb4_read_error           a read error on the second read burst of a 4-bit walk    APP bank new values,
                                                                                  buffer their codes
sb4_write_error          write error responses on a 4-bit walk, then the next     header flags,
                         job on the buffer                                        HDR_REJECT
sb4_hdr_read_error       the same as hdr_read_error on 4-bit buffers               zero-old walk in one
                                                                                   pass
sb4_final_header_error   the same as final_header_error on 4-bit buffers           pending header left,
                                                                                   HDR_REJECT
sb4_flush_header_error   the same as flush_header_error on 4-bit buffers           old buffer kept
sb4_reject_format        a retransmission after a format change, byte to 4-bit    HDR_REJECT, ZERO_OLD
                         and 4-bit to byte
sb4_reject_levels        a 4-bit retransmission with a changed level table        HDR_REJECT, ZERO_OLD
sb4_byte_levels_ignored  a byte-format HARQ process whose descriptors carry       combines normally
                         nonzero level bits
sb4_flush                4-bit new-data jobs ending NO_DATA and LENGTH_ERROR      pending header with
                                                                                  format and levels
sb4_invalid_levels       4-bit descriptors breaking each rule of the level        INVALID, buffer
                         table                                                    untouched
sb4_mixed                byte and 4-bit jobs back to back on different buffers,   model
                         random
sb4_pairs                4-bit jobs decoded as pairs                              pairing, model
sb4_tb                   4-bit jobs in a marked transport block                   shares, TB flags,
                                                                                  model
sb4_backpressure         output and AXI backpressure on 4-bit jobs                model
sb4_reset_mid            a reset in the middle of a 4-bit walk, then an access    reset, first cycle
                         in the first cycle after reset                           access
throughput_sb4           product build: the jobs of throughput with 4-bit         throughput
                         buffers
pair_throughput_sb4      product build: pair_throughput with 4-bit buffers        pair throughput
sb4_read_ahead           product build: 4-bit retransmissions on full-size        model
                         buffers with fast reads and the write channel held
                         for 300 to 600 cycles at a time
=======================  =======================================================  ======================

Each test checks its premise on the model. In sb4_harq_process a position
covered by one transmission must go uncovered in a later one, and both walk
parities must occur. In sb4_ties every threshold of each table must be met by
a combined value, among them a tie between two levels. In sb4_read_error the
error must fall on the second read burst and at least one new value must
differ from the value of its code, so that finding Q1 is visible. In
sb4_invalid_levels each rule is broken on its own (L1 = 0, two equal levels,
a level below the one before it) at several positions of the table. In
sb4_reject_levels one case changes a single level by one.

throughput_sb4 and pair_throughput_sb4 keep the limits of throughput and
pair_throughput. Finish cycles of consecutive jobs, and the later finish
cycles of consecutive pairs, must come no further apart than T + 64 cycles, which is 2,972 cycles at
T(BG1, 46, 8) = 2,908. Both print their figures on lines starting with
``THROUGHPUT``.

16.3 Unit tests and proofs
--------------------------

The HARQ unit test (harq_dma) adds the 4-bit cases below, checked against its
own reference of the Interface Specification, section 10, and Numerics
Specification, section 3.8.

=======================  =============================================================
Case                     Checks
=======================  =============================================================
walks                    4-bit walks of odd and even walk-beat counts up to the
                         build's largest Ncb: the read split, the write packing, the
                         upper half 0 in the last beat of an odd walk, and the beats
                         read and written in each format
combine                  old codes read as their levels, uncovered positions written
                         back with their old codes, fillers loaded as +31, every
                         threshold of several tables, and APP columns loaded with the
                         combined values rather than their stored values
headers                  a header of the other format, one with other levels, and
                         byte-format jobs with nonzero level bits on a byte-format
                         header; the format and levels of the pending, final and
                         flush headers
read error               a read error on the second read burst of a 4-bit walk: the
                         APP columns hold the new values and the written beats their
                         codes (finding Q1)
write error              error responses on a 4-bit data beat and on the pending
                         header
back to back             4-bit and byte-format walks back to back at one walk beat a
                         cycle
read ahead               full-size 4-bit retransmissions (BG1, Zc = 384, 397 stored
                         beats) whose reads fill the 128-beat read buffer, with the
                         new sums of the last stored beat of a read burst held twice
                         the longest read latency before its lower half and again
                         between its halves: the APP columns and every stored code
                         against the reference
=======================  =============================================================

The unit test runs on the 384-lane build, because a walk of the layout build
spans at most 34 stored beats and never reuses a read-buffer slot. In the read
ahead case each split falls on the last stored beat of read bursts 0, 3, 7, 11
and 15, so that the burst eight later, which would take over its slot, is a
full one. The test checks its premise at each split. When the lower half is
issued, the reads asked for must reach exactly 128 beats past the start of the
split beat's burst, and the gap to the upper half must exceed the longest read
latency by more than 32 cycles. A slot freed after the first of its two walk
beats lets that burst land in the split beat's slot, so the upper half
combines a beat 128 later. The planted fault of row c25 of the checker fault
table does exactly that and fires ``a_walk_slot_intact``. With the DMA checker
left out of the build it also fails every seed through the data compare alone,
on the APP columns and the stored codes of the upper halves of the split
beats.

The soft-buffer order proof of section 10 (sk_harq_dma) takes the format of
each job as a free input, with Ncb up to 992 as before, so a 4-bit walk spans
17 beats and two read bursts. Its properties are unchanged, since the format
changes no rule of order (Interface Specification, section 16.1), and they
must hold in both formats.

16.4 Cover points
-----------------

The cover points below belong to the list of section 5 and gate
``cover_summary`` like the others. sb4_tie and the two reject points are seen
from the model, and the others from the ports and the DRAM model.

================================  =================================================
Cover point                       Counted when
================================  =================================================
sb4_job                           a 4-bit job's buffer is checked after its
                                  write-back
sb4_odd_walk                      a 4-bit walk has an odd number of walk beats
sb4_even_walk                     a 4-bit walk has an even number of walk beats
sb4_tie                           a combined value of a 4-bit job lies halfway
                                  between two levels
sb4_reject_format                 a header is rejected only because its format
                                  differs from the job's
sb4_reject_levels                 a 4-bit header is rejected only because its
                                  levels differ from the job's
sb4_restart                       a 4-bit walk restarts after a read error
sb4_flush                         a 4-bit new-data job's flush header is checked
                                  in DRAM
sb4_pair                          two 4-bit jobs decode as a pair
sb4_write_error                   a write of a 4-bit walk has an error response
================================  =================================================

16.5 Checker assertions
-----------------------

The soft-buffer DMA checker gains the assertions below, which every test runs.

============================  ===========================================================
Assertion                     Holds when
============================  ===========================================================
a_code_of_combined            every code written by a 4-bit walk is the code of its
                              position's combined value under the job's thresholds
a_untouched_code_kept         with a usable old buffer, a position that the
                              transmission does not cover is written back with the
                              code that was read for it
a_stored_beats_read,          a walk reads and writes the beats of the Interface
a_stored_beats_written,       Specification, section 10.3, for its format
a_stored_beat_count
a_stored_past_ncb_zero        every byte or nibble past Ncb in a written data beat is
                              0, which includes the upper half of the last beat of an
                              odd 4-bit walk
a_walk_slot_intact            the stored beat of the walk beat being issued is still
                              in its read-buffer slot, so no slot is freed before both
                              of its halves are used (row c25 of the checker fault
                              table, in the HARQ unit test's read ahead case)
a_header_format               every header written carries the job's format, and the
                              job's levels in the 4-bit format or 0 in the byte format
a_walk_steps,                 the walk steps one beat a fire or returns to 0, and the
a_walk_format_held            format holds still during a walk (the order that the
                              proof of mutant m58 assumes, section 11)
============================  ===========================================================

The beat counts apply to walks without error responses and, for reads, to jobs
with a usable header or with new_data. The uncovered-position assertion excludes the code (1, 0),
which the block never writes and which is written back as (0, 0).

16.6 Accuracy
-------------

``make accuracy`` adds a HARQ point. Each codeblock is sent twice, as rv 0 and
then as rv 2 with new noise, and decoded after the second combine, under the
conditions of section 8 otherwise (QPSK over AWGN, BG2 at Zc = 16, 8
iterations, 2,000 codeblocks a point). The bit-true model with 4-bit storage
and the recommended level table (Numerics Specification, section 3.9) is
compared with the floating-point model with unquantized combining, in which
the LLRs of both transmissions are added without quantization. The SNR of
10% BLER of the second decode must lie within 0.3 dB of that of the
floating-point model, and the target fails when it does not. The bit-true
model with byte storage is measured at the same point, and its gap is
reported beside the 4-bit one. The recommended table is chosen by this
measurement.

17. Layer-Level Early Termination
=================================

The checks and tests of this section cover the termination after any row
(Skerryn-LDPC Numerics Specification, section 5.3, and Interface
Specification, section 11.1). They run in ``make test`` like those of the
sections above.

17.1 Checks
-----------

The bit-true model keeps the clean-row counter of each job over the job's own
lanes, stops by the rule of the Numerics Specification, section 5.3, and gives
the stop position with the iteration count. The compare of section 2 is
unchanged. It covers every APP write up to the last write of the stop
position, so a write of a job or half after its stop position fails the
compare, because the model has none. It also covers the hard decisions in the
output stream and every record field, including stop_pos and the flags.

The scoreboard checks the finish cycle of every decoded job against the
extended formula, t_finish - t_start = T(bg, R, iters, stop_pos), with P,
T_START and the W table published in the timing document ("Decode timing").
It also requires stop_pos R - 1 on every decoded job with et_layer 0 or
et_enable 0, so every existing run, all of which post et_layer 0, is checked
against today's formula T(bg, R, iters) unchanged. stop_pos R - 1 on their
decoded jobs is the only change to their expected results. The scoreboard
also requires stop_pos 0 on every job that is not decoded.

17.2 Top-level tests
--------------------

The top-level tests of layer-level termination are listed below. They run on
the layout build unless marked as product runs. Every job in them has
et_enable 1 and et_layer 1 unless the stimulus says otherwise.

=======================  =======================================================  ======================
Test                     Stimulus                                                 Checks
=======================  =======================================================  ======================
et_layer_positions       stops at every position of R = 4 on both graphs, and at  finish cycles against
                         positions 0 and R - 1 of R = 46 on BG1 and R = 42 on     the W table, stop_pos,
                         BG2                                                      model
et_layer_window          a clean window that starts inside one iteration and      stop in the later
                         ends inside the next, on both graphs                     iteration, iters,
                                                                                  finish cycle
et_layer_min_iter        a job clean from mid-iteration before min_iter (R = 46,  deferred stop at the
                         min_iter = 3), and min_iter = 2 with a clean first       end of iteration
                         iteration                                                min_iter, EARLY_TERM
et_layer_cap             decodes that reach their cap without a clean window,     NOT_CONFIRMED,
                         and one whose counter reaches R only at the boundary     stop_pos R - 1, no
                         of its cap                                               EARLY_TERM
et_layer_time_load       time loads during decodes, so that a boundary check      boundary stop with
                         ends one decode and another passes its check and then    stop_pos R - 1 and
                         stops inside the next iteration                          NOT_CONFIRMED, LATE,
                                                                                  stop inside the next
                                                                                  iteration with
                                                                                  EARLY_TERM, finish
                                                                                  times
et_layer_deadline_skip   jobs whose min_iter does not fit their deadline, and     DEADLINE_SKIP with
                         capped jobs that stop inside their last iteration        iter_cap and t_finish
                                                                                  = t_start, stop_pos
                                                                                  0, CAPPED with
                                                                                  EARLY_TERM
et_layer_without_enable  the same jobs with et_enable 0 and et_layer 1, and with  identical APP writes,
                         et_enable 0 and et_layer 0                               packets and records
                                                                                  apart from times
et_layer_pairs           pairs whose jobs stop at different positions, in both    per-half stops,
                         orders, and a pair with et_layer 1 on one job only       finish cycles,
                                                                                  hand-on order, model
et_layer_pair_mix        pairs whose jobs stop after the same position of the     per-half stops, flags,
                         same iteration, pairs with one job stopping inside an    finish cycles,
                         iteration while the other runs to its cap (not           hand-on order, next
                         confirmed, or with its counter at R at the cap, R = 4),  decode start, model
                         in both orders, and pairs with one job skipped by the
                         deadline scheduler, in both orders, seeds 1 and 2
et_layer_random          random jobs of both graphs with random et_enable and     every check above
                         et_layer, random per-edge tables, pairs, stream and
                         output backpressure, seeds 1 and 2
all_zc_layer             product build: the jobs of all_zc with et_enable 1 and   model compare,
                         et_layer 1, seeds 1 and 2                                exact timing
et_time_load_test_pass   with et_layer 0 and 1, time loads whose boundary check   EARLY_TERM, LATE,
                         ends a decode at the boundary where the test passes,     NOT_CONFIRMED,
                         also late and after a min_iter deferral, and one check   finish times
                         that ends a decode an iteration before the test passes
et_time_load_at_cap      with et_layer 0 and 1 on both graphs, a job that passes  CAPPED without
                         the test first at the boundary of its deadline-derived   EARLY_TERM at the
                         cap I, without a time load, with a load before the       cap, LATE, CAPPED
                         check after I - 1 that this check passes, and with a     with EARLY_TERM
                         load in iteration I for a late finish, and the same      below it, finish
                         job with cap I + 1 ended by the check after I            times, model
=======================  =======================================================  ======================

Each test checks its premise on the model. In et_layer_positions each
position listed must be the stop position of at least one job on each graph
named for it. In et_layer_window each job must stop after a position b below
R - 1 of an iteration k after the first and after min_iter, so that its window
begins at position b + 1 of iteration k - 1, and the same job with et_layer 0
must not end before iteration k. In et_layer_time_load every load must move
the time forward during the decode, the job that passes its check must stop
inside the next iteration, and each job ended by the check must have its layer
stop only in a later iteration. In et_layer_deadline_skip each skipped job
must have a cap below its min_iter, and each capped job a cap equal to the
iteration of its stop, with the stop before position R - 1. In et_layer_min_iter the
counter must reach R at a position where min_iter does not allow a stop, and
in et_layer_cap one job must end with its counter at R only after position
R - 1 of its cap. In et_layer_pairs the two stop positions of each pair must
differ. In et_layer_pair_mix the model must stop both jobs of a same-position
pair after the same position of the same iteration, inside that iteration,
must end the capped job at its cap with stop_pos R - 1, and must skip the
skipped job. In et_layer_random two single jobs in five are rv 0 jobs whose
noise is drawn again on the model, up to 40 times, until the job stops inside
an iteration, and at least two decodes must stop inside an iteration. In
all_zc_layer each new-data codeword job is drawn again on the model, up to 20
times, until it stops inside an iteration, and at least one decode must stop
inside an iteration.

In et_time_load_at_cap the noise is drawn on the model until the job, without
a deadline, stops on the test after position R - 1 of an iteration I from 2 to
6. The start delay of each graph's job is measured first without a deadline
and with fixed memory latencies. Each run then takes a deadline of
T(bg, R, cap) + P / 2 past its expected start, and a run whose cap at its
actual start is another is repeated, up to three times. In every run with a
load, the check after I, were it made, must fail, the check after I - 1 must
pass, and the finish must be late only in the late run. The check is made only
below the cap (Skerryn-LDPC Interface Specification, section 11), so these
decodes end at I on their cap, without EARLY_TERM. The job with cap I + 1 is
ended by the check after I, where the test passes, and gets EARLY_TERM.

17.3 Cover points
-----------------

The cover points below belong to the list of section 5 and gate
``cover_summary`` like the others. The stop positions are seen from the
records, and the deferred stop from the model query
sk_model_job_layer_deferred. Each hit of the deferred stop also requires iters
equal to min_iter and stop_pos R - 1 in the record. A stop position counts
only on a decoded job with et_layer 1 and EARLY_TERM, so an end at the cap's
boundary is not counted.

================================  =================================================
Cover point                       Counted when
================================  =================================================
et_layer_stop_first_bg1,          a decode of that graph ends on the test after
et_layer_stop_first_bg2           position 0
et_layer_stop_last_bg1,           a decode of that graph ends on the test after
et_layer_stop_last_bg2            position R - 1
et_layer_stop_between_bg1,        a decode of that graph ends on the test after a
et_layer_stop_between_bg2         position from 1 to R - 2
et_layer_stop_deferred            the counter is at R after a position where
                                  min_iter does not allow a stop, and the decode
                                  stops at the first position allowed
et_layer_pair_split               the two jobs of a pair end after different
                                  positions
================================  =================================================

17.4 Checker assertions
-----------------------

The checkers of the decode slot, the decode control and the decoder core
gain the assertions below, which every test runs.

============================  ===========================================================
Assertion                     Holds when
============================  ===========================================================
a_layer_no_write_after_stop   no APP write request of a job, or of a half in a pair,
                              from the cycle of its stop on (decoder core)
a_layer_no_commit_after_stop  no APP commit of a stopped job or half (decoder core)
a_layer_no_hd_after_stop      no hard-decision write of a stopped job or half (decoder
                              core)
a_stop_on_row                 a stop is taken only in a row's last-write cycle of a live
                              job, at the decision or on the layer test (decode slot)
a_layer_stop_counter          a stop inside an iteration is taken only with et_enable 1,
                              et_layer 1 and the clean-row counter at R after the row
                              (decode slot)
a_layer_stop_min_iter         a stop after position b of iteration k is taken only with
                              k > min_iter, or k = min_iter and b = R - 1 (decode slot)
a_layer_stop_taken            a row after which the layer test holds always stops the
                              job (decode slot)
a_no_layer_stop_off           with et_layer 0 a stop comes only at the decision (decode
                              slot)
a_layer_counter_bound         the clean-row counter never exceeds R (decode slot)
a_stop_pos                    the recorded stop_pos is the position of the stop, R - 1
                              at a boundary (decode slot)
a_layer_finish_cycle          every job finishes in cycle t_s + T(bg, R, k, b) of the
                              published W table, and at t_s + T(bg, R, k) with
                              et_layer 0 (decode control)
a_last_position_offset,       the last write of position R - 1 lies at
a_offset_repeats              P + T_TAIL - 1 from its iteration start, and each
                              position's offset is the same in every iteration (decode
                              control)
============================  ===========================================================

Every assertion of this table was seen to fire, on a fault planted by hand in
a copy of the RTL, on a row of m65 to m72, or, for a_stop_on_row and
a_last_position_offset, on rows c23 and c24 of the checker fault table
(section 15.5), which ``make checker-faults`` runs in the decoder-core unit
test. In c23 the unused slot of a decode stops at every decision, and
a_stop_on_row is the first assertion to fire, at the end of the first
iteration. In c24 the decode control counts its cycles one behind the
datapath, so the decision falls a cycle after the last write of position
R - 1. a_last_position_offset fires there, in the same cycle as the decoder
core's a_last_write_decided. No assertion checks EARLY_TERM itself, which the
top-level scoreboard and the decoder-core case et_not_confirmed compare with
their references. A hard-decision write after a stop carries the signs
already written, so only a_layer_no_hd_after_stop sees it.

The decoder-core case layer_rows places each stop with channels of the
all-zero codeword in which one column is weak and of the wrong sign. It stops
after position 0 at R = 4 on both graphs and after positions 0 and R - 1 at
R = 46 on BG1 and R = 42 on BG2. It also runs pairs whose halves stop in the
same cycle, pairs in which one half stops on the row test before, at and after
its partner's cap, and a stop whose next row writes in the following cycle.
The slot rules of the table, apart from the finish cycle, are also proved on
sk_dec_slot by k-induction (section 10).

17.5 Accuracy
-------------

``make accuracy`` also decodes the codeblocks of the first point of section 8
with the bit-true model, early termination enabled and min_iter 1, once with
et_layer 0 and once with et_layer 1. At each SNR point it prints the BLER of
each mode and its mean decode cycles, T(bg, R, k, b) averaged over the
codeblocks, and it gives both means at the bit-true 10% BLER point,
interpolated between the points measured. This is a measurement with no
target. Each decode is checked as it runs: the model's finish cycle must equal
T(bg, R, k, b) from the published T_START, P and W, a decode with et_layer 0
must end at position R - 1, and EARLY_TERM must agree with k and b. The target
fails when either mode never ends early, when no decode with et_layer 1 stops
inside an iteration, or when the report lacks the mean cycles of either mode.

The last run (BG2, Zc = 16, R = 9, cap 8, 2,000 codeblocks a point) gave the
figures below at the bit-true 10% BLER point, Es/N0 = 3.21 dB. Without
termination every decode takes T(BG2, 9, 8) = 908 cycles.

==========  ==================  ===============  ======================
Mode        Mean decode cycles  Mean iterations  Saved against 8 iter.
==========  ==================  ===============  ======================
et_layer 0  671.2               5.89             26.1%
et_layer 1  619.4               5.89             31.8%
==========  ==================  ===============  ======================

Over the 23 points (46,000 codeblocks a mode), 21,662 decodes with et_layer 1
stopped inside an iteration. With et_layer 0 the decoded bits equal those of
the decode without termination on every codeblock. With et_layer 1 they differ
on 2 codeblocks, which the stop inside an iteration decoded correctly where 8
iterations did not, so the BLER of et_layer 1 is 0.0005 lower at 2.5 and 2.6
dB and the same at every other point.

17.6 Mutants
------------

Rows m65 to m72 were drawn over the lines added or changed for layer-level
termination, all in the decode slot, and committed to ``dv/mutants.tsv``
before any of them was run (section 11). Each names the decoder-core unit
test, which kills all eight. Seven are caught by the checker assertions of
section 17.4 and m72, which lets EARLY_TERM be set at the cap, by the flag
compare of the case et_not_confirmed.

18. Cross-Feature Regression
============================

The test xfeat_random runs release 1.0 and the five later features together.
It has two modes. In the walk mode, the default, three jobs in four take the
six features of the job cross of section 18.4 from a walk over its bins, and
one in four draws each of the six on its own. The walk mode also keeps a tally
of the bins that the records of the run have hit, and its picks, planted
events and traces go to bins that are still unhit. With ``+walk=0`` every job
draws each of the six on its own, and no draw depends on the bins hit. In
both modes every other descriptor choice is drawn on its own, and the events
of section 18.3 are drawn between jobs.
The checks of the earlier sections apply unchanged: every APP write of every
iteration, every output bit, every soft-buffer byte and header and every
record field is compared with the bit-true model, the transport-block flags
with the rules of the scoreboard, the 4-bit codes with the second reference,
and the finish cycle of every decoded job with the published formula. A
mismatch, a checker assertion or the cycle watchdog (4,000,000 cycles) fails
the run.

18.1 Runs
---------

The runs of the test are listed below. In the walk mode ``+jobs`` gives the
number of walk steps of a run. A step is a job whose bin the walk picks by the
rules below, including the second job of a pair. The jobs drawn feature by
feature come on top, as do the leaders of planted pairs and of planted events
(section 18.3) and the writers of stored jobs (section 20.4). With
``+walk=0`` ``+jobs`` gives the number of jobs drawn, a pair counting as two,
and only the leaders come on top.

==============  ===============================  ========  =====  ====================================
Target          Seeds                            Mode      +jobs  Pass rule
==============  ===============================  ========  =====  ====================================
make test       1 to 8 on the layout build, 9    walk      80     every run passes, and every bin of
                and 10 on the product build                       section 18.4 is hit over the ten
                (dv/top/tests.txt)                                runs (cover_summary)
make test       11 and 12 on the layout build    +walk=0   80     every run passes, and the bins are
                (the word independent in                          printed but not required
                dv/top/tests.txt)
make test       13 and 16 on the layout build    walk      80     every run passes, at least one reset
                (the word withdraw), and 15                       withdraws a waiting beat, and the
                with +walk=0 (the words                           bins are printed but not required
                independent and withdraw),
                all with +withdraw=1
make soak       1001 to 1050, layout build       +walk=0   300    every run passes, and one line gives
                                                                  the passed and failed seeds and the
                                                                  required bins hit over all seeds
==============  ===============================  ========  =====  ====================================

The soak takes ``SOAK_WALK=1`` to run the walk instead, and ``SOAK_SEEDS``
and ``SOAK_JOBS`` for other seeds and lengths.

Step n of the walk is bin (s n) modulo N of the list of section 18.4, where N
is the number of bins in the list and s is 0.618 N rounded, raised if need be
to the next number coprime to N. The stride thus spreads every stretch of the
walk over all codes and features. Seed k owns the stretch of 80 steps that
starts at step 80 (k - 1), so the ten seeds of ``make test`` share 800 steps
in a row, and each walk run takes the unhit bins of its own stretch first.

The walk counts a bin as hit when a record of the run hits it, by the rules
of section 18.4, and counts the jobs built for each bin, including those drawn
feature by feature. A bin is in flight while a job built for it has no record
and has not been dropped in a reset. Each walk step then picks its bin by the
rules below.

1. The walk scans all N bins in walk order from the first step of the seed's
   stretch and takes the first bin that is unhit, is not in flight and has
   had fewer than four jobs built for it in the run. A bin missed by its job
   (a different code, no pair, or the job lost in a reset) is therefore picked
   again as soon as the job is recorded or dropped, up to four jobs a run.
2. When the bin of rule 1 can carry no event or trace bin that is still unhit
   (sections 18.3 and 21.4), the pick is instead the first bin after it in
   walk order that meets rule 1 and can carry one. At most a third of
   ``+jobs`` picks (26 of 80) are steered so, and the bin of rule 1 stands
   when no later bin can carry one.
3. When the pick is a paired bin, the second job of the pair takes the first
   paired bin in walk order that meets rule 1, has the marking and image
   format of the first job and is not the first job's bin, and is DECODED when
   the first job's bin is DEADLINE_SKIP. This second pick is one more step.
   Once ``+jobs`` steps are reached, or when no such bin is left, the second
   job takes the first job's bin and is no step.
4. When rule 1 leaves no bin, the step draws its target feature by feature.

A bin can carry an event or trace bin when the test would plant it on a job
of that bin, as listed below for the job kinds of section 20.4.

==============================  ============================================================
Job bin                         Unhit bins of its code that it can carry
==============================  ============================================================
any                             trace write error on the first or last beat
alone                           time loads, bank loads and stray packet; the traced bin of
                                its kind and code; for INVALID, the trace_addr rule bin of
                                its kind
alone, stream                   no-data timeout
alone, stream, unmarked         soft-buffer read error and write errors
alone, stored, NO_BUFFER        soft-buffer read error
==============================  ============================================================

The run goes on past ``+jobs`` steps while a bin of the seed's own stretch is
unhit and has had fewer than four jobs, up to twice as many steps (160 for
80). A walk run prints the number of bins of its own stretch that it hit
(``XFEAT share of the walk``).

A target drawn feature by feature is paired in one job of five when its code
allows it, and its second job takes the first job's bin in the walk mode. In a
pair drawn with ``+walk=0`` the second job draws its storage format and
termination mode on its own, takes the marking and bank of the first, and ends
DECODED, or DEADLINE_SKIP in half the pairs whose first job decodes.

18.2 Descriptor stimulus
------------------------

The choices of each job are drawn as listed below.

========================  ===================================================================
Choice                    Drawn as
========================  ===================================================================
storage format,           from the bin walk (section 18.4), or each on its own; each on
termination mode,         its own in every job with ``+walk=0``
paired, marked, image
format, status code
base graph, Zc            either graph and any lifting size of the build for a new HARQ
                          process, the geometry of the process for a retransmission, the
                          transport block's own for a marked job, a half size for a pair
Qm, rv, crc_type,         Qm 1, 2, 4, 6 or 8, rv 0 to 3, crc_type 0 to 3, llr_scale 16 or
llr_scale                 1 to 255, each on its own
E                         one in three each: heavy puncture (at most (Ncb - F) / 8),
                          repetition (above Ncb - F, up to 3 (Ncb - F) or E_MAX), or any
                          length up to that limit
Ncb, fillers              limited Ncb in two jobs of five, fillers in half the jobs
new_data                  a pool of six soft buffers: three unmarked jobs in four
                          continue the process on their buffer with new_data 0, nine in
                          ten of them with its format and table when the format matches,
                          the rest with another format or table (header rejected)
level table               low (1 to 7), high (25 to 31), recommended, wide or random;
                          one byte-format job in five carries random level bits
et_enable, et_layer       from the termination mode, with et_layer drawn at random
                          when et_enable is 0
min_iter, max_iter        max_iter 1 to 8, one job in twenty 9 to 32; min_iter 1 to 4,
                          or equal to max_iter in one job of seven
offset bank               a bank whose last image has the bin's format and the CRC
                          result the code needs, loaded first when neither has; for a
                          pair, the leader's bank is chosen before the pair's
deadline                  no deadline (all ones) in three jobs of five, else the time
                          at submission plus 30,000 to 200,000 or plus 3,000 to 30,000
                          cycles; plus 0 to 60 for a DEADLINE_SKIP bin
marking                   the four contexts in turn, each with a transport block of the
                          general, single, lengths, positions or fail groups; one
                          codeblock in twenty starts a new block on an open context, and
                          one in twenty leaves out the next codeblock
pairs                     a leader of 8 to 12 iterations, then two half jobs with the
                          same graph, Zc, E, rv and bank, or two adjacent codeblocks of
                          a pair transport block; CTRL.pair_disable is cleared before.
                          In the walk mode a pair bin that has had a job built for it
                          gets a leader 12 iterations longer, because the pair forms
                          only if its second job is loaded when the first can start
INVALID                   one of: Zc 17, E not a multiple of Qm, min_iter above
                          max_iter, max_iter above 32, sb_addr not 512-byte aligned,
                          4-bit levels not increasing, cb_index at or above cb_count;
                          three in ten without a packet
NO_DATA, LENGTH_ERROR     no packet; a packet one beat longer or, from two beats on,
                          one beat shorter
========================  ===================================================================

18.3 Events
-----------

The events below are drawn between jobs of the same runs, in both modes. The
rule column gives the condition under which the testbench's expectations stay
exact.

========================  ===================================================  ==========================
Event                     Drawn                                                Rule
========================  ===================================================  ==========================
time load forward         6% of steps, 1 to 40,000 ahead                       none
time load backward        tried in 35% of steps                                only while a decode
                                                                               surely runs on (below),
                                                                               and to a time above the
                                                                               start time of every
                                                                               started job without a
                                                                               record (README, known
                                                                               issues)
soft-buffer read error    on a data beat of any burst: nine retransmissions    the old header usable and
                          in ten get an error, 85% of them a read error        every earlier job on the
                                                                               buffer recorded
soft-buffer write error   on a data beat of any burst or on the pending        every earlier job on the
                          header, the flush header included; one new-data      buffer recorded
                          job in five, one in two for other codes than
                          DECODED
new image into a bank     when a bin needs a bank of another format or CRC     no queued job that names
                          result                                               the bank can still start
the bank's own image      tried in 25% of steps while a decode surely runs     none, since no table
again                     on, into the bank of that decode                     changes
                          (seven in ten) or the other bank; a new image of
                          the same format and CRC result instead when no
                          queued job names the bank
CTRL.pair_disable         toggled in 5% of steps, with jobs queued             none
stray packet              before 5% of jobs with a packet, 1 to 4 beats        sent once the job's
                                                                               descriptor is read and
                                                                               DRING_HEAD equals
                                                                               DRING_TAIL
no-data timeout           NODATA_TIMEOUT of 1,500 to 3,000 cycles; after a     no packet sent until those
                          job without a packet, 35% of the time a pause until  jobs have their records
                          every job since the last packet has its record
stream gaps and           gaps 0 to 30%; AXI ready 30 to 100%, read and        none
backpressure              response gaps 0 to 40%, latency within 60 to 200;
                          output ready 20 to 100%, and output held for 3,000
                          to 15,000 cycles in 5% of steps
reset                     in seven seeds of ten, once, between a third and     the pool buffers are then
                          two thirds of the walk, 0 to 3,000 cycles after a    taken as memory holds
                          submission, with a STATUS read whose access phase    them, and both banks are
                          is the first cycle after reset                       loaded again
reset at a waiting beat   with ``+withdraw=1`` instead of the reset above:     as for the reset above
                          three resets, the first between an eighth and a
                          quarter of the run and each later one as far
                          again, each in a cycle a whose cycle a - 1 has
                          ``s_llr_tvalid`` 1 and ``s_llr_tready`` 0, in
                          three resets of four at a beat that waits on rate
                          recovery (a later beat of its packet, or the first
                          beat of the ingest head's packet 16 cycles or
                          more after its descriptor was read). The source
                          drops ``s_llr_tvalid`` in cycle a in 70% of them,
                          and in the last one if no earlier one did
========================  ===================================================  ==========================

A decode surely runs on when it has more than 40 APP writes to come within
its first min_iter iterations and no time load landed since its start,
because neither termination mode nor the cap ends a decode earlier. A load is
counted as into the bank in use when a decode on that bank surely runs on at
the request, and as into a bank not in use when no decode on that bank can
still run. A load between the two is counted as neither. At the end of a run
STRAY_COUNT must equal the strays sent since the last reset, and every error
response planted must have been given.

In the walk mode the test also plants an event for a job when the event's bin
for the job's code is unhit in the run and no job of that code that awaits
its record carries the event already. Such an event is planted as listed
below, under the rules of the table above.

========================  ====================================================================
Event                     Planted in the walk mode
========================  ====================================================================
soft-buffer read error    on an unmarked stream job of a DECODED, DEADLINE_SKIP or
                          BANK_INVALID bin, which then continues the process of its pool
                          buffer with the buffer's format and table, on a buffer whose
                          header it can use when one has; on the writer's usable header
                          for a NO_BUFFER bin (section 20.4)
soft-buffer write error   on a data beat or the pending header of an unmarked stream job of
                          a DECODED, DEADLINE_SKIP or BANK_INVALID bin, when no read error is
                          planted; on the flush header of an unmarked NO_DATA or
                          LENGTH_ERROR job, which then starts a new process
no-data timeout           an INVALID job goes without a packet, and after the submission
                          of a stream job without a packet whose code lacks the bin, the
                          test pauses until every job since the last packet has its
                          record
time loads, bank loads    a job alone is posted behind a leader of 8 to 12 iterations whose
                          min_iter equals its max_iter, on a valid bank, and a DECODED job
                          then has no deadline. Once the leader's decode surely runs on with
                          more than 200 APP writes to come, within 60,000 cycles, and while
                          the job awaits its record, the test loads the leader's bank (in
                          use), loads the other bank if no decode on it can still run (not
                          in use), loads the time backward, then forward. The time loads
                          come last, because no decode surely runs on after one
stray packet              a job with a packet outside a planted pair is sent after a stray
                          when its own code or that of a job awaiting its record lacks
                          the bin; a job without a packet behind an events leader gets a
                          job of 2 to 4 iterations posted after it, sent after a stray,
                          unless its code still lacks the no-data timeout bin
========================  ====================================================================

No stray is planted for a job of a planted pair, because the wait for its
descriptor read could let the first job start alone. With ``+walk=0`` none of
these plants is made, and the test draws the same random numbers as before
they were added.

18.4 Cover bins
---------------

The bins are counted by the testbench on the records of the run, printed as
``COVER`` lines and summed by ``cover_summary`` over the ten walk runs like the
cover points of section 5. Every bin listed as required must have a hit, or
``make test`` fails. A run with ``+walk=0`` or ``+withdraw=1`` prints its
bins as ``COVER_INDEPENDENT`` lines instead, which ``cover_summary`` does not
count, so the bins stay required of the ten walk runs alone. The soak sums those lines
over its seeds. The job cross takes one bin per record from the features
below.

=====================  =============================================================
Feature                Values
=====================  =============================================================
storage format         byte, 4-bit (sb_format)
termination mode       off (et_enable 0), iteration (et_enable 1, et_layer 0), layer
                       (et_enable 1, et_layer 1)
paired                 alone, paired (record bit paired)
marked                 unmarked, marked (tb_mark)
image format           format 0, format 1 (the format of the last image loaded into
                       the job's bank when the job was posted, whatever its CRC)
status code            DECODED, INVALID, NO_DATA, LENGTH_ERROR, DEADLINE_SKIP,
                       BANK_INVALID
=====================  =============================================================

The job cross has 288 combinations. The required bins and the bins that the
specification rules out are listed below.

==============================================  =======  ========================================
Bins                                            Count    Status
==============================================  =======  ========================================
alone, every code, every value of the other     144      required
four features
paired, DECODED or DEADLINE_SKIP, every value   48       required
of the other four features
paired, INVALID, NO_DATA or LENGTH_ERROR        72       ruled out: only two loaded jobs pair,
                                                         and such a job is never loaded
                                                         (Interface Specification, sections 17.3,
                                                         rule 3, and 17.6)
paired, BANK_INVALID                            24       ruled out: a pair starts only on a valid
                                                         bank (Interface Specification, section
                                                         17.3, rule 4)
==============================================  =======  ========================================

The second cross counts a record once for each event that the job met: the
errors planted on its own soft buffer, the timeout that ended it, and every
time load, bank load and stray packet while it was between its submission
and its record. Its bins are listed below.

=======================  =======================================  ===============================================
Event                    Required codes                           Ruled out
=======================  =======================================  ===============================================
read error               DECODED, DEADLINE_SKIP, BANK_INVALID     INVALID, NO_DATA, LENGTH_ERROR: only a job
                                                                  without new_data reads, and such a job touches
                                                                  no buffer without data (Interface
                                                                  Specification, sections 10.3 and 10.5)
write error on a data    DECODED, DEADLINE_SKIP, BANK_INVALID     INVALID, NO_DATA, LENGTH_ERROR: a flush writes
beat                                                              one header and an INVALID job nothing (section
                                                                  10.5)
write error on the       DECODED, NO_DATA, LENGTH_ERROR,          INVALID: an INVALID job never touches its
pending header           DEADLINE_SKIP, BANK_INVALID              buffer (section 10.5)
no-data timeout          INVALID, NO_DATA                         DECODED, LENGTH_ERROR, DEADLINE_SKIP,
                                                                  BANK_INVALID: the timeout ends a job with
                                                                  NO_DATA, or INVALID for an invalid job
                                                                  (section 9.3)
time load forward,       every code                               none
time load backward,
load into a bank not in
use, load into the bank
in use, stray packet
reset                    none                                     every code: a reset drops the jobs in flight,
                                                                  which write no record (section 3.1)
=======================  =======================================  ===============================================

The event cross has 43 required bins, so ``cover_summary`` requires 235 bins
of this test in all. Each job is built for its target: the code by the
descriptor, packet and deadline, the image format by the bank, and paired by
a planted pair. A job that misses its target is listed in the log with the
bin it was built for.

18.5 Results
------------

The figures of this section were measured before the trace draws were added
to the regression and before the walk picked unhit bins and planted events.
The regression now draws traces (section 21.4) and walks as in sections 18.1
and 18.3.

The ten walk runs of ``make test`` pass and hit every one of the 235 bins,
each at least three times, and the two runs with ``+walk=0`` pass. Seeds 1
and 11 also pass in the Verilator build of the coverage target, with the same
records, cycles, cover lines and bins. The runs are listed below as measured
then, two at a time in the simulator on a machine that other runs shared. The
bin columns count the bins that each run hit on its own.

=====  =======  ========  =======  =========  ========  ==========  ==========
Seed   Build    Mode      Records  Cycles     Job bins  Event bins  Wall time
=====  =======  ========  =======  =========  ========  ==========  ==========
1      layout   walk      184      280,309    113       35          32 s
2      layout   walk      154      220,025    97        32          26 s
3      layout   walk      163      224,323    95        33          22 s
4      layout   walk      162      234,476    109       35          20 s
5      layout   walk      163      199,332    110       32          15 s
6      layout   walk      165      243,791    116       31          14 s
7      layout   walk      159      247,166    103       32          16 s
8      layout   walk      166      252,176    106       29          16 s
9      product  walk      161      264,082    103       34          60 s
10     product  walk      151      233,650    103       30          54 s
11     layout   +walk=0   80       107,527    59        23          21 s
12     layout   +walk=0   82       84,437     66        32          20 s
=====  =======  ========  =======  =========  ========  ==========  ==========

The soak (``make soak -j6``) passed on all 50 seeds, 300 jobs each with
``+walk=0``: 15,831 records in all, 317 records and 376,000 cycles a seed on
average, in 9.4 minutes on six of eight cores that other runs shared. Its
summary line was as follows::

   soak: 50 passed, 0 failed of 50 seeds, 300 jobs each, independent draws reached job bins 192 of 192, event bins 43 of 43

Independent draws thus reach every required bin without the walk over 50
seeds, each job bin at least 13 times and each event bin at least 37 times.
The fewest hits fall on the paired DEADLINE_SKIP bins. A single seed reaches
134 to 155 of the 192 job bins.

The regression found no fault of the block. It found four faults of the
testbench, which are fixed. The scoreboard took a transport block closed
complete with a codeblock whose CRC failed as free of TB_INCOMPLETE, which an
r = 0 job still carries for the block it abandoned (tb_abandon_crc_fail shows
the case). The rule of a backward time load read the model's write count,
which is that of max_iter, as the writes still to come. The leader of a
planted pair was given its bank after the pair, and a load for the leader
could change the image format of the pair's bank, so both jobs of the pair
ended in a bin of the other format. The coverage build printed the bin
names of 4-bit, paired and marked jobs with a space inside, because it pads a
string literal that a conditional picks inside a format call. The names are
now formed from string variables. The bit-true model was also changed: a
flush header with an error response now sets WRITE_ERROR and leaves the old
buffer in memory, as the error table of the Interface Specification, section
13.2, allows.

19. Combined Features in Directed Tests
=======================================

Beside the regression of section 18, the directed top-level tests below
combine features in one run, on the layout build. bank_invalid_hd_wait
failed before the decode control waited for a free hard-decision buffer at a
BANK_INVALID end (Interface Specification, section 11), and passes since.

====================  =======================================================  ======================
Test                  Stimulus                                                 Checks
====================  =======================================================  ======================
bank_invalid_hd_wait  two decoded jobs hold both hard-decision buffers behind  t_start of the
                      a held output sink, then a job on an invalid offset      BANK_INVALID job after
                      bank                                                     the first TLAST
feature_mix           marked half jobs of the pair group in pairs behind       every check of the
                      leaders, random et_enable, et_layer, min_iter and caps,  scoreboard
                      deadline skips, 4-bit buffers on half the jobs, a
                      format-1 table on bank 0, time loads while they run,
                      random stream and output backpressure, two runs
====================  =======================================================  ======================

20. Decode of a Stored Soft Buffer
==================================

The checks and tests of this section cover stored jobs (Skerryn-LDPC
Interface Specification, section 19, with the sections it amends, and
Numerics Specification, section 3.10). They were written from the
specification ahead of the RTL and run in ``make test`` like those above. On
the final tree of the feature, .ci/run passed with make test in full (235
tests and script checks, none listed as known failures), and
throughput_stored and throughput_stored_sb4 gave finish cycles 2,916 cycles
apart against the limit of 2,972 (T + 64).

20.1 Checks
-----------

The bit-true model takes the stored bit with the rest of the descriptor. For
a stored job it checks the header by the rule of the Interface Specification,
section 10.3, loads the APP bank with the stored values by the Numerics
Specification, section 3.10, takes R from the header's coverage and decodes
as for any job. It gives the NO_BUFFER record, with HDR_REJECT or READ_ERROR
and the fields of the Interface Specification, section 7, when the header is
not usable or a planted read error falls on a beat of the stored job. The
compare of section 2 then covers a stored job's APP writes, packet and record
like those of a stream job, and the scoreboard adds the checks below.

=============================  ==================================================
Item                           Check
=============================  ==================================================
buffer untouched               every byte of a stored job's buffer, header
                               included, equals its value before the job, at
                               the job's record and after any reset
no write                       no AW of any ID overlaps a stored job's buffer
                               (header and data beats of its format) from its
                               header read until its last read beat, and after
                               that beat until its record while no later job
                               on the buffer has been posted
reads                          a stored job with a usable header reads exactly
                               1 + ceil(Ncb / 32) beats (byte format) or
                               1 + ceil(Ncb / 64) beats (4-bit format)
drain                          a NO_BUFFER job's record follows the last data
                               beat of every read burst it issued, and no burst
                               of the job is issued after the beat that ended it
write after read               no write to an address is issued while a read of
                               an earlier stored job at that address lacks its
                               last data beat, the flush header included
flags                          a stored job never carries ZERO_OLD or
                               WRITE_ERROR, and a NO_BUFFER job carries exactly
                               one of HDR_REJECT and READ_ERROR
matching                       no packet beat is accepted for a stored job, and
                               every packet is expected by the rows of the
                               Interface Specification, section 9.2, among the
                               stream jobs that await data
no hard-decision buffer        a NO_BUFFER job's record carries t_start and
                               t_finish 0, and no decode start is counted for it
=============================  ==================================================

The write-after-read check joins the soft-buffer order checks of the DRAM
model (section 2.1), so every run makes it. With no stored job in a run none
of these checks can fire, and the existing tests keep their expected results.

The no-write check is also made by the DRAM model on every run. It opens a
window for a stored job at the job's header read and charges the job's read
bursts to it as the read counts above do, so the window knows which bursts
lack their last beat. The earlier write-backs on the buffer have ended by the
header read (Interface Specification, section 10.4), so from then on a write
to the buffer can only come from a later job, and only after the stored job's
last read beat. A write address that overlaps the buffer therefore fails at
once while a read burst of the job lacks its last beat, a write in the cycle
of that beat included. After the beat it fails at once when no later job on
an overlapping buffer has been posted. Otherwise it is held, and it fails if
the job issues a further read burst after it, because the last read beat then
comes after the write. The record ends the window and passes the held writes.
A later job counts as posted from the cycle in which the test starts to write
its descriptor, which can only be earlier than the block sees it. A reset
abandons the stored job's reads and ends the window without a record. The
byte compare of the buffer cannot see a write of the bytes already there, and
this check does not depend on the bytes written. Each failure names the stored
job, the write's address, ID and length, and its cycle.

With the check in place, every stored_* run of make test, throughput_stored
and throughput_stored_sb4 (39 runs on their listed seeds and builds) and
xfeat_random seeds 1 to 12 passed. stored_then_retx, stored_run_then_retx and
stored_write_error, among others, held a later job's writes after the last
read beat and passed them at the record.

The check was tried on a copy of the tree with the fault of row c39 of the
checker fault table (the DMA leaves data writes on for a stored job) and with
the soft-buffer DMA checker left out of the copy's checker list, so that no
assertion could report the fault. The results of seed 1 are listed below.

====================  ===========================  ===========================================
Test                  No-write check               Other testbench checks that failed
====================  ===========================  ===========================================
stored_writer_repeat  26 writes failed, 19 with    write after read (19), data write before
                      reads open and 7 after the   the pending header's response (26)
                      last read beat
stored_compare        48 writes failed, 43 with    write after read (43), data write before
                      reads open and 5 after the   the pending header's response (64), read
                      last read beat               overtaking a write (24), header read during
                                                   a write-back (13)
====================  ===========================  ===========================================

The byte compare of the buffer failed in neither, because the fault writes
the stored values back. The write-after-read check saw only the writes issued
while reads were open. The writes issued after the last read beat were also
failed by the check of data writes against the pending header's response,
but only because the fault writes no pending header ahead of them.

The bound checkers of the front end, rate recovery, the soft-buffer DMA, the
decode control and the output stage carry the same rules as concurrent
assertions at their own ports. The DMA issues no write while a stored job is
in hand, no write reaches a buffer while a read of a stored job at that
address is open, and a later job's first write to the buffer follows the last
data beat of every read of the stored job. NO_BUFFER comes only on a stored
job, with exactly one of HDR_REJECT and READ_ERROR, and a stored job never
leaves the front end NO_DATA or LENGTH_ERROR. Each of these assertions has a
planted fault in the checker fault table (section 20.7).

20.2 Top-level tests
--------------------

The top-level tests of stored jobs are listed below. They run on the layout
build unless marked as product runs.

=======================  =======================================================  ========================
Test                     Stimulus                                                 Checks
=======================  =======================================================  ========================
stored_writer_repeat     byte-format HARQ processes of two transmissions, each    APP writes, iterations,
                         followed by a stored job with the writer's bank,         stop_pos, packet and
                         limits, termination settings and a deadline that gives   record fields equal to
                         the same cap, in each termination mode, seeds 1 and 2    the writer's (S1)
stored_sb4_repeat        a 4-bit process with the recommended levels in which     the two stored jobs
                         a combined value differs from the value of its code,     agree exactly, model
                         then two stored jobs with the same settings
stored_compare           a HARQ process in each format, then stored jobs with     model, buffer untouched
                         the other offset bank (format-0 and format-1 images,
                         random per-edge offsets and weights), other iteration
                         limits and each termination mode
stored_behind_writeback  a stored job directly behind the job that writes its     header read after the
                         buffer, with slow write responses                        final header response,
                                                                                  model
stored_then_retx         a stored job followed at once by a retransmission on     pending header after the
                         the same buffer, read latency 200 and write latency 60   stored job's last read
                         cycles                                                   beat, model
stored_then_flush        a stored job followed at once by a new-data job on the   flush header after the
                         same buffer that ends NO_DATA, read latency 200 and      stored job's last read
                         write latency 60 cycles                                  beat
stored_skipped_writers   stored jobs on buffers written by DEADLINE_SKIP and      model
                         BANK_INVALID stream jobs, both formats
stored_skip              stored jobs that end DEADLINE_SKIP (deadline past) and   no write, record fields,
                         BANK_INVALID, both formats                               buffer untouched
stored_reject_header     stored jobs on a pending header (a flush, and a reset    NO_BUFFER with
                         in mid write-back), a write-error header, another bg,    HDR_REJECT, no packet,
                         zc, ncb and filler, and a never-written buffer (zero     record fields, buffer
                         bytes and random bytes)                                  untouched
stored_reject_format     a byte-format stored job on a 4-bit buffer and a 4-bit   NO_BUFFER with
                         one on a byte buffer, each followed by a retransmission  HDR_REJECT, buffer
                         in the buffer's own format                               untouched, the
                                                                                  retransmission combines
                                                                                  (S2)
stored_reject_levels     a 4-bit stored job whose levels differ from the          NO_BUFFER with
                         header's, one case by a single level by one              HDR_REJECT
stored_read_error        read errors on the header beat, on a data beat of the    NO_BUFFER with
                         first burst and on a later burst, both formats, with     READ_ERROR, drain, half
                         a job following on the same buffer                       banks free, buffer
                                                                                  untouched
stored_new_data          stored jobs with new_data 1, with and without a packet   INVALID, buffer
                         carrying their ID                                        untouched, packet
                                                                                  matching
stored_matching          a stored job between the ingest head, whose packet is    head NO_DATA, stored
                         dropped, and a later job whose packet arrives            job decoded (S2)
stored_timeout           a stored job at the head of the queue while the no-data  stream job NO_DATA,
                         timeout runs for the stream job behind it                stored job decoded (S2)
stored_packet_id         packets carrying a stored job's ID, with a later         packet matching, stray
                         stream job of that ID queued and with none               count
stored_pairs             half stored jobs with stored and with stream partners,   pairing, model
                         in both orders
stored_no_buffer_pair    a NO_BUFFER half job between two matching half jobs,     no pair across it,
                         with both hard-decision buffers held by an output sink   record fields, model
                         that is not ready
stored_tb                a marked transport block decoded by stream jobs, then    shares, TB flags,
                         again by stored jobs with another table, and once with   TB_INCOMPLETE, model
                         one codeblock ending NO_BUFFER
stored_reset_mid         a reset in the middle of a stored job's walk in each     buffer untouched,
                         format, an APB access in the first cycle after reset,    reset, first-cycle
                         then the stored job posted again                         access, model
stored_after_flush       a stored job behind a length-error flush, and one        NO_BUFFER with
                         behind a flush whose header write fails, both formats    HDR_REJECT, then DECODED
                                                                                  as the writer, model
stored_write_error       stored jobs behind retransmissions with a data write     NO_BUFFER with
                         error and with a final header error, both formats, then  HDR_REJECT, the
                         a retransmission                                         retransmission rejects
stored_run_then_retx     three stored jobs on one buffer with reads at 200        first write after every
                         cycles, then a retransmission or a new-data job, also    stored read beat, the
                         on the product build at Zc = 384                         same settings agree,
                                                                                  model
stored_odd_fields        stored jobs with qm 0, 3, 5, 7, 9 and 15, e of 0, 7,     DECODED exactly as the
                         65,535 and E_MAX + 1, any rv and llr_scale 0 and 255,    plain stored job
                         both formats
stored_min_max_iter      stored jobs with min_iter = max_iter (1, 2, 5, 32) and   max_iter iterations,
                         early termination at both levels on a buffer that        stop_pos R - 1, no
                         passes at once                                           EARLY_TERM, model
stored_deadline_between  a stored half job with a deadline too close between two  DEADLINE_SKIP, pairing,
                         stream half jobs, and stored full jobs with a past       model
                         deadline and a minimum that cannot fit between stream
                         full jobs
stored_pair_toggle       a stored half pair behind a leader with                  the first pair alone,
                         CTRL.pair_disable set from before its descriptors to     the second paired, no
                         its records, another with the bit clear, then the bit    pair started with the
                         toggled at random while stored half pairs are queued     bit set, model
                         behind leaders
stored_time_load         time loads during stored decodes: forward so a boundary  boundary stop, LATE,
                         no longer fits, forward past the deadline in the last    model
                         iteration, and back
stored_host_buffer       buffers written by the host: bytes beyond +-31, junk in  DECODED, R from the
                         fillers and past Ncb, zero_old set, level bits in a      coverage, model
                         byte header, empty, full and random coverage, 4-bit
                         buffers with every nibble and the low and high tables,
                         and a BG2 coverage bit above column 51
stored_sb4_extreme       4-bit HARQ processes with the levels 1 to 7 and 25 to    model, buffer untouched
                         31, then stored jobs in both termination modes and on
                         both banks
stored_out_of_order      a stored job at the head while packets of later jobs     NO_DATA, stray count,
                         arrive out of order, a late packet of an ended job, and  stored jobs decoded
                         stored jobs between every stream job
stored_slow_axi          read latency fixed at 200 cycles and an output sink      model
                         ready one cycle in ten, stored jobs of both formats,
                         stored half pairs and a retransmission, also on the
                         product build
throughput_stored        product build: back-to-back stored jobs at BG1,          throughput
                         Zc = 384, 8 iterations, byte format
throughput_stored_sb4    product build: the same with 4-bit buffers               throughput
=======================  =======================================================  ========================

Each test checks its premise on the model. In stored_sb4_repeat at least one
loaded value must differ from the writer's combined value, so that finding S1
is visible. In stored_then_retx and stored_then_flush the later job's first
write must be ready to issue before the stored job's last read beat, so that
a write overtaking a read would be seen. In stored_read_error the error on a
later burst must come after at least one earlier burst has delivered its
data, and reads must still be outstanding at the error, counted from the
AXI log as bursts whose last beat comes after the first error beat. In
stored_matching and stored_timeout the stored job must be queued, from its
descriptor read to its record, while the stream job awaits data, from its own
descriptor read to its record. In stored_reject_header the reset must follow
a landed data write of the write-back and leave a pending header.

In stored_run_then_retx the new-data job must be ready before the last
stored read beat. In stored_min_max_iter the writer must pass its
termination test in its first iteration. In stored_time_load the first job
must stop before max_iter and the second must run it whole. In
stored_pair_toggle at least one pair must form, one stored half job must
decode alone and CTRL.pair_disable must toggle at least four times. The lone
jobs do not depend on the timing of the toggles. The bit is set before the
first stored pair is posted and cleared after its records, so every decode
start that could take either job starts it alone (Interface Specification,
section 17.3). The pair that must form is the second, posted behind a leader
with the bit clear. In stored_host_buffer at least one stored byte must lie
beyond +-31 and one nibble must be 0x8.

The tests from stored_after_flush to stored_slow_axi were run on seeds 1 and
2, and stored_run_then_retx and stored_slow_axi also on the product build.
The last case of stored_host_buffer found a fault in the soft-buffer DMA,
present since release 1.0 and shared by stream retransmissions. A BG2 job
whose header coverage has a bit above column 51 must take R = 42 (Numerics
Specification, section 3.7), as the model does, but the block took
R = c_max - 9 (58 for a bit at column 67), and the decode ran far past
T(BG2, 42, k). The DMA now limits R to the graph's row count, the HARQ unit
test's reference does the same, and stored_host_buffer passes on seeds 1 and
2. All the other tests pass.

The write-after-read rule is tried by a deliberate test bug in rows c57 to
c60 of the checker fault table (``dv/checker_faults.tsv``), one for each of
stored_then_retx, stored_then_flush, stored_flush_order and
stored_newdata_order. Rows c58 and c59 must fire
``a_write_after_stored_read`` of the soft-buffer DMA checker, and rows c57 and
c60 ``a_stored_reads_in_job``, which states that a job is handed on only with
its stored reads in. Dropping only the DMA's wait for an idle reader at
the end of a stored walk changes nothing, because the walk takes in every
read beat before it ends, and the four tests pass with that fault. The rows
therefore let a stored walk end as soon as it stalls for a read beat, which
hands the job on with reads open. A later new-data job still waits for an
idle reader before its claim, and a retransmission's header beat returns
behind the stored job's beats on the same read ID, so no one-line fault lets
their first write overtake a read. Every row fires its assertion. The
testbench checks below were seen in runs of the same fault with the DMA
checker left out.

====  ====================  =============  =============================================
Row   Test                  Result         Testbench checks that failed
====  ====================  =============  =============================================
c57   stored_then_retx      fired          APP writes against the model; no order check
c58   stored_then_flush     fired          DRAM model write after read, the test's first
                                           write after the last read beat, APP writes
c59   stored_flush_order    fired          DRAM model write after read, the test's first
                                           write after the last read beat, APP writes
                                           and packet
c60   stored_newdata_order  fired          APP writes against the model; no order check
====  ====================  =============  =============================================

The byte compare of the stored job's buffer failed in none of them. In c57 and
c60 the planted fault fails the tests through the stored job's short load and
the rate-recovery checker's ``a_handoff_gather_idle``, beside the DMA
checker's report of a job handed on with reads open. The test's own order
check of stored_flush_order and stored_newdata_order took the last read beat
from before the first write, so it could not fail. It now takes the last beat
of every burst of the stored job, and stored_flush_order returns the stored
job's last burst 1,200 cycles after its address, so that the walk stalls with
a read open.

throughput_stored and throughput_stored_sb4 keep the limit of throughput.
The finish cycles of consecutive jobs must come no further apart than T + 64
cycles, which is 2,972
cycles at T(BG1, 46, 8) = 2,908. Both print their figures on lines starting
with ``THROUGHPUT``.

20.3 Unit tests
---------------

The HARQ unit test (harq_dma) adds the cases below, checked against its own
reference of the Interface Specification, sections 10 and 19, and of the
Numerics Specification, section 3.7.

=======================  =============================================================
Case                     Checks
=======================  =============================================================
stored walks             usable headers in both formats up to the build's largest
                         Ncb: the beats read, no beat written, and APP columns
                         loaded with the stored values, fillers at +31
stored headers           every reason for a rejected header, alone: NO_BUFFER with
                         HDR_REJECT, the bursts already issued drained, no further
                         burst, also when fast reads return the header before the
                         later bursts are issued
stored read errors       an error on the header beat and on data beats of the first
                         and a later burst: READ_ERROR, the drain, and later error
                         responses ignored
write after read         a pending header and a flush header of a later job held
                         until the stored job's last read beat, with reads held for
                         up to 600 cycles
short stored load        a stored job at Zc = 2 whose header read fails two cycles
                         after its address, with a new-data job at once behind it,
                         in both formats: NO_BUFFER, and the later job's header
                         coverage from its own e
coverage past the graph  old headers that the host sets with coverage past column 51
                         (bits 47 and 67, or 52 alone) on BG2 retransmissions and
                         stored jobs, in both formats, and with bit 67 on BG1,
                         after a first transmission of 64 positions at rv 0: R = 42
                         for BG2 and 46 for BG1, and the bits kept in the header
                         that a retransmission writes
=======================  =============================================================

The soft-buffer order proof of section 10 takes the stored bit of each job as
a free input and gains the property that no write to an address is issued
while a read of an earlier stored job at that address is outstanding.

20.4 Cross-feature regression
-----------------------------

xfeat_random draws stored jobs on the buffers of its pool, one unmarked job in
five, with the buffer's geometry, format and levels for the DECODED,
DEADLINE_SKIP and BANK_INVALID targets, and with another format, other levels
or a planted read error for the NO_BUFFER target. A stored job is posted only
when the last job on its buffer is a stream job. The job cross of section
18.4 gains a seventh feature, the job kind (stream or stored), and the status
code NO_BUFFER, so it has 672 combinations. Its bins are listed below.

==============================================  =======  ========================================
Bins                                            Count    Status
==============================================  =======  ========================================
stream, alone, every code but NO_BUFFER, every  144      required
value of the other four features
stream, paired, DECODED or DEADLINE_SKIP        48       required
stored, alone, DECODED, INVALID,                120      required
DEADLINE_SKIP, BANK_INVALID or NO_BUFFER
stored, paired, DECODED or DEADLINE_SKIP        48       required
stream, NO_BUFFER, alone or paired              48       ruled out: only a stored job ends
                                                         NO_BUFFER (Interface Specification,
                                                         section 13.1)
stored, NO_DATA or LENGTH_ERROR, alone          48       ruled out: a stored job never awaits
                                                         data (section 9.2)
paired, INVALID, NO_DATA or LENGTH_ERROR,       144      ruled out as in section 18.4
either kind
paired, BANK_INVALID, either kind               48       ruled out as in section 18.4
stored, paired, NO_BUFFER                       24       ruled out: a NO_BUFFER job never pairs
                                                         (section 19.3)
==============================================  =======  ========================================

The event cross gains the code NO_BUFFER. A read error requires it, and it is
required with the five events that require every code. It is ruled out with a
write error, because a stored job writes nothing, and with the no-data
timeout, because a stored job never awaits data. The event cross then has 49
required bins, so ``cover_summary`` will require 409 bins of this test.

The walk of section 18.1 then runs over the 360 required job bins, and step n
takes bin (223 n) modulo 360. A stored target is built on a buffer whose last
job is a stream job. When no such buffer holds a usable header of the target's
format, or when the target is marked, an unmarked writer is posted first, and
its own record counts in the stream bins. Such a writer takes the other
offset bank when that one is valid, because a half job with the stored job's
bank right ahead of it would pair with it. A NO_BUFFER target gets a writer of
the other format, other levels or a planted read error on a usable header, the
read error whenever its event bin is unhit in a walk run. The option
``+stored=0`` skips the stored bins in the walk and builds the stream job of a
stored target drawn feature by feature, for a tree whose block does not yet
take stored jobs.

The figures of this section were measured before the trace draws were added
to the regression and before the walk picked unhit bins and planted events.
The regression now draws traces (section 21.4) and walks as in sections 18.1
and 18.3.

A NO_BUFFER job has no decode of its own, so a backward time load or a load
into the bank in use can meet it only while an earlier decode runs on. After
posting a NO_BUFFER target the test waits, while the job has no record, for a
decode that surely runs on (section 18.3), and then tries both events once.
Without this wait the twelve runs of ``make test`` reached the NO_BUFFER bins
of these two events on one seed each (seed 7 and seed 1). With it the
backward time load reaches its bin on all twelve seeds and the load into the
bank in use on four (seeds 2, 4, 6 and 11), every one of the 409 bins is
still hit by the ten walk runs, and the twelve runs took 3.8 minutes, two at
a time, against 3.7 minutes before. The write error on the pending header of
a DECODED job is now reached by seed 10 alone.

The soak (``make soak -j3``) passed on all 50 seeds, 300 jobs each with
``+walk=0``, with stored jobs drawn. It gave 18,300 records in all, 3,059 of
them stored jobs and 603 of those NO_BUFFER, and 366 records and 443,000
cycles a seed on average. It took 22.3 minutes with three runs at a time on a
machine that other runs shared. Its summary line was as follows::

   soak: 50 passed, 0 failed of 50 seeds, 300 jobs each, independent draws reached job bins 360 of 360, event bins 49 of 49

Independent draws thus reach all 409 required bins over 50 seeds, each job
bin at least twice and each event bin at least 16 times. The fewest job hits
fall on the paired DEADLINE_SKIP bins of stored jobs, and the fewest event
hits on a stray packet met by a NO_BUFFER job. A single seed reaches 170 to
198 of the 360 job bins and 41 to 49 of the 49 event bins.

20.5 Cover points
-----------------

The cover points below join the list of section 5 and gate ``cover_summary``
like the others.

================================  =================================================
Cover point                       Counted when
================================  =================================================
stored_decoded                    a stored job is decoded
stored_sb4                        a stored job of the 4-bit format is decoded
stored_skip                       a stored job ends DEADLINE_SKIP or BANK_INVALID
stored_reject                     a stored job ends NO_BUFFER with HDR_REJECT
stored_read_error                 a stored job ends NO_BUFFER with READ_ERROR
stored_drain                      a NO_BUFFER job has read bursts outstanding at
                                  the beat that ended it
stored_write_waits_read           a later job's first write follows the last read
                                  beat of a stored job on that buffer within 32
                                  cycles
stored_passed_over                a stored job lies between the ingest head and a
                                  job whose packet ends the head NO_DATA
stored_pair                       a stored job decodes as one job of a pair
================================  =================================================

20.6 Mutants
------------

Rows m103 to m110 of ``dv/mutants.tsv`` were drawn over the lines of the
shipped RTL that stored jobs added or changed, and the table was committed
before any run (section 11). The draw put three rows in the packet matcher,
three in the soft-buffer DMA and two in rate recovery, four in control logic
and four in the data path. Each row runs the unit test of its unit. The rows
and their results are listed below.

=====  ===========================  ========  ================  =================
Row    Line                         Class     Operator          Result
=====  ===========================  ========  ================  =================
m103   sk_fe_matcher.sv:157         control   swap-and-or       killed
m104   sk_harq_dma.sv:507           control   drop-term         proved equivalent
m105   sk_rate_recovery.sv:198      control   drop-term         killed
m106   sk_rr_gather.sv:304          control   swap-and-or       killed
m107   sk_fe_matcher.sv:98          datapath  drop-term         killed
m108   sk_fe_matcher.sv:106         datapath  drop-term         did not build
m109   sk_harq_dma.sv:636           datapath  invert-condition  killed
m110   sk_harq_dma.sv:736           datapath  drop-term         killed
m111   sk_harq_dma.sv:280           datapath  drop-term         killed
=====  ===========================  ========  ================  =================

The bound checkers kill m103, m106 and m109. The rate-recovery testbench
sees m105 hand on jobs out of order, the HARQ testbench sees m110 set
ZERO_OLD on a stored job's NO_BUFFER record, and m107 makes every stream
job in the queue match every packet, so the front-end testbench's cycle
watchdog expires. Row m108 did not build, because the drop-term operator
took the reduction OR of its line for a binary operator and left the
assignment without an expression. It left the table. The operator now takes
an operator for binary only where it follows an operand, so it no longer cuts
a reduction, a sign or an update such as ``+=``. ``make mutants`` first runs
``scripts/mutants.py selftest``, which checks the operator on fixed lines and
that every row of the table is still the fault that the operators give its
old text.

Row m104 survived. Its fault starts the coverage scan on a stored job's claim
as well. A stored job takes its coverage from the header alone and never
waits for the scan, and the scan ends before the next claim. The job leaves
only after the APP column loader has stepped through every column, at most
one a cycle, and the loader starts after the claim. ``formal/mutants/m104.sby``
proves it equivalent, unbounded by k-induction of depth 4, in a few seconds.
Its miter runs the scan twice on the same inputs, once started as the
shipped line starts it and once as the mutated line does, beside the APP
column loader under the DMA's job order. It shows that every claim finds the
mutated scan idle and that both scans give the same done and coverage
throughout every stream job. The proof takes stored jobs with new_data low,
because the descriptor check marks any other stored job INVALID and the DMA
loads no INVALID job.

The short stored load case of section 20.3 was added while m104 was studied.
Even that shortest stored load outlasts the scan, so the case does not kill
the mutant, but it checks that the job behind a stored job takes a scan of
its own.

Row m111 was drawn later over the row-count limit for a header that covers
columns past the graph (Numerics Specification, section 3.7). Its fault
gives such a header 52 rows instead of the 42 of BG2. It survived the HARQ
unit test at first, because no unit case had such a header, and only the
top-level test stored_host_buffer reached the line. The coverage past the
graph case of section 20.3 was then added, and it kills m111 on all three
seeds, each seeing 52 rows where 42 are expected.

20.7 Checker assertions
-----------------------

Every assertion that stored jobs added to a bound checker has a planted fault,
rows c29 to c56 of the checker fault table (``dv/checker_faults.tsv``), run by
``make checker-faults`` in the named test on a copy of the tree. A row passes
when its run fails and the log names the row's assertion. The rows and their
results are listed below. With them and rows c57 to c60 (section 20.2) the
table holds 60 rows, and all 60 fired in make checker-faults on the final
tree of the feature. Row c27 now names line 605 of the soft-buffer DMA, the
stream branch of the header read error, because the lines that stored jobs
added above it had left its old line number on another line. Its fault is
unchanged.

=====  ===================================  ==============================  =========================  ======
Row    Assertion                            Fault line                      Test                       Result
=====  ===================================  ==============================  =========================  ======
c29    a_stored_new_data_checked            sk_fe_desc_check.sv:159         unit front_end             fired
c30    a_stored_new_data_invalid            sk_fe_matcher.sv:161            unit front_end             fired
c31    a_stored_not_ended_at_ingest         sk_fe_matcher.sv:161            unit front_end             fired
c32    a_stored_takes_no_packet             sk_fe_matcher.sv:162            unit front_end             fired
c33    a_stored_no_beat (front end)         sk_fe_matcher.sv:157            unit front_end             fired
c34    a_stored_no_beat (rate recovery)     sk_rate_recovery.sv:103         unit rate_recovery         fired
c35    a_stored_no_store                    sk_rate_recovery.sv:164         unit rate_recovery         fired
c36    a_stored_zero                        sk_rr_gather.sv:125             unit rate_recovery         fired
c37    a_stored_no_read                     sk_rr_gather.sv:304             unit rate_recovery         fired
c38    a_handoff_gather_idle                sk_harq_dma.sv:353              stored_reject_header 1     fired
c39    a_stored_no_write                    sk_harq_dma.sv:573              unit harq_dma              fired
c40    a_stored_read_no_write               sk_harq_dma.sv:417              unit harq_dma              fired
c41    a_write_after_stored_read            sk_harq_dma.sv:504              unit harq_dma              fired
c42    a_stored_reads_in_job                sk_harq_dma.sv:711              unit harq_dma              fired
c43    a_stored_out_reader_idle             sk_harq_dma.sv:514              unit harq_dma              fired
c44    a_stored_no_read_after_event         sk_harq_dma.sv:506              stored_read_error 1        fired
c45    a_no_buffer_stored                   sk_harq_dma.sv:736              unit harq_dma              fired
c46    a_no_buffer_first_event              sk_harq_dma.sv:618              unit harq_dma              fired
c47    a_no_buffer_cause                    sk_harq_dma.sv:653              unit harq_dma              fired
c48    a_stored_decoded_clean               sk_harq_dma.sv:733              unit harq_dma              fired
c49    a_stored_walk_values                 sk_rate_recovery.sv:398         stored_compare 1           fired
c50    a_no_buffer_flags                    sk_harq_dma.sv:733              final_header_error 1       fired
c51    a_no_buffer_no_start                 sk_dec_ctrl.sv:161              unit dec_core              fired
c52    a_no_buffer_no_claim                 sk_dec_ctrl.sv:143              unit dec_core              fired
c53    a_no_buffer_no_wait                  sk_dec_ctrl.sv:143              unit dec_core              fired
c54    a_no_buffer_out                      sk_dec_ctrl.sv:211              unit dec_core              fired
c55    a_no_buffer_no_packet                sk_out_stage.sv:380             unit out_stage             fired
c56    a_tb_not_decoded_incomplete          sk_tb_check.sv:172              unit out_stage             fired
=====  ===================================  ==============================  =========================  ======

The faults of the write rules are these. In c39 the DMA leaves data writes on
for a stored job, and in c40 it writes a pending header for one while the
job's reads are open. In c41 a NO_BUFFER job ends its drain before its read
bursts are in, so the job behind it writes its header over reads still open,
and in c42 the drain state ends at once. In c43 the drain no longer stops the
reader, which is left active when the job is handed on, and in c44 the DMA
starts the reader again once a stored job's header is rejected or a read
fails. The NO_BUFFER rules are broken at the source: c45 sets ZERO_OLD on a
NO_BUFFER record, c46 reports a rejected header as a read error, c47 ends a
stored job NO_BUFFER while it only waits for a beat, c48 decodes a stored job
after a read error, and c50 ends a stream job NO_BUFFER after a header read
error, which the decode control sees at its input. Rows c51 to c54 let a
NO_BUFFER job pair as the second job, start a decode, wait for a
hard-decision buffer or keep its decode fields. Row c31 ends a stored job
NO_DATA at the ingest head, and c30 passes on a stored job with new_data as
DECODED.

A rule that holds by construction can only be broken where something else
breaks as well, so several rows name more than their own assertion. A write
that meets an open stored read is either the stored job's own, which
``a_stored_no_write`` sees, or a later job's, which comes only after
``a_stored_reads_in_job`` has failed, and c40 and c41 fire those assertions
too. Row c49 lets a stored job's requests read the deinterleave store, which
``a_stored_no_read`` and ``a_stored_zero`` see first, and c55 sends a packet
for every job without hard decisions, not only a NO_BUFFER job. A line that would name
the assertion alone was not found for these rows. Removing the DMA's own
guard that a stored job leaves its walk with the reader idle fired nothing,
because the last walk beat already has its read beat in. Clearing the read
halt of a stored job did not fire ``a_stored_no_read_after_event`` in the
HARQ unit test or in stored_read_error on either build. The walk stops at the error beat and the
DMA aborts the reader a few cycles later, so a read slot seldom frees in
between, and row c44 breaks the rule by starting the reader again instead.

21. Convergence Trace and Decode Counters
=========================================

The checks and tests of this section cover the convergence trace and the
decode counters (Skerryn-LDPC Interface Specification, sections 4.4, 4.9, 6.3
and 20, Numerics Specification, section 7, and "Decode timing", section 10).
They were written from the specification ahead of the RTL and run in
``make test`` like those of the sections above. With the trace bit 0 on every
job a test keeps its expected results, apart from trace_error, which must be
0 in every record, and the counter check of section 21.1, which joins the end
of every test that ends idle.

21.1 Checks
-----------

The bit-true model computes the trace of every job from its own decode. For
each row whose writes take effect it counts, over lanes 0 to Zc - 1 of the
job, the lanes whose written APP signs have odd parity and the (edge, lane)
pairs whose written sign differs from the sign read for that edge in that
row, the two quantities that its termination test reads (Numerics
Specification, sections 5.1 and 7). The counts are taken by the iteration of
the write, so an iteration that termination cancels adds nothing, and a
layer-level stop after position b leaves the counts of positions 0 to b in the
last word. The model packs word i - 1 as flips(i) in bits 31:15 and unsat(i)
in bits 14:0, sets the words past iters to 0 and every word to 0 unless the
job is DECODED. The model has no lanes beyond the job's own, so a half job is
counted the same on either side of the block and in a pair or alone. The
descriptor check of the model applies the trace_addr rule to stream and
stored jobs alike.

The testbench packs trace in dw0 bit 23 and trace_addr in dw12 and dw13 bits
7:0. Trace areas are taken from a region of DRAM that no ring, soft buffer or
offset image of any test uses, 128 bytes an area, so area n lies at the
region's base plus 128 n. The scoreboard adds the checks below, which every
top-level test makes without a call from the test.

=============================  ==================================================
Item                           Check
=============================  ==================================================
trace burst                    every job with trace 1 that is not INVALID, while
                               the record writer is not halted by a record
                               write error, gets exactly one write burst on ID
                               3 at trace_addr, with awlen 3, awsize 5, INCR
                               and all strobes, issued before the AW of its
                               record
record after trace             the record's AW follows the write response of the
                               job's trace burst
trace words                    the four W beats of the burst, word 8j + m in bits
                               32m + 31 to 32m of beat j, equal the model's 32
                               words, taken as the beats cross the W channel, so
                               a later trace to the same area cannot hide them
trace_error                    record dw1 bit 26 is 1 exactly when the job's
                               trace burst had a response other than OKAY, and 0
                               in the record of every job that wrote no trace
no trace                       no burst for a job with trace 0, an INVALID job
                               (an unaligned trace_addr included), or any job
                               after a record write error's response
writes in place                no write of the block reaches a byte outside the
                               rings, the soft buffers and the trace areas of
                               the traced jobs that are not INVALID
NOT_CONFIRMED                  on every DECODED record, in both termination
                               modes (Numerics Specification, section 7.5),
                               NOT_CONFIRMED is 0 exactly when the model's word
                               of the last iteration run is 0
counters                       at the end of every test that ends idle, the nine
                               counters are read over APB and compared with the
                               records whose write response came after the last
                               reset and the last count_clear, an event in the
                               clear's cycle counting after it
BUSY_CYCLES                    the same read against the sum over the decode
                               starts after that point of T(bg, R, k, b) from the
                               published tables, the larger of the two for a
                               pair, 0 for a skipped job and for a start that
                               decodes nothing
=============================  ==================================================

The counter check sees count_clear through the host model, which passes every
CTRL write with its access cycle to the scoreboard. A test can also make the
check at any idle point by calling host.check_counters. After a record write
error the six record counters must stop with the records, while BUSY_CYCLES
goes on with the decodes. The counters must read 0 after every reset, and a
write to any of them must give PSLVERR.

21.2 Top-level tests
--------------------

The top-level tests of the feature are listed below. They run on the layout
build unless marked as product runs. Every job in them is traced unless the
stimulus says otherwise.

=======================  =======================================================  ========================
Test                     Stimulus                                                 Checks
=======================  =======================================================  ========================
trace_cap                decodes of both graphs that run to their cap at caps of  trace words, words past
                         1, 5 and 32 with termination off and on, a clean decode  iters 0, NOT_CONFIRMED
                         held to its cap, and a cap set by the deadline, each     rule, twins equal
                         beside an untraced twin with junk in dw12 and dw13
trace_early_term         iteration-level termination on noisy codewords, some     last word 0 with
                         with min_iter above 1, and a clean codeword held to      EARLY_TERM, trace words
                         min_iter 3
trace_layer_stop         layer-level stops after positions 0, R - 1 and one       last word of positions 0
                         between, on both graphs at R 4 and with every row, and   to b, trace words
                         a stop that min_iter defers
trace_time_load          decodes that the boundary check after a time load ends   trace words up to the
                         after iteration 3 of 8, in each termination mode and     boundary, BUSY_CYCLES
                         once late                                                equal to T (C3)
trace_no_decode          traced jobs that end NO_DATA, LENGTH_ERROR,              all-zero traces written,
                         DEADLINE_SKIP, BANK_INVALID and NO_BUFFER, and INVALID   no trace for INVALID,
                         jobs by rules other than trace_addr                      counters
trace_unaligned          trace 1 with trace_addr off its 128-byte boundary on     INVALID, no trace, area
                         stream and stored jobs, trace 0 with any address, and    untouched, the others
                         trace 1 with every address bit used                      decoded
trace_stored             a stored job with its writer's settings, stored jobs     the stored job's trace
                         with other banks and limits, in a pair and without a     equal to the writer's,
                         decode                                                   trace words, all-zero
                                                                                  traces
trace_pairs              pairs in which either job stops first, with one or both  each trace equal to that
                         traced, and a job with a layer stop, also on the         of its twin decoded
                         product build                                            alone in the lower side,
                                                                                  model
trace_upper_alone        with pair_disable 1, two matching half jobs, the second  the upper job's words
                         decoding alone in the upper side and ending              over its own lanes,
                         unconfirmed, also on the product build at Zc 64          NOT_CONFIRMED rule (C1)
trace_pair_partner_rows  a half job whose neighbour differs in R, both decoding   the words of both jobs
                         alone, the second in the upper side, also on the         (C1)
                         product build
trace_bg1_r46            product build: BG1 half jobs at R 46 that run 32         trace words of every
                         iterations, alone, in a pair and alone in the upper      iteration, hand-on after
                         side, with one-beat packets and an open sink             the last word (C2)
trace_one_beat           one-beat packets at Zc 2 on both graphs, every           trace words, hand-on
                         termination mode, at R 4 and with every row, alone and   after the last word (C2)
                         in a pair, with an open sink, also on the product build
trace_slow_response      smallest jobs, the first traced with its trace response  records in job order,
                         8,000 cycles late and the third traced as well, so that  the third trace issued
                         the queue fills, a packet waits at the hand-on and a     meanwhile, decode starts
                         decode waits for a hard-decision buffer                  of the untraced jobs as
                                                                                  in an untraced run until
                                                                                  the queue is full (C4)
trace_error_first        a write error on the first beat of a trace, with later   trace_error in that
                         traced and untraced jobs queued                          record only, no other
                                                                                  change
trace_error_last         the same with the error on the last beat                 as trace_error_first
trace_after_cpl_error    a record write error with traced jobs in the record      no trace after the error
                         writer's queue and handed on later                       response, record
                                                                                  counters stop,
                                                                                  BUSY_CYCLES goes on
count_clear_mid          count_clear after a drained stray, in mid-traffic while  counters after each
                         a decode runs and in the cycle of a record's write       clear, counters kept by
                         response, a ring reset, and writes to every counter,     the ring reset, PSLVERR
                         seeds 1 and 2                                            on counter writes, the
                                                                                  bit reads 0
trace_reset_mid          a reset while a trace burst has some of its beats        reset, first-cycle
                         taken, an APB access in the first cycle after it, then   access, counters 0,
                         traced jobs as usual                                     traces after the reset
throughput_trace         product build: the jobs of throughput, every one traced  throughput
pair_throughput_trace    product build: back-to-back pairs at the largest half    throughput
                         size, every job traced
throughput_stored_trace  product build: the jobs of throughput_stored, every one  throughput
                         traced
trace_rate               product build: back-to-back smallest jobs (BG2, Zc 2, R  run cycles within 10% of
                         4, one iteration), every job traced and none traced, at  the untraced run (C4)
                         the testbench's default memory latency
trace_rate_stored        product build: the same with stored jobs                 run cycles within 10% of
                                                                                  the untraced run (C4)
=======================  =======================================================  ========================

Each test checks its premise on the model and the ports. In trace_cap at
least one job must reach 32 iterations, and in trace_early_term one job must
end after more than one iteration. In trace_layer_stop each position listed
must be the stop position of at least one decode, with a nonzero last word of
fewer counts than a full iteration would give. In trace_upper_alone and
trace_pair_partner_rows the upper job's APP writes must lie in the upper side
with the paired bit 0 in its record, and its model words must not all be 0. In
trace_bg1_r46 and trace_one_beat the TLAST of some job must come before its
finish cycle plus Λ, so that a hand-off that does not wait for the last word
would be seen. In trace_slow_response a packet must wait at the hand-on and
a decode start must wait for a hard-decision buffer while the trace response
is out. In trace_error_first and trace_error_last the error beat must be the
first or the last beat of the burst, and in trace_reset_mid the reset must
fall between the trace's first and last W beat. In count_clear_mid one clear
must share its access cycle with a record event and one with a busy cycle.

throughput_trace, pair_throughput_trace and throughput_stored_trace keep the
limit of throughput, so the finish cycles of consecutive jobs come no further
apart than T + 64 cycles,
and exact timing holds on every job. trace_rate and trace_rate_stored run the
same jobs twice, once traced and once untraced, and pass when the traced run
ends within 10% of the cycles of the untraced run. Each prints its figures on
lines starting with ``THROUGHPUT``.

21.3 Unit tests
---------------

The decoder-core testbench adds the case trace_slots, which compares every
trace slot write (trace_valid, trace_buf, trace_index and trace_word) with
its layered reference in value and cycle, no earlier than Λ after the row's
last APP write. It runs full jobs, whose sum of both sides must go to the
lower slot, half jobs alone on either side, pairs whose jobs end at different
iterations and positions, a pair with one job skipped, a layer-level stop, a
boundary stop after a time load, BG1 at R = 46 at the build's largest half
size, and Zc = 2. It also checks that trace_done pulses once per decoded job
side, no later than the job's finish plus Λ - 1, and that decode_busy is 1 in
exactly T(bg, R, k, b) cycles of each decode start, the larger for a pair and
0 for a start that decodes nothing.

The output-stage testbench adds the cases below.

=======================  =============================================================
Case                     Checks
=======================  =============================================================
trace words              the 32 words at each hand-off from the slot side of the
                         job's buffer (lower for a full or lower job, upper for an
                         upper job), words past iters 0, and all 0 unless DECODED
settled slot             a traced DECODED job is handed on only once its slot is
                         settled, with trace_done held back past TLAST, and a
                         slot's flag clears at the claim of its buffer
untraced hand-on         the hand-on cycles of untraced jobs equal those of the same
                         run without the trace store
slot reuse               a slot's next job writes its first word only after the
                         hand-on of the job before it, with the output held
=======================  =============================================================

The front-end testbench adds the cases below.

=======================  =============================================================
Case                     Checks
=======================  =============================================================
trace descriptors        trace_addr aligned and unaligned with trace 1, junk in dw12
                         and dw13 with trace 0, on stream and stored jobs, in the
                         nine check cycles
trace bursts             burst fields and beat layout, traces in job order, W beats
                         in AW order with one write on the W channel at a time, a
                         record before a trace when both are ready
record order             a record only after its trace's response and only for the
                         oldest job, later traces issued while an earlier record
                         waits, at most four records and four traces outstanding
queue acceptance         an untraced job at an empty queue taken only when its
                         record can issue at once, any other job while the queue
                         has room, and the queue full with hand-ons held
trace errors             trace_error from a response other than OKAY on either
                         burst, no effect on later jobs
record write error       the queue dropped without trace or record, descriptor
                         entries given back, no trace after the error response
counters                 each counter at its event, ITER_COUNT by iters, count_clear
                         alone and with an event in its cycle, ring_reset without
                         effect, PSLVERR on counter writes, BUSY_CYCLES from
                         decode_busy after a record write error
=======================  =============================================================

21.4 Cross-feature regression
-----------------------------

xfeat_random traces about half its jobs. Each traced job gets a trace area of
its own, or, one traced job in ten, the area of the traced job before it, so
that two jobs share an area. One untraced job in four carries junk in dw12
and dw13, with trace_addr bits 6:0 not 0. An INVALID target breaks the
trace_addr rule in one job of four, with trace 1 and an unaligned address on
an area of its own and no other rule broken. Of the traced jobs that write a
trace, 15% of those planned DECODED and 40% of the others get a write error on
the first or the last beat of their area through the DRAM model's error rule,
and 5% of the rest a write response held 5,000 to 15,000 cycles. Errors and
held responses are planted only on an area that no other job uses, and a
reset clears them with the other planted errors. In 4% of the steps
CTRL.count_clear is written. The clear waits up to 2,000 cycles for the write
response of a record that the DRAM model holds and is aimed at its cycle, so
that some clears meet a record event in their access cycle. No clear comes
within 2,000 cycles of a stray packet, because STRAY_COUNT counts a stray in
its decision cycle, the cycle before its first beat is drained. STRAY_COUNT is then expected from the strays after the last reset
or clear. The option ``+trace=0`` draws no trace, no junk and no clear, and
draws, with ``+walk=0``, the same random numbers as the test did before the
feature, for a tree whose block does not yet take traces.

The trace and its events are drawn in every job, and the bins below are
counted on the records of the run, printed and summed with the bins of
section 18.4. The job cross is unchanged.

==============================================  =======  ========================================
Bins                                            Count    Status
==============================================  =======  ========================================
traced, stream, DECODED, INVALID by another     6        required
rule, NO_DATA, LENGTH_ERROR, DEADLINE_SKIP or
BANK_INVALID
traced, stored, DECODED, INVALID by another     5        required
rule, DEADLINE_SKIP, BANK_INVALID or NO_BUFFER
traced, INVALID by the trace_addr rule alone,   2        required
stream or stored
untraced, an unaligned trace_addr, any code     2        required
but INVALID, stream or stored
traced, DECODED, alone, lower, upper or full    3        required
side
traced, DECODED, paired, lower or upper side    2        required
pair with one job traced, pair with both        2        required
traced
two traced jobs that are not INVALID on one     1        required
area
traced, stream, NO_BUFFER                       1        ruled out as in section 20.4
traced, stored, NO_DATA or LENGTH_ERROR         2        ruled out as in section 20.4
traced, DECODED, paired, full job               1        ruled out: only half jobs pair
                                                         (Interface Specification, section 17.1)
==============================================  =======  ========================================

The side is that of the job's APP writes (section 2.2), so it is counted on
DECODED records only, which are also the only ones whose words can be other
than 0. The event cross of section 18.4 gains two events, a trace write error
on the first beat and one on the last beat, each required with every code but
INVALID and ruled out with INVALID, because an INVALID job writes no trace
(Interface Specification, section 20.1). A trace write error is counted for
the job whose area carries the planted error. The event cross then has 61
required bins, and ``cover_summary`` requires 444 bins of this test. The soak
of section 18.1 counts the trace bins with the job bins in its summary line.

The rates above apply in both modes, the rarest codes taking the higher error
rate. In the walk mode the test also takes each choice below whenever it
reaches a trace bin, or a trace write error bin of the job's code, that the run
has not hit.

========================  ====================================================================
Choice                    Taken in the walk mode
========================  ====================================================================
trace the job             the traced bin of the job's kind and code is unhit; a DECODED job
                          outside a planted pair, while an alone side bin is unhit; a job of
                          a planted pair, while a paired side bin is unhit; the first job of
                          a planted pair, while either pair bin is unhit, and the second,
                          while the bin of a pair with both traced is unhit; or one of the
                          choices below needs the trace
area of the traced job    the job is not INVALID and the shared area bin is unhit, when that
before                    area carries no planted error or held response
trace write error         on the first or last beat, whichever bin of the job's code is
                          unhit, or either at random when both are, for a traced job that
                          is not INVALID on an area of its own
junk in dw12 and dw13     for an untraced job that is not INVALID, when the bin of an
                          unaligned trace_addr of its kind is unhit
trace_addr rule           an INVALID target breaks this rule when the bin of its kind for
                          the rule alone is unhit, and another rule when only its traced
                          INVALID bin is unhit
========================  ====================================================================

A half job decodes alone in the upper side whenever it is loaded behind a half
job that is still loading or loaded and does not pair with it (Interface
Specification, section 17.2), which the pool's random geometry gives often.

A watcher of the record writer counts, at the ports, the jobs whose TLAST was
accepted at least four cycles earlier and whose record's write address has not
been issued. It takes each TLAST with its job ID at the output port, counts
record writes from the last reset, and takes the jobs of the scoreboard's
pending list in job order. Four such jobs while a
trace lacks its write response can only be held by a full queue, which the
cover point trace_queue_full counts. The held trace responses feed it.

21.5 Cover points
-----------------

The cover points below belong to the list of section 5 and gate
``cover_summary`` like the others. The scoreboard counts the points from
trace_decoded to counters_cleared in every test, from the records, the
completion writer's bursts and the counter check. xfeat_random counts the
points from trace_no_data on in every run of the test, the codes from its
records and the others from the ports and the DRAM model.

================================  =================================================
Cover point                       Counted when
================================  =================================================
trace_decoded                     a DECODED job's trace is compared with the model
trace_not_decoded                 a traced job of another code than DECODED or
                                  INVALID writes its all-zero trace
trace_invalid                     a traced job ends INVALID and writes no trace
trace_error                       a trace burst has a response other than OKAY
trace_layer_stop                  a traced decode stops inside an iteration
trace_pair                        a traced job decodes as one job of a pair
trace_stored                      a traced stored job writes its trace
trace_after_fatal                 a traced job is dropped after a record write
                                  error
counters_checked                  the nine counters are checked at an idle end
counters_cleared                  that check follows a count_clear
trace_no_data,                    a traced job ends with that code
trace_length_error,
trace_deadline_skip,
trace_bank_invalid,
trace_no_buffer
trace_queue_full                  four jobs past their TLAST lack their record's
                                  write address while a trace lacks its write
                                  response
count_clear_record                a record's write response with OKAY comes in
                                  the access cycle of a count_clear
count_clear_busy                  a count_clear comes in a cycle that BUSY_CYCLES
                                  counts for a decoded job ("Decode timing",
                                  section 10.3)
================================  =================================================

21.6 Checker assertions
-----------------------

The feature added assertions to the bound checkers of the statistics unit,
the decode control, the output stage, the record writer and the front end,
which every test runs. Each assertion has one planted fault, rows c61 to c104
of the checker fault table (``dv/checker_faults.tsv``), run by
``make checker-faults`` in the named test on a copy of the tree. A row passes
when its run fails and the log names the row's assertion. All 44 rows fired,
and with them every one of the 104 rows of the table fires. The rows are
listed below. Each assertion is named by its path below the checker's
instance, as the table gives it.

=====  ============================  ===============  ==================================================  ==================
Row    Assertion                     Checker          Planted fault                                       Test
=====  ============================  ===============  ==================================================  ==================
c61    a_trace_settled               output stage     a decoded job handed on without waiting for its     unit out_stage
                                                      settled slot
c62    a_trace_masked                output stage     the word after the last iteration passed on as      unit out_stage
                                                      well
c63    a_trace_not_confirmed         output stage     every trace word written into the slot of           unit out_stage
                                                      hard-decision buffer 0
c64    a_trace_write_open            output stage     trace_done one cycle early in the statistics        back_to_back 3
                                                      unit, so the last word meets a settled slot
c65    a_trace_index                 output stage     a package with TRACE_WORDS of 31                    pair_early_first 1
c66    a_lane_mask_prefix            statistics unit  a half job's lane mask taken from the top lane of   unit dec_core
                                                      each side down
c67    a_lane_mask_count             statistics unit  a full job's lane mask one lane wider than Zc       unit dec_core
c68    g_side[0].a_acc_bound         statistics unit  the unsat sum never restarted, so it runs on        unit dec_core
                                                      across iterations and decodes
c69    g_side[0].a_word_bound        statistics unit  the sums restarted when a side opens but not at a   unit dec_core
                                                      new iteration
c70    g_side[0].a_word_value        statistics unit  the flip sum never adds the flips of a row          unit dec_core
c71    a_word_cycle                  statistics unit  the upper slot written for a full job as well       unit dec_core
c72    a_word_index                  statistics unit  the word of iteration i written at index i          unit dec_core
c73    a_write_in_decode             statistics unit  trace_done five cycles late, after the decode has   unit dec_core
                                                      ended
c74    a_write_buffer                statistics unit  every slot write aimed at hard-decision buffer 0    unit dec_core
c75    a_start_quiet                 statistics unit  the decode control leaves out its drain state at    unit dec_core
                                                      the end of a decode
c76    a_done_cycle                  statistics unit  trace_done one cycle early                          unit dec_core
c77    a_done_once                   statistics unit  trace_done in two cycles in a row                   unit dec_core
c78    a_done_with_word              statistics unit  trace_done one cycle late                           unit dec_core
c79    a_done_before_start           statistics unit  trace_done never given                              unit dec_core
c80    a_busy_on_claim               decode control   decode_busy never set                               unit dec_core
c81    a_busy_opens_on_claim         decode control   the busy window opened by a skipped decode as       unit dec_core
                                                      well
c82    a_busy_closes_after_finish    decode control   the busy window closed one cycle early              unit dec_core
c83    a_busy_length                 decode control   the busy window opened at the decode start instead  unit dec_core
                                                      of the claim
c84    a_trace_expected              record writer    a trace still issued in the cycle of a record       unit front_end
                                                      write error's response
c85    a_trace_burst                 record writer    awlen 2 for a trace burst                           unit front_end
c86    a_trace_address               record writer    the trace area taken from sb_addr                   unit front_end
c87    a_trace_data                  record writer    every trace beat after the first sent with the      unit front_end
                                                      words of the beat before
c88    a_record_expected             record writer    a record issued from an empty queue                 unit front_end
c89    a_record_after_trace          record writer    a traced job's record issued without waiting for    unit front_end
                                                      its trace response
c90    a_record_order                record writer    trace_error never set in a record                   unit front_end
c91    a_records_open                record writer    the count of open record writes never lowered by    unit front_end
                                                      a response
c92    a_traces_open                 record writer    the count of open trace writes never lowered by a   unit front_end
                                                      response
c93    a_queue_bound                 record writer    a fifth job taken into the queue                    unit front_end
c94    a_data_after_address          record writer    the AXI arbiter's write data always taken from the  unit front_end
                                                      record writer's port
c95    a_response_expected           record writer    every write response routed to the record writer    unit front_end
                                                      by the AXI arbiter
c96    a_record_written              record writer    a record counted as written on an error response    unit front_end
c97    a_record_fields               record writer    the counted record's iterations read at the write   unit front_end
                                                      end of the writer's record list
c98    a_cpl_error                   record writer    every record response taken as a record write       unit front_end
                                                      error
c99    a_release_bound               record writer    a descriptor entry given back on every write        unit front_end
                                                      response, trace responses included
c100   a_clear_idle                  record writer    the completion ring cleared by every CRING_HEAD     unit front_end
                                                      write, as if CRING_SIZE were written
c101   a_untraced_at_once            record writer    an untraced job taken into an empty queue no        unit front_end
                                                      longer starts its record at once
c102   a_queued_on_room              record writer    room in the queue for three jobs only               unit front_end
c103   a_trace_area_rule             front end        the trace_addr rule reading bits 5:0 only, so a     unit front_end
                                                      64-byte aligned area passes
c104   g_counter[8].a_counter_step   front end        BUSY_CYCLES not cleared by count_clear              unit front_end
=====  ============================  ===============  ==================================================  ==================

Two caveats apply. ``a_trace_index`` can fire only with a package whose
TRACE_WORDS is below 32, because with the shipped package the 5-bit index
always fits. Row c65 plants exactly that in the package and runs a top-level
test. Rows c94 and c95 plant their faults in the AXI arbiter, because the
record writer's data and response assertions watch signals that the arbiter
drives.

Several rows plant their fault in the unit that feeds the checker. The lane
masks of c66 and c67 and the skipped drain of c75 are faults of the decode
control, which drives the statistics unit. Row c64 plants the fault of c76,
and the top-level test sees the early trace_done at the output stage as a
write into a slot that has already settled.

21.7 Mutants
------------

Rows m112 to m119 of ``dv/mutants.tsv`` were drawn over the lines of the
shipped RTL that the feature added or changed, with ``scripts/mutants.py
draw`` and ``--since`` at the last commit before it, and committed before any
run (section 11). The draw put four rows in the record writer, two in the
register block, one in the statistics unit and one in the descriptor check,
four in control logic and four in the data path. Each row runs the unit test
of its unit. The rows and their results are listed below.

=====  ===========================  ========  ================  ==============  ======
Row    Line                         Class     Operator          Test            Result
=====  ===========================  ========  ================  ==============  ======
m112   sk_fe_cpl_writer.sv:246      control   invert-condition  unit front_end  killed
m113   sk_fe_cpl_writer.sv:315      control   drop-term         unit front_end  killed
m114   sk_fe_regs.sv:356            control   invert-condition  unit front_end  killed
m115   sk_fe_regs.sv:378            control   constant          unit front_end  killed
m116   sk_dec_stats.sv:152          datapath  invert-condition  unit dec_core   killed
m117   sk_fe_cpl_writer.sv:162      datapath  invert-condition  unit front_end  killed
m118   sk_fe_cpl_writer.sv:220      datapath  constant          unit front_end  killed
m119   sk_fe_desc_check.sv:161      datapath  drop-term         unit front_end  killed
=====  ===========================  ========  ================  ==============  ======

All eight rows are killed. The fault of each row, in short, and the check
that killed it are listed below.

=====  ==================================================  ==========================================
Row    Fault (old text, new text)                          Killed by
=====  ==================================================  ==========================================
m112   ``if (axi.wlast)`` inverted, so the record          the cycle watchdog of the front-end
       writer's W phase ends on the wrong beat and the     testbench
       writer stalls
m113   ``info_rd <= info_rd + 1'b1`` becomes               ``a_record_fields``
       ``info_rd <= info_rd``, so a counted record takes
       the status and iterations of another job
m114   ``if (clear)`` inverted in the counter step, so     ``a_counter_step``
       the counters restart in every cycle but that of
       count_clear
m115   the step of ET_COUNT ``DATA_W'(1)`` becomes         ``a_counter_step``
       ``DATA_W'(2)``
m116   ``if (word_sides != SIDES_NONE)`` inverted, so the  ``a_word_value``
       slot word's buffer, index and value load only
       when no word is written
m117   ``if (enqueue && in_traced)`` inverted, so a        the testbench's trace-address check, with
       traced job's trace area and words are not stored    ``a_trace_address`` and ``a_trace_burst``
m118   trace ``awaddr`` low bits ``TRACE_ALIGN_W'(0)``     the testbench's trace-address check, with
       become ``TRACE_ALIGN_W'(1)``                        ``a_trace_address`` and ``a_trace_burst``
m119   ``levels_ok`` dropped from ``fields_ok``, so        ``a_unmarked_base_rules`` and
       invalid 4-bit levels pass the descriptor check      ``a_sb_levels_rule``
=====  ==================================================  ==========================================

21.8 Design review findings
---------------------------

The findings of the design review on this feature (Skerryn-LDPC Design
Review, findings C1 to C4) are covered by the tests below.

=======  =========================================================================
Finding  Covered by
=======  =========================================================================
C1       trace_upper_alone and trace_pair_partner_rows, the NOT_CONFIRMED check of
         the scoreboard, the bins of traced DECODED jobs alone in the upper side
         (section 21.4)
C2       trace_bg1_r46 and trace_one_beat, the decoder-core case trace_slots at
         R = 46 and Zc = 2
C3       the counter check at the end of every test that ends idle, and
         trace_time_load
C4       trace_slow_response, trace_rate and trace_rate_stored
=======  =========================================================================
