Budgets
=======

The figures below are for the top-size mode (64 beams, 4,096 channels,
D = 4,096) with items of 8, 4 and 2 samples at levels 0, 1 and 2 in every
grain period. They are per beam and grain period, for which the cycle budget
is 75,000 cycles and the port peak is 75,000 beats (one 64-byte beat a
cycle), so 50% of peak allows 37,500 beats.

Row counts depend on the transform plan. They were computed with the
reference model's plan code for a band from 1,500 MHz at the top edge to
1,200 MHz at the bottom edge, the default of the model's configuration, with
levels 1 and 2 from row D/2. Memory beats follow the layouts in
*External memory*, counting for each group of high-half rows every stored item
that its windows touch, with the current item taken from the stage buffer.
These are estimates from the transform plan and the layouts. No RTL has been measured
against them yet.

Work per beam and grain period
------------------------------

.. list-table:: Rows and samples
   :header-rows: 1

   * - Level
     - Near rows (stages 1 to 6)
     - Far rows (stages 7 to 12)
     - Searched rows
     - Row-samples searched
   * - 0
     - 28,602
     - 24,633
     - 4,096
     - 32,768
   * - 1
     - 16,314
     - 12,345
     - 2,048
     - 8,192
   * - 2
     - 16,314
     - 12,345
     - 2,048
     - 4,096

.. list-table:: Cycles (budget 75,000)
   :header-rows: 1
   :widths: 40 35 12 13

   * - Work
     - Arithmetic
     - Cycles
     - Share
   * - Near adds on 16 lanes
     - (28,602 x 8 + 16,314 x 4 + 16,314 x 2) / 16
     - 20,419
     - 27%
   * - Far rows, one row beat a cycle
     - 24,633 + 12,345 + 12,345
     - 49,323
     - 66%
   * - Boxcar row-samples, one a cycle
     - 32,768 + 8,192 + 4,096
     - 45,056
     - 60%
   * - Cluster hits, worst case of one per row-sample
     - as the boxcar
     - 45,056
     - 60%
   * - Boxcar reciprocal square roots
     - 11, 13 and 15 per row and item at levels 0, 1 and 2
     - 102,400
     - 137%

The boxcar needs a distinct g_w for the aligned and the unaligned count of
each narrow width and one for each wide width, 102,400 per beam and grain
period. One reciprocal square root unit delivers one a cycle, so the boxcar
needs two of them. The far engine's 66% has no share in the architecture plan.

.. list-table:: Memory beats (allowance 37,500)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Client
     - Level 0
     - Level 1
     - Level 2
     - Total
   * - Far reads
     - 8,759
     - 5,272
     - 7,530
     - 21,561
   * - Far writes
     - 3,914
     - 1,280
     - 793
     - 5,987
   * - Boxcar reads
     - 8,588
     - 4,986
     - 5,674
     - 19,248
   * - Boxcar writes
     - 3,318
     - 1,404
     - 1,233
     - 5,955
   * - All
     - 24,579
     - 12,942
     - 15,230
     - 52,751

The recomputed traffic is 52,751 beats, 141% of the 50% allowance and 70% of
port peak, against about 29,500 (79%) in the architecture plan (Novara-SPS
architecture, section Budgets for the top-size mode). **The top-size mode cannot
be sustained with the memory throttled to 50% of port peak.** The cause is
that levels 1 and 2 now run every grain period with short items. Their
per-item costs (state records, ring entries, count beats at lags that differ
row by row) no longer spread over 16 or 32 samples, and at level 2 the count
beats alone cost about one beat per high-half row.

.. list-table:: Read transactions
   :header-rows: 1
   :widths: 40 40 20

   * - Item
     - Arithmetic
     - Figure
   * - Far read bursts
     - one per row group and item run: 3,914 + 1,280 + 793
     - 5,987
   * - Boxcar read bursts
     - tails per row group, ring and state in bursts of 16: 1,563 + 528 + 357
     - 2,448
   * - All read bursts
     -
     - 8,435
   * - Average read burst
     - 40,809 / 8,435
     - 4.8 beats
   * - Sustainable
     - 64 tags at about 350 cycles: 75,000 x 64 / 350
     - 13,714
   * - Share of the tag pool
     - 8,435 / 13,714
     - 62%

