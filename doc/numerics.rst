..
   ============================================================================
   numerics.rst : number formats, rate recovery and decoder arithmetic
   ============================================================================

===================================
Skerryn-LDPC Numerics Specification
===================================

1. Design
=========

The decoder works on 6-bit channel values and 8-bit a-posteriori (APP) values.
Every adder and store in front of a saturation is sized from the bound of its
worst-case sum, so nothing wraps, and saturation happens only where this
specification says so. The arithmetic below is bit-exact. The reference model
and the RTL must agree on every APP word of every iteration. The soft buffer in
DRAM holds each position either as a byte or as a 4-bit code into a table of
levels (section 3.8), and the combine, the APP load and the decode work on
6-bit values in both formats. For every iteration the decoder can also count
the rows with odd parity and the sign flips behind the termination test, and
a job can ask for these counts as its convergence trace (section 7).

A positive value favours bit 0. sat\ :sub:`m`\ (x) clamps x to the range
-m to +m. The operator >>> is an arithmetic shift right (floor division by a
power of two), and >> is the shift right of an unsigned value.

2. Width Budget
===============

The formats and the bounds behind them are listed below. E_MAX is 32,768 in
the product build and 4,096 in the layout build. Both builds use the same
widths.

===========================  =========  ====================================================
Quantity                     Format     Worst-case bound
===========================  =========  ====================================================
input LLR                    s8         -128 to 127 (port)
LLR times scale              s16        -128 x 255 = -32,640
rounded and shifted          s12        (-32,640 + 8) >>> 4 = -2,040
channel and soft value       s6         sat31, so -31 to 31
new sum of a position        s21        E_MAX x 31 = 1,015,808 < 2\ :sup:`20`
old plus new sum             s21        1,015,808 + 31 < 2\ :sup:`20`
combined soft value          s6         sat31(old + new sum), saturated once
stored byte                  s8         combined value sign-extended
stored code (s, q)           u1 + u3    sign and level index 0 to 7
level L_i                    u5         1 to 31
level sum L_{i-1} + L_i + 1  u6         30 + 31 + 1 = 62
threshold T_i                u5         62 >> 1 = 31
APP                          s8         sat127 at every write
V2C = APP - C2V_old          s9         127 + 31 = 158
min1, min2                   u5         min(\|V2C\|, 31)
index of min1                u5         read position 0 to 18
offset o                     u4         0 to 15
weight code v                u4         0 to 15
weight w = v XOR 8           u4         0 to 15 eighths, 0 to 1.875
weighted product w m + 4     u9         15 x 31 + 4 = 469
weighted minimum             u6         469 >> 3 = 58
weighted minimum - o         s7         -15 to 58
C2V magnitude                u5         clamped to 0 to 31
new APP adder V2C + C2V_new  s9         158 + 31 = 189, then sat127
k0 product                   u21        56 x Ncb <= 56 x 25,344 = 1,419,264
circular-buffer position     u15        Ncb <= 66 x 384 = 25,344
===========================  =========  ====================================================

An APP that never saturates would need 11 bits, because column 0 of BG1 has
degree 30 and 31 + 30 x 31 = 961. The APP store is 8 bits wide, so every APP
write saturates to ±127 and the adders in front of it are 9 bits wide.

A weight above 1.0 can raise a minimum of 31 to 58, so the C2V magnitude is
clamped to 31 after the offset is subtracted. The C2V magnitude therefore stays
5 bits wide, and the V2C and the new-APP adder keep the widths above.

3. Rate Recovery and Combining
==============================

3.1 Scaling
-----------

Every input LLR x is scaled with the descriptor's unsigned scale s (16 = 1.0)
and quantized to a channel value:

    v = sat31((x * s + 8) >>> 4)

3.2 Bit deinterleaving
----------------------

