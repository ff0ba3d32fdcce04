..
   ============================================================================
   interface.rst : ports, registers, memory formats and protocols
   ============================================================================

=====================================
Skerryn-LDPC Interface Specification
=====================================

1. Design
=========

Skerryn-LDPC decodes 5G NR PUSCH LDPC codeblocks. A host posts 64-byte job
descriptors in a ring in DRAM and rings a doorbell register. For every job the
block takes one packet of signed 8-bit LLRs from the demapper stream, undoes
the bit interleaving and rate matching, combines the values with the job's
soft buffer in DRAM, decodes with a layered min-sum decoder that applies
trained per-edge offsets and weights, sends the hard decisions of the
information bits on the output stream and writes a 32-byte completion record
to a second ring. Every job produces exactly one completion record, in
descriptor order. Only a job with status DECODED sends an output packet. Two
adjacent jobs whose lifting size is at most half the lanes can decode together
in one pass of the decoder (section 17). A job can be marked as one codeblock
of a transport block, and its packet then carries only its share of the
transport block's payload, while the block checks the transport-block CRC
across the codeblocks (section 18). A job keeps its soft buffer at 8 bits a
position or, to halve the buffer and its DRAM traffic, at 4 bits a position as
a code into a table of levels that its descriptor carries (section 10). A
stored job takes no packet and decodes the soft buffer as DRAM holds it, with
its own offset bank, iteration limits and termination settings (section 19).
A job can also ask for a convergence trace, which gives for every iteration
the number of unsatisfied checks and of sign flips and is written to DRAM
ahead of the job's record, and block counters give the rates of decodes,
iterations and outcomes over all jobs (section 20).

Both base graphs and every lifting size up to the build's largest are
supported. The two builds differ only in the parameters below.

============  ==========  =========  ==========================================
Parameter     Product     Layout     Meaning
============  ==========  =========  ==========================================
LANES         384         32         decoder lanes
ZC_MAX        384         32         largest lifting size accepted
E_MAX         32,768      4,096      largest rate-matched length E
H             192         16         half the lanes, largest Zc of a half job
============  ==========  =========  ==========================================

The numeric formats, rate recovery and decoder update are specified in the
Skerryn-LDPC Numerics Specification. The decode time in cycles and its tables
are specified in the timing document ("Decode timing").

2. Ports
========

The top level ``sk_ldpc_top`` has the flat ports below. Every input is
sampled on the rising edge of ``clk``, and every output is driven from
registers, with two exceptions. The port ``rst_n`` forces the valid and
ready outputs and ``irq`` low in the first reset cycle (section 3.1), and
``apb_prdata`` and ``apb_pslverr`` are formed in the access cycle from that
cycle's APB inputs, as APB4 allows. No other output depends on an input
within a cycle.

=====================  =====  =====  ==========================================
Port                   Dir    Width  Description
=====================  =====  =====  ==========================================
clk                    in     1      clock, 400 MHz (2,500 ps period)
rst_n                  in     1      synchronous reset, active low
apb_psel               in     1      APB4 select
apb_penable            in     1      APB4 enable
apb_pwrite             in     1      APB4 write
apb_paddr              in     12     byte address
apb_pwdata             in     32     write data
apb_pstrb              in     4      byte strobes of a write
apb_pprot              in     3      ignored
apb_pready             out    1      0 in reset cycles (section 3.1), else 1
apb_prdata             out    32     read data
apb_pslverr            out    1      transfer error (section 5)
m_axi_awvalid          out    1      AXI4 write address channel
m_axi_awready          in     1
m_axi_awid             out    4
m_axi_awaddr           out    40
m_axi_awlen            out    8
m_axi_awsize           out    3      always 5 (32 bytes)
m_axi_awburst          out    2      always INCR (01)
m_axi_awcache          out    4      always 0011
m_axi_awprot           out    3      always 000
m_axi_wvalid           out    1      AXI4 write data channel
m_axi_wready           in     1
m_axi_wdata            out    256
m_axi_wstrb            out    32     always all ones
m_axi_wlast            out    1
m_axi_bvalid           in     1      AXI4 write response channel
m_axi_bready           out    1
m_axi_bid              in     4
m_axi_bresp            in     2
m_axi_arvalid          out    1      AXI4 read address channel
m_axi_arready          in     1
m_axi_arid             out    4
m_axi_araddr           out    40
m_axi_arlen            out    8
m_axi_arsize           out    3      always 5 (32 bytes)
m_axi_arburst          out    2      always INCR (01)
m_axi_arcache          out    4      always 0011
m_axi_arprot           out    3      always 000
m_axi_rvalid           in     1      AXI4 read data channel
m_axi_rready           out    1
m_axi_rid              in     4
m_axi_rdata            in     256
m_axi_rresp            in     2
m_axi_rlast            in     1
s_llr_tvalid           in     1      LLR stream (section 9)
s_llr_tready           out    1
s_llr_tdata            in     256    32 signed 8-bit LLRs
s_llr_tid              in     16     job ID
s_llr_tlast            in     1      last beat of a packet
time_value             in     64     frame timer value
time_load              in     1      load strobe for time_value
m_hd_tvalid            out    1      hard-decision stream (section 12)
m_hd_tready            in     1
m_hd_tdata             out    64     64 information bits
m_hd_tlast             out    1      last beat of a codeblock
m_hd_tuser             out    32     job ID and final status
irq                    out    1      level interrupt (section 14)
=====================  =====  =====  ==========================================

The AXI manager uses one ID per requester, as listed below. Read and write
addresses are arbitrated round-robin. Write data follows the order of the write
addresses, and responses are routed by ID. Every burst is INCR with 32-byte
beats and never crosses a 4 KiB boundary.

====  ===============================  ==========================================
ID    Requester                        Traffic
====  ===============================  ==========================================
0     descriptor reader                reads of 2 beats
1     offset loader                    reads of up to 16 beats
2     soft-buffer DMA                  reads and writes of up to 16 beats
3     completion writer                writes of 1 beat (records) and 4
                                       beats (traces)
====  ===============================  ==========================================

3. Clock, Reset and Time Base
=============================

3.1 Clock and reset
-------------------

The block has one clock, ``clk``, and one synchronous active-low reset,
``rst_n``, which resets the whole block. The port is registered once inside
the block, and every unit takes its reset from that register, so the
internal reset follows ``rst_n`` one cycle later. If ``rst_n`` is low in
cycles a to b and high in cycle b + 1, the internal reset is asserted in
cycles a + 1 to b + 1. The reset cycles are cycles a to b + 1, the cycles in
which ``rst_n`` is low or the internal reset is asserted. In every reset cycle
all valid and ready outputs (``apb_pready``, ``m_axi_*valid``,
``m_axi_*ready``, ``s_llr_tready``, ``m_hd_tvalid``) and ``irq`` are low, so
no port accepts or offers a transfer. Inputs in cycle a may still change the
block's state, which the internal reset then clears.

At the end of cycle b + 1 all state has returned to its reset value. This covers
the registers of section 4, the descriptor queue, the job stages, the
deinterleave stores' ownership, the soft-buffer ordering table, the offset bank
valid and format bits, the APP half banks, the loaded queue, the
hard-decision buffers and their trace slots, the record writer's queue, the
four transport-block contexts, every counter and the time counter. Queued jobs
are dropped without a completion record, and a partly sent output packet is
abandoned without TLAST. A pair in mid-decode is dropped like any other
running job (section 17.7). Every transport-block context is closed, so an
open transport block is dropped without a flag (section 18.7).

Outstanding AXI transactions are abandoned. A response that arrives after reset
for a transaction issued before it would be taken for a new transaction, so
the AXI interconnect and the memory behind it must be reset together with the
block. A reset in the middle of a trace burst is no different. The burst is
abandoned with the rest of the block's state, the trace area keeps whatever
beats reached memory, and the job leaves no record (section 20.6). The
demapper stream source and the output sink are expected to restart their
packets after a reset.

Cycle b + 2, the second cycle with ``rst_n`` high, is the first cycle after
reset, the first cycle in which the block can accept a transfer. In it every
port works normally and every register reads its reset value. An APB access
phase in that cycle completes (``apb_pready`` is 1), a stream beat offered in
it is handled as in any later cycle, and ``m_axi_bready`` and ``m_axi_rready``
are 1. No response can be due in that cycle, because the memory is reset with
the block. Wherever this document speaks of the first cycle after reset, it
means cycle b + 2.

For a clean stop the host clears CTRL.enable and waits for STATUS.idle before
it asserts reset. STATUS.idle holds when no descriptor is queued or being
fetched, no job is in any stage, no offset load is running or waiting and no
AXI transaction is outstanding. After a clean stop every soft-buffer write-back
has finished.

After a reset that was not preceded by a clean stop, a soft buffer whose job
had no completion record holds either its previous contents or a pending
header, which the next job rejects (section 10.4). A stored job writes nothing,
so its buffer holds its previous contents after a reset in any part of the
job (section 19.2).

3.2 Time base
-------------

A 64-bit counter supplies the time. Let time(c) be its value in cycle c. It is
0 in the first cycle after reset. If ``time_load`` is high in cycle c, then
time(c + 1) equals ``time_value`` of cycle c. Otherwise time(c + 1) equals
time(c) + 1, wrapping at 2\ :sup:`64`. ``time_load`` is ignored in reset
cycles. Deadlines are unsigned 64-bit times, and every comparison with a
deadline is made without wrap-around.

4. Registers
============

4.1 Register map
----------------

The registers below are 32 bits wide at the byte addresses shown. Access types
are RO (read only), RW (read and write), W1C (write 1 to clear) and W1S (write
1 to start an action, self-clearing, reads 0).

=======  =================  ======  ===========  ===================================
Address  Name               Access  Reset        Description
=======  =================  ======  ===========  ===================================
0x000    ID                 RO      0x534B4C44   block identifier ("SKLD")
0x004    CONFIG             RO      build        build parameters
0x008    CTRL               RW/W1S  0x00000000   enable, ring reset, pairing, clear
0x00C    STATUS             RO      0x00000001   idle, fatal and offset bank state
0x010    INT_STATUS         W1C     0x00000000   interrupt causes
0x014    INT_ENABLE         RW      0x00000000   interrupt enables
0x018    VERSION            RO      0x00000101   release number, major and minor
0x020    DRING_BASE_LO      RW      0x00000000   descriptor ring address [31:0]
0x024    DRING_BASE_HI      RW      0x00000000   descriptor ring address [39:32]
0x028    DRING_SIZE         RW      0x00000000   descriptor ring entries
0x02C    DRING_TAIL         RW      0x00000000   next entry the host writes
0x030    DRING_HEAD         RO      0x00000000   next entry the block fetches
0x040    CRING_BASE_LO      RW      0x00000000   completion ring address [31:0]
0x044    CRING_BASE_HI      RW      0x00000000   completion ring address [39:32]
0x048    CRING_SIZE         RW      0x00000000   completion ring entries
0x04C    CRING_HEAD         RW      0x00000000   next entry the host reads
0x050    CRING_TAIL         RO      0x00000000   next entry the block writes
0x060    OFS_ADDR_LO        RW      0x00000000   offset image address [31:0]
0x064    OFS_ADDR_HI        RW      0x00000000   offset image address [39:32]
0x068    OFS_CRC            RW      0x00000000   expected CRC-32 of the image
0x06C    OFS_CTRL           RW/W1S  0x00000000   load start, bank and format
0x070    NODATA_TIMEOUT     RW      0x00000000   no-data timeout in cycles
0x080    STRAY_COUNT        RO      0x00000000   stray packets drained
0x084    JOB_COUNT          RO      0x00000000   completion records written
0x088    TIME_LO            RO      0x00000000   time counter [31:0]
0x08C    TIME_HI            RO      0x00000000   time counter [63:32]
0x090    DECODE_COUNT       RO      0x00000000   records with DECODED
0x094    ITER_COUNT         RO      0x00000000   iterations of those records
0x098    ET_COUNT           RO      0x00000000   records with EARLY_TERM
0x09C    CRC_FAIL_COUNT     RO      0x00000000   records with CRC_FAIL
0x0A0    SKIP_COUNT         RO      0x00000000   records with DEADLINE_SKIP
0x0A4    CAPPED_COUNT       RO      0x00000000   records with CAPPED
0x0A8    BUSY_CYCLES        RO      0x00000000   cycles in which a decode runs
=======  =================  ======  ===========  ===================================

Every other address in the 4 KiB space is unmapped. Bits not listed in the
field tables below are reserved, read 0 and ignore writes.

4.2 CONFIG
----------

CONFIG reports the build parameters. It reads 0x00F60180 in the product build
and 0x00C08020 in the layout build.

=======  ===========  ======  ===============================================
Bits     Field        Access  Description
=======  ===========  ======  ===============================================
9:0      lanes        RO      LANES
19:10    zc_max       RO      ZC_MAX
24:20    e_max_log2   RO      E_MAX is 2 to this power
=======  ===========  ======  ===============================================

4.3 VERSION
-----------

VERSION gives the release of the design in the fields below. It reads
0x00000101 (release 1.1) in both builds.

=======  ===========  ======  ===============================================
Bits     Field        Access  Description
=======  ===========  ======  ===============================================
7:0      minor        RO      minor release number, 1
15:8     major        RO      major release number, 1
=======  ===========  ======  ===============================================

Release 1.0 has no VERSION register. Address 0x018 is unmapped there, so a
read of it ends with PSLVERR and returns 0 (section 5). Software reads VERSION
to tell a release 1.1 block, which has the decode of a stored soft buffer
(section 19) and the convergence trace (section 20), from a release 1.0 block,
which has neither. A read that returns 0x00000101 without PSLVERR means
release 1.1, and a read that returns 0 with PSLVERR means release 1.0. The
other features added after release 1.0, such as pair decoding (section 17),
are likewise present only in release 1.1.

4.4 CTRL
--------

CTRL enables descriptor fetching, resets the ring pointers, can turn pair
decoding off and clears the counters.

=====  ============  ======  =====  ===========================================
Bit    Field         Access  Reset  Description
=====  ============  ======  =====  ===========================================
0      enable        RW      0      1 lets the block fetch descriptors
1      ring_reset    W1S     0      clears the four ring pointers (see below)
2      pair_disable  RW      0      1 makes every job decode alone
3      count_clear   W1S     0      clears the nine counters (see below)
=====  ============  ======  =====  ===========================================

Clearing enable stops the fetching of new descriptors. A descriptor read
issued up to the cycle after the access cycle of that write completes and its
job runs to the end. Jobs already queued still need their packets or the
no-data timeout.

A 1 written to ring_reset while STATUS.idle is 1 sets DRING_TAIL, DRING_HEAD,
CRING_HEAD and CRING_TAIL to 0 and clears STATUS.fatal_desc and
STATUS.fatal_cpl. While STATUS.idle is 0 the ring reset is dropped, and the
enable bit of the same write still takes effect. Neither case is an error. A
write of 1 to both bits performs the ring reset first.

pair_disable is sampled at every decode start (section 17.3). Setting it
keeps later decode starts from forming a pair and leaves a running pair
untouched. Because the bit resets to 0, pairing is on after reset, and a CTRL
write that sets only enable leaves it on.

