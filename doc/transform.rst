Transform
=========

Recursion
---------

The transform runs separately at each level on that level's samples, with C
channels and N = log2 C stages. Time t is counted in samples of the level.

At stage 0 every channel is a subband with a single row. Its samples are the
ladder samples of the level, and its count for an item is the number of
weight-1 input samples of the channel in the grain (0 to 8, the same at every
level).

Stage s (1 to N) has C / 2^s subbands. Subband j covers channels j 2^s to
(j + 1) 2^s - 1 and merges its high half, subband 2j of stage s - 1 (the
higher frequencies), with its low half, subband 2j + 1. Time is referenced to
the bottom of each subband. For every row dt of subband j that the level
computes,

.. math::

   dt_h = (dt \cdot r_j + 2^{15}) \gg 16, \qquad dt_l = dt - dt_h

   \mathrm{out}(dt, t) = \mathrm{lo}(dt_l, t) + \mathrm{hi}(dt_h, t - dt_l)

where r_j is the subband's ratio in unsigned Q0.16 from the plan, so dt_h is
dt x r_j rounded half up. At stage 1 the halves are single channels, and the
row index of a half is ignored.

Level 0 computes rows 0 to max_row of every subband. Levels 1 and 2 compute
rows low_row to max_row of the level, and skip the rest because no searched
row reaches them. The final subband has max_row = D - 1. Level 0 searches
final rows 0 to D - 1, and levels 1 and 2 search final rows low_row to D - 1.
The final merge must have low_row = D/2 at levels 1 and 2, which a commit
checks (see *Search*). The sweeps in input samples are then 0 to D - 1 at
level 0, D to 2D - 2 in steps of 2 at level 1 and 2D to 4D - 4 in steps of 4
at level 2. Row dt of level L has a sweep of dt 2^L input samples.

A loaded plan must ask each half only for rows it computes, which the plan
software guarantees because dt_h and dt_l never decrease as dt grows. What
the design computes for a plan that breaks this rule is not specified, but
every storage address it produces is still checked against the beam's
region.

Weight plane
------------

Every row carries one count per item, the number of valid input samples along
the row during the item. With n_s = 8 >> L samples per item, the high half's
window for item g reads items g - k_0 and g - k_1, where k_0 is dt_l / n_s
rounded down and k_1 is dt_l / n_s rounded up. Both are the same item when
dt_l is a whole number of items. The count of row dt of subband j for item g
takes the larger of the two high-half counts,

.. math::

   c(dt, g) = c_{lo}(dt_l, g) + \max\big(c_{hi}(dt_h, g - k_0),\;
   c_{hi}(dt_h, g - k_1)\big)

Counts are exact 18-bit sums.

Ingest loses samples by whole packets, so with every channel's samples of an
item either all valid or all flagged, a row's count for an item is at least
n_s times the valid input samples behind any one of its level samples. The
counts of *Search* then never fall below the samples that a window reads, so
a lost grain or packet can lower an S/N but never raise it. A sample that
nsp_rfi excises or masks alone lowers its channel's count for the item by
one, so the bound then holds less the samples removed in the item.

History before prime start
--------------------------

A read of a high-half sample or count that belongs to an item before the
beam's prime start returns value 0 and count 0. This holds in the near engine
and the far engine, and in the boxcar (see *Search*). It also holds for
a word that turns out uncorrectable (see *Errors, beam states and configuration*).

Arithmetic
----------

Stages 1 to 6 run in nsp_fdmt_near and are exact. A level-L channel sample
has 8 + L bits, so a stage-6 row has at most 14 + L bits.

Stages 7 to N run in nsp_fdmt_far on 16-bit signed words. Each far stage adds
the two halves into a 17-bit sum y, then, if its shift bit is set, halves y
with rounding half to even, and saturates the result to -32,768 to 32,767.
The shift bit of stage s at level L is bit 8L + (s - 7) of ``FAR_SHIFT``.
Every saturated output sample adds one to the beam's ``CountSaturated``.
Counts are never shifted.

With 64 channels there are no far stages, and stage-6 rows pass through
nsp_fdmt_far unchanged.

Plan table
----------

