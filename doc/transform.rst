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
With low_row = D/2, as the plan software sets it, the sweeps in input samples
are 0 to D - 1 at level 0, D to 2D - 2 in steps of 2 at level 1 and 2D to
4D - 4 in steps of 4 at level 2. Row dt of level L has a sweep of dt 2^L input
samples.

A loaded plan must ask each half only for rows it computes, which the plan
software guarantees because dt_h and dt_l never decrease as dt grows. What
the design computes for a plan that breaks this rule is not specified, but
every storage address it produces is still checked against the beam's
region.

Weight plane
------------

Every row carries one count per item, the number of valid input samples along
the row during the item. With n_s = 8 >> L samples per item, the count of row
dt of subband j for item g is

.. math::

   c(dt, g) = c_{lo}(dt_l, g) + c_{hi}(dt_h, g - \lfloor (2\,dt_l + n_s) / (2 n_s) \rfloor)

which takes the high half's count from the item nearest its lag (dt_l / n_s
rounded half up). Counts are exact 18-bit sums.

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

Near history
------------

A near merge at level L reads high-half row h at lags up to

.. math::

   \mathrm{lag}(h) = \max\{dt_l : dt \text{ computed},\ dt_h = h\}

(0 when no computed row uses h). At stage 1 the high half is a single
channel, so it has one row whose lag is the largest dt_l of the merge. Each
high-half row keeps a tail of its
lag(h) samples before the current item, in a circular buffer of
ceil(lag(h) / 4) words of four samples (72 bits with SECDED), with its write
position kept beside it. Samples of the current item come from the stage
buffer. The tails of one merge lie in ascending row order from the entry's
base, so the near history of a beam and level takes

.. math::

   W_L = \textstyle\sum_{\text{near merges}} \sum_h \lceil \mathrm{lag}(h) / 4 \rceil

words. The exact tails need (sum of lag(h)) / 4 words, and the near history
must stay within 1.25 times that. Per-row rounding breaks this bound at full
size, as *Budgets* shows, so the near SRAM is sized on W_L itself and the
plan software refuses a plan whose W_0 + W_1 + W_2 exceeds the beam's share.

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

nsp_fdmt_far handles one item at a time. It takes the item's stage-6 rows
into one stage buffer and writes the high halves that stage 7 reads in later
items to external memory. It then runs the merges of stages 7 to N in plan
order, one output row a cycle, each stage into the other stage buffer. The
history reads of a merge are issued as its rows are walked, up to 512 rows
ahead of the arithmetic, so a merge never waits for the memory latency of
the one after it. The first row of a stage waits until every row of the stage
before it is in the stage buffer. The engine takes the next item's header
only after the last merge of the current item has finished.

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
