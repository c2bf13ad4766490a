Budgets
=======

The figures below are for the top-size mode (64 beams, 4,096 channels,
D = 4,096) with items of 8, 4 and 2 samples at levels 0, 1 and 2 in every
grain period. They are per beam and grain period, for which the cycle budget
is 75,000 cycles and the port peak is 75,000 beats (one 64-byte beat a
cycle), so 50% of peak allows 37,500 beats.

Row counts depend on the transform plan. They were computed with the reference model's
plan code for an example band whose bottom edge lies at 0.8 times its top
edge, with levels 1 and 2 from row D/2. Memory beats follow the layouts in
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

The upstream sends a grain's packets within the next grain period, and the
level-0 items of a period are processed as their packets arrive. The levels 1
and 2 of all beams follow the last level-0 item, and the far engine at one
row a cycle is their slowest stage, 0.79 M cycles (1.32 ms) per level for 64
beams. One item crosses the pipeline in about 0.1 ms.

.. list-table:: Worst-case trigger latency in input sample intervals (target 16)
   :header-rows: 1
   :widths: 10 50 20 20

   * - Level
     - Composition
     - Latency
     - Margin
   * - 0
     - 15 waiting for the grain and its packets, 0.04 last beam, 0.1 pipeline
     - 15.1
     - 0.9
   * - 1
     - 14 waiting, 0.04, 1.32 level 1, 0.1
     - 15.5
     - 0.5
   * - 2
     - 12 waiting, 0.04, 1.32 level 1, 1.32 level 2, 0.1
     - 14.8
     - 1.2

These figures hold only while the memory keeps up. Under the 50% throttle the
memory traffic of a grain period takes longer than the period, so the
latency target is not met there either.

Storage
-------

.. list-table:: Storage at full size
   :header-rows: 1
   :widths: 40 40 20

   * - Store
     - Arithmetic
     - Size
   * - Near history
     - (28,662 + 21,608 + 21,608) words x 72 bits x 64 beams
     - 331 Mbit
   * - Near history with exact tails x 1.25
     - (83,140 + 65,199 + 65,199) / 4 x 1.25 words x 72 bits x 64 beams
     - 307 Mbit
   * - Ladder, levels 1 and 2 until their turn
     - 262,144 channels x 70 bits per grain, 1 grain at P = 8, 4 at P = 32
     - 18 Mbit (73 Mbit)
   * - RFI channel state
     - 262,144 x 72 bits
     - 19 Mbit
   * - External, per beam
     - far history 80 MB, boxcar area 5.5 MB
     - 86 MB

Per-row rounding of the near tails to whole words gives 1.38, 1.33 and 1.33
times the exact tails at levels 0, 1 and 2, so **the near history exceeds the
1.25 bound** by about 24 Mbit at full size. A beam's external data do not
fit a 64 MB region. ``BEAM_STRIDE`` must be 128 MB, and the data window for
64 beams 8 GB, against about 3 GB in the architecture plan. Far buffers are rounded up to a
power of two in items, which accounts for much of the excess.
