..
   ============================================================================
   timing.rst : decode pipeline, decode time and schedule tables
   ============================================================================

=============
Decode timing
=============

The decoder finishes every job on a cycle that depends only on the base graph,
the active row count R and the number of iterations run. The lifting size does
not enter. A decode starts only when it holds everything it needs, and nothing
stalls it once started, so its timeline is fixed by the pipeline rules below
and by the constant schedule that the layer scheduler plays.

1 Decode pipeline
=================

One edge is read per cycle. A read fetches an APP column, rotates it, subtracts
the old C2V and updates the row's minima. After a row's last read, the write
side emits one edge a cycle in the row's write order and writes the new APP
column. The reads of the next row overlap the writes of this one.

The pipeline constants are listed in the following table.

============= ===== ============================================================
Constant      Value Meaning
============= ===== ============================================================
D             9     Loop depth: cycles from the read of a column to its earliest
                    re-read, when it is its row's last read and first write
Write delay   8     Cycles from a row's last read to its first write
T_START       8     Cycles from decode start to the first read of iteration 1
============= ===== ============================================================

1.1 Pipeline rules
------------------

Cycle numbers are counted from the decode start cycle t_s, the cycle in which
the decode control accepts the job with its APP bank, a hard-decision buffer
and its offset bank in hand. The pipeline obeys these rules:

1. Reads issue in schedule order, at most one per cycle. The schedule is the
   row order restricted to rows below R, each row in its own read order.
2. Iteration k (counted from 1) issues its first read exactly at its
   iteration start S_k = T_START + (k - 1) × P(bg, R).
3. A read of column c sets a busy bit for c, and the write of c at cycle w
   clears it. A read of c can issue at cycle w + 1 at the earliest. A busy
   column holds the read side, because reads are never reordered.
4. A row of degree d whose last read issues at cycle t_last writes its edges
   in its write order at cycles t_last + 8 + i, for i = 0 to d - 1.
5. The write windows of consecutive rows never overlap, so a row's last read
   waits until t_last(previous row) + d(previous row). This also holds between
   the last row of one iteration and the first row of the next.

Column 0 and column 1 of BG1 are read by 30 and 28 of its 46 rows, so every
cycle added to D would cost roughly that many cycles of each BG1 iteration.

The per-edge weights (Skerryn-LDPC Numerics Specification, section 4.3) change
none of these constants, nor P, T_TAIL or the schedule tables. The weighted
magnitude is formed inside the existing stages. The edge that is its row's
last read and first write sets D, and its C2V magnitude always comes from
min1 as it stood before that edge's own update, so its weighted value is
formed in the minimum stage beside the compare. For the other edges the
weighting never decreases with the minimum, so their weighted candidates are
formed early and the compare selects among them. The read side forms the
weighted old C2V magnitude a stage before the APP word arrives, so the V2C
stage still only subtracts.

2 Decode time
=============

A decode of I iterations ends in its finish cycle t_s + T(bg, R, I), with

   T(bg, R, I) = T_START + I × P(bg, R) + T_TAIL(bg, R)

The terms are defined as follows:

- Decode start is cycle t_s.
- The iteration start S_k is the cycle of the first read of iteration k.
- P(bg, R) is the smallest period for which every iteration replays the first
  one exactly, every read and write at the same offset from its own iteration
  start, with the pipeline state at every iteration start from the second on
  the same. Every scoreboard stall and every wait at an iteration boundary is
  included.
- T_TAIL(bg, R) is chosen so that the decode ends (finish cycle) in the cycle
  after the last write of the last iteration run.

The same formula holds whether the decode runs to its cap or ends early,
because a decode can only end at an iteration boundary. The reads of iteration
k + 1 that issue before the decision for iteration k is known are speculative.
If the decode ends at that boundary they change no state, and the busy bits they
set are cleared at the end of the decode.

3 Iteration cap and skip
========================

The time value tau = time(t_s) is sampled at decode start. The cap is the
largest I not above max_iter with tau + T(bg, R, I) ≤ deadline. If I = min_iter
does not fit, the job is skipped with status DEADLINE_SKIP. It is not decoded,
but its soft buffer is still combined and written back, and it sends no output
packet. The CAPPED flag is set when the cap is below max_iter.

4 Early termination
===================

With early termination enabled, the boundary after iteration k with
k ≥ min_iter ends the decode if every row of iteration k had even parity of
its written APP signs and no written APP sign differed from the sign of the
APP value read for that edge in that row. The decision for iteration k is known
no later than the cycle of its last write. The first write of iteration k + 1
comes later, which the write-port rule guarantees. A decode that ends after k
iterations, by termination or by its cap, ends at t_s + T(bg, R, k). If the
last iteration run does not pass the test, the NOT_CONFIRMED flag is set. The
test is sufficient and not necessary, and the CRC decides success.

5 Time load during a decode
===========================

The frame timer can load the time counter while a decode runs. If it was
loaded after t_s, the decode continues past the boundary after iteration k
(k below the cap) only if time(t_s + T(bg, R, k) - 2) + 2 + P(bg, R) ≤ deadline.
Otherwise it ends at that boundary. The LATE flag is set when the time value in
the finish cycle is past the deadline, which can only happen after such a load.
The finish time reported is the time value in the finish cycle.

6 Schedule
==========

Each base graph has one row order, and every row has one read order and one
write order of its edges. With R active rows the layer scheduler plays the
same row order with rows R and above removed. Rows 0 to 3 are always active.
Every row keeps its read and write order, and the read position of an edge is
the index that the check-node array records for min1.

The schedule was found by a seeded search over the row order. For each order,
every row writes its edges earliest deadline first, by the cycle of the next
read of each column, and reads its columns in the order in which they become
free. The search minimises P(BG1, 46) and then P(BG2, 42). It is reproducible
and takes a few minutes, so its output is committed and the test flow only
re-simulates the committed tables cycle by cycle.