The plan has one entry per merge, C - 1 in all. The entry of subband j of
stage s has index C - (C >> (s - 1)) + j, so stage 1 comes first and the final
merge is entry C - 2. The plan is held in two banks, and the mode register
selects the bank. An entry has the layout of ``plan_entry_t``:

.. list-table:: Plan entry
   :header-rows: 1
   :widths: 15 22 63

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``ratio``
     - r_j, unsigned Q0.16.
   * - 28:16
     - ``max_row``
     - Highest row of the subband.
   * - 41:29
     - ``low_row_level1``
     - Lowest row computed at level 1.
   * - 54:42
     - ``low_row_level2``
     - Lowest row computed at level 2.
   * - 76:55
     - ``base_level0``
     - History base of the merge's high half at level 0.
   * - 98:77
     - ``base_level1``
     - The same at level 1.
   * - 120:99
     - ``base_level2``
     - The same at level 2.
   * - 125:121
     - ``depth_log2``
     - Used by far merges only. The high half's circular buffer holds
       2^(depth_log2 + L) items at level L.
   * - 127:126
     - reserved
     - Zero.

An entry describes the history that its merge reads. For a near merge
(stages 1 to 6) the base is a word offset into the beam's near history at
that level. For a far merge (stages 7 to N) it is a beat offset into the
beam's external region (see *External memory*).

Computing the plan
------------------

Your host software computes the plan as below, and the Python model does the
same. The band
runs from the top edge f_top to the bottom edge f_bottom in C equal channels,
so edge k (0 to C) lies at f_k = f_top - k (f_top - f_bottom) / C and channel
c lies between edges c and c + 1. The dispersion delay from edge a to edge b
is proportional to f_b^-2 - f_a^-2.

#. For subband j of stage s, with top edge a = j 2^s, middle edge
   m = a + 2^(s-1) and bottom edge b = a + 2^s, the ratio is the high half's
   share of the subband's delay,
   round-half-up(65,536 (f_m^-2 - f_a^-2) / (f_b^-2 - f_a^-2)), limited to
   65,535.
#. The final merge gets max_row = D - 1, low_row_level1 = low_row_level2 =
   D/2. Level 0 always starts at row 0.
#. Going down the stages, each half takes as its max_row the row that its
   parent's max_row asks of it (dt_h or dt_l), and likewise for each level's
   low row.
#. The software lays out the bases and depths (see *External memory*) and checks
   that every region fits.

Track accuracy
--------------

A row's track gives every channel the sample offset that the recursion reads
it at, the sum of the dt_l lags on the channel's path. The accuracy reference
dedisperses along the ideal sweep of each channel's bottom edge, rounded to a
whole input sample. The table compares the two for every searched row of every
level, channel by channel, in input samples. A deviation that is the same for
every channel of a row only shifts the row's time, so the last column gives
the rms about each track's mean deviation, which is what costs S/N. The
figures come from ``test_tracks.py`` (``make test-model``), which fails when
the table no longer matches the plan.

.. list-table:: Deviation of the tracks from the rounded ideal sweeps
   :header-rows: 1
   :widths: 22 12 10 20 10 8 8 10

   * - Plan
     - Channels
     - D
     - Band
     - Level
     - Worst
     - Rms
     - Rms about the mean
   * - Top size
     - 4,096
     - 4,096
     - 1500 to 1200 MHz
     - 0
     - 4
     - 1.01
     - 0.62
   * - Top size
     - 4,096
     - 4,096
     - 1500 to 1200 MHz
     - 1
     - 6
     - 1.89
     - 1.14
   * - Top size
     - 4,096
     - 4,096
     - 1500 to 1200 MHz
     - 2
     - 13
     - 3.74
     - 2.22
   * - Accuracy check
     - 256
     - 64
     - 1450 to 1150 MHz
     - 0
     - 2
     - 0.78
     - 0.51
   * - Accuracy check
     - 256
     - 64
     - 1450 to 1150 MHz
     - 1
     - 4
     - 1.54
     - 0.90
   * - Accuracy check
     - 256
     - 64
     - 1450 to 1150 MHz
     - 2
     - 9
     - 3.05
     - 1.73
   * - Top-level tests
     - 256
     - 128
     - 1500 to 1200 MHz
     - 0
     - 2
     - 0.80
     - 0.52
   * - Top-level tests
     - 256
     - 128
     - 1500 to 1200 MHz
     - 1
     - 5
     - 1.55
     - 0.94
   * - Top-level tests
     - 256
     - 128
     - 1500 to 1200 MHz
     - 2
     - 10
     - 3.05
     - 1.83
   * - Top-level tests
     - 64
     - 64
     - 1500 to 1200 MHz
     - 0
     - 2
     - 0.64
     - 0.48
   * - Top-level tests
     - 64
     - 64
     - 1500 to 1200 MHz
     - 1
     - 3
     - 1.13
     - 0.82
   * - Top-level tests
     - 64
     - 64
     - 1500 to 1200 MHz
     - 2
     - 7
     - 2.19
     - 1.56