The stream carries the interleaved sequence f of 3GPP TS 38.212, "Multiplexing
and channel coding", section 5.4.2.2, in order. With H = E / Qm, the
rate-matched value e(i H + j) is stream value j Qm + i, for i < Qm and j < H.
For Qm = 1 the two sequences are equal. The values for Qm = 2 are an example:
e(0) = f(0), e(1) = f(2), e(H) = f(1).

3.3 Circular buffer
-------------------

With K = 22 Zc and N = 66 Zc for BG1, and K = 10 Zc and N = 50 Zc for BG2,
codeword bit n = 0 to N + 2 Zc - 1 sits in base-graph column n / Zc and lane
n mod Zc. Circular-buffer position p = n - 2 Zc covers columns 2 and up, and
p runs from 0 to Ncb - 1. Columns 0 and 1 are punctured.

The start k0 of the redundancy version follows 3GPP TS 38.212, section
5.4.2.1, Table 5.4.2.1-2, as listed below. Division is floor division.

====  ======================================  ======================================
rv    BG1                                     BG2
====  ======================================  ======================================
0     0                                       0
1     (17 Ncb / (66 Zc)) Zc                   (13 Ncb / (50 Zc)) Zc
2     (33 Ncb / (66 Zc)) Zc                   (25 Ncb / (50 Zc)) Zc
3     (56 Ncb / (66 Zc)) Zc                   (43 Ncb / (50 Zc)) Zc
====  ======================================  ======================================

The quotient is at most 56, so it is found by comparing the product with
multiples of N and no divide operator is used on signals.

3.4 Fillers and walk
--------------------

The F filler bits are codeword bits K' to K - 1, with K' = K - F. They occupy
positions K' - 2 Zc to K - 2 Zc - 1, which lie below Ncb by the validity rules
of the Skerryn-LDPC Interface Specification, section 6.3. The number of
non-filler positions is L = Ncb - F.

Value e(k) lands at position map(k), found by the walk of 3GPP TS 38.212,
section 5.4.2.1: start with j = 0 and k = 0. While k < E, let p = (k0 + j) mod
Ncb. If p is not a filler, map(k) = p and k increases by 1. In every step j
increases by 1. When E > L the walk passes the buffer more than once, so a
position can receive several values from one transmission.

3.5 New sum
-----------

The new sum of a position is the sum of every scaled value that lands there,
at 21 bits:

    new(p) = sum of v(k) over all k < E with map(k) = p

A position is covered when at least one value lands there. Repeated values are
never saturated before they are combined with the old value. For example, old
+31 and three values of -20 give sat31(31 - 60) = -29.

3.6 Combining
-------------

Let old(p) be the position's value in the old soft buffer, or 0 when the old
buffer is taken as zero (new data, rejected header or read error, see the
Skerryn-LDPC Interface Specification, section 10.3). In the byte format the
value is the position's byte, and in the 4-bit format it is the value of the
position's code (section 3.8). The combined value below is loaded into the APP
bank and written back in the job's format:

=========================================  ==========================================
Position                                   Combined value
=========================================  ==========================================
filler                                     +31
any other p < Ncb                          sat31(old(p) + new(p))
=========================================  ==========================================

An uncovered position has new(p) = 0 and keeps its old value, which in the
4-bit format is its old code (section 3.8). A stored job takes new(p) = 0 at
every position (section 3.10).

3.7 APP bank load and active rows
---------------------------------

Column c, lane l of the APP bank is loaded with the value below, sign-extended
to 8 bits, for every column of the graph.

=========================================  ==========================================
Column and lane                            Loaded value
=========================================  ==========================================
l >= Zc                                    0
c = 0 or c = 1                             0
p = (c - 2) Zc + l >= Ncb                  0
otherwise                                  combined value of position p
=========================================  ==========================================

The coverage bitmap has bit c set when column c holds a covered position in
this transmission, or in the old coverage when the old header is usable and
no data beat of the walk had a read error. A stored job covers nothing
itself, so its bitmap is the coverage of the header it reads. With c_max the highest covered column and Kb = 22 for BG1 and 10
for BG2, the active row count is R = min(R_max, max(4, c_max - Kb + 1)),
with R_max = 46 for BG1 and 42 for BG2, and R = 4 when nothing is covered.
Only a header written by the host can cover a column past the graph's last
(column 51 of BG2), and such a header gives R_max.

