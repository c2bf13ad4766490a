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
and the far engine, and in the boxcar (see *Search*). An item whose own grain
lies before the prime start (see *Design*, Work-item header) reads its
whole history this way, so its rows come from its own samples alone. It also holds for
a word that turns out uncorrectable (see *Errors, beam states and configuration*).

Arithmetic
----------

Stages 1 to 6 run in nsp_fdmt_near and are exact. A level-L channel sample
has 8 + L bits, so a stage-6 row has at most 14 + L bits.

Stages 7 to N run in nsp_fdmt_far on 16-bit signed words. Each far stage adds
the two halves into a 17-bit sum y, then, if its shift bit is set, halves y
with rounding half to even, and saturates the result to -32,768 to 32,767.
The shift bit of stage s at level L is bit 8L + (s - 7) of ``FAR_SHIFT``.
Every saturated output sample adds one to the beam's ``CountSaturated``. The
counter takes an item's saturations together, within four cycles after the
item's last final row leaves the far engine, so a read during an item does
not include that item. Counts are never shifted.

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

Entry C - 1 follows the merges and is the plan's extent entry. It gives the
near history that one beam needs at each level, the tail words W_L and the
pointer words V_L of *Near history*. The engines never read it. A commit
that enables a beam checks it against each beam's share (see *Registers*,
commit and epochs).

.. list-table:: Extent entry
   :header-rows: 1
   :widths: 15 22 63

   * - Bits
     - Field
     - Meaning
   * - 21:0
     - ``tail_words_level0``
     - W_0, tail words of one beam at level 0.
   * - 43:22
     - ``tail_words_level1``
     - W_1.
   * - 65:44
     - ``tail_words_level2``
     - W_2.
   * - 85:66
     - ``pointer_words_level0``
     - V_0, pointer words of one beam at level 0.
   * - 105:86
     - ``pointer_words_level1``
     - V_1.
   * - 125:106
     - ``pointer_words_level2``
     - V_2.
   * - 127:126
     - reserved
     - Zero.

Computing the plan
------------------

Your host software computes the plan as below, and the Python model does the
same. The band
runs from the top edge f_top to the bottom edge f_bottom in C equal channels,
so edge k (0 to C) lies at f_k = f_top - k (f_top - f_bottom) / C and channel
c lies between edges c and c + 1. The dispersion delay from edge a to edge b
is proportional to f_b^-2 - f_a^-2.

#. For subband j of stage s, with top edge a = j 2^s, middle edge
   m = a + 2^(s-1) and bottom edge b = a + 2^s, the share q_j is the high
   half's part of the subband's delay,
   round-half-up(65,536 (f_m^-2 - f_a^-2) / (f_b^-2 - f_a^-2)), limited to
   65,535.
#. The final merge gets max_row = D - 1, low_row_level1 = low_row_level2 =
   D/2. Level 0 always starts at row 0.
#. Going down the stages, each half takes as its max_row the row that its
   parent's max_row asks of it (dt_h or dt_l) with the shares as ratios, and
   likewise for each level's low row. Call the max_row found this way M_j.
#. The software fits the ratios to the ideal sweeps, described below, and
   then repeats step 3 with the fitted ratios.
#. The software lays out the bases and depths (see *External memory*) and checks
   that every region fits.
#. The extent entry takes the sums W_L and V_L of *Near history*.

The fit runs from stage 1 up, and each stage uses the tracks that the fitted
stages below it give. Subband j has 81 candidates r = q_j + k u_j for k from
-40 to 40, limited to 0 to 65,535, where u_j = floor(65,536 / (160
max(M_j, 1))) + 1. A candidate gives every row dt from 0 to M_j its split
dt_h = round-half-up(dt r) and so a track over the subband's channels.
Candidates that split any of these rows more than one sample away from the
share's split are dropped. The subband takes the candidate with the least
sum over these rows and channels of the squared deviation e, and on equal
sums the k of smallest magnitude, with k < 0 ahead of k > 0.

Below the last stage, e of channel c is the channel's offset less
dt (f_b^-2 - f_{c+1}^-2) / (f_b^-2 - f_a^-2), the ideal delay of its bottom
edge above the subband's bottom edge. At the last stage, e is the offset less
the rounded ideal offset of *Track accuracy*, taken about the track's mean
deviation, because a deviation that every channel shares only moves the row
in time. Any ratio gives a valid plan, since dt_h and dt_l never decrease as
dt grows, so the fit changes no rule that the design relies on.

