..
   ============================================================================
   timing.rst : decode pipeline, decode time and schedule tables
   ============================================================================

=============
Decode timing
=============

The decoder finishes every job on a cycle that depends only on the base graph,
the active row count R and the number of iterations run, or with layer-level
termination the number of rows run. The lifting size does not enter. A decode
starts only when it holds everything it needs, and nothing stalls it once
started, so its timeline is fixed by the pipeline rules below and by the
constant schedule that the layer scheduler plays.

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

With et_layer 0 the same formula holds whether the decode runs to its cap or
ends early, because the decode can then only end at an iteration boundary.
Section 4.1 extends it to an end after any row. The reads of iteration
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

A stored job (Skerryn-LDPC Interface Specification, section 19) decodes on the
same timeline as a stream job, because its loaded APP bank is all that its
decode needs. When it is skipped it writes nothing, since its buffer combined
with no new values is the buffer it read. A stored job that ends NO_BUFFER
takes no decode start and does not delay the next one beyond the end of the
previous decode.

4 Early termination
===================

With early termination enabled and et_layer 0, the boundary after iteration k
with k ≥ min_iter ends the decode if every row of iteration k had even parity
of its written APP signs and no written APP sign differed from the sign of the
APP value read for that edge in that row. The decision for iteration k is known
no later than the cycle of its last write. The first write of iteration k + 1
comes later, which the write-port rule guarantees. A decode that ends after k
iterations, by termination or by its cap, ends at t_s + T(bg, R, k). If the
last iteration run does not pass the test, the NOT_CONFIRMED flag is set. The
test is sufficient and not necessary, and the CRC decides success.

4.1 Layer-level termination
---------------------------

With et_enable and et_layer both set, termination acts at row boundaries. The
decode can end after any row of the schedule, and its finish cycle is the
published T(bg, R, k, b) given below. With et_layer 0 termination acts only at
iteration boundaries, as the requirements' invariant states, and the rest of
this document applies word for word.

A row is identified by its position b in the active schedule, which is the row
order of section 6 with rows R and above removed, counted from 0 to R - 1. The
position is not the base-graph row number. BG1 at R = 4, for example, plays
rows 3, 1, 2 and 0 at positions 0 to 3.

A row is clean when it meets the per-row condition of section 4. A counter of
consecutive clean rows runs in schedule order across iteration boundaries. It
starts at 0 at decode start, returns to 0 on a row that is not clean and
saturates at R (Skerryn-LDPC Numerics Specification, section 5). The decode
ends after position b of iteration k when, after that row's last write, the
counter is at R and min_iter full iterations are complete (k > min_iter, or
k = min_iter and b = R - 1). A stop that min_iter defers is therefore taken at
the first position allowed. A decode that reaches its cap ends at the cap's
boundary, and the boundary check of section 5 stays at iteration boundaries and
is unchanged. NOT_CONFIRMED is set when the counter is below R at the end. Like
the test of section 4, this test is sufficient and not necessary.

The decision for position b is known no later than the cycle of its last
write, and rule 5 puts the next row's first write at least a cycle later. After
a stop the job's APP and hard-decision writes are suppressed from the next
row's first write on. Reads, C2V and side-store writes of later rows that were
already issued are speculative and change no state that a later read of the
job uses. The busy bits they set are cleared at the end of the decode.

With W(bg, R, b) the offset from S_k of the last write of position b, a decode
that ends after position b of iteration k ends in its finish cycle
t_s + T(bg, R, k, b), with

   T(bg, R, k, b) = T_START + (k - 1) × P(bg, R) + W(bg, R, b) + 1

W is the same in every iteration, the first included, because every iteration
replays the first one (section 2). For the last position
W(bg, R, R - 1) = P(bg, R) + T_TAIL(bg, R) - 1, so T(bg, R, k, R - 1) equals
T(bg, R, k) of section 2, and an end at an iteration boundary finishes exactly
as with et_layer 0. The completion record reports k as iters and b as the stop
position, which is R - 1 for every end at an iteration boundary (Skerryn-LDPC
Interface Specification). Section 9 lists W for both graphs and every R.