A level-L track moves in steps of 2^L input samples, and every stage rounds
its split to a whole level sample, so the deviation grows with the level in
input samples, while its rms about the track's mean stays between 0.4 and 0.6
level samples at every level. A
channel that lands one sample off its sweep loses a pulse of width 1 at that
channel, which is why the tracks cost most of the S/N at widths 1 to 4 (see
*Error budget* in *Search*).

The split rule dt_h = round-half-up(dt r) stays. Rounding half to even, or
carrying the rounding remainder to the low half with dt_l = round(dt (1 - r)),
differs from it only where dt r falls exactly on a half, and no split of
these plans does (``test_tracks.py``). A time reference at the subband's
middle needs a lag on both halves of every merge in both engines and is not
built.

Near history
------------

A near merge at level L reads high-half row h at lags up to

.. math::

   \mathrm{lag}(h) = \max\{dt_l : dt \text{ computed},\ dt_h = h\}

(0 when no computed row uses h). At stage 1 the high half is a single
channel, so it has one row whose lag is the largest dt_l of the merge. Each
high-half row keeps its newest 4 ceil(lag(h) / 4) samples in a circular
buffer of ceil(lag(h) / 4) tail words, four 16-bit samples to a word, with
SECDED. Samples of the current item come from the stage buffer. The tails of
one merge lie in ascending row order from the entry's base, so the tail words
of a beam and level number

.. math::

   W_L = \textstyle\sum_{\text{near merges}} \sum_h \lceil \mathrm{lag}(h) / 4 \rceil

Beside every tail word sits a count word with the count of the item whose
samples the word holds. At level 2 a tail word holds two items and its count
word holds both counts. The two items whose counts a row compares are the
items its window reads, so the counts arrive with the samples and cost no
extra read.

Every high-half row also has a pointer word, with the next write position in
the tail, the tail length in words and the number of items written since the
tail last restarted (saturating at 16,383). The engine numbers the rows of a beam
and level in the order it visits them (V_L in all) and keeps their pointer
words in a RAM of their own. A visit reads the pointer before its first
window, and its last row writes the advanced pointer and the item's samples
and count. When the stored tail length differs from the one the plan gives,
as after initialization, or the pointer word is uncorrectable, the tail
restarts at position 0 with one item written.

.. list-table:: Near history words
   :header-rows: 1
   :widths: 18 14 14 54

   * - Word
     - Data bits
     - Stored bits
     - Address
   * - Tail word
     - 64
     - 72
     - Offset o = base + word within the tail. Bank o mod 8, and within the
       bank the start of level L plus (o / 8) x beams + beam.
   * - Count word
     - 18
     - 26
     - The address of its tail word.
   * - Pointer word
     - 39
     - 47
     - Visit number v. Bank v mod 2, and within the bank the start of level
       L plus (v / 2) x beams + beam.

Each level has its own number of tail words and pointer words, set by the
near engine's parameters and shared evenly by the configured beams. A level
takes an eighth of its tail words in every tail bank and half of its pointer
words in each pointer bank, and its share of a bank starts where the share
of the level below ends. A tail or pointer that falls outside its beam's
share is neither read nor written. Its rows then contribute value 0 and
count 0 from the high half and each raises a region error.