3.8 Stored form
---------------

A job's sb_format selects how its soft buffer stores a position (Skerryn-LDPC
Interface Specification, section 10.1). The byte format stores the combined
value itself, sign-extended to 8 bits. The 4-bit format stores a code (s, q),
a sign s in bit 3 of the nibble and a level index q in bits 2:0, which stands
for a value of the job's level table L0 = 0 < L1 < ... < L7 <= 31:

    value(s, q) = -L_q when s = 1, and +L_q when s = 0

The code (1, 0) is never written and reads as 0, so the codes give the 15
values 0, ±L1 to ±L7. A nibble 0x8 placed in a buffer by other means reads as
0, and an uncovered position writes it back as (0, 0).

A combined value v is stored as the code of the nearest level, and a value
halfway between two levels is stored as the level further from zero. With
m = \|v\| and the thresholds

    T_i = ceil((L_{i-1} + L_i) / 2), for i = 1 to 7,

the code is:

    q = the number of i in 1 to 7 with m >= T_i

    s = 1 when v < 0 and q > 0, and s = 0 otherwise

Every level lies between its own threshold and the next one,
L_{i-1} < T_i <= L_i < T_{i+1} with T_8 taken as 32, so storing a level gives
back its own code.
A position that a transmission does not cover therefore keeps its code
exactly, and the combine of section 3.6 holds with old(p) taken as the stored
value. The APP bank is loaded with the combined value v, never with its stored
value, so only the next transmission, or a stored job (section 3.10), sees what
the storage loses. A filler is
loaded as +31 and stored as code (0, 7), which reads as +L7, and every later
transmission forces it to +31 again. The nibbles past Ncb are written as 0.

The codes of a few values are worked out below for the level table 2, 4, 7,
11, 16, 22, 31, whose thresholds are 1, 3, 6, 9, 14, 19 and 27.

=======  ===  ===  ============  ======  ============
v        m    q    Code (s, q)   Nibble  Stored value
=======  ===  ===  ============  ======  ============
0        0    0    (0, 0)        0x0     0
+1       1    1    (0, 1)        0x1     +2
-1       1    1    (1, 1)        0x9     -2
+5       5    2    (0, 2)        0x2     +4
+6       6    3    (0, 3)        0x3     +7
+9       9    4    (0, 4)        0x4     +11
-9       9    4    (1, 4)        0xC     -11
-26      26   6    (1, 6)        0xE     -22
+27      27   7    (0, 7)        0x7     +31
-31      31   7    (1, 7)        0xF     -31
=======  ===  ===  ============  ======  ============

The value 9 lies halfway between 7 and 11 and is stored as 11. A table with
L7 below 31 stores every magnitude from T7 to 31 as L7.

3.9 Recommended level table
---------------------------

The host chooses the level table of each job. The table below is the one that
the specification recommends for 4-bit buffers. It is chosen by measurement
at the HARQ accuracy point of the Skerryn-LDPC Verification Plan, section
16.6, where the bit-true model with 4-bit storage must come within 0.3 dB of
the floating-point model with unquantized combining.

==============================  =============================================
Quantity                        Value
==============================  =============================================
recommended level table         L1 to L7 = 1, 2, 3, 6, 10, 17, 31
gap at the HARQ accuracy point  0.10 dB (byte format 0.07 dB), make accuracy
==============================  =============================================

The table was chosen from eight candidates, from uniform spacing to spacings
dense near zero, each run at 500 codeblocks a point and the best three again at
2,000. Tables with L1 = 1 did best, because most stored values of a first
transmission are small at this SNR. The three finalists lay within 0.02 dB of
one another, which is about the resolution of 2,000 codeblocks, and the
uniform table 4, 9, 13, 18, 22, 27, 31 missed the 0.3 dB target at 0.34 dB.