For BG1 at R = 4 (P = 98) the finish cycles are listed in the following table.

========  =====  ==============  ===============
Position  Row    W(BG1, 4, b)    T(BG1, 4, k, b)
========  =====  ==============  ===============
0         3      44              98k - 45
1         1      64              98k - 25
2         2      84              98k - 5
3         0      104             98k + 15
========  =====  ==============  ===============

At R = 46, W(BG1, 46, 0) = 18, so a stop after position 0 of iteration 2
finishes at t_s + 8 + 361 + 18 + 1 = t_s + 388, a cycle that no iteration count
gives.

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
W_LAST                             bg, R, b        W(bg, R, b) at active position b, zero from b = R
ZC_LIST                            size            The 51 lifting sizes in ascending order
ZC_SET, ZC_A, ZC_J                 size            Set index, a and j with Zc = a × 2^j
T_START, WRITE_DELAY, LOOP_DEPTH   none            8, 8 and 9
================================== =============== =====================================================

The row order of each graph (ROW_ORDER) is listed in the following table.
Each line gives the rows at schedule positions Position + 0 to Position + 9.

=====  ========  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
Graph  Position  +0   +1   +2   +3   +4   +5   +6   +7   +8   +9
=====  ========  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
BG1    0          13   18   20   10   14   23   34   41   32   37
BG1    10         42   27   44   33   36   39   22   16   15    7
BG1    20          9    8    4   12    3    1    2    0   11    6
BG1    30          5   19   17   45   40   31   30   29   24   21
BG1    40         26   43   38   25   28   35
BG2    0          37   28   27   16   25   22   34   38   33    8
BG2    10          1   13   30   19   26    4    3   10   40   35
BG2    20         29    7    0   21   12   39   41   36   14   32
BG2    30          9   11   17   18   20   23   24   15   31    6
BG2    40          2    5
=====  ========  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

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

With et_layer set, each job keeps its own clean-row counter over its own lanes
and stops at its own position b (section 4.1). Its writes are masked from the
next row's first write on, and it finishes exactly at t_s + T(bg, R, k, b).

The decode of the pair ends with the later of the two finish cycles, which
with et_layer 0 is t_s + T(bg, R, k) for the larger of the two counts. The
next decode start follows that cycle as it follows a single decode. For example, a BG1 pair at R = 46 whose first job is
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

9 Last-write offset tables
==========================

The offsets W(bg, R, b) of section 4.1 are listed below for both graphs and
every active row count. They are the table W_LAST of the package sk_sched_pkg
(section 6.1). Each line holds ten positions, starting from the position b in
its second column, so W(BG1, 46, 23) is the fourth value in the line of R = 46
that starts at b = 20. The last value for every R is
P(bg, R) + T_TAIL(bg, R) - 1.

W(BG1, R, b) is listed in the following table.