Track accuracy
--------------

A row's track gives every channel the sample offset that the recursion reads
it at, the sum of the dt_l lags on the channel's path. The accuracy reference
dedisperses along the ideal sweep of each channel's bottom edge, rounded to a
whole input sample. The table compares the two for every searched row of every
level, channel by channel, in input samples, for plans with fitted ratios. A
deviation that is the same for every channel of a row only shifts the row's
time, so the rms about each track's mean deviation is what costs S/N. The last
column gives the share of channels whose deviation differs from the one that
most channels of their track share. At level 0 a pulse one input sample wide
loses about that share of its channels. The figures come from ``test_tracks.py``
(``make test-model``), which fails when the table no longer matches the plan.

.. list-table:: Deviation of the tracks from the rounded ideal sweeps
   :header-rows: 1
   :widths: 20 10 8 18 8 8 8 10 10

   * - Plan
     - Channels
     - D
     - Band
     - Level
     - Worst
     - Rms
     - Rms about the mean
     - Off the common deviation
   * - Top size
     - 4,096
     - 4,096
     - 1500 to 1200 MHz
     - 0
     - 3
     - 0.66
     - 0.62
     - 40.5%
   * - Top size
     - 4,096
     - 4,096
     - 1500 to 1200 MHz
     - 1
     - 5
     - 1.22
     - 1.14
     - 66.7%
   * - Top size
     - 4,096
     - 4,096
     - 1500 to 1200 MHz
     - 2
     - 11
     - 2.38
     - 2.23
     - 82.4%
   * - Accuracy check
     - 256
     - 64
     - 1450 to 1150 MHz
     - 0
     - 2
     - 0.55
     - 0.49
     - 29.7%
   * - Accuracy check
     - 256
     - 64
     - 1450 to 1150 MHz
     - 1
     - 3
     - 0.99
     - 0.89
     - 58.8%
   * - Accuracy check
     - 256
     - 64
     - 1450 to 1150 MHz
     - 2
     - 6
     - 1.91
     - 1.71
     - 77.8%
   * - Top-level tests
     - 256
     - 128
     - 1500 to 1200 MHz
     - 0
     - 2
     - 0.56
     - 0.52
     - 31.2%
   * - Top-level tests
     - 256
     - 128
     - 1500 to 1200 MHz
     - 1
     - 3
     - 1.03
     - 0.93
     - 60.6%
   * - Top-level tests
     - 256
     - 128
     - 1500 to 1200 MHz
     - 2
     - 7
     - 1.99
     - 1.81
     - 78.3%
   * - Top-level tests
     - 64
     - 64
     - 1500 to 1200 MHz
     - 0
     - 1
     - 0.53
     - 0.47
     - 27.5%
   * - Top-level tests
     - 64
     - 64
     - 1500 to 1200 MHz
     - 1
     - 3
     - 0.95
     - 0.80
     - 54.0%
   * - Top-level tests
     - 64
     - 64
     - 1500 to 1200 MHz
     - 2
     - 5
     - 1.84
     - 1.54
     - 73.1%

A level-L track moves in steps of 2^L input samples, and every stage rounds
its split to a whole level sample, so the deviation grows with the level in
input samples, while its rms about the track's mean stays between 0.4 and 0.6
level samples at every level. At levels 1 and 2 most channels therefore sit
off any single deviation in input samples. A channel that lands one sample
off its sweep loses a pulse of width 1 at that channel, which is why the
tracks cost most of the S/N at widths 1 to 4 (see *Error budget* in
*Search*).

The fit chooses, for each subband, where the roundings of its rows fall, so
that the errors of the stages below partly cancel. With the f^-2 shares as
ratios the same plans put 37.3% (accuracy check), 39.5% and 33.9% (top-level
tests) and 42.2% (top size) of the level-0 channels off the common deviation,
and their rms about the mean is within 0.03 samples of the table's at every
level. ``test_tracks.py`` prints both and fails unless the fit lowers the
share at level 0 for every plan. The fit costs near history pointer words,
because the fitted splits reach more distinct high-half rows (see *Near history
built per level*).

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
and level in the order it visits them (V_L in all), merge by merge in
plan-entry order and with rows ascending within a merge, and keeps their
pointer words in a RAM of their own. A visit reads the pointer before its first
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
of the level below ends. A commit whose extent entry does not fit the share
is refused, so the share normally holds the whole plan. A tail with any word
past its beam's share, or a pointer whose visit number lies past the share,
as with an extent entry that understates the plan, is not used. No word of
the tail is read or written, and the pointer is not written back. Its rows
then contribute value 0 and count 0 from the high half and each raises a
region error.