3.10 Stored jobs
----------------

A stored job decodes the buffer that DRAM holds without a transmission
(Skerryn-LDPC Interface Specification, section 19). It is loaded only when its
header is usable, and every position then has new(p) = 0, so the combined
value of section 3.6 is the stored value itself. With b(p) the stored byte of
position p in the byte format, and (s, q) its stored code in the 4-bit format,
the combined value is as listed below.

=========================================  ======================  ======================
Position                                   Byte format             4-bit format
=========================================  ======================  ======================
filler                                     +31                     +31
any other p < Ncb                          sat31(b(p))             value(s, q)
=========================================  ======================  ======================

Every byte that the block writes lies within -31 to +31, so sat31(b(p)) is
the stored byte. The APP bank is loaded with these values by the table of
section 3.7, with columns 0 and 1, lanes at or above Zc and positions at or
above Ncb at 0, and R follows from the header's coverage.

In the byte format the stored byte is the combined value that the writing job
loaded into its APP bank, so a stored job loads exactly the writer's APP bank.
In the 4-bit format the writer loaded the combined value v and stored its code,
so a stored job loads the level that stands for v. For example, with the
recommended levels 1, 2, 3, 6, 10, 17 and 31 (thresholds 1, 2, 3, 5, 8, 14
and 24), a position that combines to +12 is loaded as +12 by the writer and
stored as code (0, 5), which a stored job loads as +10. A filler is loaded as
+31 in both formats, as by the writer, although its 4-bit code reads as +L7.

Combining a stored buffer with no new values and storing the result gives
back the stored buffer. A stored byte within -31 to +31 is its own combined
value, a level is stored as its own code (section 3.8), and a filler is
stored as +31 or as code (0, 7) as before. A stored job that is skipped
therefore meets the rule that a skipped job's buffer is combined and written
back, although it writes nothing.

4. Decoder Update
=================

4.1 Layered schedule
--------------------

An iteration visits the base-graph rows below R in the schedule's row order,
and each row reads its edges in the schedule's read order. The row order, read
order and write order are constant tables generated for each base graph, as
described in the timing document ("Decode timing"). Because the
hazard control stalls every read of a column whose update is still in the
pipeline, the result equals the sequential one: each row sees the APP values
written by every earlier row.

Edge e of a row joins check lane l to APP lane (l + s_e) mod Zc of its column
c_e, where s_e = V_e mod Zc is the shift of 3GPP TS 38.212, section 5.3.2,
Tables 5.3.2-2 and 5.3.2-3, for the set of Zc. The formulas below hold for
every lane l < Zc. Lanes at and above Zc hold 0 and are ignored.

4.2 Check-node update
---------------------

For a row with d edges, numbered 0 to d - 1 in read order, the update is:

1. V2C: q_e = APP[c_e][(l + s_e) mod Zc] - C2V_old(e), at 9 bits.
2. Sign: g_e = 1 when q_e < 0, and G is the XOR of all g_e.
3. Magnitude: m_e = min(\|q_e\|, 31).
4. Minima in read order, from min1 = min2 = 31 and index 0: if m_e < min1,
   then min2 = min1, min1 = m_e and index = e. Otherwise, if m_e < min2, then
   min2 = m_e.
5. C2V: with m = min2 for e = index and m = min1 otherwise, the magnitude is
   min(max(((w_e m + 4) >> 3) - o_e, 0), 31), and its sign is G XOR g_e
   (1 = negative).
6. APP: APP[c_e][(l + s_e) mod Zc] = sat127(q_e + C2V_new(e)).

The compare is strict, so on a tie the earlier edge keeps min1 and min2 takes
the tied value. If every magnitude is 31, index stays 0 and min2 stays 31.