A 1 written to count_clear sets STRAY_COUNT, JOB_COUNT and the seven counters
of section 4.9 from DECODE_COUNT to BUSY_CYCLES to 0 at the end of the access
cycle. An event counted in that same cycle is counted after the clear, so the
counter then reads 1, ITER_COUNT reads the iters of the record and BUSY_CYCLES
reads 1. The clear takes effect whether or not STATUS.idle is 1 and is never
an error. While jobs are running, the counters then hold only the events after
the clear: a record whose write response comes after it is counted although
its job started before it, and a decode that runs across it adds to
BUSY_CYCLES only the cycles of its count window (section 20.5) after it. count_clear acts independently of the other
bits of the same write. CTRL.ring_reset does not change the counters, and only
count_clear and a reset clear them.

4.5 STATUS
----------

STATUS is read only.

=====  ============  =====  ====================================================
Bit    Field         Reset  Description
=====  ============  =====  ====================================================
0      idle          1      nothing queued, running or outstanding (section 3.1)
1      fatal         0      fatal_desc or fatal_cpl
2      ofs_busy      0      an offset load is waiting or running
4      bank0_valid   0      offset bank 0 holds an image with a matching CRC
5      bank1_valid   0      offset bank 1 holds an image with a matching CRC
6      bank0_format  0      offset bank 0 is valid and holds a format-1 image
7      bank1_format  0      offset bank 1 is valid and holds a format-1 image
8      fatal_desc    0      a descriptor read had an error response
9      fatal_cpl     0      a completion record write had an error response
=====  ============  =====  ====================================================

4.6 INT_STATUS and INT_ENABLE
-----------------------------

INT_STATUS holds the interrupt causes below. A bit is set by the event and
cleared by writing 1 to it. If the event and the clearing write fall in the
same cycle, the bit stays set. INT_ENABLE has the same layout, with RW bits
that reset to 0.

=====  ============  ======  ====================================================
Bit    Field         Access  Set when
=====  ============  ======  ====================================================
0      completion    W1C     a completion record's write response arrives OKAY
1      fatal         W1C     STATUS.fatal_desc or STATUS.fatal_cpl is set
2      ofs_done      W1C     an offset load ends, with either CRC result
3      stray         W1C     a stray packet is drained
=====  ============  ======  ====================================================

4.7 Ring registers
------------------

The ring registers have the fields below. The pointers count entries, not
bytes. Entry i of the descriptor ring is at DRING_BASE + 64 i, and entry i of
the completion ring is at CRING_BASE + 32 i.

================  =======  ======  ============================================
Register          Bits     Access  Description
================  =======  ======  ============================================
DRING_BASE_LO     31:6     RW      ring address bits 31:6 (bits 5:0 read 0)
DRING_BASE_HI     7:0      RW      ring address bits 39:32
DRING_SIZE        15:0     RW      number of entries
DRING_TAIL        15:0     RW      written by the host after new descriptors
DRING_HEAD        15:0     RO      advanced by the block after each fetch
CRING_BASE_LO     31:5     RW      ring address bits 31:5 (bits 4:0 read 0)
CRING_BASE_HI     7:0      RW      ring address bits 39:32
CRING_SIZE        15:0     RW      number of entries
CRING_HEAD        15:0     RW      written by the host after reading records
CRING_TAIL        15:0     RO      advanced by the block after each record
================  =======  ======  ============================================

A ring of SIZE n holds at most n - 1 entries, and the pointers wrap from n - 1
to 0. A write to DRING_SIZE sets DRING_HEAD and DRING_TAIL to 0, and a write to
CRING_SIZE sets CRING_HEAD and CRING_TAIL to 0. Bits 31:16 of a SIZE, TAIL or
HEAD write are ignored like every reserved bit. A DRING_TAIL or CRING_HEAD
value at or above the ring size is refused with PSLVERR (section 5).

A ring with a SIZE below 2 is disabled, and both rings are disabled after
reset. No descriptor is fetched from a disabled descriptor ring. A disabled
completion ring counts as full, so the next record waits (section 7). The
block is then not idle, so the size can no longer be written, and only a reset
releases the waiting job.

4.8 Offset loader registers
---------------------------

The offset loader is programmed with the registers below. OFS_ADDR, OFS_CRC,
OFS_CTRL.bank and OFS_CTRL.format are sampled when a load starts.

==============  =======  ======  ==============================================
Register        Bits     Access  Description
==============  =======  ======  ==============================================
OFS_ADDR_LO     31:5     RW      image address bits 31:5 (bits 4:0 read 0)
OFS_ADDR_HI     7:0      RW      image address bits 39:32
OFS_CRC         31:0     RW      expected CRC-32 of the image, for format 1
                                 followed by the format byte (section 8.3)
OFS_CTRL        0        W1S     start a load
OFS_CTRL        4        RW      bank to load (0 or 1)
OFS_CTRL        8        RW      image format of the load (0 or 1)
==============  =======  ======  ==============================================

A start written while STATUS.ofs_busy is 1 is ignored without an error, and the
bank and format values of that write are kept for the next load. A write of 1
to start together with a new bank or format value loads with the new values.

4.9 Counters and time
---------------------

The counters below are 32 bits wide and wrap. TIME_LO returns time[31:0] of
the access cycle and copies time[63:32] of the same cycle to a holding
register, which TIME_HI returns. A TIME_HI read without a preceding TIME_LO read
returns the holding register as it stands (0 after reset).

The record event of a job is the cycle in which its record's write response
arrives with OKAY while STATUS.fatal_cpl is 0, the event that advances
CRING_TAIL (section 7). JOB_COUNT and six of the counters below add at the
record event (section 20.5). The flags CRC_FAIL, EARLY_TERM and CAPPED are set
only with DECODED (section 13.1).

================  ======  =====================================================
Register          Access  Description
================  ======  =====================================================
NODATA_TIMEOUT    RW      no-data timeout in cycles, 0 disables it (section 9.3)
STRAY_COUNT       RO      +1 for every stray packet drained
JOB_COUNT         RO      +1 at every record event
TIME_LO           RO      time counter bits 31:0
TIME_HI           RO      time counter bits 63:32, as held by the TIME_LO read
DECODE_COUNT      RO      +1 at the record event of a DECODED job
ITER_COUNT        RO      + iters at the record event of a DECODED job
ET_COUNT          RO      +1 at a record event whose status has EARLY_TERM
CRC_FAIL_COUNT    RO      +1 at a record event whose status has CRC_FAIL
SKIP_COUNT        RO      +1 at the record event of a DEADLINE_SKIP job
CAPPED_COUNT      RO      +1 at a record event whose status has CAPPED
BUSY_CYCLES       RO      +1 in every cycle in which the decoder runs a decode
                          (section 20.5)
================  ======  =====================================================

STRAY_COUNT, JOB_COUNT and the seven counters from DECODE_COUNT to
BUSY_CYCLES are cleared by CTRL.count_clear (section 4.4).

5. APB Behaviour
================

The APB4 port has no wait states. Outside reset cycles ``apb_pready`` is 1,
so every transfer takes a setup cycle and one access cycle. A write takes
effect at the end of its access cycle, and a read returns the register value
of its access cycle. ``apb_paddr[1:0]`` is ignored. A write updates only the
bytes whose ``apb_pstrb`` bit is set, and for W1C and W1S bits a byte whose
strobe is low writes nothing. ``apb_pstrb`` is ignored on reads.

``apb_pslverr`` is 1 in the access cycle of the transfers below, and is 0 in
every other cycle that is not a reset cycle. In a reset cycle ``apb_pready``
is 0 and the value of ``apb_pslverr`` has no meaning. A transfer with an error
changes no state, and a read with an error returns 0.

=================================================  ===============================
Transfer                                           Result
=================================================  ===============================
read or write of an unmapped address               PSLVERR, read data 0
write to ID, CONFIG, STATUS, VERSION,              PSLVERR, no effect
DRING_HEAD, CRING_TAIL, STRAY_COUNT, JOB_COUNT,
TIME_LO, TIME_HI, DECODE_COUNT, ITER_COUNT,
ET_COUNT, CRC_FAIL_COUNT, SKIP_COUNT,
CAPPED_COUNT or BUSY_CYCLES
write to DRING_BASE_LO/HI, DRING_SIZE,             PSLVERR, no effect
CRING_BASE_LO/HI or CRING_SIZE while STATUS.idle
is 0
write that would leave DRING_TAIL bits 15:0 at     PSLVERR, no effect
or above DRING_SIZE, or CRING_HEAD bits 15:0 at
or above CRING_SIZE, after its byte strobes
any other transfer                                 completes normally
=================================================  ===============================

6. Job Descriptor
=================

6.1 Descriptor ring
-------------------

The host writes descriptors into the ring and then writes DRING_TAIL. The block
holds up to eight jobs in a queue of eight entries. A job takes its entry when
its descriptor read is issued and gives it back when the write response of its
completion record arrives, or when its record is dropped after a completion
write error (section 7). While CTRL.enable is 1, DRING_SIZE is at least 2,
STATUS.fatal is 0 and an entry is free, the block reads the descriptors from
DRING_HEAD up to DRING_TAIL in ring order, one 2-beat burst (ID 0) each. A
read is offered in the cycle after the one in which these conditions held. Up
to eight descriptor reads can be outstanding.

When both beats of a descriptor have arrived with OKAY, the descriptor is
checked against the rules of section 6.3. The checker takes one descriptor at
a time, in nine cycles. The descriptor then enters the queue and DRING_HEAD
advances, so DRING_HEAD reads the new value 10 to 18 cycles after the cycle of
the descriptor's last beat. The host may reuse an entry once DRING_HEAD has
passed it. Until then a packet for the descriptor is held, not drained
(section 9.2).

If a descriptor read returns an error response, the descriptor is dropped,
DRING_HEAD stays on it, STATUS.fatal_desc and INT_STATUS.fatal are set and no
descriptor read is issued after the cycle that follows the last beat of the
failed read. A read issued in that cycle is dropped like the other reads
issued after the failed one. The descriptors of these reads are dropped even
with OKAY responses and give their entries back. Jobs already queued run to
the end.

6.2 Descriptor layout
---------------------

A descriptor is 64 bytes, little-endian, in 16 words dw0 to dw15 (dw n holds
bytes 4n to 4n + 3). Its fields are listed below. Every bit not listed is
reserved, must be written 0 and is ignored.

=====  ======  ===========  ======================================================
Word   Bits    Field        Description
=====  ======  ===========  ======================================================
dw0    15:0    job_id       job ID, matched against the stream TID
dw0    16      bg           base graph, 0 = BG1, 1 = BG2
dw0    17      new_data     1 = first transmission, old soft buffer not read
dw0    18      et_enable    1 = early termination enabled
dw0    19      et_layer     1 = termination after any row, with et_enable 1
                            (section 11.1)
dw0    21:20   crc_type     0 none, 1 CRC24A, 2 CRC24B, 3 CRC16
dw0    22      stored       1 = decode the stored soft buffer, no packet
                            (section 19)
dw0    23      trace        1 = write the job's convergence trace (section 20)
dw0    27:24   qm           bits per symbol Qm
dw0    29:28   rv           redundancy version 0 to 3
dw0    31      ofs_bank     offset bank 0 or 1
dw1    8:0     zc           lifting size Zc
dw1    31:16   filler       filler count F
dw2    15:0    e            rate-matched length E
dw3    15:0    ncb          circular-buffer length Ncb
dw4    5:0     min_iter     minimum iterations
dw4    13:8    max_iter     maximum iterations
dw4    23:16   llr_scale    LLR scale, unsigned, 16 = 1.0
dw5    0       tb_mark      1 = codeblock r of a transport block (section 18)
dw5    5:4     tb_context   transport-block context 0 to 3
dw5    15:8    cb_index     codeblock index r within the transport block
dw5    23:16   cb_count     codeblock count C of the transport block
dw6    31:0    sb_addr      soft-buffer address bits 31:0
dw7    7:0     sb_addr      soft-buffer address bits 39:32
dw8    31:0    deadline     deadline bits 31:0
dw9    31:0    deadline     deadline bits 63:32
dw10   0       sb_format    soft-buffer format, 0 = byte, 1 = 4-bit (section 10.1)
dw10   12:8    L1           level 1 of the 4-bit format
dw10   20:16   L2           level 2
dw10   28:24   L3           level 3
dw11   4:0     L4           level 4
dw11   12:8    L5           level 5
dw11   20:16   L6           level 6
dw11   28:24   L7           level 7
dw12   31:0    trace_addr   trace address bits 31:0
dw13   7:0     trace_addr   trace address bits 39:32
=====  ======  ===========  ======================================================

Level L\ :sub:`i` is held in bits 4:0 of descriptor byte 40 + i. The levels of
a byte-format job are ignored, whatever their value (section 6.3).

6.3 Validity rules
------------------

With K = 22 Zc and N = 66 Zc for BG1, and K = 10 Zc and N = 50 Zc for BG2, a
descriptor is valid when every rule below holds. A descriptor that breaks any
of them ends with status INVALID (section 13).

=============  ==============================================================
Field          Rule
=============  ==============================================================
zc             one of the 51 lifting sizes of 3GPP TS 38.212, Table 5.3.2-1,
               and at most ZC_MAX
qm             1, 2, 4, 6 or 8
e              1 to E_MAX, and a multiple of qm
ncb            K - 2 Zc < ncb <= N
filler         filler < K - 2 Zc
min_iter       1 <= min_iter <= max_iter
max_iter       max_iter <= 32
sb_addr        bits 8:0 are 0 (512-byte aligned)
L1 to L7       with sb_format 1, 0 < L1 < L2 < ... < L7 (L7 <= 31 holds by
               width)
stored         with stored 1, new_data is 0
trace_addr     with trace 1, bits 6:0 are 0 (128-byte aligned)
=============  ==============================================================

Every value of bg, et_enable, et_layer, crc_type, rv, ofs_bank, llr_scale,
deadline, tb_mark, tb_context, sb_format and trace is valid, and so is every
combination of new_data and stored other than both 1. With et_enable 0 the
value of et_layer has no effect. Job IDs need not be unique.

With trace 0, dw12 and dw13 are ignored and may hold any value. The trace_addr
rule applies to stream and stored jobs alike, and a job that breaks it ends
INVALID like any other invalid job and writes no trace (section 20.1).

A job with stored 1 is a stored job (section 19), and a job with stored 0 is
a stream job. The rules of qm and e are not applied to a stored job, and its
e, qm, rv and llr_scale have no effect. Every other rule applies to it as to
a stream job, including those of the level table and of a marked job. A stored
job with new_data 1 ends INVALID like any other invalid job.
Soft buffers of different jobs must either have the same address or not
overlap, where a buffer extends over the beats of its job's format (section
10.1).

With sb_format 0 the level fields are reserved and ignored. Any value is
valid, and the levels then affect neither the job, nor the header it reads,
nor the buffer it writes. A 4-bit job whose levels break the rule above ends
INVALID like any other invalid job and leaves its buffer untouched.

A job with tb_mark 0 is unmarked. It ignores tb_context, cb_index and
cb_count, which may hold any value, and is checked and handled exactly as
described outside section 18. A job with tb_mark 1 is marked and must also
meet the rules below. Here C is cb_count, r is cb_index, K' = K - F, L is 24
when C > 1 and 0 when C = 1, and L_TB is 24 when C > 1 or crc_type is CRC24A,
and 16 when C = 1 and crc_type is CRC16.