.. list-table:: Near history built per level
   :header-rows: 1

   * - Level
     - Parameters
     - Full build, tail and pointer words
     - Reduced build, tail and pointer words
   * - 0
     - ``Level0Words``, ``Level0Slots``
     - 1,671,168 and 929,792
     - 2^15 and 2^14
   * - 1
     - ``Level1Words``, ``Level1Slots``
     - 1,294,336 and 593,920
     - 3 x 2^13 and 3 x 2^12
   * - 2
     - ``Level2Words``, ``Level2Slots``
     - 1,294,336 and 593,920
     - 3 x 2^13 and 3 x 2^12

Levels 1 and 2 search only the upper half of the final rows, so their tails
are about three quarters of level 0's and their visits two thirds. In the
full build each level holds the largest need of the three full modes for the
band of *Budgets* (the table below times the beams), rounded up to whole rows
of the 2,048-word macros that the RAM wrapper picks. A row takes 16,384 tail
words over the eight tail banks and 4,096 pointer words over the two pointer
banks. The 64-beam mode sets every level's tail and pointer words.
A band that needs more does not fit. The sizes are ``BuiltLevelWords`` and
``BuiltLevelSlots`` of ``nsp_fdmt_near_pkg``, which the parameters take by
default. A level's tail words must be a multiple of 8 x 256 and its pointer
words a multiple of 2 x 256, so that every power-of-two beam count divides
them evenly.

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
     - 25,946
     - 14,523
     - 3,225,289
     - 2.30
   * - 64 x 4,096
     - 1 and 2
     - 20,035
     - 9,249
     - 2,398,133
     - 2.16
   * - 256 x 1,024
     - 0
     - 6,484
     - 3,605
     - 804,867
     - 2.29
   * - 256 x 1,024
     - 1 and 2
     - 4,970
     - 2,290
     - 594,690
     - 2.16
   * - 16 x 16,384
     - 0
     - 16,716
     - 27,718
     - 2,940,914
     - 5.63
   * - 16 x 16,384
     - 1 and 2
     - 14,457
     - 22,316
     - 2,465,638
     - 5.40

**The near history exceeds the 1.25 bound of the specification.** Per-row
rounding to whole words alone gives 1.33 and 1.30, and the count and pointer
words add the rest.

Prime start and errors in the near engine
-----------------------------------------

A history sample of item g - k, or a count taken from it, reads as 0 when
k exceeds the item's grain minus the beam's prime start, or the number of
items the row's tail holds since it last restarted. For an item before the
prime start that difference counts as 0. The pointer word is read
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
     - 4,284
     - 13.3
   * - 1,024, 1,024
     - 1
     - 4,074
     - 2,805
     - 5.8
   * - 1,024, 1,024
     - 2
     - 4,074
     - 2,805
     - 2.9
   * - 256, 256
     - 0
     - 1,782
     - 1,136
     - 12.6
   * - 64, 64
     - 0
     - 441
     - 337
     - 10.5

Scaled by its 28,602 rows, a top-size level-0 item takes about 17,100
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
The first header of an epoch that moves the memory layout also waits until
the old layout has drained, as Order and barriers in *External memory*
describes.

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

Pair buffer
~~~~~~~~~~~

A level-2 history beat holds two items of each of its rows, the even item
and the odd item after it (see *Far history beats* in *External memory*), so
a level-2 window that spans both reads one beat instead of two, and each
pair is written once. The pair buffer holds the even item until the odd item
can write the pair.

The buffer is an SRAM with SECDED behind the project's RAM wrapper, one word
per stored level-2 row of every configured beam, with the row's two samples
and its count. Its ``2 MaxBeamChannels`` words are shared equally by the
configured beams, so beam b owns the words from b times the share onward.
The stored rows of an item are numbered in the order in which they reach
the history writer, which is the same in every item of a plan: the stage-6
rows of the even blocks, then the rows of each far stage before the last
that the next stage reads as high halves.