====  ====  =================================================
R     b     W(BG1, R, b) to W(BG1, R, b + 9)
====  ====  =================================================
4     0     44   64   84   104
5     0     12   47   67   87   107
6     0     12   47   67   87   107  124
7     0     12   47   67   87   107  119  127
8     0     20   26   61   81   101  121  133  141
9     0     20   33   36   71   91   111  131  143  151
10    0     20   32   43   46   81   101  121  141  153  161
11    0     20   38   50   61   64   99   119  139  159  171
11    10    179
12    0     20   38   50   61   64   99   119  139  159  167
12    10    177  185
13    0     20   38   50   61   64   78   109  129  149  169
13    10    177  187  195
14    0     18   31   49   61   72   75   89   120  140  160
14    10    180  188  198  206
15    0     18   31   38   49   61   72   75   89   120  140
15    10    160  180  188  198  206
16    0     18   31   38   49   59   71   82   85   99   130
16    10    150  170  190  198  208  216
17    0     18   31   38   44   54   64   76   87   90   104
17    10    135  155  175  195  203  213  221
18    0     18   31   38   44   54   64   76   87   90   104
18    10    135  155  175  195  203  213  221  232
19    0     18   24   34   41   47   57   67   79   90   93
19    10    107  138  158  178  198  206  216  224  235
20    0     18   24   34   41   47   57   67   79   90   93
20    10    107  138  158  178  198  206  216  224  232  241
21    0     18   24   30   38   45   51   61   71   83   94
21    10    97   111  142  162  182  202  210  220  228  236
21    20    245
22    0     18   24   30   38   45   51   61   71   83   94
22    10    97   111  142  162  182  202  210  220  228  236
22    20    245  259
23    0     18   24   30   38   45   57   64   74   84   96
23    10    107  110  124  155  175  195  215  223  233  241
23    20    249  258  272
24    0     18   24   30   38   45   50   57   64   74   84
24    10    96   107  110  124  155  175  195  215  223  233
24    20    241  249  258  272
25    0     18   24   30   38   45   50   57   64   74   84
25    10    96   107  110  124  155  175  195  215  223  233
25    20    241  249  258  267  273
26    0     18   24   30   38   45   50   57   64   74   84
26    10    96   107  110  124  155  175  195  215  223  233
26    20    241  249  258  267  273  281
27    0     18   24   30   38   45   50   57   64   74   84
27    10    96   107  110  124  155  175  195  215  223  233
27    20    241  249  258  267  273  278  283
28    0     18   24   30   38   45   50   58   64   71   81
28    10    91   103  114  117  131  162  182  202  222  230
28    20    240  248  256  265  274  280  285  290
29    0     18   24   30   38   45   50   58   64   71   81
29    10    91   103  114  117  131  162  182  202  222  230
29    20    240  248  256  265  274  280  285  290  296
30    0     18   24   30   38   45   50   58   64   71   81
30    10    91   103  114  117  131  162  182  202  222  230
30    20    240  248  256  265  277  284  290  295  300  306
31    0     18   24   30   38   45   50   58   64   71   81
31    10    91   103  114  117  131  162  182  202  222  230
31    20    240  248  256  265  273  278  285  291  296  301
31    30    307
32    0     18   24   30   38   45   50   58   64   71   81
32    10    91   103  114  117  131  162  182  202  222  230
32    20    240  248  256  265  270  275  280  287  293  298
32    30    303  309
33    0     18   24   30   38   45   50   56   60   70   77
33    10    87   97   109  120  123  137  168  188  208  228
33    20    236  246  254  262  271  276  281  286  293  299
33    30    304  309  315
34    0     18   24   30   38   45   50   56   60   70   75
34    10    83   93   103  115  126  129  143  174  194  214
34    20    234  242  252  260  268  277  282  287  292  299
34    30    305  310  315  321
35    0     18   24   30   38   45   50   55   64   68   78
35    10    83   91   101  111  123  134  137  151  182  202
35    20    222  242  250  260  268  276  285  290  295  300
35    30    307  313  318  323  329
36    0     18   24   30   38   45   50   55   64   68   78
36    10    83   91   101  111  123  134  137  151  182  202
36    20    222  242  250  260  268  276  285  290  295  300
36    30    307  313  318  323  329  334
37    0     18   24   30   38   45   50   55   64   68   78
37    10    83   92   99   109  119  131  142  145  159  190
37    20    210  230  250  258  268  276  284  293  298  303
37    30    308  315  321  326  331  337  342
38    0     18   24   30   38   45   50   55   64   68   77
38    10    87   92   101  108  118  128  140  151  154  168
38    20    199  219  239  259  267  277  285  293  302  307
38    30    312  317  324  330  335  340  346  351
39    0     18   24   30   38   45   50   55   64   68   77
39    10    87   92   101  108  118  128  140  151  154  168
39    20    199  219  239  259  267  277  285  293  302  307
39    30    312  317  324  330  335  344  349  354  359
40    0     18   24   30   38   45   50   55   64   68   77
40    10    87   92   97   102  109  119  129  141  152  155
40    20    169  200  220  240  260  268  278  286  294  303
40    30    308  313  318  325  331  336  345  350  355  360
41    0     18   24   30   38   45   50   55   64   68   77
41    10    87   92   97   102  109  119  129  141  152  155
41    20    169  200  220  240  260  268  278  286  294  303
41    30    311  317  322  327  334  340  345  354  359  364
41    40    369
42    0     18   24   30   38   45   50   55   60   65   69
42    10    78   88   93   98   103  110  120  130  142  153
42    20    156  170  201  221  241  261  269  279  287  295
42    30    304  312  318  323  328  335  341  346  355  360
42    40    365  370
43    0     18   24   30   38   45   50   55   60   65   69
43    10    74   78   88   93   98   103  110  120  130  142
43    20    153  156  170  201  221  241  261  269  279  287
43    30    295  304  312  318  323  328  335  341  346  355
43    40    360  365  370
44    0     18   24   30   38   45   50   55   60   65   69
44    10    74   78   88   93   98   103  110  120  130  142
44    20    153  156  170  201  221  241  261  269  279  287
44    30    295  304  312  318  323  328  335  341  346  351
44    40    356  361  366  371
45    0     18   24   30   38   45   50   55   60   65   69
45    10    74   78   84   89   94   99   104  111  121  131
45    20    143  154  157  171  202  222  242  262  270  280
45    30    288  296  305  313  319  324  329  336  342  347
45    40    352  357  362  367  372
46    0     18   24   30   38   45   50   55   60   65   69
46    10    74   78   84   89   94   99   104  111  121  131
46    20    143  154  157  171  202  222  242  262  270  280
46    30    288  296  305  309  313  319  324  329  336  342
46    40    347  352  357  362  367  372
====  ====  =================================================