6.1 Schedule tables
-------------------

The tables are the package sk_sched_pkg, generated with its search and never
edited by hand. Every table is a packed constant indexed by graph first
(0 = BG1, 1 = BG2). Tables of R are indexed by R itself and hold zero outside
4 to the graph's row count. The constants are listed in the following table.

================================== =============== =====================================================
Constant                           Index           Content
================================== =============== =====================================================
BG_ROWS, BG_COLS, BG_EDGES, KB     bg              Rows, columns, edges and information columns
ROW_ORDER                          bg, position    Row at each schedule position
ROW_DEG                            bg, row         Row degree
ROW_FIRST_EDGE                     bg, row         Graph edge id of the row's first edge in standard order
ROW_SLOT                           bg, row         First schedule slot of the row
SLOT_COL                           bg, slot        Column read in the slot
SLOT_EDGE                          bg, slot        Graph edge id read in the slot
SLOT_ROW                           bg, slot        Row of the slot
SLOT_POS                           bg, slot        Read position of the slot in its row
SLOT_FIRST, SLOT_LAST              bg, slot        First and last read of a row
SLOT_WRITE_POS                     bg, slot        Read position written by write i of the row, where
                                                   slot = ROW_SLOT[row] + i
EDGE_COL                           bg, edge        Column of a graph edge
EDGE_READ_POS                      bg, edge        Read position of a graph edge in its row
EDGE_SHIFT                         bg, set, edge   Shift coefficient V of the edge for lifting-size set
                                                   0 to 7
NEXT_POS                           bg, R, position Next active schedule position, or END_POS (63) after
                                                   the last active row
FIRST_POS                          bg, R           First active schedule position
P_TABLE                            bg, R           P(bg, R)
T_TAIL_TABLE                       bg, R           T_TAIL(bg, R)
ZC_LIST                            size            The 51 lifting sizes in ascending order
ZC_SET, ZC_A, ZC_J                 size            Set index, a and j with Zc = a × 2^j
T_START, WRITE_DELAY, LOOP_DEPTH   none            8, 8 and 9
================================== =============== =====================================================

Graph edge ids number the edges of a base graph row by row, and by column
within a row (0 to 315 for BG1, 0 to 196 for BG2). The base graphs and shift
coefficients are those of 3GPP TS 38.212 Tables 5.3.2-2 and 5.3.2-3, and the
lifting sizes those of Table 5.3.2-1.

7 Pairs
=======

Two half jobs that start together as a pair (Skerryn-LDPC Interface
Specification, section 17) share the pipeline of section 1 and one schedule
from the same decode start t_s. They have the same bg and R, and the formula
of section 2 applies to each of them unchanged. Each job has its own iteration
count k, set by its own cap, termination test and boundary checks, and
finishes exactly at t_s + T(bg, R, k). The deadline scheduler computes both
caps within T_START, so T_START does not change.

The termination test of section 4 and the boundary check of section 5 are
made for each job over its own lanes, against its own min_iter, cap and
deadline. When a job stops at the boundary after its iteration k, its APP
and hard-decision writes are masked from the first write of iteration k + 1
on. The reads, the scoreboard and the rotation registers go on for the other
job as in a single decode, so the other job's timeline does not change. A job
skipped at decode start has every write masked.

The decode of the pair ends with the later finish, at t_s + T(bg, R, k) for
the larger of the two counts. The next decode start follows that cycle as it
follows a single decode. For example, a BG1 pair at R = 46 whose first job is
capped at 2 iterations and whose second job runs 32 iterations finishes as
listed below.

===================  ==========  ==================
Job                  Iterations  Finish cycle
===================  ==========  ==================
first                2           t_s + 742
second               32          t_s + 11,572
decode of the pair   32          t_s + 11,572
===================  ==========  ==================

8 Period and tail tables
========================

With the committed schedule a full BG1 iteration takes P(BG1, 46) = 361 cycles
for 316 edges (1.142 cycles per edge), within the specification's budget
of 363 cycles. A full BG2 iteration takes P(BG2, 42) = 243 cycles for 197 edges.
A back-to-back BG1 decode of 8 iterations at R = 46 therefore takes
T(BG1, 46, 8) = 2908 cycles.

P and T_TAIL for every active row count are listed in the following table.
BG2 has no entries above R = 42.

==== ============ ================= ============ =================
R    P(BG1, R)    T_TAIL(BG1, R)    P(BG2, R)    T_TAIL(BG2, R)
==== ============ ================= ============ =================
4    98           7                 89           2
5    98           10                91           2
6    117          8                 94           7
7    120          8                 103          7
8    130          12                105          7
9    140          12                112          4
10   150          12                122          4
11   168          12                133          4
12   174          12                142          4
13   184          12                146          4
14   203          4                 149          4
15   203          4                 159          4
16   213          4                 164          4
17   218          4                 175          5
18   223          10                182          5
19   226          10                185          5
20   232          10                195          5
21   236          10                202          5
22   255          5                 203          5
23   268          5                 210          5
24   268          5                 212          5
25   269          5                 212          5
26   276          6                 212          5
27   278          6                 212          5
28   285          6                 215          5
29   288          9                 218          7
30   298          9                 219          7
31   299          9                 219          7
32   301          9                 220          7
33   307          9                 220          7
34   313          9                 225          7
35   321          9                 227          7
36   323          12                231          7
37   331          12                232          7
38   340          12                232          10
39   348          12                234          10
40   349          12                243          10
41   358          12                243          10
42   359          12                243          10
43   359          12
44   360          12
45   361          12
46   361          12
==== ============ ================= ============ =================