.. list-table:: Pair buffer per item
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Action
   * - Level 0 or 1
     - None. Stored rows go to the history writer as before.
   * - Even level-2 item
     - Each stored row is written to its word and to the stage buffer, and
       no history beat is written.
   * - Odd level-2 item
     - The words of the beam are read in row order ahead of the rows, into
       an 8-word queue. Each stored row takes the next word, carries it in
       sample slots 2 to 5 of its stage buffer word, and goes to the history
       writer, which writes the pair.

The merges of an odd item take item g - 1 of a high row from slots 2 to 5 of
the row's stage buffer word, and only older items from history reads. The
previous item reads as value 0 and count 0 when it lies before the beam's
prime start. A row waits while the queue is empty, and the queue reads ahead
only while it has room for every word in flight. The next item's start
empties the queue, and the reads ahead stop when an item finishes, so no
word of one item reaches another.

A word that reads as uncorrectable gives the row's previous item value 0
and count 0, in the odd item's merges and in the pair beat that it writes,
so later items of the beam see the same values. It is reported as
``ErrUncorrectable`` with the item's beam and grain and the span that *Far
engine word errors* in *Errors, beam states and configuration* gives. A
corrected word is reported as ``ErrCorrectable`` with a span of zero. The detail holds the
stored row number. A word is reported when a row takes it, so words read
ahead past an item's last row raise nothing. The patrol scrub does not walk
the pair buffer, because every word in use is rewritten every second grain
period. The initialization walk writes every word.

The far unit test checks a corrected and a poisoned word, a queue that runs
full and empty, level-2 items back to back and a reset while an odd item
reads ahead (``test_far[pair_buffer_words]``, ``[reset_mid_pair]``,
``make test``).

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
     - 0.966
     - 0.920
   * - Reads of 300 cycles, port throttled to 50%
     - 0.854
     - 0.979
     - 0.966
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
     - 28,837
     - 51%
   * - Levels 0 and 1
     - 36,978
     - 41,446
     - 74%
   * - Levels 0, 1 and 2
     - 49,323
     - 54,223
     - 96%

The budget of 56,250 cycles is 75% of the 75,000 cycles of a beam and grain
period. The budget estimator (``make budget``) gives 51,677 cycles for a
period with all three levels from its row counts, the input rows that the
previous final stage does not cover and 12 cycles of drain between stages.

Item buffer
-----------

nsp_fdmt_far_items sits between nsp_fdmt_far and nsp_boxcar in ``nsp_top``.
It is a double buffer whose halves each hold one whole item of final rows.
The far engine writes an item into the free half at its own pace, one beat
a cycle, while the boxcar reads the item before it from the other half. The
far engine therefore waits only when the boxcar falls a whole item behind.

A half is read only once its item's last beat is in, and it takes a new item
only once its last row has been read. The halves alternate, so items leave
in the order in which they came, and the buffer passes every beat on
unchanged. Each half keeps the item's header and row count in registers and
its rows in SECDED SRAM, one word per row from the item's first row up. A
word holds the eight 16-bit sample slots and the 18-bit count in three ECC
RAMs of 64, 64 and 18 data bits, which are read together. The reader rebuilds
the row number, the header flag and ``last`` from the half's registers.

The reader issues the header beat and then one RAM read per row. A read
answers three cycles later, and its beat enters a four-beat output queue.
Because the reader keeps room in the queue for every beat in flight, it moves
at most four beats in five cycles. That is far above the boxcar's fastest
pace, one row every four cycles at levels 1 and 2 (see *Search*).

A half must hold the largest item, a level-0 item at the largest D. With D
= 4,096, the largest that the full build supports, an item's final rows hold
the bits below.

.. list-table:: Final rows of one item at D = 4,096
   :header-rows: 1
   :widths: 25 25 25 25

   * - Level
     - Rows
     - Bits per row
     - Bits
   * - 0
     - 4,096
     - 146
     - 598,016
   * - 1
     - 2,048
     - 82
     - 167,936
   * - 2
     - 2,048
     - 50
     - 102,400

Every word is sized for the eight slots of level 0 and stores 170 bits with
its check bits. A half of the full build holds 4,096 words, 696,320 bits in
ten fakeram7_2048x39 macros, and the two halves take 1.39 Mbit. The reduced
build's halves hold 1,024 words each, 348,160 bits in all, in 56
fakeram7_256x32 macros. The wrapper picks the macro of least area for each
RAM.