C2V_old(e) is the C2V_new(e) of the same row and edge in the previous
iteration. It is rebuilt from the stored min1, min2, index and signs with the
formula of step 5 and the offset and weight that were applied when that C2V
was written, so it equals the value then written. The offset side store keeps
that whole table entry for every edge. In the first iteration of a job C2V_old
is 0 for every edge.

4.3 Offsets and weights
-----------------------

The offset o_e and the weight w_e of edge e in iteration k come from the entry
(min(k, 20), graph edge ID of e) of the job's offset bank. Iterations past 20
use iteration 20's entries. An entry is 8 bits wide, with the offset in bits
3:0 and the weight code v in bits 7:4. The weight counts eighths and is
w = v XOR 8, so code 0 is a weight of 1.0 and code 8 a weight of 0. The codes
are listed below.

==========  ===========  ==============
Code v      w            Weight
==========  ===========  ==============
0 to 7      8 to 15      1.0 to 1.875
8 to 15     0 to 7       0 to 0.875
==========  ===========  ==============

The product w m is rounded half up to whole LLR steps before the offset is
subtracted. With w = 8 the weighted minimum equals m, so a table whose weight
codes are all 0 gives exactly the update of offset min-sum. A format-0 image
(Skerryn-LDPC Interface Specification, section 8.2) loads every weight code as
0, and an all-zero image of either format gives plain min-sum.

The magnitudes of a few entries are worked out below.

======  ==========  ====  ====  ==========  ========  =========
Entry   w           o     m     w m + 4     Weighted  Magnitude
======  ==========  ====  ====  ==========  ========  =========
0x00    8 (1.0)     0     20    164         20        20
0xE2    6 (0.75)    2     20    124         15        13
0x85    0 (0)       5     31    4           0         0
0x70    15 (1.875)  0     31    469         58        31
0x7F    15 (1.875)  15    20    304         38        23
======  ==========  ====  ====  ==========  ========  =========

4.4 Hard decisions
------------------

The hard decision of codeword bit n = c Zc + l is 1 when APP[c][l] < 0 after
the last APP write of the decode, which is the end of the last iteration run
or, after a layer-level stop, the last write of the stop position (section
5.3). Information bits are columns 0 to Kb - 1, and the
output carries bits 0 to K' - 1. A job marked as a codeblock of a transport
block sends only its share of them (Skerryn-LDPC Interface Specification,
section 18.2).

5. Early Termination
====================

A job with et_enable 1 can end its decode before its cap once a termination
test confirms the hard decisions. The descriptor bit et_layer selects where
the decode may end: with et_layer 0 only at an iteration boundary, with
et_layer 1 after any row. With et_enable 0 the decode runs to its cap, and
et_layer is ignored. Both tests are built from the same per-row condition,
and both are evaluated on the values of section 4, so the model and the RTL
stop at the same row.

5.1 Clean rows
--------------

A visit of a row is clean when, in every lane of the job below Zc:

- the APP signs written by the row have even parity, and
- no written APP sign differs from the sign of the APP value read for the same
  edge in the same row.

The condition covers the job's own lanes only. A job of a pair therefore
judges its rows exactly as it would alone, whatever its partner does.

5.2 Iteration-level termination
-------------------------------

With et_layer 0 the decode stops after iteration k when et_enable is 1,
k >= min_iter and every row of iteration k was clean. If a row of the last
iteration run was not clean, NOT_CONFIRMED is set, whether or not early
termination is enabled. EARLY_TERM is set when the decode stopped on the test
before reaching its cap. This includes an iteration boundary at which the
boundary check after a time load (Skerryn-LDPC Interface Specification,
section 11) also ends the decode, because the test alone would have stopped
it there.

5.3 Layer-level termination
---------------------------

With et_enable 1 and et_layer 1 the decode can stop after any row. A row is
named by its schedule position b, the index 0 to R - 1 of the row in the job's
active schedule, which is the row order of section 4.1 restricted to the rows
below R. The position is not the base-graph row number, because the schedule
does not play the rows in number order. BG1 at R = 4, for example, plays rows
3, 1, 2 and 0, so row 0 is position 3.