The read transactions take 62% of the tag pool, above the architecture plan's 50% share.

Trigger latency
---------------

The upstream sends a grain's packets within the next grain period. In the
worst case every beam's packets of a grain arrive together at the end of that
period. The engines then handle the beams in work order, and a beam's three
items of the grain leave together, so the last beam's level-0 item is
preceded by the three items of each of the 63 earlier beams.

A beam's three items take 51,200 cycles at the slowest stage, the boxcar's
reciprocal square roots on the two units that the cycle table calls for, with
the far engine close behind. The 63 earlier beams therefore take
63 x 51,200 = 3,225,600 cycles, 5.38 ms or 5.38 input sample intervals. The
beam's own items take 32,768 cycles at level 0 (boxcar row-samples), 13,312 at
level 1 and 15,360 at level 2 (reciprocal square roots on two units), and one
item crosses the pipeline in about 0.1 ms.

.. list-table:: Worst-case trigger latency in input sample intervals (target 16)
   :header-rows: 1
   :widths: 10 50 20 20

   * - Level
     - Composition
     - Latency
     - Margin
   * - 0
     - 7 for the grain to complete, 8 for its packets, 5.38 earlier beams,
       0.05 own level-0 item, 0.1 pipeline
     - 20.5
     - -4.5
   * - 1
     - 6 for the grain, 8 for its packets, 5.38, 0.05 own level-0 item,
       0.02 own level-1 item, 0.1
     - 19.6
     - -3.6
   * - 2
     - 4 for the grain, 8 for its packets, 5.38, 0.05, 0.02, 0.03 own
       level-2 item, 0.1
     - 17.6
     - -1.6

**The trigger latency target is not met at the top size when the packets of
a grain arrive in one burst.** When the upstream spreads a grain's packets
evenly over the period in beam order, the engines keep pace with them at 68%
of the period, and the last beam waits only for its own items. This case is
an estimate of about 15.2 intervals at level 0, and it has not been run.
These figures also hold only while the memory keeps up. Under the 50%
throttle the memory traffic of a grain period takes longer than the period.

Storage
-------

.. list-table:: Storage at full size
   :header-rows: 1
   :widths: 40 40 20

   * - Store
     - Arithmetic
     - Size
   * - Near history
     - ((26,956 + 20,073 + 20,073) tail and count words x 98 bits
       + (13,743 + 9,047 + 9,047) pointer words x 47 bits) x 64 beams
     - 517 Mbit
   * - Near history with exact tails x 1.25
     - (81,434 + 63,664 + 63,664) / 4 x 1.25 words x 72 bits x 64 beams
     - 301 Mbit
   * - Ladder, levels 1 and 2 of one beam-grain
     - 16,384 channels x 70 bits before check bits, at every packet span
     - 1.1 Mbit
   * - RFI channel state
     - 262,144 x 72 bits
     - 19 Mbit
   * - External, per beam
     - far history 80 MB, boxcar area 5.5 MB
     - 86 MB

The near history is 2.15 times the exact tails, so **it exceeds the 1.25
bound**. Per-row rounding of the tails to whole words gives 1.32, 1.26 and
1.26 at levels 0, 1 and 2, and the count and pointer words add the rest (see
*Near history* in *Transform*). The full build's near RAMs hold
3 x 2^21 tail and count words and 3 x 2^20 pointer words, 764 Mbit.

A beam's external data do not fit a 64 MB region. ``BEAM_STRIDE`` must be
128 MB, and the data window for 64 beams 8 GB, against about 3 GB in the
architecture plan. Far buffers are rounded up to a power of two in items,
which accounts for much of the excess.