=============  ==============================================================
Field          Rule for a marked job
=============  ==============================================================
cb_count       C >= 1
cb_index       r < C
crc_type       CRC24B when C > 1, CRC24A or CRC16 when C = 1
zc, filler     K' - L is a multiple of 8
zc, filler     K' - L - L_TB >= 8, so that every share holds at least one
               byte
=============  ==============================================================

A marked job that breaks one of these rules ends with status INVALID like any
other invalid job. It takes no transport-block step and changes no context
(section 18.4).

7. Completion Record
====================

For every job the block writes one 32-byte record (ID 3) to the completion
ring, in descriptor order and to consecutive entries. Up to four record writes
can be outstanding, so a record goes to entry CRING_TAIL + w modulo CRING_SIZE,
where w is the number of earlier records still waiting for their write
responses. A record is written only after every soft-buffer write of the job
has its response. It waits while its entry + 1 equals CRING_HEAD modulo
CRING_SIZE (the ring is full), while CRING_SIZE is below 2 and while four
record writes are outstanding. When the record's write response arrives with
OKAY, CRING_TAIL advances, JOB_COUNT increments and INT_STATUS.completion is
set. A job is handed from the output stage to the record writer after its
packet. A job decoded alone frees its hard-decision buffer at that hand-off,
and a pair frees its buffer at the hand-off of its last job that sends a
packet (section 17.5). The output stage accepts up to two jobs from the
decoder and sends their packets in job order.

The record writer keeps the jobs handed on to it in a queue of four entries,
in job order, each with its record, its trace bit and its trace words
(section 20). A job leaves the queue when its record is issued, and its record
is issued only when it is the oldest job in the queue, the write response of
its trace has arrived if it has one, and the conditions above hold. A job
without the trace bit that is handed on while the queue is empty is taken
only in a cycle in which its record can be issued at once. Any other job is
taken while the queue has room. A wait for a trace response therefore holds
the later records only, and holds packets and decode starts only while the
queue is full. The output stage then holds the next job after its packet, the
two hard-decision buffers stay claimed by the jobs it holds and by the decode
start after them, and later packets and decode starts (section 11) wait until
a record is issued and frees an entry.

Without traced jobs no job waits in the queue. A waiting record then holds its
job in the output stage, the output stage holds the jobs behind it after the
next packet, the two hard-decision buffers stay claimed by them and by the
decode start after them, and later packets and decode starts wait until the
record is issued. The trace feature therefore changes no cycle of a run in
which no job has the trace bit. The record layout is given below.

=======  ======  ===========  =====================================================
Word     Bits    Field        Description
=======  ======  ===========  =====================================================
dw0      15:0    job_id       from the descriptor
dw0      31:16   status       16-bit status (section 13)
dw1      5:0     iters        iteration in which the decode ended
dw1      13:8    iter_cap     iteration cap computed at decode start
dw1      21:16   rows         active row count R
dw1      24      bg           from the descriptor
dw1      25      paired       1 = started as one job of a pair (section 17)
dw1      26      trace_error  1 = the job's trace write had an error response
                              (section 20.4)
dw2      15:0    ring_index   descriptor ring entry of the job
dw2      21:16   stop_pos     schedule position of the last row whose writes
                              took effect (section 11.1)
dw3      0       tb_mark      from the descriptor
dw3      5:4     tb_context   from the descriptor
dw3      15:8    cb_index     from the descriptor
dw3      23:16   cb_count     from the descriptor
dw4-5    63:0    t_start      time at decode start
dw6-7    63:0    t_finish     time in the finish cycle
=======  ======  ===========  =====================================================

All other bits are 0. The four fields of dw3 are copied from dw5 of the
descriptor as the host wrote them, for every job and every status, so they
read 0 when the host wrote 0 and may be nonzero on an unmarked job. The
fields that depend on how far the job went are set as follows.

==============  =====  ========  ====  ========  ==========  =========================
Status          iters  iter_cap  rows  stop_pos  t_start     t_finish
==============  =====  ========  ====  ========  ==========  =========================
DECODED         k      cap       R     b         time(t_s)   time(t_s + T(bg, R, k, b))
DEADLINE_SKIP   0      cap       R     0         time(t_s)   time(t_s)
BANK_INVALID    0      0         R     0         time(t_s)   time(t_s)
other           0      0         0     0         0           0
==============  =====  ========  ====  ========  ==========  =========================

The other codes are INVALID, NO_DATA, LENGTH_ERROR and NO_BUFFER, none of which
has a decode start. Here t_s is the cycle in which the decode control takes the
job, cap the iteration cap of section 11, and k and b the iteration and the
schedule position after which the decode ended (section 11.1). A decode that
ends at an iteration boundary has b = R - 1, so stop_pos reads R - 1 for every
decode with et_layer 0 or et_enable 0, and T(bg, R, k, R - 1) is the decode
time after k iterations. The paired bit can be 1 only with DECODED and
DEADLINE_SKIP, and the two records of a pair are consecutive and carry the same
t_start.

If a record write returns an error response, STATUS.fatal_cpl and
INT_STATUS.fatal are set and CRING_TAIL stays. Later jobs run to the end. No
descriptor read is issued after the cycle that follows the error response, and
the job of a read issued in that cycle runs like the other later jobs.
Responses that arrive after the error, for records or traces issued before it,
are ignored. They advance neither CRING_TAIL nor JOB_COUNT and set no
interrupt, although their records and traces may have reached memory. A record
can still be issued in the cycle after the error response. It is written like
the records issued before the error, and its response is ignored in the same
way. Apart from that record, the jobs in the record writer's queue and every
job handed on later are dropped without a trace or a record and give back their
descriptor queue entries, and no trace is issued after the error response.

8. Offset Tables
================

8.1 Banks and loading
---------------------

Two resident offset banks hold an 8-bit table entry for every edge of both
base graphs and iterations 1 to 20. An entry holds the offset and the weight
code of its edge (Skerryn-LDPC Numerics Specification, section 4.3). Iteration
k above 20 uses the entries of iteration 20. A bank is loaded from an image in
DRAM in one of two formats. A format-0 image carries a 4-bit offset for every
entry, and a format-1 image carries whole entries (section 8.2). The two banks
may hold images of different formats.

A load starts with a 1 written to OFS_CTRL.start, and OFS_CTRL.format names
the format of the image. STATUS.ofs_busy reads 1 from the next cycle, and the
valid and format bits of the target bank read 0 one cycle later. If a running
decode uses the target bank, the load waits until that decode ends, and the
two bits are cleared then. The loader reads the image from OFS_ADDR (ID 1),
161 beats for format 0 and 321 beats for format 1, in bursts of at most 16
beats that end on 512-byte address boundaries. It computes the CRC-32 of
section 8.3 and compares it with OFS_CRC. On a match the bank's valid bit is
set, and in the same cycle its format bit is set to the format of the load. A
read error response does not stop the load. The remaining bursts are still
read, and the bank stays invalid, as it does on a CRC mismatch. At the end
STATUS.ofs_busy falls and INT_STATUS.ofs_done is set.

8.2 Image layout
----------------

An image of either format holds BG1 first, then BG2. Within a graph the
entries run over iterations 1 to 20, and within an iteration over the graph
edge IDs in ascending order. Graph edge IDs number the edges of a base graph
row by row, and within a row by ascending column, from 0 to 315 for BG1 and 0
to 196 for BG2. Entry (k, e) of BG1 is entry number 316 (k - 1) + e, and entry
(k, e) of BG2 is entry number 6320 + 197 (k - 1) + e. OFS_ADDR must be
32-byte aligned.

A format-0 image packs two offsets per byte. Entry number n is nibble n, which
is byte n / 2, bits 3:0 for even n and bits 7:4 for odd n. Every entry loaded
from a format-0 image has weight code 0, which is a weight of 1.0. The parts of
a format-0 image are listed below.

===============  ============  ====================================================
Byte range       Size          Contents
===============  ============  ====================================================
0 to 3159        3,160 bytes   BG1, 20 x 316 offsets
3160 to 5129     1,970 bytes   BG2, 20 x 197 offsets
5130 to 5151     22 bytes      padding
===============  ============  ====================================================

A format-1 image holds one entry per byte. Entry number n is byte n, with the
offset in bits 3:0 and the weight code in bits 7:4. The parts of a format-1
image are listed below.

===============  ============  ====================================================
Byte range       Size          Contents
===============  ============  ====================================================
0 to 6319        6,320 bytes   BG1, 20 x 316 entries
6320 to 10259    3,940 bytes   BG2, 20 x 197 entries
10260 to 10271   12 bytes      padding
===============  ============  ====================================================

The padding of either format is covered by the CRC and is otherwise unused.
The host should write it as 0.

For example, the entry of BG1 edge 10 in iteration 3 is entry number 642. In a
format-1 image it is byte 642, where an offset of 2 with a weight of 0.75 (code
14) is written as 0xE2. In a format-0 image it is bits 3:0 of byte 321. The
entry of BG2 edge 0 in iteration 1 is byte 6320 of a format-1 image and bits
3:0 of byte 3160 of a format-0 image.

An all-zero image of either format gives every edge an offset of 0 and a
weight of 1.0 in every iteration, which is plain min-sum.

8.3 Image CRC
-------------

The CRC-32 is that of IEEE 802.3: the polynomial 0x04C11DB7 in reflected form,
initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF. The CRC of the ASCII string
"123456789" is 0xCBF43926. For a format-0 load it runs over the 5,152 image
bytes in address order. For a format-1 load it runs over the 10,272 image bytes
in address order followed by one format byte of 0x01, 10,273 bytes in all. The
format byte is not part of the image in DRAM. The CRCs of the all-zero images
are listed below.

========  ========================================  ============
Format    Bytes covered                             CRC-32
========  ========================================  ============
0         5,152 zero bytes                          0x3E0F2DC7
1         10,272 zero bytes, then 0x01              0x7D327B1C
========  ========================================  ============

8.4 Bank format and format mismatch
-----------------------------------

STATUS.bank0_format and STATUS.bank1_format show which format a valid bank
holds. A format bit is 1 while its bank is valid and holds a format-1 image.
It is 0 while the bank is invalid, including while it loads, and while it
holds a format-0 image. It changes in the same cycle as the bank's valid bit.
A decode uses the entries of its bank in the same way for both formats, and a
pair uses one bank, so the formats of the banks do not affect pairing.

The loader reads and checks an image as the format that OFS_CTRL.format
names, whatever the image holds. A format-1 image loaded as format 0 is read
as 161 beats and checked with the CRC over its first 5,152 bytes. A format-0
image loaded as format 1 is read as 321 beats, which are the 5,152 bytes of
the image and the 5,120 bytes after it, and checked with the CRC over those
10,272 bytes and the format byte. The format byte is part of every format-1
checksum, so the checksum of a format-1 image fails a format-0 load, and the
checksum of a format-0 image fails a format-1 load. Either load leaves the
bank invalid, like any other CRC mismatch, and a later job on that bank ends
with BANK_INVALID. A mismatched load can pass only by the same
one-in-2\ :sup:`32` chance by which any corrupted image passes a CRC-32. For
example, the all-zero format-1 image with OFS_CRC 0x7D327B1C, loaded as format
0, gives 0x3E0F2DC7 and leaves the bank invalid.

A host that names the wrong format and supplies the checksum of that wrong
format over the bytes the load reads cannot be detected by the image check.
The bank then becomes valid with offsets and weights taken from the wrong
bits. Such a load is a host error.

9. LLR Input Stream
===================

9.1 Packet format
-----------------

A packet carries the E rate-matched LLRs of one job in ceil(E / 32) beats.
Byte b of beat t (``s_llr_tdata[8b+7:8b]``) is the signed LLR f(32 t + b) of
the bit-interleaved sequence of 3GPP TS 38.212, section 5.4.2.2. Bytes of the
last beat past E are ignored. ``s_llr_tid`` holds the job ID and is taken from
the first beat of the packet. ``s_llr_tlast`` marks the last beat. A positive
LLR favours bit 0.

9.2 Packet matching
-------------------

A queued stream job awaits data from its fetch until it accepts the first beat
of its packet or ends. A stored job never awaits data, also when it is invalid
(section 19.2). The oldest queued job that awaits data is the ingest head, so a
stored job is never the ingest head. A packet at the port is handled by the
first matching row below, evaluated in every cycle in which ``s_llr_tvalid`` is
high and no packet is being accepted or drained.

=====================================  =================================================
Packet TID                             Result
=====================================  =================================================
equals the ingest head's job ID        accepted when a deinterleave store is free,
                                       ``s_llr_tready`` low until then
equals the ID of a later job that      the ingest head and every job between that
awaits data                            awaits data end with NO_DATA (INVALID for
                                       invalid jobs), stored jobs between are passed
                                       over, the packet is kept for its job
matches no job awaiting data, some     drained as a stray packet: STRAY_COUNT and
job awaits data and DRING_HEAD         INT_STATUS.stray set at the end of that cycle,
equals DRING_TAIL, both as they stand  ``s_llr_tready`` low in it and high from the
in the cycle in which the packet is    next cycle up to the TLAST beat, beats
offered                                discarded
any other case                         held, ``s_llr_tready`` low
=====================================  =================================================

A packet of an invalid job is matched like any other and drained up to its
TLAST without a length check. The job ends INVALID.

A packet is never matched to a stored job, whatever its ID. A packet whose TID
equals the ID of a stored job is handled by the rows above among the jobs that
await data. It is accepted by the ingest head or kept for a later job with that
ID if either has it, and is otherwise drained as a stray packet or held. For
example, with stored job S (ID 5) queued ahead of stream job X (ID 7) and
DRING_HEAD equal to DRING_TAIL, a packet with TID 5 is drained as a stray
packet, S is decoded and X goes on awaiting its own packet. While only stored
jobs are queued no job awaits data, so such a packet is held by the last row
until a stream job is queued. A stored job that lies between the ingest head
and a matched later job is passed over, keeps its place in job order and is
decoded. A stored job therefore never ends NO_DATA or LENGTH_ERROR.

9.3 No-data timeout
-------------------

A timeout counter ends a job whose packet never comes. It is cleared when the
ingest head changes. It counts the cycles in which NODATA_TIMEOUT is nonzero,
the ingest head awaits data, a deinterleave store is free, no packet is being
accepted or drained, and either ``s_llr_tvalid`` is low or the packet at the
port is held by the last row of the table in section 9.2. When it reaches or
passes a nonzero NODATA_TIMEOUT, also one written below the count, the ingest
head ends with NO_DATA, or with INVALID for an invalid job. The count then
starts again for the next job.

The count runs only for the ingest head, so it never ends a stored job, and a
stored job ahead of the ingest head neither clears nor holds it. While a
stored job is the oldest queued job and the stream job behind it awaits a
packet that never comes, the count runs for the stream job, which ends
NO_DATA, and the stored job is decoded. A count that reaches NODATA_TIMEOUT
in the cycle in which a stored job is handed on ends the ingest head in the
next cycle in which the count runs, and a packet for the ingest head that
comes before that cycle is accepted.