A counter of consecutive clean rows is kept in schedule order. It is 0 at
decode start and is updated after the last write of every row:

- a clean row increments it, up to R, where it saturates, and
- a row that is not clean sets it to 0.

The counter runs on across iteration boundaries, so position 0 of iteration
k + 1 follows position R - 1 of iteration k. After the last write of position
b in iteration k the decode stops when the counter is at R and min_iter full
iterations are complete, that is when k > min_iter, or k = min_iter and
b = R - 1. A counter that reaches R before min_iter allows it stays at R while
the rows stay clean, so a stop that min_iter deferred is taken at the first
position allowed. A decode that reaches its cap ends after position R - 1 of
its last iteration as in section 5.2, and the boundary check after a time
load (Skerryn-LDPC Interface Specification, section 11) still acts only at
iteration boundaries.

When the counter is at R, the last R rows visited, which are every active row
once, wrote no sign other than the one they read. No column changed its sign
over that window, so the present hard decisions equal the signs that each of
those rows wrote, and each of them had even parity. Every active check
therefore holds on the present hard decisions. This is the test of section
5.2 on a window that slides by one row, and at an iteration boundary the two
tests agree: the counter is at R after position R - 1 exactly when every row of
that iteration was clean. A decode with et_layer 1 therefore stops at the same
row as with et_layer 0 or earlier.

After a stop after position b of iteration k, no later row writes an APP value
or a hard decision of the job. The APP values and the hard decisions are
those left by the last write of position b, and the iteration count reported
is k.

With et_layer 1 the flags are set as follows:

- EARLY_TERM when the decode stopped on the test before the boundary of its
  cap, that is after iteration k < cap, or after a position b < R - 1 of
  iteration cap. As in section 5.2, this includes a stop after position R - 1
  at a boundary where the boundary check after a time load also ends the
  decode.
- NOT_CONFIRMED when the counter is below R at the end of the decode.

A decode whose counter is at R only at the boundary of its cap ends there
without EARLY_TERM and without NOT_CONFIRMED. The examples below are for a
cap of at least 4 and R = 46.

========  =============================================  ========================
min_iter  Clean rows                                     End
========  =============================================  ========================
1         every row from position 12 of iteration 1      position 11, iteration 2
1         every row from position 0 of iteration 2       position 45, iteration 2
3         every row from position 10 of iteration 2      position 45, iteration 3
2         every row of iteration 1, and every row from   position 0, iteration 3
          position 1 of iteration 2
========  =============================================  ========================

In each example the row before the first clean row listed is not clean. In the
third the counter reaches 46 after position 9 of iteration 3, where min_iter
does not yet allow a stop, and it stays at 46 until position 45. In the fourth
it reaches 46 at the end of iteration 1, too early for min_iter, and falls to
0 at position 0 of iteration 2.

5.4 What the tests confirm
--------------------------

Both tests are sufficient and not necessary. A passing test shows that the
hard decisions satisfy every active check, but a decode can reach a codeword
without passing it. A row that flips two signs in one lane, for example, can
complete a codeword while the row is not clean, so the counter is reset and
the decode goes on. Only the active checks are covered in either mode. The
codeblock CRC decides success.

6. Memory Sizing
================

Each memory is as wide as one access of the pipeline, LANES words at a time,
so the array is never starved. Loads hide behind compute because every
parameter and data set that changes between jobs is resident and
double-buffered. The memories of the product build are listed below. Sizes
are in bits.

=======================  ================  ==========  =============================================
Memory                   Size              Ports       Reason for its width or depth
=======================  ================  ==========  =============================================
APP half banks           4 x 68 x 1,536    1R1W each   one column of LANES/2 x 8 bits a cycle, two
                                                       lower and two upper halves