W(BG2, R, b) is listed in the following table.

====  ====  =================================================
R     b     W(BG2, R, b) to W(BG2, R, b + 9)
====  ====  =================================================
4     0     26   51   72   90
5     0     26   37   53   74   92
6     0     26   37   53   74   92   100
7     0     26   37   53   74   90   101  109
8     0     26   37   53   64   76   92   103  111
9     0     14   30   41   57   68   80   96   107  115
10    0     14   30   41   57   68   80   95   106  117  125
11    0     14   30   41   57   63   79   91   106  117  128
11    10    136
12    0     14   30   41   57   63   79   91   106  111  126
12    10    137  145
13    0     14   30   41   57   63   79   91   99   110  115
13    10    130  141  149
14    0     14   30   35   44   60   66   82   94   102  113
14    10    118  133  144  152
15    0     14   30   35   44   60   66   82   94   102  113
15    10    123  128  143  154  162
16    0     14   30   35   44   60   66   82   94   102  113
16    10    123  128  136  148  159  167
17    0     16   26   42   47   56   72   78   94   106  114
17    10    125  135  140  148  160  171  179
18    0     16   26   42   47   56   72   78   94   106  114
18    10    125  135  140  145  155  167  178  186
19    0     16   26   42   47   56   72   78   94   106  114
19    10    125  135  140  145  149  158  170  181  189
20    0     16   26   42   47   56   66   82   88   104  116
20    10    124  135  145  150  155  159  168  180  191  199
21    0     16   26   42   47   56   66   82   88   104  116
21    10    124  135  145  150  155  159  164  175  187  198
21    20    206
22    0     16   26   42   47   56   66   82   88   104  116
22    10    121  125  136  146  151  156  160  165  176  188
22    20    199  207
23    0     16   23   33   49   54   63   73   89   95   111
23    10    123  128  132  143  153  158  163  167  172  183
23    20    195  206  214
24    0     16   23   33   49   54   63   73   89   95   111
24    10    123  128  132  143  153  158  163  167  172  176
24    20    185  197  208  216
25    0     16   23   33   49   54   63   73   89   95   111
25    10    123  128  132  143  153  158  163  167  172  176
25    20    181  185  197  208  216
26    0     16   19   23   33   49   54   63   73   89   95
26    10    111  123  128  132  143  153  158  163  167  172
26    20    176  181  185  197  208  216
27    0     16   19   23   33   49   54   63   69   73   89
27    10    95   111  123  128  132  143  153  158  163  167
27    20    172  176  181  185  197  208  216
28    0     12   19   22   26   36   52   57   66   72   76
28    10    92   98   114  126  131  135  146  156  161  166
28    20    170  175  179  184  188  200  211  219
29    0     14   17   24   27   31   41   57   62   71   77
29    10    81   97   103  119  131  136  140  151  161  166
29    20    171  175  180  184  189  193  205  216  224
30    0     14   17   24   27   31   41   57   62   71   77
30    10    81   97   103  111  120  132  137  141  152  162
30    20    167  172  176  181  185  190  194  206  217  225
31    0     14   17   24   27   31   41   57   62   67   71
31    10    77   81   97   103  111  120  132  137  141  152
31    20    162  167  172  176  181  185  190  194  206  217
31    30    225
32    0     14   17   24   27   31   41   57   62   67   71
32    10    77   81   97   103  111  120  132  137  141  152
32    20    162  167  172  176  181  185  190  194  198  207
32    30    218  226
33    0     14   17   24   27   31   41   57   62   67   71
33    10    77   81   97   103  111  120  132  137  141  152
33    20    156  162  167  172  176  181  185  190  194  198
33    30    207  218  226
34    0     14   17   24   27   31   42   46   62   67   72
34    10    76   82   86   102  108  116  125  137  142  146
34    20    157  161  167  172  177  181  186  190  195  199
34    30    203  212  223  231
35    0     14   17   24   27   31   37   42   48   64   69
35    10    74   78   84   88   104  110  118  127  139  144
35    20    148  159  163  169  174  179  183  188  192  197
35    30    201  205  214  225  233
36    0     14   17   24   27   31   37   42   48   64   69
36    10    74   78   84   88   104  110  118  121  131  143
36    20    148  152  163  167  173  178  183  187  192  196
36    30    201  205  209  218  229  237
37    0     14   17   24   27   31   37   42   48   64   69
37    10    74   78   84   88   104  110  118  121  131  143
37    20    148  152  158  164  168  174  179  184  188  193
37    30    197  202  206  210  219  230  238
38    0     12   17   20   27   30   34   40   45   51   67
38    10    72   77   81   87   91   107  113  121  124  134
38    20    146  151  155  161  167  171  177  182  187  191
38    30    196  200  205  209  213  222  233  241
39    0     12   17   20   27   30   34   40   44   48   53
39    10    69   74   79   83   89   93   109  115  123  126
39    20    136  148  153  157  163  169  173  179  184  189
39    30    193  198  202  207  211  215  224  235  243
40    0     12   17   20   27   30   34   40   44   48   53
40    10    69   74   79   83   89   93   109  115  123  126
40    20    136  148  153  157  162  172  178  182  188  193
40    30    198  202  207  211  216  220  224  233  244  252
41    0     12   17   20   27   30   34   40   44   48   53
41    10    69   74   79   83   89   93   109  115  119  123
41    20    126  136  148  153  157  162  172  178  182  188
41    30    193  198  202  207  211  216  220  224  233  244
41    40    252
42    0     12   17   20   27   30   34   40   44   48   53
42    10    69   74   79   83   89   93   109  115  119  123
42    20    126  136  148  153  157  162  167  172  178  182
42    30    188  193  198  202  207  211  216  220  224  233
42    40    244  252
====  ====  =================================================