.. list-table:: Near history built per level
   :header-rows: 1

   * - Level
     - Parameters
     - Full build, tail and pointer words
     - Reduced build, tail and pointer words
   * - 0
     - ``Level0Words``, ``Level0Slots``
     - 2^21 and 2^20
     - 2^15 and 2^14
   * - 1
     - ``Level1Words``, ``Level1Slots``
     - 3 x 2^19 and 3 x 2^18
     - 3 x 2^13 and 3 x 2^12
   * - 2
     - ``Level2Words``, ``Level2Slots``
     - 3 x 2^19 and 3 x 2^18
     - 3 x 2^13 and 3 x 2^12

Levels 1 and 2 search only the upper half of the final rows, so their tails
are about three quarters of level 0's and their visits two thirds. Each
level holds its own tails for the band of *Budgets* with about a fifth of its
tail words to spare (see *Storage* in *Budgets*). A level's tail words must be a
multiple of 8 x 256 and its pointer words a multiple of 2 x 256, so that
every power-of-two beam count divides them evenly.

The history of a beam and level takes 98 W_L + 47 V_L bits. The table gives
the figures for the band of *Budgets*. They were computed from the reference
model's plan, and the exact tails are the sum of lag(h) samples at 18 bits a
sample.

.. list-table:: Near history per beam and level
   :header-rows: 1

   * - Mode
     - Level
     - W_L
     - V_L
     - Bits
     - Times the exact tails
   * - 64 x 4,096
     - 0
     - 26,956
     - 13,743
     - 3,287,609
     - 2.24
   * - 64 x 4,096
     - 1 and 2
     - 20,073
     - 9,047
     - 2,392,363
     - 2.09
   * - 256 x 1,024
     - 0
     - 6,730
     - 3,436
     - 821,032
     - 2.24
   * - 256 x 1,024
     - 1 and 2
     - 5,011
     - 2,261
     - 597,345
     - 2.09

**The near history exceeds the 1.25 bound of the specification.** Per-row
rounding to whole words alone gives 1.32 and 1.26, and the count and pointer
words add the rest.

Prime start and errors in the near engine
-----------------------------------------

A history sample of item g - k, or a count taken from it, reads as 0 when
k exceeds the item's grain minus the beam's prime start, or the number of
items the row's tail holds since it last restarted. The pointer word is read
and written as usual, so the tail fills again from the prime start.

A row whose window uses a sample or count from an uncorrectable tail or
count word, or whose visit read an uncorrectable pointer word, contributes
value 0 and count 0 from its whole high half, the current item included. The
row's low half passes unchanged. Each such row raises one event with kind
uncorrectable, unit near, the item's beam and grain, and detail 0. A region
error raises the same event with kind region. At level 2 the last row of a
visit also reads the tail word that the new item half fills. If that word is
uncorrectable, its other half is written as zeros.

Near engine
-----------

nsp_fdmt_near handles one work item at a time in 64-channel blocks, stages 1
to 6 of a block before the next block, and merges and rows in plan order.

.. list-table:: Pipeline
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Work
   * - Load
     - Takes the item header and the level samples of two 32-channel groups
       into one of two channel buffers, so the next block loads while the
       current one runs.
   * - Plan
     - Reads the 63 plan entries of a block into one of two caches while the
       block before it runs.
   * - Rows
     - Splits two rows a cycle into dt_h and dt_l and forms tokens. A token
       carries two adjacent rows that read the same high-half row, or one
       row.
   * - Locate
     - Reads the visit's pointer word and resolves the tail words of the
       token's window, at most three, and the words its visit writes.
   * - Banks
     - Holds the next token in an issue register and issues its window reads
       to the eight tail banks. Queued writes take the banks that the reads
       leave free, and a full write queue holds new tokens back. A token
       whose words share a bank issues over up to three cycles.
   * - Merge
     - Gathers both rows' high halves, takes the larger of the two high-half
       counts that each window reads, adds them to the low halves in 16
       lanes and writes the rows to the stage buffer, or at stage 6 to the
       row stream.

The stage buffers hold the rows of the current item, in two banks by row
address so that a pair reads and writes in one cycle. A token of stage s
waits only while a row of stage s - 1 that it reads is still in the
pipeline. The engine decides this, and whether the output, error and write
queues have room, one cycle ahead for the token that will be in the issue
register, so the issue cycle holds only the bank choice. The merge likewise
resolves each row's gather and count selects from the window token before
the window data are registered.