Rate recovery takes a job only while a deinterleave store is free and its
hand-off queue to the load stage has room. A run of stored jobs can fill that
queue while the load stage is busy, and the count then pauses with it.

The count during a held packet prevents a hang. When eight jobs await data,
the queue is full, so the descriptor of the packet at the port cannot be read.
The timeout ends the jobs one at a time until the descriptor of the held
packet, read once the first of their records has its write response, enters
the queue. The packet then ends the jobs still waiting ahead of its own job at
once (section 9.2).

A passed deadline never ends a job at ingest. It only makes the decode skip
(section 11).

9.4 Packet length
-----------------

An accepted packet must have TLAST on beat ceil(E / 32) - 1 and on no earlier
beat. If TLAST comes early, or is missing on that beat, the job ends with
LENGTH_ERROR and the rest of the packet up to TLAST is drained without being
counted as stray. The job is neither combined nor decoded.

10. Soft Buffer
===============

10.1 Layout
-----------

A soft buffer at address A (512-byte aligned) holds one header beat at A and
the stored values of the circular-buffer positions p = 0 to Ncb - 1 in the
data beats after it. The job's sb_format selects one of the two layouts below.

==========  ==========================================  ===============  ========================
Format      Position p                                  Data beats       Data beat j + 1 holds
==========  ==========================================  ===============  ========================
0 (byte)    byte A + 32 + p                             ceil(Ncb / 32)   positions 32 j to
                                                                         32 j + 31
1 (4-bit)   byte A + 32 + floor(p / 2), bits 3:0 for    ceil(Ncb / 64)   positions 64 j to
            even p and bits 7:4 for odd p                                64 j + 63
==========  ==========================================  ===============  ========================

In the byte format a position's byte is its 6-bit soft value sign-extended to
8 bits, and the buffer spans 1 + ceil(Ncb / 32) beats. In the 4-bit format a
position's nibble is a code with the sign in bit 3 and the level index in bits
2:0, which stands for a value of the job's level table (Skerryn-LDPC Numerics
Specification, section 3.8), and the buffer spans 1 + ceil(Ncb / 64) beats. A
4-bit data beat holds 64 positions, the lower 32 in bytes 0 to 15 and the
upper 32 in bytes 16 to 31. In either format the bytes or nibbles of the last
beat past Ncb are written as 0.

For example, position 100 of a 4-bit buffer is held in bits 3:0 of byte
A + 82, which is byte 18 of beat 2, and position 101 in bits 7:4 of the same
byte.

10.2 Header
-----------

The header beat consists of eight little-endian 32-bit words with the fields
below. Reserved bits are written as 0.

=====  ======  =============  ======================================================
Word   Bits    Field          Description
=====  ======  =============  ======================================================
dw0    15:0    magic          0x5342
dw0    16      bg             base graph, 0 = BG1
dw0    17      pending        1 = write-back not finished
dw0    18      write_error    1 = a write of the data had an error response
dw0    19      zero_old       1 = formed from an old buffer taken as zero after a
                              read error or a rejected header
dw0    20      sb_format      format of the data beats, 0 = byte, 1 = 4-bit
dw1    8:0     zc             lifting size
dw1    31:16   ncb            circular-buffer length
dw2    15:0    filler         filler count F
dw3    15:0    writer         job ID of the writer
dw4    31:0    coverage       columns 0 to 31, bit c = column c covered
dw5    31:0    coverage       columns 32 to 63
dw6    3:0     coverage       columns 64 to 67
dw6    12:8    L1             level 1 of a 4-bit buffer
dw6    20:16   L2             level 2
dw6    28:24   L3             level 3
dw7    4:0     L4             level 4
dw7    12:8    L5             level 5
dw7    20:16   L6             level 6
dw7    28:24   L7             level 7
=====  ======  =============  ======================================================

A column is covered when at least one of its positions has received a value
in this or an earlier combined transmission.

Level L\ :sub:`i` is held in bits 4:0 of header byte 24 + i. Every header that
a job writes (pending, final or flush) carries the job's format. A 4-bit header
carries the job's levels, and a byte-format header has every level bit 0,
whatever the levels of the job's descriptor hold.

10.3 Walk and write order
-------------------------

For each job that reaches the load stage the soft-buffer DMA (ID 2) walks the
buffer once in position order, in walk beats of 32 positions, at up to one
walk beat a cycle in both formats. Reads and writes use INCR bursts of at
most 16 beats that start and end on the buffer's 512-byte boundaries. Up to
eight read bursts are outstanding. The header is the first beat of the first
read burst.

In the byte format a walk beat is one data beat. In the 4-bit format data
beat j + 1 carries walk beats 2 j and 2 j + 1, in its bytes 0 to 15 and 16 to
31. The read side splits each data beat into its two walk beats. The write
side holds the first walk beat of a data beat until the second is formed and
writes the two together, and when the walk has an odd number of walk beats it
writes the last data beat with its upper half 0. A 16-beat burst therefore
covers 512 positions in the byte format and 1,024 in the 4-bit format. The
beats of a walk without error responses are listed below, with
W = ceil(Ncb / 32) walk beats.

=================================  ====================  ====================
Beats of one walk                  Byte format           4-bit format
=================================  ====================  ====================
data beats D                       W                     ceil(W / 2)
beats read, header usable          1 + D                 1 + D
beats read, new_data               0                     0
beats written                      D + 2                 D + 2
beats written, stored job          0                     0
=================================  ====================  ====================

For example, a BG1 job at Zc = 16 with Ncb = 1,056 has 33 walk beats. In the
byte format it reads 34 beats in bursts of 16, 16 and 2 beats and writes 35.
In the 4-bit format it reads 18 beats in bursts of 16 and 2 beats and writes
19, and the last data beat carries walk beat 32 in its lower half and 0 in its
upper half.

A job without new_data reads the header and checks it. The old buffer is
usable when every condition below holds:

- the magic is 0x5342, and pending and write_error are 0,
- bg, zc, ncb, filler and sb_format equal the job's,
- for a 4-bit job, L1 to L7 equal the job's.

The zero_old bit is no reason to reject it. The levels are not compared for a
byte-format job, whose descriptor may carry any level bits. If the header is
usable, every position is combined with its old value, which is the
position's byte in the byte format and the value of its code in the 4-bit
format. If not, the old buffer is taken as zero for the whole walk, status
flags HDR_REJECT and ZERO_OLD are set, and the remaining beats of the first
burst are discarded. Read bursts can still be offered up to the third cycle
after the header beat, and their beats are read and discarded. No read burst
is offered later. A job with new_data reads nothing, takes the old buffer as
zero and starts with empty coverage, with no flag.

A stored job reads the header and checks it by the same rule. When the header
is usable, the walk reads every data beat, and every position takes a new
value of 0, so its combined value is its stored value, with fillers at +31
(Skerryn-LDPC Numerics Specification, section 3.10). The APP bank is loaded
with these values, and R follows from the header's coverage. A stored job
writes nothing to its buffer: no pending header, no data and no final header.
When the header is not usable, or a read of the stored job has an error
response, the job ends NO_BUFFER and its old buffer is never taken as zero
(section 19.3).

The writes of a stream job then follow in this order:

1. The pending header: pending 1, write_error 0, zero_old 0, the job's format
   and levels, and the coverage known at that point (old coverage, if usable,
   OR the coverage of this transmission).
2. After the pending header's write response, the data beats, each holding
   the combined values of its positions in the job's format (Skerryn-LDPC
   Numerics Specification, sections 3.6 and 3.8).
3. After every data write response, the final header: pending 0, write_error
   1 if any data write had an error response, zero_old as defined in section
   10.2, the job's format and levels, and the final coverage.

If the pending header's write response is an error, no data beat is written,
status flag WRITE_ERROR is set and the final header is written at once with
write_error 1. The old data then stays intact under a header that the next job
rejects.

If the final header's write response is an error, status flag WRITE_ERROR is
set and nothing is written again. The new data then lies under the pending
header, which the next job rejects, or under the final header if the write
took effect.

In a stream job, a read error response on any beat whose data is still in use
restarts the walk from the first position with the old buffer taken as zero,
without a re-read. The walk restarts once it has combined the rest of the burst
that it is in when the error response arrives. Read bursts of the first pass
can still be offered up to the restart, and their beats are read and discarded.
Each of them is one of the eight bursts of the buffer that follow the burst
holding the beat with the error response. How many cycles the restart takes
depends on how fast the memory returns read data and accepts writes, so no
fixed number of cycles after the beat with the error response bounds it. Every
read burst of the first pass is accepted before the second pass offers its
first write burst. Status flags READ_ERROR and ZERO_OLD are set. The data beats
are written again, so the loaded APP bank holds exactly the new values, and the
written buffer holds them in the byte format and their codes in the 4-bit
format. For example, with the levels 2, 4, 7, 11, 16, 22 and 31, a position
whose new value is +5 is loaded into the APP bank as +5 and written as the code
of +5, which stands for +4. Data writes of the first pass that were already
issued are overwritten by the second pass at the same addresses, in order. A
restart never splits a 4-bit data beat between the passes, so no data beat
written mixes walk beats of the two. Read data still arriving for the first
pass is discarded, and error responses on discarded beats are ignored. The
final coverage is that of this transmission alone. A stored job never restarts
its walk (section 19.3).

In a stream job, a read error response on the header beat leaves the header
unchecked. The old buffer is taken as zero from the first position, so the
walk runs once, and the remaining beats of the first burst are discarded. Read
bursts can still be offered up to the second cycle after the header beat, and
their beats are read and discarded. No read burst is offered later. Status
flags READ_ERROR and ZERO_OLD are set and HDR_REJECT is not. The final header
carries zero_old 1, and the next job combines with it as with any usable
header.

The final coverage gives the active row count R (Skerryn-LDPC Numerics
Specification, section 3.7).

10.4 Ordering between jobs
--------------------------

The write-back of a job is outstanding from its first write until the
response to its last write (the final header, or the pending header of a
flush). Every access of a job to its soft buffer (the header read, or the
first write of a new-data job or a flush) waits until no earlier job's
write-back to a buffer at the same address is outstanding. A read therefore
never overtakes an outstanding write to the same buffer, and the next job on a
buffer reads the final header of the previous one. Note that it is not enough
to wait for the writes in flight, because the final header is sent only after
the data responses (section 16.1). These rules do not depend on the format,
and a job of either format waits for the write-back of an earlier job of
either format at the same address.

A stored job writes nothing, but its reads are ordered against the writes of
later jobs. The reads of a stored job are outstanding from its header read
until the last data beat of its last read burst, including the bursts that it
drains after a rejected header or a read error (section 19.3). The first write
of a later job to a buffer at the same address (its pending header, or the
pending header of a flush) waits until no read of an earlier stored job at
that address is outstanding. The load stage takes one job at a time, so that
write also comes after the stored job's header read. With the rule above, a
read never overtakes an outstanding write to the same buffer, and a write
never overtakes an earlier job's read of it. The reads of a later job do not wait for the reads of an
earlier stored job, and a stored job's header read waits for earlier
write-backs like any other access. A retransmission after a stored job cannot
overtake its reads at all, because its own header read, on the same read ID,
returns after them, so the rule acts on new-data jobs and flushes. With the
stored bit 0 in every job no access waits for a read.

10.5 Jobs without usable data
-----------------------------

A valid job that ends with NO_DATA or LENGTH_ERROR and has new_data set writes
one pending header to its buffer (flush) with its own geometry, format and
levels (every level bit 0 in the byte format), writer ID, an empty coverage,
write_error 0 and zero_old 0, so the next job on that buffer takes the old
buffer as zero. Without new_data the buffer is not touched. An INVALID job
never touches its buffer, and a stored job never writes it, whatever its
status (section 19).

If the flush header's write response is an error, status flag WRITE_ERROR is
set and nothing is written again. The buffer can then keep its earlier header
and data, with which a next job without new_data combines when that header is
usable. A host that sees WRITE_ERROR on a flush therefore posts the next job on
the buffer with new_data.

10.6 Storage format and host use
--------------------------------

The format and, in the 4-bit format, the level table belong to the data of a
buffer. A job combines with the old buffer only when the header records its
own format and levels (section 10.3). A host that wants a new table or a new
format for a HARQ process therefore starts the process with new_data. A
retransmission with another format or table is not an error. Its header is
rejected with HDR_REJECT and ZERO_OLD, the old buffer is taken as zero, and
the job writes a buffer of its own format and table, with which later
retransmissions of that format and table combine. A stored job never writes a
buffer, so a stored job of another format or table leaves the buffer as it
was and ends NO_BUFFER (section 19.3).

A buffer extends over the beats of its job's format. A host that uses both
formats on one address allocates the byte-format size, 32 (1 + ceil(Ncb / 32))
bytes, so that the buffer overlaps no other (section 6.3). A 4-bit job neither
reads nor writes the beats past its own 1 + ceil(Ncb / 64), which keep what an
earlier byte-format job left there.

An INVALID job never touches its buffer (section 10.5). A new-data job that
ends INVALID, for example for a broken level table, therefore leaves the old
header usable, and a retransmission after it with the old format and table
combines with the old buffer as if the INVALID job had not been posted.

11. Deadline and Iteration Cap
==============================

The decode of a job starts when its APP data is loaded, the previous decode has
ended, a hard-decision buffer is free, and its offset bank is not loading. A
job that has already ended INVALID, NO_DATA, LENGTH_ERROR or NO_BUFFER takes no
decode start, and the decode stage ends a NO_BUFFER job in job order without
one (section 19.3). A half job can take the next job along in the same start
(section 17.3), and each job of such a pair gets its own cap by the rules
below. If the offset bank is then invalid, the job ends with BANK_INVALID. It
has waited for a free hard-decision buffer like any other start, but claims
none, and its t_start is the time of that start. Otherwise, with
tau = time(t_s), the cap is the largest I <= max_iter for which
tau + T(bg, R, I) <= deadline, or 0 if none fits. If cap < min_iter the job
ends with DEADLINE_SKIP and is not decoded. Its soft buffer is still combined
and written back, which for a stored job means that nothing is written
(section 19.4). The CAPPED flag
is set on a decoded job when cap < max_iter.

If the time counter is loaded after t_s, the decode continues past the
boundary after iteration k < cap only if time(t_s + T(bg, R, k) - 2) + 2 +
P(bg, R) <= deadline. A decoded job whose t_finish exceeds its deadline gets
the LATE flag, which can happen only after a time load. T and P are given in
the timing document ("Decode timing").

11.1 Early termination and the finish cycle
-------------------------------------------

A decoded job ends after position b of iteration k, where b is the index 0 to
R - 1 of a row in the job's active schedule (the row order restricted to the
rows below R), not its base-graph row number. It finishes in cycle
t_s + T(bg, R, k, b), with

    T(bg, R, k, b) = T_START + (k - 1) P(bg, R) + W(bg, R, b) + 1