V2C store                64 x 3,456        1R1W        LANES x 9 bits for each edge in flight
C2V store                46 x 13,056       1           LANES x 34 bits per row
offset side store        316 x 8           1R1W        the entry applied at each edge's last write
offset banks             2 x 1,284 x 64    1 each      8 entries of 8 bits a word, two banks
deinterleave stores      2 x 32,768 x 6    1 per bank  32 values a cycle, two stores
hard-decision buffers    2 x 44 x 192      1R1W        two buffers of 22 columns, split into a
                                                       lower and an upper half along the lanes
soft-buffer read buffer  128 x 256         1R1W        eight 16-beat reads in flight
=======================  ================  ==========  =============================================

The four APP half banks are separate RAMs, two for the lanes below LANES/2
and two for the lanes above. A full job holds one lower and one upper half
bank, and a half job holds one half bank (Skerryn-LDPC Interface
Specification, section 17.2). The two hard-decision buffers are split the same
way, because the RAMs have no write mask. Each half of the lanes has one RAM
of 44 words that holds its half of both buffers.

The compressed C2V word of a lane holds min1, min2 and index (5 bits each) and
19 signs, 34 bits in all.

The trace slots hold one 32-word slot for each side of each hard-decision
buffer, 2 x 2 x 32 words of 32 bits or 4,096 bits in both builds. A slot is
claimed with its buffer and read whole when its job is handed on (section 7).

The offset side store has one entry per BG1 graph edge ID, which also covers
the 197 edges of BG2. Word n of an offset bank holds entries 8n to 8n + 7 of
the format-1 image order, entry i of the word in bits 8i + 7 to 8i. The
(316 + 197) x 20 entries use 82,080 of the 82,176 bits of a bank.

The soft-buffer read buffer keeps its size in both formats. In the 4-bit
format each of its beats holds two walk beats, so the eight bursts in flight
cover 8,192 positions instead of 4,096.

The soft buffers lie in DRAM, and their size and traffic follow from the
format (Skerryn-LDPC Interface Specification, section 10). A buffer spans
1 + ceil(Ncb / 32) beats of 32 bytes in the byte format and 1 + ceil(Ncb / 64)
beats in the 4-bit format. A load with a usable header reads the whole buffer
and writes it back with a pending and a final header, so it reads 1 + D beats
and writes D + 2, where D is the number of data beats. A new-data load only
writes. The figures below are given at the largest Ncb of each build, which is
N of BG1 at ZC_MAX.

=======  ======  ======  ============  ============  ==============  ===========
Build    Ncb     Format  Buffer beats  Buffer bytes  Load beats,     Load bytes
                                                     read + written
=======  ======  ======  ============  ============  ==============  ===========
product  25,344  byte    793           25,376        793 + 794       50,784
product  25,344  4-bit   397           12,704        397 + 398       25,440
layout   2,112   byte    67            2,144         67 + 68         4,320
layout   2,112   4-bit   34            1,088         34 + 35         2,208
=======  ======  ======  ============  ============  ==============  ===========

The walk forms up to one walk beat of 32 positions a cycle in both formats.
The 4-bit format therefore halves the footprint of a buffer and the DRAM
traffic of a load, but not the walk, which takes at least ceil(Ncb / 32)
cycles in both.

7. Convergence Trace
====================

A job that asks for a trace (Skerryn-LDPC Interface Specification, section 20)
gets two counts for every iteration of its decode. Both are built from the
per-row condition of section 5.1, and both are exact, with no saturation.

7.1 Counts
----------

For iteration i of a decode, over the job's own lanes (section 7.2) and the
rows of iteration i whose writes took effect, the counts are:

- unsat(i), the number of (row, lane) pairs whose written APP signs have odd
  parity, which is the parity that the termination test reads,
- flips(i), the number of (edge, lane) pairs whose written APP sign differs
  from the sign of the APP value read for that edge in that row.

The sign of a value is 1 when the value is negative, as for the hard
decisions of section 4.4. In one lane a row of degree d adds at most 1 to
unsat(i) and at most d to flips(i). A row is clean (section 5.1) exactly when
it adds 0 to both counts in every lane of the job.