.. list-table:: Measured cycles per item (``make test``, unit test of the near engine, items back to back)
   :header-rows: 1

   * - Channels, D
     - Level
     - Rows of stages 1 to 6
     - Cycles per item
     - Row-samples a cycle
   * - 1,024, 1,024
     - 0
     - 7,146
     - 4,116
     - 13.9
   * - 1,024, 1,024
     - 1
     - 4,074
     - 2,774
     - 5.9
   * - 1,024, 1,024
     - 2
     - 4,074
     - 2,774
     - 2.9
   * - 256, 256
     - 0
     - 1,782
     - 1,079
     - 13.2
   * - 64, 64
     - 0
     - 441
     - 327
     - 10.8

Scaled by its 28,602 rows, a top-size level-0 item takes about 16,500
cycles of its 75,000. **The engine misses the target of 16 row-samples a
cycle.** Pairs form only within one visit, about 1.85 rows a token at level
0, and at levels 1 and 2 a token's two rows use 8 and 4 of the 16 lanes.

Row stream into the near engine
-------------------------------

nsp_ladder passes each item to nsp_fdmt_near as ``ladder_beat_t``. An item is
one header beat, with ``last`` set when the item is header-only, followed by
the level samples of every 64-channel block in block order. A block is the
beats of its two 32-channel groups 2b and 2b + 1, each group's samples running
from 0 to (8 >> L) - 1, and no beat of the next block comes before the last
beat of the block. The engine takes a beat only while one of its two channel
buffers is free, so your source can stall at any beat.

Row stream from the near engine
-------------------------------

nsp_fdmt_near passes its stage-6 rows to nsp_fdmt_far as ``row_beat_t``. Each
item is one header beat, with the header exactly as received and the subband,
row, sample and count fields zero, followed by the rows of every 64-channel
subband b from 0 to C / 64 - 1 in turn. Within a subband the rows run upward
from 0 at level 0, or from the entry's low row at levels 1 and 2, to the
stage-6 entry's max row. A row beat carries ``subband`` = b, ``row`` = dt, the
exact 16-bit two's-complement sums in slots 0 to (8 >> L) - 1 with zero above,
and the row's 18-bit count. ``last`` is set on the final row of the last
subband, and on the header of a header-only item, which has no other beats.

The far engine counts every write response toward its read barrier, whatever
its status, and raises no event of its own for a failed write, because
nsp_mem has already reported it. Its stage-buffer error events carry the word
address in detail bits 12:0 and the bank in bit 15 (0 for the high half, 1
for the low half).

Far engine
----------

nsp_fdmt_far takes an item's stage-6 rows into one stage buffer and writes
the high halves that stage 7 reads in later items to external memory. It runs
the merges of stages 7 to N in plan order, one output row a cycle, each stage
into the other stage buffer. The history reads of an item go out while the
item before it still runs, so no item waits for its first read.

Two sequencers share the plan port. The input sequencer takes the header,
works out the beam's region and writes the stage-6 rows into the stage
buffer. It reads the stage-7 entry of each block pair one pair ahead of the
input, so the input stalls only for the history writes. The merge sequencer
starts on the same item as soon as the region is known, reads each merge's
entry and the entry of the merge that its rows feed, and hands the merges to
the merge unit while the input is still arriving.

The merge unit walks every merge's rows up to 512 rows ahead of the
arithmetic, groups them into history segments and issues the segments'
reads at once. The walk does not depend on the stage buffer, so the reads of
an item go out while the item before it is still running its final stage.
The read data wait in the read queue, and the rows use them when their turn
comes. The engine keeps the header, prime start and barrier mark of the two
items that can be in flight, and every segment and row carries the item it
belongs to.

A row waits in these cases only.

.. list-table:: Row waits
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Waits for
   * - First row of an item
     - The item's last stage-6 row. Its stage-7 output goes into the buffer
       that the item before it read in its final stage, and that stage has
       issued every read by then.
   * - First row of a later stage
     - Every row of the stage before it in the stage buffer, about 12
       cycles of pipeline drain.
   * - First row of a segment
     - The segment's history beats in one of the two load buffers.

The next item's input goes into the stage buffer that the final stage of
the current item does not read. The input sequencer takes the next header
once the current item's merges are all handed over, its rows before the
final stage have left the merge unit and every history beat of the item is
in the write queue. It records the item's barrier mark at that point. The
header reaches the boxcar stream behind the last row of the item before it.