where W(bg, R, b) is the offset of the last write of position b from its
iteration start, the same in every iteration. The timing document ("Decode
timing") publishes W for both graphs and every R. W(bg, R, R - 1) is
P(bg, R) + T_TAIL(bg, R) - 1, so an end at an iteration boundary finishes at
today's t_s + T(bg, R, k).

Where termination acts depends on the descriptor bits et_enable and et_layer,
as listed below. The termination tests are those of the Skerryn-LDPC Numerics
Specification, section 5.

=========  ========  ====================================  =====================
et_enable  et_layer  The decode ends                       stop_pos
=========  ========  ====================================  =====================
0          any       at the boundary of its cap, or at an  R - 1
                     iteration boundary after a time load
1          0         as above, or at the first iteration   R - 1
                     boundary with k >= min_iter that
                     passes the iteration-level test
1          1         at the boundary of its cap, at an     b of the row, R - 1
                     iteration boundary after a time       at a boundary
                     load, or after the first row after
                     which the clean-row counter is at R
                     and min_iter full iterations are
                     complete
=========  ========  ====================================  =====================

With et_layer 0, termination acts only at iteration boundaries, and every job
finishes at t_s + T(bg, R, k), the closed-form decode time of base graph,
active rows and iteration count, exactly as without this option. With
et_layer 1, termination acts at row boundaries, and the job finishes at the
published t_s + T(bg, R, k, b), a function of base graph, active rows and the
rows run, which equals T(bg, R, k) whenever the decode ends at an iteration
boundary.

From the first write of the row after position b on, the job writes no APP
value and no hard decision. iters reports k, the iteration in which the decode
ended, also when it ended inside that iteration. The cap, the deadline
scheduler and the boundary check after a time load are the same in both
modes, and the boundary check still acts only at iteration boundaries. A stop
inside iteration k finishes before the boundary of iteration k, because W grows
with b. The decode also stops at the same row as with et_layer 0 or earlier
(Skerryn-LDPC Numerics Specification, section 5.3), so et_layer 1 never makes
a job finish later or miss a deadline that it would meet with et_layer 0.

12. Output Stream
=================

Every DECODED unmarked job sends one packet of ceil(K' / 64) beats,
where K' = K - F. Bit i of beat b (``m_hd_tdata[i]``) is the hard decision of
information bit 64 b + i, for 64 b + i < K'. The remaining bits of the last
beat are 0. Packets follow job order, also within a pair (section 17.4). The
block presents the TLAST beat only after every soft-buffer write of the job
has its response, so the status in TUSER is final.

A DECODED marked job sends one packet as well, in the same job order, but it
carries only the job's share of the transport-block payload, with the
codeblock CRC and on the last codeblock the transport-block CRC left out
(section 18.2). Its TLAST beat also waits for the transport-block CRC result.
TUSER is formed as for an unmarked job.

=============  ===========================================================
TUSER bits     Contents
=============  ===========================================================
15:0           job ID, on every beat
31:16          the job's status (section 13) on the TLAST beat, 0 otherwise
=============  ===========================================================

The status in TUSER equals the status in the job's completion record. The
CRC of the codeblock, selected by crc_type, is checked over the K' bits as in
3GPP TS 38.212, section 5.1: the remainder of the K' bits must be 0. A nonzero
remainder sets CRC_FAIL. With crc_type 0 no check is made. The check is the
same for a marked job and covers all K' bits, including those that its packet
leaves out.

13. Status
==========

13.1 Codes and flags
--------------------

The 16-bit status holds a code in bits 3:0 and flags in bits 15:4. The codes
are listed first, then the flags.

====  ===============  ==========================================================
Code  Name             Meaning
====  ===============  ==========================================================
0     DECODED          decoded, output packet sent
1     INVALID          descriptor broke a validity rule
2     NO_DATA          no packet before a later job's packet or the timeout
3     LENGTH_ERROR     packet length did not match E
4     DEADLINE_SKIP    minimum iterations did not fit before the deadline
5     BANK_INVALID     the named offset bank was invalid at decode start
6     NO_BUFFER        stored job whose header was not usable or whose read had
                       an error response (section 19.3)
====  ===============  ==========================================================

=====  ===============  ========================================================
Bit    Flag             Set when
=====  ===============  ========================================================
4      CRC_FAIL         the codeblock CRC check failed
5      NOT_CONFIRMED    the termination test was not met at the end of the
                        decode. With et_layer 0 a row of the last iteration
                        run was not clean, and with et_layer 1 the clean-row
                        counter was below R (Skerryn-LDPC Numerics
                        Specification, section 5)
6      EARLY_TERM       the decode stopped on the termination test before the
                        boundary of its cap, also where the boundary check
                        after a time load ended it at the same boundary
7      CAPPED           the iteration cap was below max_iter
8      ZERO_OLD         the old buffer was taken as zero after a read error or a
                        rejected header
9      READ_ERROR       a soft-buffer read had an error response in use
10     WRITE_ERROR      a soft-buffer write had an error response
11     LATE             t_finish was after the deadline
12     HDR_REJECT       the old header was not usable
13     TB_CLOSED        the job closed its transport block (r = C - 1)
14     TB_CRC_FAIL      the closed transport block was complete and its CRC
                        check failed
15     TB_INCOMPLETE    the closed transport block was incomplete, or the job
                        (r = 0) abandoned an open transport block
=====  ===============  ========================================================

CRC_FAIL, NOT_CONFIRMED, EARLY_TERM, CAPPED and LATE are set only with
DECODED. On a stream job, ZERO_OLD, READ_ERROR and HDR_REJECT can be set with
DECODED, DEADLINE_SKIP and BANK_INVALID. WRITE_ERROR can be set with any code
that writes the buffer.

A stored job never carries ZERO_OLD or WRITE_ERROR. A NO_BUFFER job carries
exactly one of HDR_REJECT and READ_ERROR, and a stored job with any other code
carries neither.

TB_CLOSED, TB_CRC_FAIL and TB_INCOMPLETE are set only by the transport-block
step of section 18.4, and are always 0 on unmarked and INVALID jobs.
TB_CLOSED and TB_INCOMPLETE can be set with every other code, and TB_CRC_FAIL
only with DECODED and TB_CLOSED.

13.2 Error table
----------------

The outcome of each case is listed below. Every job also sets
INT_STATUS.completion when its record is written.

==================================  =============  =====================  ===========================  ======
Case                                Code           Flags                  Soft buffer written          Output
==================================  =============  =====================  ===========================  ======
normal decode                       DECODED        decode flags           yes                          yes
descriptor breaks a validity rule   INVALID        none                   no                           no
later job's packet, or timeout      NO_DATA        WRITE_ERROR possible   pending header if new_data   no
packet length wrong                 LENGTH_ERROR   WRITE_ERROR possible   pending header if new_data   no
minimum iterations do not fit       DEADLINE_SKIP  buffer flags           yes                          no
offset bank invalid                 BANK_INVALID   buffer flags           yes                          no
header not usable                   any of above   HDR_REJECT, ZERO_OLD   yes, from a zero old buffer  as code
marked job closes a complete        DECODED        TB_CLOSED,             yes                          share
transport block whose CRC fails                    TB_CRC_FAIL
marked job closes an incomplete     any but        TB_CLOSED,             as code                      as code
transport block                     INVALID        TB_INCOMPLETE
marked job with r = 0 finds its     any but        TB_INCOMPLETE          as code                      as code
context open                        INVALID
soft-buffer read error, header      any of above   READ_ERROR, ZERO_OLD   yes, from a zero old buffer  as code
beat included
soft-buffer write error on data     any of above   WRITE_ERROR            yes, final header flagged    as code
or on the pending header
soft-buffer write error on the      any of above   WRITE_ERROR            yes, pending header left     as code
final header
trace write error                   any but        none, record bit       as code                      as code
                                    INVALID        trace_error
descriptor read error               no record      none                   no                           no
completion write error              record lost    none                   yes                          as code
stray packet                        no job         none                   no                           no
==================================  =============  =====================  ===========================  ======

A descriptor read error sets INT_STATUS.fatal, a completion write error sets
INT_STATUS.fatal, and a stray packet sets INT_STATUS.stray. A trace write
error is not fatal. It sets trace_error in the job's record and nothing else,
no status flag, no STATUS bit and no interrupt, and later jobs are not
affected (section 20.4). A flush header with
an error response can leave the buffer as it was (section 10.5).

The table above holds for stream jobs. A stored job never ends NO_DATA or
LENGTH_ERROR and never writes its buffer, and the header and read-error rows
are replaced for it by the NO_BUFFER rows. Its outcomes are listed below.

==================================  =============  =====================  ===========================  ======
Case of a stored job                Code           Flags                  Soft buffer written          Output
==================================  =============  =====================  ===========================  ======
normal decode                       DECODED        decode flags           no                           yes
stored with new_data 1              INVALID        none                   no                           no
minimum iterations do not fit       DEADLINE_SKIP  none                   no                           no
offset bank invalid                 BANK_INVALID   none                   no                           no
header not usable                   NO_BUFFER      HDR_REJECT             no                           no
soft-buffer read error              NO_BUFFER      READ_ERROR             no                           no
marked job, transport-block cases   as above       as for a stream job    no                           as code
trace write error                   any but        none, record bit       no                           as code
                                    INVALID        trace_error
completion write error              record lost    none                   no                           as code
==================================  =============  =====================  ===========================  ======

14. Interrupt
=============

``irq`` is a level output, high while any bit of INT_STATUS AND INT_ENABLE is
1. It follows the registers in the same cycle and is low in reset cycles.

15. Concurrent Requests
=======================

The outcome where two requests meet on one address or resource is listed
below.

=======================================  ======================================================
Requests                                 Outcome
=======================================  ======================================================
two jobs on one soft buffer              the later job's first access waits for every write
                                         response of the earlier job (section 10.4), so it
                                         reads the earlier job's final header
retransmission while the previous        as above: the header read waits for the final header's
write-back is outstanding                write response, then combines with the written data
new-data job or flush on a buffer with   the first write waits for the earlier job's write
an outstanding write-back                responses, so the earlier final header never lands
                                         after the flush
stored job and a later job's write on    the later job's first write (pending header or
one soft buffer                          flush) waits until every read of the stored job
                                         has its last data beat (section 10.4)
stored job behind a write-back on one    the header read waits for the earlier job's
soft buffer                              write responses, then decodes the buffer that
                                         the write-back left
two stored jobs on one soft buffer       free order of their reads. Both read the same
                                         buffer, which neither writes
jobs of different formats or level       ordered as above. The later job, unless it has
tables on one soft buffer                new_data, rejects the earlier job's header
                                         (HDR_REJECT, ZERO_OLD) and combines with a zero old
                                         buffer (section 10.6)
offset load and a decode on one bank     the load waits until the decode ends, and the decode
                                         uses the old table throughout
job naming a loading bank                the job waits before decode start until the load ends,
                                         then decodes or ends with BANK_INVALID
bank swap requested mid-decode           as for an offset load on the decode's bank: the new
                                         table applies from the next decode start after the
                                         load, whatever the formats of the old and new table
offset load on the bank of a pair        the load waits until the pair's decode ends at the
                                         later finish, even when the first job's record is
                                         already written
offset load into the other bank          starts at once, the running decode is unaffected
second load start while ofs_busy         ignored, no PSLVERR. The bank and format values of
                                         the write are kept for the next load
time load during a decode                the cap stays, later boundaries are checked as in
                                         section 11, LATE flags a late finish. Each job of a
                                         pair is checked against its own deadline
CTRL write of pair_disable in the cycle  the decode start uses the value before the write
a decode start is decided
job and its retransmission adjacent on   the second job's header read waits for the first
one soft buffer                          job's write-back as above. Both can then pair,
                                         because each decodes its own copy in its own APP
                                         half
deadline already past at job start       DEADLINE_SKIP at decode start, buffer combined and
                                         written back, no output packet, never a job ended at
                                         ingest
APB write to DRING_TAIL while the block  free order. The host owns TAIL and the block owns
advances DRING_HEAD                      HEAD. The stray rule compares DRING_TAIL as it
                                         stands in the cycle in which the packet is offered
                                         (section 9.2). With DRING_HEAD equal to the old
                                         DRING_TAIL, a packet for no job awaiting data is
                                         drained when offered up to the access cycle of the
                                         write, and held when offered in the next cycle
APB read of DRING_HEAD or CRING_TAIL in  returns the value before the advance
the cycle the block advances it
APB write to CRING_HEAD while the block  free order. A slot freed by the write is used from
writes a record                          the next cycle
APB write to a base or size register     PSLVERR, no effect
while STATUS.idle is 0
ring_reset while STATUS.idle is 0        no effect on the pointers, no PSLVERR, the
                                         enable bit of the write takes effect
W1C write in the cycle an event sets     the bit stays set
the same INT_STATUS bit
CTRL.enable cleared during a fetch       the fetch completes and its job runs. A descriptor
                                         read can still be issued in the cycle after the
                                         access cycle of the write that clears enable. It
                                         completes and its job runs
APB access phase in cycle b + 1 of       ``apb_pready`` is 0 in that reset cycle, so the
section 3.1, the first cycle with        access phase is extended and completes in cycle b + 2
``rst_n`` high                           with reset values visible
APB access in the first cycle after      completes with reset values visible
reset (cycle b + 2 of section 3.1)
packet for the ingest head while both    held until a store is freed
deinterleave stores are in use
packet for a descriptor that is read     held until the descriptor enters the queue
but not yet checked
packet for an unread descriptor while    held, and the no-data timeout ends the queued
eight queued jobs await data             jobs (section 9.3)
two queued jobs with the same job ID     the older one is matched first
packet whose TID is a stored job's ID    never matched to the stored job. Matched by the
                                         rows of section 9.2 among the jobs that await
                                         data
stored job between the ingest head and   passed over and decoded, while the head and the
a job whose packet arrives               stream jobs between end NO_DATA (section 9.2)
two marked jobs of a pair                each takes its transport-block step when it is handed
                                         on, in job order, also when the second job finishes
                                         first. Both get the flags they would get decoded
                                         alone
codeblocks of two transport blocks on    each step reads and writes only its own context, so
different contexts, interleaved in job   both transport blocks are checked (section 18.8)
order
codeblocks of two transport blocks on    the r = 0 job of the second abandons the first and
one context, interleaved in job order    carries TB_INCOMPLETE. A later codeblock of the first
                                         continues the second when r, C and K' fit, and the
                                         CRC of the transport block it closes then fails
                                         except by chance (section 18.8)
marked job ending INVALID inside an      no step and no change to the context. The next
open transport block                     codeblock finds next_r unchanged, so the transport
                                         block closes with TB_INCOMPLETE unless the same
                                         codeblock is posted again, marked, in its place
                                         (section 18.8)
unmarked job between codeblocks of a     no step, the transport block continues with its next
transport block                          codeblock
reset while a context is open            every context closed, no flag for the dropped
                                         transport block, and a later codeblock with r > 0 on
                                         that context is an orphan (section 18.7)
ring_reset or CTRL.enable cleared while  contexts unchanged. The open transport block continues
a context is open                        with the next marked job on its context
transport block of more codeblocks than  no wait. Every record follows its own packet, and no
the descriptor queue or completion ring  job waits for a later codeblock of its transport
holds                                    block
two jobs with the same trace_addr        the traces are issued in job order on ID 3, so the
                                         later job's trace is written after the earlier
                                         one's and memory holds the later trace. A job that
                                         writes no trace (trace 0 or INVALID) leaves the
                                         area as it was
trace area overlapping a soft buffer, a  free order, and the content of the overlap is
ring, an offset image, another job's     undefined. The host must not place a trace area so
trace area at another address or any     (section 20.6)
other memory the block reads or writes
trace write response while the record    the traced job's record is issued first, once the
of a later job waits                     rules of section 7 allow it, and the later record
                                         follows. Records stay in job order
trace write response while the record    the response is kept with its job, whose record is
of an earlier job waits                  issued after the earlier record
record and trace both ready to issue in  the record is issued first
the same cycle
trace write error while later jobs are   trace_error in that job's record only. The later
queued                                   jobs write their traces and records as usual
CTRL.count_clear in the cycle of a       the counter is cleared and the event counted after
counted event                            the clear, so it reads 1, ITER_COUNT the iters of
                                         the record and BUSY_CYCLES 1 (section 4.4)
CTRL.count_clear while STATUS.idle is 0  the nine counters are cleared at once, no PSLVERR.
                                         Events after the clear are counted from 0
CTRL.count_clear and ring_reset in one   both take effect, the ring reset only while
write                                    STATUS.idle is 1. ring_reset alone never changes a
                                         counter
reset in the middle of a trace burst     as any reset (section 3.1). The burst is abandoned,
                                         the trace area keeps the beats that reached memory
                                         and the job leaves no record
=======================================  ======================================================

16. Protocol Model Results
==========================

Two Murphi models check the soft-buffer protocol and the decode pipeline at
the smallest sizes where requests collide. Each runs in under five minutes
with ``make model``. Every rule of this specification that a model needed is
listed below with the counterexample found when the rule is left out. Each
counterexample is also a test (Skerryn-LDPC Verification Plan, section 6).

16.1 Soft-buffer protocol
-------------------------

The soft-buffer model runs three jobs on one buffer of two data beats with
soft values of -1 to 1: two jobs of any kind (combining, new data, flush or
stored) and a combining job after them or after a reset. A job that reads
issues its header and data beats as one burst. Reads and writes are separate
channels. A read accesses memory at any time between its address and its data
beat, and read data returns in issue order. Writes to different addresses
reach memory in any order, writes to one address reach it in issue order, and
write responses return in issue order. Read beats can fail, and writes can
fail with or without reaching memory. A reset drops every read and every write
not yet in memory. Responses that the DMA's state does not expect are errors.
The next job starts as soon as the walk before it has issued its last access,
which for a stored job is its read burst, so a later job can reach the DMA
while the stored job's read data is still outstanding.

The model checks the following properties:

- ownership: the writes in flight belong to one job, and a stored job writes
  nothing,
- order: no read is issued while an earlier job's write is outstanding, and no
  write is issued while an earlier stored job has a read outstanding,
- data: every combined value is the saturated sum of the old value and the new
  sum, a job that reads a usable header reads exactly the data beats that the
  header's writer wrote, a stored job never reads a later job's header, and
  whenever all writes have settled a usable header lies over exactly the data
  its writer wrote,
- no run deadlocks.

Each data beat in memory carries the ID of the job that wrote it, which the
model compares in addition to the value, so a mix of two jobs' beats with
equal values is still found. The model explores about 6,000,000 states.

The rules it required are listed below.

=========================================  ==================================================
Rule                                       Counterexample without it
=========================================  ==================================================
a job waits for earlier write-backs to     a new-data job's data responses arrive, the next
finish, not only for writes in flight      job issues its header read, and the final header
(section 10.4)                             is sent after it
data writes wait for the pending           a new-data job's first data write reaches memory
header's response (section 10.3)           before its pending header, a reset follows, and
                                           the old usable header lies over new data
no data write after a failed pending       the pending header fails without reaching
header (section 10.3)                      memory, the data writes land, and the old usable
                                           header lies over new data until the final header
the first write of a job waits until       a stored job issues its read burst, the next job
every read of an earlier stored job has    (new data, or a flush) issues its pending header,
its last data beat                         which lands before the stored job's header
                                           read reaches memory, and the stored job reads the
                                           later job's pending header and ends NO_BUFFER on
                                           an intact buffer (seven steps). If the header
                                           read reaches memory first, the new-data job's
                                           first data beat lands before the stored job's
                                           data read, which then decodes the old header's
                                           buffer mixed with the new data (twelve steps)
=========================================  ==================================================

A retransmission behind a stored job cannot overtake its reads even without
the last rule, because its pending header follows its own header read, whose
data returns after the stored job's last beat. The rule therefore acts on the
new-data and flush paths. A stored job's reads count as outstanding from the
job's start until its last read data beat, so a later job also waits for a
stored job that is itself still waiting for an earlier write-back, and a
stored job that ends NO_BUFFER holds off the next write until its outstanding
read data has drained. Reads never wait for an earlier stored job's reads, and
a stored job's header read waits for earlier write-backs as any other job's.

The model leaves out bursts longer than one buffer, more than one buffer,
the coverage bitmap, the zero_old bit and the length error, which behaves as a
flush. It allows one reset per run, before the last job. It also leaves out
the storage format of section 10.1, which changes how many data beats a walk
has and how they are packed, but no rule of order. Reads access memory in
issue order, which AXI does not require of one ID. The last job is always a
combining job, so a stored job is checked behind a write-back only as the
second job and never right after a reset. A stored job's decode, status flags
and record are not modelled. With one buffer address the model does not show
that jobs on other buffers never wait for a stored job.

16.2 Decode pipeline
--------------------

The pipeline model plays the read side, the scoreboard, the rotation
registers, the write line and the termination decision of the timing
document ("Decode timing") cycle by cycle. It uses a graph of three rows and
five columns (row degrees 3, 3 and 2, D = 9, Zc = 2) with every shift table, two
or three active rows and a stop or continue decision at every iteration
boundary up to three iterations. The reads of the next iteration start before
the decision, so a stop cancels reads already issued. The model checks that no
read sees a column with a write in the pipeline or a value other than the
sequential one, that a rotation register always equals the rotation of its
stored column, that no write of a cancelled iteration commits, and that every
iteration ends on the cycle the timing formula gives. It explores about 36,000
states.

The rules it required are listed below.

=========================================  ==================================================
Rule                                       Counterexample without it
=========================================  ==================================================
a scoreboard bit clears at the write       a bit cleared one cycle early lets the next row
commit, and a read of that column may      read a column whose write is still in the
issue in the next cycle at the earliest    pipeline
write windows of consecutive rows never    a row of degree 2 after a row of degree 3 puts
overlap                                    two writes in one cycle
rotation registers change on write         a register taken when the writes are scheduled
commit only                                differs from the stored column's rotation
the period P is the table value            one cycle less and the second iteration ends a
                                           cycle late
=========================================  ==================================================

Rotation registers are set to 0 at decode start, because the APP bank is
loaded unrotated. The scoreboard bits set by cancelled reads are cleared when
the decode ends. The model leaves out data values, the C2V and offset stores
and the deadline check, which acts on the pipeline like an early stop. It
decides to stop or continue only at iteration boundaries, so the stop after a
row of section 11.1 is not part of it.

17. Pair Decoding
=================

17.1 Pairs
----------

A job whose Zc is at most H is a half job, and any other job is a full job.
A half job needs only H lanes, so two half jobs can share the decoder. Two
half jobs that follow each other in job order and have the same bg, zc,
active row count R and ofs_bank decode as a pair when the second is loaded by
the time the first can start (section 17.3). They start in the same cycle t_s
and play the same schedule, shifts, table entries and rotations, each in its
own lanes. In this section A is the first job of a pair in job order and
B the second. One of them uses the lower half of the lanes and the other the
upper half. A half job in the lower half uses lanes 0 to Zc - 1, and one in
the upper half uses lanes H to H + Zc - 1.

Each job of a pair produces exactly the results that it would produce alone
from the same start cycle: the same hard decisions, iteration count, status
and finish cycle. Pairing changes when B starts and nothing that either job
computes. Both records of a pair carry the paired bit (section 7). Pairing is
on after reset and is turned off with CTRL.pair_disable.

A full job always decodes alone, as does a half job that finds no partner.
Two half jobs are adjacent only when no other job lies between them in job
order, including a job that ended before its load. A stored job pairs under
the same conditions as a stream job, with a stored or a stream partner. A
NO_BUFFER job never pairs (section 19.3).

17.2 APP half banks
-------------------

The APP memory is held as four half banks of 68 columns of H lanes each, two
lower and two upper. Each half bank is free, loading, loaded or decoding on
its own. A full job holds one lower and one upper half bank, and a half job
holds one half bank. Jobs enter the load stage in job order, and a job enters
only while fewer than two jobs are loading or loaded and not yet decoding. On
entry it claims its half banks by the first rule below that applies.

=============================================  ================================
Job                                            Claims
=============================================  ================================
full job                                       a free lower and a free upper
                                               half bank
half job whose previous job in job order is a  a free half bank on the side
half job that is loading, or loaded and not    opposite that job
yet decoding
any other half job                             a free lower half bank, or a free
                                               upper half bank if no lower one
                                               is free
=============================================  ================================

The second rule also applies while the previous job is still loading, so two
adjacent half jobs always sit on opposite sides, however their loads overlap.
When it applies, the previous job is the only other job that is loading or
loaded, and a decode holds at most one half bank of each side, so the opposite
side always has a free half bank. A job that ended before its load is still
the previous job in job order, so the half job after it takes the third rule.

A job that cannot claim what it needs waits in the load stage. Half banks are
freed when the decode that holds them ends (section 17.4), and decodes follow
job order, so a waiting claim always ends. A NO_BUFFER job claims its half
banks like any other job. Once every read of the job has its last data beat,
the load stage passes it on as a loaded job, and the decode stage frees its
half banks when it ends the job in job order without a decode (section 19.3),
as it frees those of a BANK_INVALID job at its decode start. The claims of
the jobs around it follow the rules above unchanged.

17.3 Decode start
-----------------

The decode stage takes the oldest loaded job A in the first cycle in which A
could start alone (section 11). A and the next job B start together as a pair
when every condition below holds in that cycle:

1. CTRL.pair_disable is 0.
2. A and B are half jobs, adjacent in job order, with the same bg, zc, R and
   ofs_bank.
3. B is loaded in the half opposite A and has not ended NO_BUFFER.
4. The offset bank of A is valid.

Otherwise A starts alone. The decode stage never waits for B, so pairing
never delays a job's start or costs it an iteration. A job counts as loaded
from the cycle after its load stage hands it on. A stream job is handed on in
the third cycle after the write response of its final header (section 10.3),
so whether B is loaded when A can start depends on the DRAM's write latency.
A stored job with a usable header is handed on when its APP load has drained,
some cycles after its last data beat. The delay depends on the geometry and
on how far the walk lags the reads, and no bound is given for it, so whether
such a B is taken along by an A that can start after B's last data beat is
left free. A B handed on in the very cycle in which A starts is not taken
along.

At decode start the deadline scheduler computes the cap of each job of a pair
from its own deadline, min_iter and max_iter (section 11). A job of a pair
whose minimum iterations do not fit ends with DEADLINE_SKIP, its lanes change
nothing, and the other job decodes. When neither job fits, both end with
DEADLINE_SKIP.

17.4 Finish and hand-on
-----------------------

Every job of a pair finishes in its own finish cycle t_s + T(bg, R, k, b)
for the iteration k and the position b after which it ended (section 11.1),
whether it ran to its cap, stopped on the termination test or stopped on a
boundary check after a time load. With et_layer 1 each job keeps its own
clean-row counter over its own lanes and can stop after its own position. Its
APP and hard-decision writes are suppressed from the first write of the next
row on, while the other job goes on writing its own lanes. The two jobs of a
pair can set et_layer differently. A skipped job finishes at t_s. The decode
of the pair ends with the later of the two finishes. Until then the pair holds both its half banks, including that of a
job that has already finished, and its offset bank. An offset load into that
bank therefore waits for the later finish (section 8.1). Both half banks are
freed when the decode ends, and the next decode start follows as it follows a
single decode.

Each job is handed on to the output stream and the completion ring in its own
finish cycle, in job order. A is handed on at its finish, so its packet and
its record can leave while B still decodes, as they would for A alone. If B
finishes first, it waits for A and is handed on right after it. Packets and
completion records keep job order (sections 7 and 12).

17.5 Hard-decision buffers
--------------------------

Each of the two hard-decision buffers is split into a lower and an upper half.
Every decode start waits for a free buffer (section 11), whether it starts a
full job, a half job alone or a pair. A half job writes its hard decisions
into its own side of the buffer, and a skipped job writes none.

The start keeps the buffer when at least one of its jobs is decoded. The
buffer is freed when the last job of the start that sends a packet is handed
from the output stage to the record writer after its TLAST (section 7). Both
halves are freed together, so the half of a job whose packet has left is not
reused until the other job's packet has left as well. When no job of the
start is decoded, the buffer is returned at once and the start sends no
packet. A NO_BUFFER job takes no decode start, so it neither waits for nor
claims a buffer (section 19.3).

17.6 Jobs that are not paired
-----------------------------

A half job A decodes alone in the cases below. Once A has started, the next
job becomes the oldest loaded job and can pair with the job after it.

=============================================  ================================
Case                                           Result
=============================================  ================================
next job is a full job                         A alone, then the full job
next job differs in bg, zc, R or ofs_bank      A alone
next job not yet loaded when A can start       A alone, the next job is not
                                               waited for
next job ended INVALID, NO_DATA,               A alone, because the job after
LENGTH_ERROR or NO_BUFFER                      it is not adjacent to A
offset bank of A invalid at decode start       A ends BANK_INVALID alone
CTRL.pair_disable is 1                         every job alone
=============================================  ================================

A half job that decodes alone uses the side it was loaded into, upper or
lower, and its record has the paired bit at 0.

17.7 Examples
-------------

The cases below follow from sections 17.2 to 17.5. Each pair starts at t_s.

If the minimum iterations of A do not fit its deadline and those of B do, A
ends with DEADLINE_SKIP, finishes at t_s and is handed on at t_s without a
packet. Its record (paired bit 1, t_start and t_finish both time(t_s)) can be
written while B decodes. B decodes in its own lanes and is handed on at its
finish. The start keeps its buffer because B is decoded and frees it when B
is handed on after its TLAST. The half bank of A stays with the pair until
B's finish, when both half banks are freed.

If only B is skipped, B ends with DEADLINE_SKIP at t_s and waits for A. A
decodes and is handed on at its finish, and B is handed on right after it
without a packet. The buffer is freed when A is handed on after its TLAST,
and both half banks are freed at A's finish. B's record follows A's and
carries t_start and t_finish both time(t_s). The output stage never waits for
a packet of a skipped job, so two such pairs in a row leave both buffers
free.

In a BG1 pair at R = 46 in which A stops after 2 iterations, by its cap or by
the termination test, and B runs 32, A finishes at t_s + 742 and B at
t_s + 11,572 ("Decode timing", section 7). A is handed on at t_s + 742, and
the output stage streams A's packet from A's half of the buffer while B still
writes its own half. A's record follows its packet, and both leave with the
delay they would have without pairing. After A's hand-off the buffer stays
held for B. Both half banks and the offset bank stay with the pair until
t_s + 11,572, when the half banks are freed and B is handed on. The buffer is
freed when B is handed on after its TLAST.

In the same pair with et_layer 1 on both jobs, let A stop after position 9 of
iteration 2 and B after position 30 of iteration 5. From the first write of
position 10 of iteration 2 on, only B's lanes are written. A finishes at
t_s + T(BG1, 46, 2, 9) and is handed on then, and B finishes at
t_s + T(BG1, 46, 5, 30), when the pair's decode ends. The records carry
stop_pos 9 and 30, and iters 2 and 5.

Let two half jobs A and B be loaded on opposite sides while an earlier decode
runs, with a full job F next in job order. F cannot enter the load stage
while two jobs are loaded and not yet decoding, so it waits. The earlier
decode frees its half banks when it ends, before A starts. If A and B start as
a pair, F then claims the lower and upper half banks that the earlier decode
freed. If they do not match, A starts alone, and F claims the free half bank
on A's side and the one on the other side that B does not hold. B starts
alone when A's decode ends, and F when B's ends. F therefore waits for half
banks only until the next decode start.

Let half job A be followed by job X, which ends with NO_DATA before its load,
and X by half job C, which matches A. X is the previous job of C in job
order, so C claims its half bank by the third rule of section 17.2. A and C
are not adjacent and never pair. X holds no half bank and no buffer, and its
record lies between those of A and C. A decodes alone with the paired bit 0,
and C decodes alone or pairs with the job after it. The same holds when X
ends INVALID or LENGTH_ERROR.

A reset during a pair decode drops both jobs of the pair like any other
running job (section 3.1). If A finished early, its record may already have
been written, and a packet of A that was partly sent is abandoned without
TLAST. After the reset every half bank and both buffers are free, the loaded
queue is empty, and CTRL.pair_disable is 0, so pairing is on again.

17.8 What is not part of this interface
---------------------------------------

The assignment of half banks and of lanes to a job is not visible at the
ports. The APP-write observation points that the testbench reads inside the
block (Skerryn-LDPC Verification Plan, section 2.2) are not part of this
interface and may change with the implementation.

18. Transport-Block Desegmentation
==================================

18.1 Marked jobs
----------------

A transport block (TB) of C codeblocks is decoded as C jobs, one per
codeblock. The host marks each of them with tb_mark, the codeblock index r
(cb_index), the codeblock count C (cb_count) and one of four TB contexts
(tb_context). For a marked job the output stage leaves the codeblock CRC out
of the packet, and on the last codeblock the TB CRC as well, so the packet
carries only the job's share of the TB payload. It also checks the TB CRC
across the codeblocks of the TB in the chosen context and reports the result
in the status of the job that closes the TB.

A marked job is still a job of its own. It sends at most one packet with its
own TLAST and writes one completion record, and nothing of its packet is
carried over to another job. The rules of the descriptor queue, the
completion ring, packet order and record order are unchanged, and so are
decoding, decode timing and pairing. The codeblocks of a TB can be interleaved
in job order with unmarked jobs and with the codeblocks of TBs on other
contexts. Unmarked jobs are handled exactly as the sections above describe.

18.2 Part, share and packet
---------------------------

The K' decoded information bits of a codeblock, fillers removed, are c\ :sub:`0`
to c\ :sub:`K'-1`, the bits that an unmarked packet carries, in the same order
(section 12). With L and L_TB as defined in section 6.3, the part of codeblock
r is c\ :sub:`0` to c\ :sub:`K'-L-1`. For C > 1 the L bits after the part are
the codeblock's CRC24B. The share of codeblock r is its part for r < C - 1.
For r = C - 1 it is the part without its last L_TB bits, which are the TB
CRC. The lengths in bits are given below. The validity rules make every share
a whole number of bytes and at least one byte long.

=================  ==============  ===================
Codeblock          Part            Share S
=================  ==============  ===================
r < C - 1          K' - L          K' - L
r = C - 1          K' - L          K' - L - L_TB
=================  ==============  ===================

A DECODED marked job sends one packet of ceil(S / 64) beats. Bit i of beat b
(``m_hd_tdata[i]``) is share bit 64 b + i, and the bits of the last beat past
S are 0. TUSER holds the job ID on every beat and the final status on the
TLAST beat, equal to the status in the job's record, as for an unmarked job.
A marked job that is not DECODED sends no packet.

The shares of codeblocks 0 to C - 1, concatenated in that order, are the TB
payload a\ :sub:`0` to a\ :sub:`A-1` (3GPP TS 38.212, section 5.2.2). Share r
starts at payload byte r (K' - L) / 8. On the stream a payload byte n holds
a\ :sub:`8n` in its bit 0 and a\ :sub:`8n+7` in its bit 7, so a host that
stores the payload with the first bit of each byte as its most significant bit
reverses the bits of every byte.

The codeblock CRC check of section 12 is unchanged. It covers all K' bits and
sets CRC_FAIL, although the packet leaves the codeblock CRC out. The TLAST
beat of a marked packet is presented once the codeblock CRC result and the TB
CRC result of the job are both known, and as before only after every
soft-buffer write of the job has its response. This can present the TLAST
beat a few cycles later than an unmarked packet would allow. Nothing else of
the stream timing changes, and the decode timing is unchanged.

18.3 TB CRC
-----------

The TB CRC check runs over the parts of codeblocks 0 to C - 1 in order, all
K' - L bits of every part, so the last part includes the L_TB bits of the TB
CRC that its share leaves out. It follows the bit-serial definition of the
codeblock CRC check (3GPP TS 38.212, section 5.1), with the register at 0
before the first bit of the part of codeblock 0. The check passes when the
register is 0 after the last bit of the part of codeblock C - 1. The
polynomial follows from C and crc_type as listed below.

======  ==========  =========  ======  ======
C       crc_type    TB CRC     L       L_TB
======  ==========  =========  ======  ======
> 1     CRC24B      CRC24A     24      24
1       CRC24A      CRC24A     0       24
1       CRC16       CRC16      0       16
======  ==========  =========  ======  ======

For C = 1 the part is all K' bits and the polynomial is that of the codeblock
check, so a DECODED job with C = 1 gets TB_CRC_FAIL exactly when it gets
CRC_FAIL. The register is kept in the context between the codeblocks of a TB
and advances only over the parts of DECODED jobs (section 18.4).

18.4 TB contexts and the TB step
--------------------------------

The block holds four TB contexts, numbered 0 to 3 and chosen by the host in
tb_context. Each context holds the fields below. The contexts cannot be read
through the registers.

===========  =====================================================================
Field        Meaning
===========  =====================================================================
open         a TB is open on the context
next_r       the codeblock index that continues the open TB
C            codeblock count of the open TB
K'           information bits per codeblock of the open TB
crc          running TB CRC register, 24 bits
incomplete   a codeblock of the open TB was missing, out of order, mismatched or
             not decoded
===========  =====================================================================

Every marked job whose status is not INVALID takes one TB step on its
context, in job order, when the output stage handles it, whether or not it is
DECODED. INVALID and unmarked jobs take no step and touch no context. With r,
C and K' of the job, the step is as follows:

1. If r = 0 and the context is open, the open TB is abandoned and the job's
   status gets TB_INCOMPLETE. Then, for r = 0, the context opens afresh with
   the job's C and K', crc 0 and incomplete 0.
2. If r > 0 and the context is closed, it opens with incomplete 1, because the
   job is an orphan codeblock. If r > 0 and the context is open, but r
   differs from next_r or C or K' differs from the context's, incomplete
   becomes 1. In both cases the context takes C and K' from the job.
3. If the job is DECODED, crc advances over the job's part. Otherwise (NO_DATA,
   LENGTH_ERROR, DEADLINE_SKIP, BANK_INVALID or NO_BUFFER) incomplete becomes
   1.
4. next_r becomes r + 1.
5. If r = C - 1, the TB closes. The job's status gets TB_CLOSED, TB_INCOMPLETE
   if incomplete is 1, and TB_CRC_FAIL if incomplete is 0 and crc is not 0.
   The context is closed.

Only r, C and K' are compared. The base graph, Zc, filler count and the other
descriptor fields of the codeblocks of a TB are not. While incomplete is 1 the
value of crc has no visible effect, which includes its value after an orphan
opens a context. The flags of the step are part of the job's final status, so
the TLAST beat and the record carry them alike. Only a reset changes a context
other than by a step (section 18.7).

18.5 Flags
----------

The TB flags that a job can carry follow from the step. They are listed
below.

================================  ================================================
Job                               TB flags in its status
================================  ================================================
unmarked or INVALID               none
marked, 0 < r < C - 1             none
marked, r = 0 and C > 1           TB_INCOMPLETE when it abandoned an open TB
marked, r = C - 1 and C > 1       TB_CLOSED, with either TB_INCOMPLETE or
                                  TB_CRC_FAIL or neither
marked, C = 1                     TB_CLOSED, TB_INCOMPLETE when it abandoned an
                                  open TB or is not DECODED, TB_CRC_FAIL when it
                                  is DECODED and its CRC check fails
================================  ================================================

A TB with C > 1 was received correctly when the record of codeblock C - 1
carries TB_CLOSED without TB_CRC_FAIL and TB_INCOMPLETE. Its payload is then
the shares of the C packets. A TB with C = 1 was received correctly when its
job is DECODED with TB_CLOSED and without TB_CRC_FAIL. TB_INCOMPLETE on a job
with r = 0 can also report an earlier TB of its context that was abandoned. A
DECODED job with C = 1 can never be incomplete itself, so TB_INCOMPLETE on it
always means that an earlier TB of its context was abandoned. The CRC_FAIL
flags of the codeblocks show which of them failed.

18.6 Host use
-------------

A TB CRC can be checked only when every codeblock of the TB is posted marked,
in order, in one pass on one context. To receive TBs that interleave in job
order, for example those of two users, the host gives each TB its own
context, so up to four TBs can be open at a time.

A host that retransmits only the failed codeblocks of a TB posts them as
unmarked jobs, or posts all C codeblocks again as marked jobs. An unmarked
retransmission of codeblock r delivers all K' bits (section 12). The host
takes the first K' - L of them as the part, places them at payload byte
r (K' - L) / 8, and for r = C - 1 drops the last L_TB bits of the part from
the payload. It then checks the TB CRC itself over the parts. A subset posted
as marked jobs cannot pass the check. It closes with TB_INCOMPLETE when it
includes codeblock C - 1, and otherwise leaves its context open until a job
with r = 0 abandons it (section 18.8).

18.7 Reset
----------

A reset closes all four contexts. A TB that is open at the reset is dropped
without a flag, and the records that its codeblocks wrote before the reset
stay valid. After the reset a marked job with r = 0 opens its context without
TB_INCOMPLETE, and a marked job with r > 0 is an orphan. A host that reposts
the codeblocks of a TB that was open at the reset therefore starts again from
r = 0, or retransmits the missing codeblocks unmarked. CTRL.ring_reset and
CTRL.enable do not change the contexts, and STATUS.idle does not depend on
them, so the block can be idle while a context is open.

18.8 Examples
-------------

The examples below give status words without the decode flags (such as
EARLY_TERM) that a job may carry as well. TB_CLOSED is 0x2000, TB_CRC_FAIL
0x4000 and TB_INCOMPLETE 0x8000.

A TB of A = 20,496 bits with a CRC24A is segmented into C = 3 codeblocks of
BG1 at Zc = 320, with F = 176 and K' = 6,864. The three jobs X0, X1 and X2
have crc_type CRC24B, tb_context 0 and dw5 values 0x00030001, 0x00030101 and
0x00030201. Each part is 6,840 bits (855 bytes), and an unmarked packet of
the same codeblock would have 108 beats. The packets are listed below.

======  =====  ===========  =====  ================  ==============  ===============
Job     r      Share bits   Beats  Bits in last      Payload bytes   Status
                                   beat
======  =====  ===========  =====  ================  ==============  ===============
X0      0      6,840        107    56                0 to 854        0x0000
X1      1      6,840        107    56                855 to 1,709    0x0000
X2      2      6,816        107    32                1,710 to 2,561  0x2000
======  =====  ===========  =====  ================  ==============  ===============

X0 opens context 0 with next_r 1, C 3 and K' 6,864. X1 continues it, and X2
closes it with TB_CLOSED after the register has run over all 20,520 bits of
the three parts. Had the register not ended at 0, X2 would carry 0x6000. X2's
share ends 48 bits before its K' bits, and its TLAST beat waits until both
checks have run over them.

Let the descriptor of X1 carry crc_type CRC24A by mistake, with X0 and X2 as
above on context 1. X1 ends INVALID (0x0001) without a packet, a TB flag or a
step. X2 finds next_r at 1, so incomplete becomes 1 and X2 closes the TB with
0xA000. The packets of X0 and X2 carry payload bytes 0 to 854 and 1,710 to
2,561, and the host retransmits codeblock 1 unmarked, with a correct
descriptor, to fill bytes 855 to 1,709.

Two users' TBs X and Y of C = 2 each arrive in the job order X0 Y0 X1 Y1. With
X on context 0 and Y on context 2, every step touches only its own context,
X1 closes X and Y1 closes Y, and each carries 0x2000 when its TB passes. With
both on context 0, Y0 abandons X and carries 0x8000. If X and Y have the same
K', X1 then continues Y's TB and closes it with a register over the parts of
Y0 and X1, so it carries 0x6000 (except by the one-in-2\ :sup:`24` chance of a
CRC match). Y1 finds the context closed, opens it as an orphan and closes it
at once with 0xA000. If the K' differ, X1 carries 0xA000 instead, and Y1 as
before. Neither TB is checked, which is why interleaved TBs need their own
contexts.

After a reset, the host posts codeblock 1 of a TB of C = 3 as a marked job on
context 3. It is an orphan. Its packet carries its share and its status has no
TB flag, and context 3 is left open with next_r 2, C 3 and incomplete 1. If
codeblock 2 follows on context 3, it closes the TB with 0xA000. If the next
marked job on context 3 has r = 0 instead, it abandons the orphan's TB and
carries 0x8000. An orphan with r = C - 1 closes its TB at once with 0xA000.

The host posts W0 and W1 of a TB of C = 3 on context 2, but W2 is never
posted marked, because its codeblock was lost or is retransmitted unmarked.
The unmarked jobs that follow take no step. Context 2 stays open, and no
record of W carries TB_CLOSED. The next marked job with r = 0 on context 2,
Z0, abandons W, carries 0x8000 and opens the context afresh for Z, whose
check goes on as usual. If Z has C = 1 and passes, Z0 carries 0xA000 with
status DECODED. Its TB_INCOMPLETE refers to W, because a DECODED job with
C = 1 cannot be incomplete itself.

19. Decode of a Stored Soft Buffer
==================================

19.1 Stored jobs
----------------

A stored job, one with the descriptor bit stored at 1, decodes the soft buffer
at its sb_addr as the last write-back to that buffer left it. It takes no
packet and writes nothing to the buffer. It is decoded with its own offset
bank, iteration limits, termination settings and deadline, and it sends its
packet and writes its record like any other job. A job with stored 0 is a
stream job and behaves exactly as sections 1 to 18 describe.

The descriptor fields act on a stored job as listed below.

==========================  ====================================================
Field                       Use in a stored job
==========================  ====================================================
new_data                    must be 0, otherwise the job ends INVALID
e, qm, rv, llr_scale        no effect, and their validity rules are not applied
bg, zc, ncb, filler         the geometry that the header must record
sb_format, L1 to L7         the format that the header must record, and for
                            the 4-bit format its levels
sb_addr                     the buffer that is read
crc_type, min_iter,         as for a stream job
max_iter, et_enable,
et_layer, ofs_bank,
deadline
tb_mark, tb_context,        as for a stream job (section 18)
cb_index, cb_count
job_id                      carried to the packet and the record, never matched
                            against a packet
==========================  ====================================================

19.2 Flow
---------

Jobs keep descriptor order through every stage, stored and stream jobs alike.
A stored job passes the ingest stage without a beat and claims no
deinterleave store. It never awaits data and is never the ingest head, so
packet matching and the no-data timeout act on the stream jobs around it
(sections 9.2 and 9.3). This also holds for an invalid stored job, which ends
INVALID without awaiting data and never touches its buffer.

In the load stage a stored job claims its half banks by the rules of section
17.2. Its header read waits for every earlier write-back to the same address
(section 10.4). With a usable header the walk reads the header and every data
beat, loads the APP bank with the stored values (fillers +31, positions past
Ncb 0) and takes R from the header's coverage (section 10.3). No beat is
written. The loaded bank then decodes exactly as that of a stream job: the
decode start, the cap, pairing, termination, the finish cycle
t_s + T(bg, R, k, b), the packet and the record follow sections 11, 12 and 17
unchanged.

A later job's first write to the same address waits until every read of the
stored job has its last data beat (section 10.4). A reset in the middle of a
stored job's walk abandons its reads like any other outstanding transaction
(section 3.1). The job leaves no record, and its buffer holds what it held
before the job, because the job writes nothing.

19.3 Unusable buffer
--------------------

A stored job is not decoded when its buffer cannot be used. It then ends with
status NO_BUFFER and one flag, as listed below.

====================================================  ==========
Event, in the order the beats arrive                  Flag
====================================================  ==========
the header beat has an error response                 READ_ERROR
the header beat arrives OKAY and is not usable by     HDR_REJECT
the rule of section 10.3 (bad magic, pending,
write_error, another bg, zc, ncb, filler, format or,
for a 4-bit job, other levels)
a data beat has an error response                     READ_ERROR
====================================================  ==========

The first event of the walk decides, so exactly one of the two flags is set.
An error response on the header beat gives READ_ERROR, because the header is
then not checked. After a rejected header or a read error, error responses on
the beats still arriving are ignored. ZERO_OLD is never set, because a stored
job never takes the old buffer as zero. A buffer that was never written is
rejected by its magic, and a buffer whose last job was a flush by its pending
bit.

After the event the load stage issues no further read burst. Every burst
already issued is received up to its last beat, and its data is discarded.
When every read of the job has its last data beat, the job is passed to the
decode stage. The decode stage takes it as the oldest loaded job once the
previous decode has ended and ends it in that cycle, in job order, as it ends
a BANK_INVALID job, and frees its half banks. A NO_BUFFER job takes no decode
start. It does not wait for a free hard-decision buffer, claims none and does
not wait for its offset bank, because it has no decode start and its t_start
is 0 (a BANK_INVALID job waits for a buffer, because its t_start is the time
of the decode start it takes). A NO_BUFFER job never pairs, and the half jobs
before and after it are not adjacent.

A NO_BUFFER job sends no packet and writes nothing to its buffer. Its record
has iters, iter_cap, rows, stop_pos, t_start and t_finish at 0, like the
other codes without a decode start (section 7). A marked NO_BUFFER job takes
the transport-block step of a job that was not decoded, so its transport
block is incomplete (section 18.4).

For example, a byte-format stored job on a buffer whose header records the
4-bit format ends NO_BUFFER with HDR_REJECT. The buffer is left as it was, so
the next 4-bit retransmission of that HARQ process combines with it.

19.4 Stored jobs that are not decoded
-------------------------------------

A stored job whose minimum iterations do not fit before its deadline ends
DEADLINE_SKIP, and one whose offset bank is invalid at decode start ends
BANK_INVALID, by the rules of section 11. Both have read the whole buffer,
both write nothing, and their records are those of section 7. The
requirement that a skipped job's buffer is still combined and written back
is met, because combining with no new values and storing the result gives
back the stored buffer (Skerryn-LDPC Numerics Specification, section 3.10).
The buffer is left exactly as it was, and its header keeps the writer ID of
the job that wrote it.

19.5 Throughput
---------------

The load of a stored job reads 1 + ceil(Ncb / 32) beats in the byte format
and 1 + ceil(Ncb / 64) beats in the 4-bit format, and writes none. At BG1
with Zc = 384 and Ncb = 25,344 that is 793 or 397 beats. Back-to-back stored
jobs at Zc = 384, BG1 and 8 iterations therefore load well inside a decode
of T(BG1, 46, 8) = 2,908 cycles, and the finish cycles of consecutive jobs
(their t_finish) come no further apart than T + 64 = 2,972 cycles, as those of
stream jobs do.

19.6 Host use
-------------

A stored job lets a host compare offset tables, iteration limits or
termination modes on the same received data at real timing. A HARQ process
combines with stream jobs as usual, and stored jobs then decode its buffer
again, each with another offset bank, other limits or another termination
mode. A stored job leaves the buffer unchanged, so any number of them can
follow, and the next retransmission of the process combines with the buffer
as the last stream job left it. A host can also decode a buffer whose own
job ended DEADLINE_SKIP or BANK_INVALID, since those jobs still write back.

Only the byte format gives a stored job exactly the inputs of the job that
wrote the buffer. There the stored byte is the combined value that the writer
loaded into its APP bank. A stored job with the writer's offset bank,
iteration limits and termination settings, and a deadline that gives the same
cap, therefore reproduces the writer's APP writes, iteration count, packet
and record fields, apart from the times and the buffer flags of the writer.
In the 4-bit format the writer decodes the combined 6-bit values but stores
only their codes, so a stored job decodes the levels and can end at another
iteration or with another CRC result. For example, with the recommended
levels 1, 2, 3, 6, 10, 17 and 31, a position that combines to +12 is loaded
as +12 by the writer and stored as the code of +10, which a stored job loads.
A comparison on a 4-bit buffer therefore takes a stored job, not the writer,
as its baseline. Two stored jobs with the same settings on the same buffer
agree exactly.

A host posts the stored jobs of a buffer after the job that writes it. The
order of section 10.4 makes each of them read that job's final header, and a
later retransmission on the buffer writes only after their reads. For
example, job X writes buffer A, and stored jobs S1 (bank 0) and S2 (bank 1)
and then retransmission Y follow on A. The header reads of S1 and S2 wait for
the write response of X's final header, and their reads may interleave. Y's
header read need not wait for them, but Y's pending header waits until every
read of S1 and S2 has its last data beat.

A transport block can be decoded again with stored jobs, one per codeblock,
posted marked in order on one context like the stream jobs that wrote the
buffers. The transport-block CRC is then checked across the stored decodes,
and a codeblock that ends NO_BUFFER leaves the transport block incomplete.

19.7 Amended rules
------------------

The rules that stored jobs change are written into the sections where they
live, and they are listed below. With stored 0 in every job none of them
changes.

==============  ==============================================================
Section         Rule for stored jobs
==============  ==============================================================
6.2, 6.3        the stored bit, INVALID with new_data, e, qm, rv and llr_scale
                without effect
7               record of a NO_BUFFER job
9.2, 9.3        never awaits data, never the ingest head, passed over when
                the jobs around it end NO_DATA, never matched to a packet
10.3            load of the stored values, nothing written, NO_BUFFER instead
                of an old buffer taken as zero
10.4            a later job's first write waits for the reads of an earlier
                stored job
10.5, 10.6      the buffer is never written
11              no decode start for NO_BUFFER, a skip writes nothing
13.1, 13.2      the code NO_BUFFER, its flags, the outcomes of a stored job
15              concurrent requests with stored jobs
17.1 to 17.6    pairing of stored jobs, a NO_BUFFER job's half banks and
                hard-decision buffer
18.4            NO_BUFFER takes the step of a job that was not decoded
==============  ==============================================================

20. Convergence Trace and Decode Counters
=========================================

20.1 Trace request
------------------

A job with the descriptor bit trace at 1 asks for its convergence trace, 32
words that give for every iteration the number of checks with odd parity and
the number of sign flips over the job's own lanes (Skerryn-LDPC Numerics
Specification, section 7). The record writer writes the trace to the job's
128-byte trace area at trace_addr ahead of the job's record. A job with trace
0 writes no trace, and the trace feature changes nothing else of it.

Whether a job with trace 1 writes its trace depends on its code and on a
record write error, as listed below.

=========================================  ======================================
Job with trace 1                           Trace
=========================================  ======================================
DECODED                                    written, the words of its decode
NO_DATA, LENGTH_ERROR, DEADLINE_SKIP,      written, every word 0
BANK_INVALID or NO_BUFFER
INVALID                                    none, the area is not touched
in the record writer's queue at a record   only if issued before the error
write error                                response, and then without a record
                                           unless the record is issued in the
                                           cycle after the error response
                                           (section 7)
handed on after a record write error       none
=========================================  ======================================

Stream and stored jobs, marked jobs and the jobs of a pair follow the same
table. Every job that asks for a trace and is not INVALID therefore writes
one, so a trace area that several jobs use never shows an earlier job's trace
behind a later job's record.

20.2 Trace layout
-----------------

The trace area holds words 0 to 31, little-endian, with word n in bytes 4n to
4n + 3 of the area. Word i - 1 holds iteration i in the fields below. The
words of iterations that did not run (i > iters) are 0, and every word of a
job that is not DECODED is 0.

=====  ======  ======  ====================================================
Word   Bits    Field   Description
=====  ======  ======  ====================================================
i - 1  14:0    unsat   unsat(i), the (row, lane) pairs with odd parity
i - 1  31:15   flips   flips(i), the (edge, lane) pairs whose sign flipped
=====  ======  ======  ====================================================

The trace is written as one burst of four beats. Beat j carries words 8j to
8j + 7, with word 8j + m in bits 32m + 31 to 32m of ``m_axi_wdata``, as
listed below.

====  ==============  ==========  ==========
Beat  Area bytes      Words       Iterations
====  ==============  ==========  ==========
0     0 to 31         0 to 7      1 to 8
1     32 to 63        8 to 15     9 to 16
2     64 to 95        16 to 23    17 to 24
3     96 to 127       24 to 31    25 to 32
====  ==============  ==========  ==========

For example, word 1 of 0x02690038 means that iteration 2 flipped 1,234 signs
and left 56 (row, lane) pairs with odd parity, counted over the job's lanes. In a decode
that ended in iteration 3, words 3 to 31 are 0. With et_layer 1, word k - 1 of
a decode that ended after position b of iteration k counts positions 0 to b
of that iteration.

20.3 Trace write and order
--------------------------

The record writer writes a trace with one write burst whose fields are listed
below. The area is 128-byte aligned, so the burst never crosses a 4 KiB
boundary.

=========  ================================================
Field      Value
=========  ================================================
awid       3, the ID of the completion writer
awaddr     trace_addr
awlen      3, four beats
awsize     5, 32-byte beats
awburst    INCR
wstrb      all ones on every beat
=========  ================================================

Traces are issued in job order. The trace of a job is issued once the job is
in the record writer's queue (section 7) and the traces of the jobs ahead of
it have been issued, as soon as the write channel is free, also while the
record of an earlier job waits. The record writer sends one write at a time
on the write data channel, either the four beats of a trace or the one beat of
a record, in the order of its write addresses. When a record and a trace can
both be issued in the same cycle, the record goes first. The record of a
traced job is issued only after the write response of its trace, so a record
in the ring means that its job's trace has been written.

Up to four record writes and up to four traces can be outstanding on ID 3 at
a time, at most one trace for each traced job in the queue. Their write
responses return in issue order, as AXI requires for one ID.

The output stage hands a DECODED job with the trace bit to the record writer
only once the last word of its decode is in its trace slot, which is no later
than the trace latency Λ after its finish cycle ("Decode timing", section 10).
This wait can delay the hand-off only when the job's packet ends earlier than
that. Jobs without the trace bit, and traced jobs of other codes, never wait
for it.

20.4 Trace write errors
-----------------------

A trace write response other than OKAY sets trace_error, dw1 bit 26 of the
job's record. The error is not fatal. The status and every other field of the
record are unchanged, no STATUS bit and no interrupt is set, and later jobs
write their traces and records as usual. The trace area then holds an
undefined mix of the trace and its earlier content. trace_error is 0 in the
record of every job that wrote no trace.

After a record write error no trace is issued, and responses to traces issued
before it are ignored (section 7).

20.5 Decode counters
--------------------

The six record counters of section 4.9, from DECODE_COUNT to CAPPED_COUNT,
add at the record event, in the same cycle as JOB_COUNT. Once the block is
idle, each of them therefore counts the records written since the last reset
or count_clear that meet its condition, and ITER_COUNT holds the sum of their
iters. After a record write error they stop with the records.

BUSY_CYCLES counts live, in the decoder, for every decode start that decodes
at least one job. Whether a start decodes is known only when its iteration
caps arrive, so the count runs five cycles behind the decode: it adds 1 in
every cycle from t_s + 5 to t_f + 4, where t_s is the decode start and t_f the
later finish cycle of that start. A decode start therefore adds exactly
T(bg, R, k, b) of its job (section 11.1), and a pair adds the larger of the
values of its two jobs, where a job skipped for its deadline counts 0. A start
that ends BANK_INVALID or whose jobs are all skipped adds 0, and a NO_BUFFER
job takes no decode start. Decodes never overlap, so over a run from an idle
block after a reset or count_clear to an idle block, BUSY_CYCLES is the sum of
these values over the decode starts of the run ("Decode timing", section 10).
The host can form that sum from the records, because bg, rows, iters and
stop_pos of a DECODED record give T(bg, R, k, b), and the two records of a
pair carry the paired bit and the same t_start.

A time load during a decode changes the time, and so t_start and t_finish of
the records, but not BUSY_CYCLES, which counts cycles. After such a load
t_finish - t_start of a record can differ from its T, and BUSY_CYCLES still
adds T. After a record write error decodes go on without records, and
BUSY_CYCLES goes on counting them. At 400 MHz it wraps after about 10.7
seconds.

20.6 Host use
-------------

The host must not read a trace before its job's record is in the completion
ring. The record in the ring means that the trace has its write response, and
a record with trace_error means that the area holds no usable trace. A job
that leaves no record, because of a reset or a record write error, may leave
its trace area partly written.

A trace area is 128 bytes at a 128-byte aligned address. It must not overlap a
soft buffer, a ring, an offset image, or the trace area of another job at
another address, because the block's accesses to an overlap come in free
order (section 15). Two jobs may use the same trace area. The later job's
trace is then written after the earlier one's, but it can be written before
the earlier job's record is in the ring, so a host that needs both traces
gives the two jobs different areas, or posts the later job only after it has
read the earlier trace.

The two jobs of a pair write separate traces, each over its own lanes. With
stored jobs on one buffer (section 19.6), each with its own trace area, a
host compares the convergence of two offset tables or termination modes
iteration by iteration on the same received data.

The counters are read one access at a time, so a set of counters read while
jobs run can straddle an event. Read while STATUS.idle is 1, they agree with
the records as section 20.5 states.