10 Convergence trace
====================

The check-node array counts the parity and flip bits of the job's own lanes
(Skerryn-LDPC Numerics Specification, section 7) in four pipelined adder
trees, a parity tree and a flip tree for each side. A row's last write brings
a flip vector and the row's parity vector in the same cycle, and every other
write brings a flip vector only, so each tree takes at most one vector a
cycle. The trees sit beside the write side and feed nothing back into the
decode. D, T_START, P, T_TAIL and W are unchanged, and so is every finish
cycle, whether or not the job is traced.

10.1 Trace latency
------------------

A statistics unit in the decoder sums the counts of each side over the
current iteration. After every row whose writes took effect it writes the
running word of that iteration into the job's trace slot, so a layer-level
stop after position b leaves the word through position b in the slot. The
latency of that path is listed in the following table.

================= ===== ============================================================
Constant          Value Meaning
================= ===== ============================================================
Λ (TRACE_LATENCY) 5     Cycles from a row's last APP write to its word in the trace
                        slot
================= ===== ============================================================

A row whose last APP write is in cycle w has the word of its iteration,
counted through that row, in the slot from cycle w + Λ. The last write of a
decode that finishes in cycle t_f is in cycle t_f - 1, so the last word of
the decode is in the slot from cycle t_f - 1 + Λ. Λ is the constant
TRACE_LATENCY of the package sk_pkg and follows the built pipeline.