History writes wait in a 64-beat queue, and each queued beat carries the
beam, level and grain of its item, so the port still drains an item's
writes while the next item runs. The read barrier of an item is the write
count that its predecessor of the same beam and level reached, and the
item's reads go out once that many write responses have arrived.

A history read carries the beam, level and grain of the item whose merge
issues it, and nsp_mem reports an error on the read with that grain. A
poisoned beat gives value 0 and count 0 to the windows of that merge only.
If the merge belongs to a stage before the last, its output rows are also
written to far history, so later items of the same beam and level that read
those rows get the lowered values and counts as well. The far unit test
checks both cases.

A far merge takes the high half's count as the larger of the counts of the
two items that its window reads, as the near merges do (*Weight plane*). It
reads the older item's count from the beat that holds the older item's
samples, and it compares the newer item's count at the merge when the newer
item is the current one, whose count arrives with its stage buffer read.

.. list-table:: Far rows a cycle over items back to back, far unit test (``make test``), 1,024 channels, D = 1,024, two beams
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Memory
     - Level 0
     - Level 1
     - Level 2
     - All items
   * - Always ready, reads of 50 to 300 cycles
     - 0.876
     - 0.979
     - 0.958
     - 0.919
   * - Reads of 300 cycles, port throttled to 50%
     - 0.857
     - 0.979
     - 0.958
     - 0.908

Rows a cycle counts the rows of every far stage of an item over the cycles
from its header to the next item's header, with the boxcar always ready, and
the target is 0.9 over all items. Items run in beam-major order, so a
level-0 item follows a level-2 item, whose final stage has half the rows of
the level-0 input. The input rows beyond it cost about 530 cycles, which is
most of the gap at level 0.

The table below scales the throttled rate of each level to the top size
(64 beams of 4,096 channels, D = 4,096, P = 8). Each level's far rows come
from the budget estimator, and each is divided by that level's measured rate.
At the top size the level-0 input exceeds the level-2 final stage by a
smaller share of the item than at 1,024 channels, so these figures are on
the high side.

.. list-table:: Far engine cycles per beam and grain period at the top size, from the throttled rates above
   :header-rows: 1
   :widths: 34 22 22 22

   * - Grain period
     - Far rows
     - Cycles
     - Share of 56,250
   * - Level 0 only
     - 24,633
     - 28,743
     - 51%
   * - Levels 0 and 1
     - 36,978
     - 41,353
     - 74%
   * - Levels 0, 1 and 2
     - 49,323
     - 54,239
     - 96%

The budget of 56,250 cycles is 75% of the 75,000 cycles of a beam and grain
period. The budget estimator (``make budget``) gives 51,677 cycles for a
period with all three levels from its row counts, the input rows that the
previous final stage does not cover and 12 cycles of drain between stages.

Row stream to the boxcar
------------------------

The stream from nsp_fdmt_far to nsp_boxcar carries ``row_beat_t`` and is
visible at the top level as ``far_to_boxcar_valid``, ``far_to_boxcar_ready``
and ``far_to_boxcar_data`` (see *Interface*). A beat moves when valid and
ready are both high. Each item is one header beat followed by one beat per
searched row in ascending row order.

.. list-table:: Header beat
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``is_header``
     - 1
   * - ``header``
     - The item header (beam, grain, level, epoch, state, prime start,
       flush).
   * - ``subband``, ``row``, ``sample``, ``count``
     - Zero.
   * - ``last``
     - 1 for a header-only flush item, 0 otherwise.

.. list-table:: Row beat
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``is_header``
     - 0
   * - ``header``
     - Zero.
   * - ``subband``
     - Zero.
   * - ``row``
     - Final row dt, from 0 (level 0) or low_row (levels 1 and 2) up to
       D - 1.
   * - ``sample[k]``
     - For k < 8 >> L, level sample k of the item as a 16-bit signed word.
       The other slots are zero.
   * - ``count``
     - The row's 18-bit count for the item.
   * - ``last``
     - 1 on the beat of row D - 1, 0 otherwise.

Every row value and count on this stream equals the integer recursion above
for the loaded plan, bit for bit. The testbench compares every beat with the
model.