The counts are taken at the write side, by the iteration of the write. Reads
of an iteration that termination cancels write nothing and count nothing. When
a decode ends after position b of iteration k (section 5.3), unsat(k) and
flips(k) count positions 0 to b only, and iterations 1 to k - 1 count every
active row. In a pair, the rows after a job has stopped write nothing in its
lanes and count nothing for it, while its partner goes on counting its own.

7.2 Own lanes
-------------

The lanes that count for a job follow from where it sits in the decoder, as
listed below, with H = LANES/2. No other lane counts, neither the lanes at and
above Zc of the job's side nor the lanes of a partner.

==========================================  ==================================
Job                                         Lanes counted
==========================================  ==================================
full job (Zc > H)                           0 to Zc - 1, in both sides
half job loaded in the lower side           0 to Zc - 1
half job loaded in the upper side           H to H + Zc - 1
==========================================  ==================================

A half job counts the lanes of the side it was loaded in whether it decodes in
a pair or alone. A half job that decodes alone in the upper side, because
pair_disable is set or because the job next to it has another R, therefore
counts lanes H to H + Zc - 1 (Skerryn-LDPC Design Review, finding C1). These
are the lanes over which section 5.1 judges the job's rows, so a job's counts
are the same in a pair and alone.

7.3 Bounds and widths
---------------------

unsat(i) counts at most one pair per active row and lane, and flips(i) at most
one per edge and lane. The bounds are taken at the largest graph, 46 rows and
316 edges of BG1, which also covers the 42 rows and 197 edges of BG2. Each
side of the decoder counts over H lanes, and a full job adds its two sides.
The bounds are listed below.

====================  ===========  ===================  ===================
Quantity              Bound        Product build        Layout build
====================  ===========  ===================  ===================
unsat of one side     46 H         8,832 (14 bits)      736 (10 bits)
flips of one side     316 H        60,672 (16 bits)     5,056 (13 bits)
unsat(i) of a job     46 LANES     17,664 (15 bits)     1,472 (11 bits)
flips(i) of a job     316 LANES    121,344 (17 bits)    10,112 (14 bits)
====================  ===========  ===================  ===================

The per-side sums are sized from the side bounds, which are SIDE_UNSAT_MAX and
SIDE_FLIPS_MAX of the package sk_pkg. The fields of a trace word are 15 and 17
bits wide in both builds, from the job bounds of the product build, which lie
below 2\ :sup:`15` and 2\ :sup:`17`.

7.4 Trace words
---------------

Word i - 1 of the trace holds iteration i:

    word(i - 1) = flips(i) x 2^15 + unsat(i)

so flips(i) is in bits 31:15 and unsat(i) in bits 14:0. A decode that ends
in iteration k has words 0 to k - 1, and words k to 31 are 0. Every word of a
job that is not DECODED is 0, including a job of a pair that was skipped for
its deadline while its partner decodes. A word of an iteration that ran is 0
when every row of it, or every row through the stop position, was clean, and
the record's iters tells it from a word of an iteration that did not run.

For example, flips(2) = 1,234 and unsat(2) = 56 give word 1 =
1,234 x 32,768 + 56 = 40,435,768, which is 0x02690038.

7.5 NOT_CONFIRMED
-----------------

For a DECODED job with et_layer 0 or et_enable 0, NOT_CONFIRMED is 0 exactly
when word iters - 1 of its trace is 0. The iteration-level test of section 5.2
asks that every row of the last iteration run was clean over the job's own
lanes, which by section 7.1 is unsat and flips of that iteration both 0.

The same holds with et_enable 1 and et_layer 1. A decode that stops on the
test after position b of iteration k has the counter of section 5.3 at R, so
its last R rows were clean, and they include positions 0 to b of iteration
k, which are all that word k - 1 counts. Every other end is at an iteration
boundary, where the counter is at R exactly when every row of the last
iteration was clean.