10.2 Read window
----------------

The output stage reads a job's 32 words from its slot in the cycle in which
it hands the job on to the record writer. For a DECODED job with the trace bit
that cycle comes no earlier than t_f + Λ (Skerryn-LDPC Interface
Specification, section 20.3). Words past the job's iteration count, and every
word of a job that is not DECODED, are given as 0 and not taken from the slot.

A slot belongs to one side of a hard-decision buffer and is claimed with the
buffer at a decode start. The buffer is freed no earlier than the hand-off of
the last job of its start that sends a packet (Skerryn-LDPC Interface
Specification, section 17.5), so the slot's next job starts no earlier than
the cycle of the read. Counted from that job's decode start, its writes reach
the slot as listed below, with the smallest values over the tables of
sections 8 and 9.

============================  ===========================  ===================
Event of the next job         Cycles after its start       Smallest
============================  ===========================  ===================
first write into the slot     T_START + W(bg, R, 0) + Λ    8 + 12 + Λ = 20 + Λ
word 0 complete               T_START + W(bg, R, R - 1)    8 + 90 + Λ = 98 + Λ
                              + Λ
============================  ===========================  ===================

W(bg, R, 0) is smallest, 12, for BG1 at R = 5 to 7 and for BG2 at R = 28 and
38 to 42. W(bg, R, R - 1) = P(bg, R) + T_TAIL(bg, R) - 1 is smallest, 90, for
BG2 at R = 4. A job's words are therefore read no earlier than t_f + Λ and no
later than the first write of the slot's next job, which comes at least
20 + Λ cycles, 25 cycles with Λ = 5, after that job's decode start.

10.3 Busy cycles
----------------

BUSY_CYCLES (Skerryn-LDPC Interface Specification, section 20.5) adds 1 in
every cycle from t_s + 5 to t_f + 4 of a decode start that decodes a job, where
t_s is the decode start and t_f the later finish cycle. The window runs five
cycles behind the decode because the iteration caps, which tell whether a
start decodes, arrive CAP_LATENCY cycles after it. Each decode start therefore adds the decode time of its job,
T(bg, R, k, b) of section 4.1, which is T(bg, R, k) with et_layer 0. A pair
adds the larger of the values of its two jobs, with a job skipped for its
deadline counting 0. A few decode starts are listed below.

=====================================================  ================
Decode start                                           BUSY_CYCLES adds
=====================================================  ================
BG1 job at R = 46, 8 iterations                        2,908
BG1 pair at R = 46, 2 and 32 iterations (section 7)    11,572
BG1 job at R = 4, stop in iteration 2 at position 0    151
pair whose second job is skipped                       T of the first
BANK_INVALID, or every job skipped                     0
=====================================================  ================

The count depends only on the cycles run, so a time load during the decode
changes the times in the record but not the value added.