An uncorrectable word leaves as a row with every sample 0 and count 0, so
every window that reads it loses those samples, as with a poisoned history
beat. A corrected word leaves unchanged and is written back. Both are
reported as described in *Errors*. The buffer is not in the patrol scrub.
Every word is written by an item before that item reads it, and the next item
in the same half writes it again, so no word is read long after its write and
a scrub could find nothing that the next read would not.

A reset empties both halves. The buffer takes no beat in reset, in the cycle
after it, or while its RAMs initialize, and it initializes them with the
other SRAMs of the block. When an initialization ends, ``init_done_o`` and
``in_ready_o`` rise in the same cycle.

``test_far_pace_direct`` and ``test_far_pace_buffered`` (``make test``)
measure how long the far engine waits for the boxcar. They run two beams of
1,024 channels at D = 1,024 over five grain periods, with the memory port
always ready and reads of 50 to 300 cycles, without and with the buffer. The sink takes up to 256 beats into a queue, as the boxcar's row queue
does, and takes each row out at the boxcar's row cost. At this size the
boxcar has more rows for the far engine's work than at the top size, so the
sink's row costs are scaled by 0.687, which gives it the same share of the
far engine's cycles per grain period as the budget estimator gives the
boxcar at the top size (49,152 against 51,677). The far engine counts as
held up in a cycle when a beat is refused and its four-beat output queue is
full, so that its final stage cannot go on. A refused beat alone is not
enough, because a header can wait at the output while the far engine works
on the item's earlier stages. The bench also counts the held-up cycles by
the level of the far engine's waiting item and of the sink's item.

.. list-table:: Far engine against a sink at the boxcar's scaled pace, far unit test (``make test``)
   :header-rows: 1
   :widths: 28 24 24 24

   * - Case
     - Cycles from first to last beat
     - Final stage held up
     - Beat refused
   * - Without the buffer
     - 127,442
     - 24.3%
     - 32.2%
   * - With the buffer
     - 93,332
     - 9.2%
     - 44.0%

The target is under 10% with the buffer. Every held-up cycle with the buffer
falls while a level-2 item waits and the sink is on a level-0 item. The
level-0 item takes the boxcar longer than the far engine's level-1 item
after it, so the level-2 item finds both halves full, one read by the sink
and one holding the level-1 item. Levels 1 and 2 both search from row D/2,
so their two items together have the rows of one level-0 item. A half that
took both would remove the wait, but it needs the state of two items in a
half and was not built. In
``test_far_items_pace`` (``make test``), two beams of 1,024 channels at
D = 64 through the whole block, the near engine sets the pace, and none of
the far engine's beats is refused in the 63,019 cycles from its first beat
to its last.

.. list-table:: Item buffer unit test (``make test``), reduced build
   :header-rows: 1
   :widths: 30 70

   * - Case
     - What it checks against the model
   * - ``back_to_back_levels``
     - Items of every level and flush items at D = 64 and at the largest D,
       back to back with source and sink always ready, then throttled at
       random. Every beat is passed on unchanged.
   * - ``full_and_empty``
     - No beat leaves before its item's last beat is in. With the sink
       stopped, both halves fill and the buffer takes exactly the beats that
       the model's count allows.
   * - ``poisoned_words``
     - Double-bit errors in every part of a word in both halves give zero
       rows and uncorrectable events, single-bit errors unchanged rows and
       correctable events, with a slow event port.
   * - ``reset_mid_item``
     - Reset while one half is written and the other read, a header offered
       in the first cycle after it, and a clean run.

Row stream to the boxcar
------------------------

The stream from the item buffer to nsp_boxcar carries ``row_beat_t`` and is
visible at the top level as ``far_to_boxcar_valid``, ``far_to_boxcar_ready``
and ``far_to_boxcar_data`` (see *Interface*). The stream from nsp_fdmt_far
into the item buffer carries the same beats in the same order and is visible
as ``far_to_boxcar_in_valid``, ``far_to_boxcar_in_ready`` and
``far_to_boxcar_in_data``. A beat moves when valid and ready are both high.
Each item is one header beat followed by one beat per searched row in
ascending row order.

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
