..
   ============================================================================
   design_review.rst : review findings on the plan and their fixes
   ============================================================================

==========================
Skerryn-LDPC Design Review
==========================

1. Findings
===========

The plan was reviewed against the requirements before design work began. Each
finding below was shown with a concrete failing case. Findings 1 to 10 come
from the first review and 11 to 15 from the second, which worked through the
fixed plan. Finding 16 was found while writing the specification. Findings P1
and P2 come from the review of pair decoding (Skerryn-LDPC Interface
Specification, section 17), and P3 was found while writing its specification.
Findings W1 to W3 come from the review of per-edge weights (Skerryn-LDPC
Numerics Specification, section 4.3, and Interface Specification, section 8).
Findings T1 to T6 come from the review of transport-block desegmentation
(Skerryn-LDPC Interface Specification, section 18). The review of 4-bit
soft-buffer storage (Skerryn-LDPC Interface Specification, section 10, and
Numerics Specification, section 3.8) found no serious fault after checking the
quantizer over every valid level table, the packing of walk beats into DRAM
beats and the counter widths at the largest Ncb, and its two minor findings
are Q1 and Q2. Findings L1 to L4 come from the review of layer-level early
termination (Skerryn-LDPC Numerics Specification, section 5, and Interface
Specification, section 11.1). That review recomputed the schedule through the
pipeline rules and found the published P and T_TAIL for every R of both
graphs, and the last write of every schedule position at the same offset in
every iteration. Findings S1 and S2 come from the review of the decode of
a stored soft buffer (Skerryn-LDPC Interface Specification, section 19),
which worked cases through the feature against the specification and found
no serious fault. That review also noted that the flush path of the
soft-buffer DMA did not wait for reads, so the write-after-read order needed
a change there. The top-level tests stored_then_flush and stored_flush_order
place a flush right behind a stored job on its buffer.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Job A starts its load from the single deinterleave store while job B's
       packet streams in and overwrites it, so A decodes B's LLRs.
     - high
     - Two deinterleave stores. A job holds its store until its load ends.
     - top-level tests back_to_back and random_jobs, compared on every APP
       write
   * - 2
     - With output TREADY low, two finished jobs hold both hard-decision
       buffers and a third decode overwrites one before it is sent.
     - high
     - A free hard-decision buffer is claimed at decode start, and the output
       stage holds one job.
     - top-level test random_jobs (sink backpressure), top-level test
       hd_backpressure
   * - 3
     - With a per-edge table, rebuilding the old C2V and forming the new one
       need two offsets per cycle from a one-port bank.
     - high
     - An offset side store keeps the offsets each row applied, read on the
       row's next visit.
     - top-level test random_jobs (random per-edge table), unit test dec_core
   * - 4
     - A read-to-write loop of 10 cycles pushes a BG1 iteration past the
       363-cycle budget, because columns 0 and 1 are read by most rows.
     - high
     - APP columns stay in the last writer's rotation, so only the forward
       rotation is in the loop. D is at most 9.
     - check schedule (period tables), top-level test throughput (cycles per
       iteration and completion spacing on the 384-lane build), model
       layer_pipe
   * - 5
     - A V2C stored saturated at ±127 turns APP +127 with old and new C2V of
       -31 into 96.
     - medium
     - V2C is kept at 9 bits, and only the APP write saturates.
     - unit test cnu (saturation limits)
   * - 6
     - Three repeated values of -20 saturated before combining with old +31
       give 0 instead of -29.
     - medium
     - New values of a position are summed at 21 bits and saturated once with
       the old value.
     - top-level test repetition, unit test rate_recovery, model soft_buffer
   * - 7
     - A dropped packet makes every later job drain the next job's packet, and
       the last job waits forever.
     - high
     - A packet for a later queued job ends the jobs before it with NO_DATA
       and is kept. An unmatched packet is drained.
     - top-level tests err_later_packet and err_stray
   * - 8
     - A read error on a late burst leaves early bursts combined with real old
       data under an unflagged header, and a write error is followed by a
       combine with undefined data.
     - high
     - Pending and final headers. A read error restarts the walk from a zero
       old buffer. A pending, flagged or mismatched header is rejected.
     - top-level tests err_sb_read and err_sb_write, model soft_buffer
   * - 9
     - A time load during iteration 3 makes all 8 capped iterations end after
       the deadline although 6 would have met it.
     - medium
     - After a time load, every later boundary checks that one more iteration
       still fits.
     - top-level test time_load
   * - 10
     - A reset after an AW but before its W beats leaves stale responses for
       the next transactions.
     - medium
     - The interconnect and memory are reset with the block. A clean stop
       clears CTRL.enable and waits for STATUS.idle.
     - top-level test reset_mid, top-level test clean_stop
   * - 11
     - A packet arriving before its descriptor is fetched is drained as stray.
     - high
     - TREADY stays low while a posted descriptor is still unfetched.
     - top-level test packet_before_fetch
   * - 12
     - A new-data job that gets no packet leaves the previous codeblock's
       values valid for the next retransmission.
     - high
     - The job writes a pending header to its buffer (flush).
     - top-level test flush_then_retx, model soft_buffer
   * - 13
     - A job whose packet comes after its deadline loses its LLRs instead of
       being combined and written back.
     - high
     - A separate no-data timeout ends a job at ingest. A passed deadline
       only skips the decode.
     - top-level tests deadline_past and err_nodata
   * - 14
     - One read error disables HARQ combining on the buffer until the next
       new-data job.
     - medium
     - A zero-old walk whose writes succeed writes a usable header with the
       informational zero_old bit.
     - top-level test err_sb_read (the following retransmission combines)
   * - 15
     - The termination test was called an exact syndrome check, but a
       codeword reached through a sign change in the last iteration fails
       it.
     - medium
     - The rule is specified as sufficient. NOT_CONFIRMED flags a failed test
       and the CRC decides success.
     - unit test dec_core case et_not_confirmed, bit-true model
       compare in random_jobs
   * - 16
     - Four queued jobs await data and the packet for the fifth, still
       unfetched descriptor is held. TVALID is high, so the no-data timeout
       never runs and the port hangs.
     - high
     - The no-data timeout counter also runs while the presented packet is
       held because it matches no queued job, so the queued jobs end one by
       one and the fifth descriptor is read.
     - unit test front_end (no-data timeout with a held packet and a full
       queue), top-level test stray_full_queue
   * - P1
     - A pair starts, and the second job is skipped by its deadline, so it
       sends no packet. The output stage streams the first job and then waits
       for the second job's TLAST forever. Two such pairs hold both
       hard-decision buffers, and no decode can start again.
     - high
     - A decode start keeps its buffer only when at least one of its jobs is
       decoded, and frees it after the TLAST of the last packet that the
       start sends.
     - top-level tests pair_skip_second (second job skipped, twice in a row,
       then further jobs that must complete) and pair_skip_first
   * - P2
     - The first job of a pair is capped at 2 iterations (finish t_s + 742)
       and the second runs 32 (finish t_s + 11,572). The first job's packet
       and record leave only after the second finishes, about 10,500 cycles
       after the first job's deadline.
     - high
     - Each job of a pair is handed on in its own finish cycle, in job order.
       The first job is streamed from its half of the hard-decision buffer
       while the second still decodes into the other half.
     - top-level test pair_early_first (first job stopped by its cap and by
       early termination while the second runs long, its TLAST and record
       before the second job's finish)
   * - P3
     - A host enables the block with a CTRL write of 1, as the testbench
       host and existing drivers do. With a pairing enable bit in CTRL that
       resets to 1, the write clears it, no pair ever forms, and the pair
       throughput target is missed without an error.
     - medium
     - CTRL bit 2 is pair_disable, which resets to 0 and keeps every job
       alone only when set. A CTRL write that sets only enable leaves pairing
       on.
     - top-level test pair_ctrl_enable_only (CTRL written with 1 after reset,
       matching half jobs must pair)
   * - W1
     - A loop stage for the weight multiply makes D 10. Columns 0 and 1 of BG1
       are read by 30 and 28 of its 46 rows, so P(BG1, 46) grows from 361 to
       about 391 cycles, above the 363-cycle budget, and every published
       decode time changes.
     - medium
     - D stays 9, with no fallback. The write side weights min1 and min2 in
       parallel inside the existing new-C2V stage and the index compare picks
       one, so the multiply is not behind the compare. The read side reads
       the C2V and side stores a cycle earlier and forms the weighted old C2V
       a stage before the APP word arrives, so the V2C stage does only the
       subtract.
     - synthesis of sk_cnu_lane alone at 2,500 ps (make synth
       TOP=sk_cnu_lane: +935.8 ps worst setup slack with the 500 ps port
       delays of the SDC, 660 cells), make synth of the product build, check
       schedule (P(BG1, 46) = 361)
   * - W2
     - A format-1 image of zero bytes, with the weight code read as the
       weight itself, gives every edge a weight of 0. Every C2V is then 0,
       and the block returns the channel's hard decisions with a valid bank
       and status DECODED.
     - medium
     - The weight is w = v XOR 8, so code 0 is a weight of 1.0, and an
       all-zero image of either format is plain min-sum.
     - top-level test ofs_zero_fmt1 (an all-zero format-1 table against the
       same jobs on an all-zero format-0 table)
   * - W3
     - The load format is not part of the image check, so nothing ties a
       checksum to its format. A host that selects format 0 for a format-1
       image and gives the CRC of its first 5,152 bytes gets a valid bank
       with offsets and weights mixed up.
     - low
     - The CRC of a format-1 load covers the image and then one format byte
       (0x01), so the checksum of a format-1 image fails a format-0 load and
       that of a format-0 image fails a format-1 load. A checksum that the
       host computes for the wrong format, as in the case shown, cannot be
       detected by any image check and is a host error.
     - top-level test ofs_fmt_mismatch (both directions leave the bank
       invalid)
   * - T1
     - Only codeblock 1 of a TB of three is retransmitted. With one TB packet
       spanning several jobs, its bytes leave, seven carry bytes stay in the
       packer and no TLAST follows. STATUS.idle reads 1, so a clean stop
       loses the bytes, and the record of the codeblock that ended the packet
       is already written without the TB flags.
     - high
     - One packet per job, as for unmarked jobs, carrying only that
       codeblock's share of the payload. Nothing is carried across jobs. The
       TB CRC register is kept per TB context, and the TB flags go on the
       TLAST and the record of the job that closes the TB.
     - top-level tests tb_missing_last (a TB without its last codeblock
       followed by unmarked jobs, each packet and record checked) and
       tb_subset_retx (a subset retransmitted as unmarked jobs)
   * - T2
     - With TB membership taken from r and C alone, TB X (C = 3) retransmits
       codeblocks 0 and 1 and TB Y (C = 3) then sends codeblock 2. Y2
       continues X's packet and takes X's TB flags.
     - high
     - Four TB contexts, chosen by the host in the descriptor. A codeblock
       continues the TB of its context only with the next r and the same C
       and K'. Otherwise the TB is marked incomplete.
     - top-level tests tb_two_contexts (two TBs on different contexts and on
       the same context) and tb_orphan
   * - T3
     - Records written before a multi-job packet ends, or held until it ends.
       With C = 70 and a completion ring of 64 entries, a host that reads a
       TB's records when its packet arrives waits forever. Holding the
       records until TLAST deadlocks for C of 9 or more, because the
       descriptor queue frees an entry only on a record's write response.
     - medium
     - The per-job packets of T1, so a record again follows its own packet
       and no job waits for a later codeblock.
     - top-level test tb_long (C above the descriptor queue depth of 8 and
       above the completion ring size minus one)
   * - T4
     - C = 3 needs CRC24B on every codeblock. Taking crc_type as the TB CRC
       fails every good TB, and a CRC24A codeblock check fails every
       codeblock.
     - medium
     - The TB CRC is CRC24A when C > 1 and the codeblock's CRC24A or CRC16
       when C = 1. A marked job must meet validity rules on crc_type, on
       K' - L and on the share length, or it ends INVALID.
     - top-level tests tb_single (C = 1 with each TB CRC) and
       tb_invalid_marks (marked descriptors breaking each validity rule)
   * - T5
     - With a single open TB, the job order X0 Y0 X1 Y1 X2 Y2 of two users
       breaks the open TB at every job, so no TB CRC is ever checked.
     - medium
     - The four TB contexts of T2, each with its own running CRC register.
     - top-level test tb_interleaved (four TBs interleaved in job order)
   * - T6
     - When the TB CRC ends in the last beat of a part, its result is ready
       a cycle after that beat, so the final status cannot be on a TLAST
       beat presented with the usual timing.
     - low
     - TLAST of a marked packet is presented once the codeblock and TB CRC
       results are both known, which can be a cycle or more later. Nothing
       else of the stream timing changes.
     - top-level test tb_crc_positions (the TB CRC ending at every byte
       position of a beat) and unit test out_stage
   * - Q1
     - Levels 2, 4, 7, 11, 16, 22 and 31, a position with new(p) = +5 and a
       read error on the second read burst of a 4-bit walk. The restart
       loads +5 into the APP bank and writes the code of +5, which stands for
       +4, so the rule that a restart leaves the buffer and the APP bank
       holding exactly the new values does not hold.
     - low
     - After a restart in the 4-bit format the APP bank holds the new values
       and the buffer holds their codes. The restart rule (Interface
       Specification, section 10.3), the model's soft-buffer compare and the
       DRAM check say so.
     - top-level test sb4_read_error (APP bank and buffer checked after the
       restart), unit test harq_dma (read error on a 4-bit walk)
   * - Q2
     - A host fills L1 to L7 in every descriptor. A byte-format first
       transmission writes a header without levels, and its retransmission
       compares L1 = 2 with 0 and is rejected, so no byte-format buffer of
       that host ever combines.
     - low
     - The level bits are reserved and ignored in a byte-format descriptor
       and written as 0 in a byte-format header. Levels are compared only
       when the header and the job are both 4-bit.
     - top-level tests sb4_byte_levels_ignored (nonzero level bits on a
       byte-format process, which must combine), sb4_reject_levels and
       sb4_reject_format (HDR_REJECT and ZERO_OLD on a changed table and on
       a changed format)
   * - L1
     - BG1 at R = 4 plays rows 3, 1, 2 and 0. With the stop row b read as a
       base-graph row number, an end at the iteration boundary (b = 3) names
       the first row played, so T = 98k - 45 instead of 98k + 15, and with
       min_iter = 2 a stop after one iteration and one row is allowed.
     - high
     - b is the position of the row in the job's active schedule, 0 to
       R - 1. The W table is indexed and stop_pos is recorded by position.
     - top-level tests et_layer_positions (a stop at every position of
       R = 4 in both graphs and at positions 0 and R - 1 of the largest R,
       finish cycles against the W table), et_layer_min_iter (min_iter = 2
       with a clean first iteration) and the decoder-core case layer_rows
       (stops after positions 0 and R - 1 placed by the channel values)
   * - L2
     - The requirements' invariant names a decode time of base graph, active
       rows and iteration count, because termination acts only at iteration
       boundaries. A BG1 job at R = 46 that stops after position 0 of
       iteration 2 finishes at T = 388, which no T(BG1, 46, I) gives.
     - high
     - Layer-level termination is a per-job option, the descriptor bit
       et_layer. With et_layer 0 the invariant holds word for word. With
       et_layer 1 the specification states that termination acts at row
       boundaries and that the finish cycle is the published T(bg, R, k, b),
       a function of the rows run that equals T(bg, R, k) at every iteration
       boundary.
     - every existing run with et_layer 0 against today's formula, and every
       et_layer test (et_layer_positions, et_layer_window, et_layer_random and
       the others of the Verification Plan, section 17) against the extended
       formula
   * - L3
     - R = 46, min_iter = 3 and every row clean from position 10 of iteration
       2. A stop taken when the counter reaches R comes after position 9 of
       iteration 3, where min_iter forbids it, and the counter never equals
       46 again, so the decode runs to its cap.
     - low
     - The counter saturates at R, and the stop is taken at the first
       position that min_iter allows with the counter at R.
     - top-level tests et_layer_min_iter (a job clean from mid-iteration
       before min_iter, stopping at the end of iteration min_iter),
       et_layer_window (a clean window across an iteration boundary), the
       cover point et_layer_stop_deferred and the decode slot proof (counter
       at most R, a stop exactly when the counter is at R and min_iter allows
       it)
   * - L4
     - A row flips two signs in one lane and reaches a codeword. The row is
       not clean, so the counter is reset and the decode goes on, although
       the plan called the test an exact syndrome check.
     - low
     - The test is specified as sufficient and not necessary in both modes.
       NOT_CONFIRMED flags a decode that ends without a clean window, and the
       CRC decides success.
     - top-level tests et_layer_cap (a decode that reaches its cap without a
       clean window, NOT_CONFIRMED) and et_layer_random (seeds 1 and 2, every
       stop and flag against the model)
   * - S1
     - Recommended levels 1, 2, 3, 6, 10, 17 and 31. A position combines to
       +12, the writer loads +12 into its APP bank, and the 4-bit buffer
       stores the code of +10. A stored job with the writer's own settings
       loads +10 and can end at another iteration or CRC result, although
       the feature promised the writer's exact inputs.
     - low
     - The inputs are exact only in the byte format. On a 4-bit buffer the
       baseline of a comparison is itself a stored job, as the host use of
       the Interface Specification, section 19.6, and the Numerics
       Specification, section 3.10, state.
     - top-level tests stored_writer_repeat (byte format, a stored job with
       the writer's bank, limits and termination settings reproduces its APP
       writes, iteration count, packet and record fields) and
       stored_sb4_repeat (4-bit, two stored jobs with the same settings agree
       exactly)
   * - S2
     - A byte-format stored job on a 4-bit buffer. Under the header rule of
       stream jobs the rejected header makes it decode zeros and write a
       zero byte-format buffer, and the next 4-bit retransmission rejects
       that header and loses the combining history. By the matching rule of
       stream jobs, a stored job between the ingest head and the job whose
       packet arrives would end NO_DATA.
     - low (data loss if built to the letter)
     - The rules that stored jobs change are amended for them in place and
       listed in the Interface Specification, section 19.7: packet matching
       and the no-data timeout, the header and read-error rules with the code
       NO_BUFFER (HDR_REJECT or READ_ERROR, never ZERO_OLD), the
       write-after-read order, the release of a NO_BUFFER job's half banks
       and the transport-block step. With the stored bit 0 none of them
       changes.
     - top-level tests stored_reject_format (a byte-format stored job on a
       4-bit buffer and a 4-bit one on a byte buffer, each NO_BUFFER with
       HDR_REJECT and the buffer unchanged), stored_matching (a stored job
       between the ingest head and a later job whose packet arrives) and
       stored_timeout (a stored job at the head of the queue while the no-data
       timeout runs), each stored job decoded. The other amended rules are
       covered by stored_reject_header, stored_reject_levels and
       stored_read_error (NO_BUFFER with its flag), stored_then_retx and
       stored_then_flush (write after read), stored_no_buffer_pair (half
       banks) and stored_tb (transport-block step)

2. Convergence Trace and Decode Counters
========================================

The plan of the convergence trace and the decode counters was reviewed
against the requirements and the specification as built, before the feature
was specified (Skerryn-LDPC Interface Specification, section 20, Numerics
Specification, section 7, and Decode timing, section 10). The review worked
cases through the feature and found two serious faults, C1 and C2, and two
minor ones, C3 and C4. Each was fixed in the plan before the specification
and the RTL were written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - pair_disable is 1 and two BG2 half jobs at Zc 64 follow each other.
       The second is loaded in the upper side and decodes alone in lanes 192
       to 255. With lanes 0 to Zc - 1 counted for every job that is not
       paired, its trace reads 0 while its record carries NOT_CONFIRMED, and
       the checker of the NOT_CONFIRMED rule fires on a correct design.
     - high
     - A half job counts the first Zc lanes of the side it was loaded in,
       paired or alone, and only a full job adds both sides (Numerics
       Specification, section 7.2).
     - top-level tests trace_upper_alone (a half job alone in the upper side
       with pair_disable) and trace_pair_partner_rows (a half job in the
       upper side next to a job of another R, so it decodes alone)
   * - C2
     - BG1 at R = 46 has 316 writes and 46 row ends in P = 361 cycles, so one
       adder tree per side sees 362 vectors in 361 cycles and falls a cycle
       behind in every iteration. Separately, a one-beat packet reaches the
       hand-off a cycle or two after the finish, before a pipelined tree has
       the sums of the last row.
     - high
     - Four trees, a flip tree and a parity tree for each side. The latency
       Λ from a row's last write to its word in the trace slot is published,
       a traced job is handed on no earlier than its finish plus Λ, and the
       slot's next job writes its first word at least 20 + Λ cycles after its
       decode start (Decode timing, section 10).
     - top-level tests trace_bg1_r46 (a BG1 half job at R = 46 with 32
       iterations and its short packet, product build) and trace_one_beat
       (one-beat packets at Zc 2), each trace compared with the model
   * - C3
     - BUSY_CYCLES grows by t_finish - t_start at each record. The time is
       loaded 100 cycles into a decode, so t_finish - t_start differs from
       the cycles the decoder ran. After a record write error decodes go on
       without records, so the count also misses them.
     - low
     - BUSY_CYCLES counts live and adds T(bg, R, k, b) for each decode start,
       the larger of the two values for a pair. The record counters stop with
       the records after a record write error, and BUSY_CYCLES goes on
       (Interface Specification, section 20.5).
     - the counter check at the end of every top-level test that ends idle
       (BUSY_CYCLES against the published tables), and top-level test
       trace_time_load
   * - C4
     - Smallest jobs at a write latency of 200 cycles, job n traced and jobs
       n + 1 to n + 3 not. A record waiting for its trace response holds its
       job in the record writer, so the output stage holds the jobs behind it
       and their hard-decision buffers, and the decode start of job n + 3
       moves by about ten cycles.
     - low
     - The record writer keeps a queue of four handed-on jobs with their
       records and trace words, so a wait for a trace response holds later
       records only, and holds packets and decode starts only while the queue
       is full. Without traced jobs every hand-off, packet and decode start
       keeps its cycle (Interface Specification, section 7).
     - top-level tests trace_slow_response (a traced job followed by untraced
       jobs while its trace response is slow), trace_rate and
       trace_rate_stored (back-to-back smallest stream or stored jobs, every
       job traced, within 10% of the cycles of the same run untraced, product
       build)
