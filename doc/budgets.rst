Budgets
=======

The block runs in one of three modes, and the figures below are per beam and
grain period in each. A grain period is 8 input intervals of 600,000
cycles, shared by the configured beams, so a beam and grain period has
75,000 cycles at the top size (64 beams of 4,096 channels, D = 4,096),
18,750 with 256 beams of 1,024 channels (D = 1,024) and 300,000 with 16
beams of 16,384 channels (D = 4,096). Items of 8, 4 and 2 samples at levels
0, 1 and 2 arrive in every grain period. The port peak is one 64-byte beat a
cycle, and the memory allowance is half of it, one beat every two cycles
with reads and writes counted together, because the device behind the port
is one DRAM channel.

In every mode each unit must stay under 75% of its cycles, so that its
stalls fit in the rest, and the port under 92% of its allowance with the
candidate ring at its full share, so that the engines' bubbles and the
memory's jitter fit in the rest.

Every estimate in this section is printed by ``make budget``, which runs the
estimator of the reference model (``nspmodel.budget``) on the plan that the
model's plan code computes for each mode for a band from 1,500 MHz at the
top edge to 1,200 MHz at the bottom edge, with levels 1 and 2 from row D/2.
The estimator walks every far merge and every boxcar part through the
layouts of *External memory* and counts beats and read requests per client,
level and item. Its tables are copied here from its output. The far unit
test checks the far engine's beats per item against the same estimator on a
reduced plan (``make test``), and ``make perf`` measures the full build
against it (see *Measured traffic*).

The boxcar shares four reciprocal square root units among its rows, so a
row costs max(n_s, ceil((10 + 2L) / 4)) cycles (see *Gain schedule* in
*Search*).

Top-size mode
-------------

.. list-table:: Rows and samples, 64 x 4,096, D = 4,096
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

.. list-table:: Cycles per beam and grain period, 64 x 4,096, D = 4,096 (budget 75,000)
   :header-rows: 1
   :widths: 60 20 20

   * - Work
     - Cycles
     - Share
   * - Near adds on 16 lanes
     - 20,653
     - 28%
   * - Far engine items back to back
     - 51,680
     - 69%
   * - Boxcar rows, max(n_s, ceil((10 + 2L) / 4)) cycles each
     - 49,155
     - 66%
   * - Boxcar reciprocal square roots on four units
     - 25,600
     - 34%
   * - Memory port, beats and bubbles
     - 72,285
     - 96%

Every unit's row carries its fixed cycles of the period's three items. The
near engine's are 78 cycles an item, the intercept of its measured cycles
per level-0 item at 64 and 1,024 channels (*Near engine* in *Transform*,
``make test``), and the far engine and the boxcar spend one cycle on each
item's header. The far engine's row also counts the input rows that the
previous item's final stage does not cover and 12 cycles of drain between
stages. The memory port is the busiest resource and sets the pace of a
beam's three items. Its row counts two cycles a beat with the ring's full
share, and sets 5% of the port's time aside for bubbles between requests.

.. list-table:: Memory beats, 64 x 4,096, D = 4,096 (allowance 37,500)
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Client
     - Level 0
     - Level 1
     - Level 2
     - Total
   * - Far reads
     - 8,744
     - 3,703
     - 3,486
     - 15,932
   * - Far writes
     - 3,910
     - 1,195
     - 743
     - 5,848
   * - Boxcar tail reads
     - 2,732
     - 1,230
     - 1,024
     - 4,986
   * - Boxcar tail writes
     - 1,366
     - 410
     - 256
     - 2,032
   * - Boxcar ring reads
     - 1,824
     - 1,140
     - 1,368
     - 4,332
   * - Boxcar ring writes
     - 456
     - 228
     - 228
     - 912
   * - Search clients
     - 19,032
     - 7,906
     - 7,104
     - 34,042
   * - Candidate ring writes, queue full
     -
     -
     -
     - 293
   * - All
     -
     -
     -
     - 34,335
   * - Share of the allowance
     -
     -
     -
     - 91.6%
   * - Search clients without the pair buffer
     -
     -
     -
     - 34,952

With the level-2 pair buffer the search clients take 34,042 beats, within
their aim of 34,100. The candidate ring writes one beat per descriptor, and
nsp_mem gives the ring a fixed share of the port, one beat every 256 cycles,
so a burst of candidates that keeps the candidate queue full takes at most
293 beats of a beam and grain period. That is still more than two million
descriptors a second for the block. The port then needs 34,335 beats, 91.6%
of the allowance. In a longer burst the queue fills and nsp_cand counts every
candidate that it cannot queue.

The estimate comes from five changes to the layouts, each kept because the
count shows that it pays:

#. The boxcar reads only the tail items that the narrow widths reach, at the
   lags given in *External memory*, instead of the whole tail.
#. The boxcar's state records move on chip. Read and written once per row
   and item, they cost 5,464 beats in external memory, the largest single
   saving for the storage it takes.
#. The on-chip record also keeps the row's previous item at every level,
   which removes the tail read at lag 1. At level 0 this saves 1,366 beats
   for 38 Mbit of record SRAM. In external memory the wider record would
   cost more than the read it saves, so this pays only on chip.
#. Far history at levels 1 and 2 uses beats that carry their counts,
   instead of beats of 6 and 12 rows with count beats of their own. A count
   beat of 24 rows spans so many lags that it is read almost once per row.
#. A level-2 beat holds two items of 4 rows, written once from the pair
   buffer of nsp_fdmt_far, which saves 913 beats against beats of one item
   of 8 rows (see *Pair buffer* in *Transform*).

Prefix sums and counts are stored modulo 2^24 and 2^25, which keeps every
window sum exact and fits 9 ring entries to a beat instead of 7.

The pair buffer holds the even item of every stored level-2 row of every
beam, because with beam-major order the previous item of every beam must be
kept. Beats written in part with ``wstrb`` were not used instead, because a
beat whose other item is not yet written would read back as uncorrectable.
The table below compares the shapes at the top size.

.. list-table:: Far beat shapes per item
   :header-rows: 1

   * - Level
     - Beat
     - Reads
     - Writes
     - Read requests
     - Pair buffer before check bits
     - Chosen
   * - 0
     - 3 rows by 8 samples, counts inside
     - 8,744
     - 3,910
     - 4,047
     - none
     - yes
   * - 0
     - 3 rows by 8 samples, rings of 2 groups interleaved, counts inside
     - 8,744
     - 3,910
     - 2,137
     - none
     - no
   * - 1
     - 6 rows by 4 samples, count beats of 24 rows
     - 5,480
     - 1,278
     - 1,361
     - none
     - no
   * - 1
     - 5 rows by 4 samples, counts inside
     - 3,703
     - 1,195
     - 1,243
     - none
     - yes
   * - 2
     - 12 rows by 2 samples, count beats of 24 rows
     - 7,691
     - 793
     - 931
     - none
     - no
   * - 2
     - 6 rows by 4 samples (2 items), count beats of 24 rows
     - 6,546
     - 777
     - 1,397
     - 18.8 Mbit
     - no
   * - 2
     - 8 rows by 2 samples, counts inside
     - 4,380
     - 758
     - 815
     - none
     - no
   * - 2
     - 4 rows by 4 samples (2 items), counts inside
     - 3,486
     - 743
     - 1,524
     - 18.8 Mbit
     - yes
   * - 2
     - 4 rows by 4 samples (2 items), rings of 2 groups interleaved, counts inside
     - 3,486
     - 743
     - 1,452
     - 18.8 Mbit
     - no

.. list-table:: Read requests per beam and grain period, 64 x 4,096, D = 4,096
   :header-rows: 1
   :widths: 70 30

   * - Item
     - Figure
   * - Far read requests
     - 6,815
   * - Far row groups read, the fewest far requests of this layout
     - 6,591
   * - Boxcar read requests
     - 605
   * - All read requests
     - 7,420
   * - Average read burst
     - 3.4 beats
   * - Sustainable with 64 tags at about 350 cycles
     - 13,714
   * - Share of the tag pool
     - 54%
   * - Share of the tag pool with one request per far group
     - 52%
   * - Share of the tag pool with the level-0 rings of two groups interleaved
     - 40%

Beats of 4 rows hold half the rows of the single-item level-2 beats, so the
far engine issues 711 more read requests. **The reads then take 54% of the
tag pool, above the plan's half** (``test_top_size_estimate_within_allowance``,
a strict expected failure). The reads still average 3.4 beats, and the tag
pool sustains the reads with room to spare.

The far engine reads the stored rows of one group of a merge as one run of
that group's slots, so every group that a merge reads costs at least one
request. The splits at a page or at the ring's wrap add few requests to
that, and without them the reads would still take more than half the pool.
Only a read that spans several groups can bring the figure to half.

Such a read needs the beats of neighbouring groups next to one another in
memory, but each group's slots form a ring of their own. If instead the
rings of two neighbouring groups alternate slot by slot, slot s of the even
group followed by slot s of the odd group, the odd group's rows, whose lags
are larger, mostly need the slot just before the even group's, and the
beats of the pair form one run. The shape table above counts this layout
with each pair read as one run where its beats are adjacent and one beat
at a time where they are not. At level 0 it reads the same beats with about
half the requests, and the reads then fit in half the tag pool, as the last
row of the table above shows. At level 2 it saves few requests. The layout
was not built. It moves the far history's addresses, so the history writer,
the merge unit's segments and load buffers and the fetch unit's requests
would all change, together with *External memory* and the far unit test's
counts. A merge with an odd number of groups would also need a whole pair
of rings, which moves the history bases of the plan and its commit checks.

Other modes
-----------

In the mode of 256 beams every beam has a quarter of the top size's cycles
for a quarter of its channels, so the fixed cycles of each item weigh four
times as much. In the mode of 16 beams the far stages are deeper but every
beam has four times the cycles.

.. list-table:: Rows and samples, 256 x 1,024, D = 1,024
   :header-rows: 1

   * - Level
     - Near rows (stages 1 to 6)
     - Far rows (stages 7 to 10)
     - Searched rows
     - Row-samples searched
   * - 0
     - 7,146
     - 4,107
     - 1,024
     - 8,192
   * - 1
     - 4,074
     - 2,059
     - 512
     - 2,048
   * - 2
     - 4,074
     - 2,059
     - 512
     - 1,024

.. list-table:: Cycles per beam and grain period, 256 x 1,024, D = 1,024 (budget 18,750)
   :header-rows: 1
   :widths: 60 20 20

   * - Work
     - Cycles
     - Share
   * - Near adds on 16 lanes
     - 5,335
     - 28%
   * - Far engine items back to back
     - 8,878
     - 47%
   * - Boxcar rows, max(n_s, ceil((10 + 2L) / 4)) cycles each
     - 12,291
     - 66%
   * - Boxcar reciprocal square roots on four units
     - 6,400
     - 34%
   * - Memory port, beats and bubbles
     - 14,147
     - 75%

.. list-table:: Memory beats, 256 x 1,024, D = 1,024 (allowance 9,375)
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Client
     - Level 0
     - Level 1
     - Level 2
     - Total
   * - Far reads
     - 1,418
     - 623
     - 580
     - 2,620
   * - Far writes
     - 637
     - 198
     - 122
     - 957
   * - Boxcar tail reads
     - 684
     - 309
     - 256
     - 1,249
   * - Boxcar tail writes
     - 342
     - 103
     - 64
     - 509
   * - Boxcar ring reads
     - 456
     - 285
     - 342
     - 1,083
   * - Boxcar ring writes
     - 114
     - 57
     - 57
     - 228
   * - Search clients
     - 3,651
     - 1,575
     - 1,420
     - 6,646
   * - Candidate ring writes, queue full
     -
     -
     -
     - 73
   * - All
     -
     -
     -
     - 6,720
   * - Share of the allowance
     -
     -
     -
     - 71.7%
   * - Search clients without the pair buffer
     -
     -
     -
     - 6,808

.. list-table:: Read requests per beam and grain period, 256 x 1,024, D = 1,024
   :header-rows: 1
   :widths: 70 30

   * - Item
     - Figure
   * - Far read requests
     - 1,122
   * - Far row groups read, the fewest far requests of this layout
     - 1,079
   * - Boxcar read requests
     - 168
   * - All read requests
     - 1,291
   * - Average read burst
     - 3.8 beats
   * - Sustainable with 64 tags at about 350 cycles
     - 3,429
   * - Share of the tag pool
     - 38%
   * - Share of the tag pool with one request per far group
     - 36%
   * - Share of the tag pool with the level-0 rings of two groups interleaved
     - 28%

.. list-table:: Rows and samples, 16 x 16,384, D = 4,096
   :header-rows: 1

   * - Level
     - Near rows (stages 1 to 6)
     - Far rows (stages 7 to 14)
     - Searched rows
     - Row-samples searched
   * - 0
     - 40,698
     - 33,015
     - 4,096
     - 32,768
   * - 1
     - 28,410
     - 16,631
     - 2,048
     - 8,192
   * - 2
     - 28,410
     - 16,631
     - 2,048
     - 4,096

.. list-table:: Cycles per beam and grain period, 16 x 16,384, D = 4,096 (budget 300,000)
   :header-rows: 1
   :widths: 60 20 20

   * - Work
     - Cycles
     - Share
   * - Near adds on 16 lanes
     - 31,237
     - 10%
   * - Far engine items back to back
     - 69,090
     - 23%
   * - Boxcar rows, max(n_s, ceil((10 + 2L) / 4)) cycles each
     - 49,155
     - 16%
   * - Boxcar reciprocal square roots on four units
     - 25,600
     - 9%
   * - Memory port, beats and bubbles
     - 90,519
     - 30%

.. list-table:: Memory beats, 16 x 16,384, D = 4,096 (allowance 150,000)
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Client
     - Level 0
     - Level 1
     - Level 2
     - Total
   * - Far reads
     - 11,448
     - 5,164
     - 4,773
     - 21,385
   * - Far writes
     - 5,400
     - 1,722
     - 1,056
     - 8,178
   * - Boxcar tail reads
     - 2,732
     - 1,230
     - 1,024
     - 4,986
   * - Boxcar tail writes
     - 1,366
     - 410
     - 256
     - 2,032
   * - Boxcar ring reads
     - 1,824
     - 1,140
     - 1,368
     - 4,332
   * - Boxcar ring writes
     - 456
     - 228
     - 228
     - 912
   * - Search clients
     - 23,226
     - 9,894
     - 8,704
     - 41,824
   * - Candidate ring writes, queue full
     -
     -
     -
     - 1,172
   * - All
     -
     -
     -
     - 42,996
   * - Share of the allowance
     -
     -
     -
     - 28.7%
   * - Search clients without the pair buffer
     -
     -
     -
     - 43,063

.. list-table:: Read requests per beam and grain period, 16 x 16,384, D = 4,096
   :header-rows: 1
   :widths: 70 30

   * - Item
     - Figure
   * - Far read requests
     - 9,759
   * - Far row groups read, the fewest far requests of this layout
     - 9,233
   * - Boxcar read requests
     - 605
   * - All read requests
     - 10,364
   * - Average read burst
     - 3.0 beats
   * - Sustainable with 64 tags at about 350 cycles
     - 54,857
   * - Share of the tag pool
     - 19%
   * - Share of the tag pool with one request per far group
     - 18%
   * - Share of the tag pool with the level-0 rings of two groups interleaved
     - 14%

Every unit stays under 75% of its cycles and the port under 92% of its
allowance in all three modes. The tightest figures are the top size's port
at 91.6% and the 256-beam mode's boxcar rows at 66% and memory port at 75%
of its cycles, of which 3.8 points are the bubble allowance.

Measured traffic
~~~~~~~~~~~~~~~~

Four cases at the top size and the many-beams case were run on the RTL of
this tree. The scaled rate and the every-level latency cases were run on the
RTL with the grain buffer, the item buffer, four root units and the level-2
pair buffer, before the spans of derived errors, the layout drain and the
fitted plans joined it. The many-beams, scaled rate and every-level latency
cases pass. The top-size rate, hit-storm and latency cases fail.

.. list-table:: Cases run with make perf and the long tests
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Figures
   * - Many beams, 64 x 128, D = 128, two spans to fill and eight measured,
       full build, RTL of this tree (``NSP_PERF_CASES=many_beams``)
     - Passes. No packet past its slot plus the window, the worst taken
       1,158 cycles after its slot against 1,164. At most 507 of 1,172 beats
       per beam in a grain period. Every ingest counter as expected. The last
       memory request came 0.69 grain periods after the last grain's period
       began
   * - Scaled rate, 2 x 1,024, D = 1,024, ten spans, reduced build, RTL of
       the rate work (``pytest -m long``, ``test_top_perf_scaled``)
     - Passes. No packet of the ten spans past its slot plus the window, the
       worst 1,158 cycles after its slot. At most 6,757 of 9,375 beats per
       beam in a grain period. Requests end within two grain periods of the
       last grain
   * - Rate, 2 x 4,096, D = 4,096, ten spans, full build, RTL of this tree
       (``NSP_PERF_CASES=rate``)
     - **Fails.** No packet past its slot plus the window, the worst 1,158
       cycles after its slot. At most 34,762 of 37,500 beats per beam in a
       measured grain period. The two beams together move 55,032 to 57,264
       beats in each measured period, where the input brings work for about
       68,000, so the block falls behind and its memory requests still run
       two grain periods after the last grain's. The far engine is held up
       in 5.3% to 10.5% of each period, and the boxcar takes rows in 8.0% to
       10.5%. The case took 36 minutes
   * - Hit storm, as the rate case with 16 grains, full build, RTL of this
       tree (``NSP_PERF_CASES=hit_storm``)
     - **Fails** on two of ten checks. No packet late, 859 candidates
       written, 7,513 lost and counted by ``CountCandOverflow`` and by 57
       overflow descriptors, no two ring writes closer than 256 cycles, at
       most 34,797 beats per beam. No grain period was held full in every
       quarter, and memory requests still run two grain periods after the
       last grain's. The case took 53 minutes
   * - Latency at the top size, as the rate case with 9 level-0 pulses in
       beam 1 over 22 grains, full build, RTL of this tree
       (``NSP_PERF_CASES=latency_top``)
     - **Fails.** The trigger port gave eight of the model's nine records,
       those of the first eight pulses, 11.41, 20.96, 23.46, 25.92, 28.44,
       30.87, 33.36 and 35.82 input intervals after their pulses. The ninth
       had not come out when the case ended after 22 grains, so the bench
       stopped at the count and did not compare the records' fields. The case
       took 61 minutes
   * - Latency at every level, 2 x 128, D = 128, full build, RTL of the rate
       work (``NSP_PERF_CASES=latency_levels``)
     - Passes. 17 triggers at every grain position equal to the model, worst
       latency 15.06, 15.94 and 14.28 input intervals at levels 0, 1 and 2.
       The reorder window lasts two intervals at this size, and the bench
       uses all of it

The rate case shows that the block does not sustain the top-size rate. The
intake keeps the schedule because the grain buffer holds the waiting
samples, but the engines behind it take about 83% of the work that arrives.
Which engine holds the rate at this size was not found. The near engine's
13.3 row-samples a cycle against 16 (*Transform*) is 83% of its need and is
the nearest figure. The top-size latency case shows the same backlog, as
from the second trigger on each comes about 2.5 intervals later than the
one before.

The other figures of this section were measured with ``make perf`` before
the rate work merged. That RTL had no grain buffer in nsp_ladder, no item
buffer between nsp_fdmt_far and nsp_boxcar, two root units where the boxcar
now has four, and no level-2 pair buffer, so the far beats of its level-2
items follow the single-item beats of 8 rows.

``make perf`` runs the full build at the input rate of the requirements,
with the memory model at 300-cycle read latency and a 50% throttle and with
assertions on. Every case starts from reset, loads its plan through the
register port and sends noise in packets of 8 samples. The input interval is
B x C / 0.44 cycles for B beams of C channels, so every size brings
channel-samples at the top size's rate per cycle. The bench sends by the
worst case of the input schedule (see *Input timing* in *Packet input*).
Each packet is released so that its trailer is offered at its deadline, the
end of its slot plus the reorder window, and any back-pressure therefore
makes it late. Grain period k starts at the end of grain k's last sample, so
it holds that grain's delivery and its work.

The bench sees only the ports of nsp_top and the far-to-boxcar observation
point. The specification gives no busy counter per unit, so for every
handshake the bench counts the cycles in which data move (working), the
cycles in which the producer offers data that the consumer does not take
(blocked) and the cycles in which the producer offers nothing (starved).
Writes are charged to a client by their write ID. Reads carry a tag, so a
read is charged to the boxcar when it falls in the boxcar area at the start
of a beam region and to the far engine otherwise. Each beam is charged its
own beats and its part of the ring's.

A case fails on any of these:

* A packet is taken after its deadline.
* An ingest counter shows input loss. ``CountReceived`` of every beam must
  equal the packets sent to it, where beam 0 also counts the frame packet
  with which the bring-up applies the geometry (see *Geometry changes* in
  *Packet input*). The gap, reject, short, duplicate, late, CRC and header
  counters must read 0.
* A beam takes more than its allowance in a measured grain period. The
  allowance is 37,500 beats at 4,096 channels and scales with the channels,
  so that every size may use half of the port's beats.
* Memory requests still run two grain periods after the last grain's period.

The hit-storm case measures every grain period up to the last one with a
memory request. It counts a grain period as held full when
``CountCandOverflow`` grows in each quarter of it. It also fails when fewer
than two grain periods are held full, when the ring writes fewer than 95% of
its share (one beat every ``RingInterval`` cycles) in a held period, when a
window of 100 ring intervals holds more than one ring request above the
share, or when a candidate is neither written nor counted. The latency cases
fail when a trigger record differs from the model or leaves more than 16
input intervals after the end of its completing sample.

.. list-table:: Cases of make perf
   :header-rows: 1
   :widths: 18 42 22 18

   * - Case
     - Input
     - Length
     - Result
   * - Many beams (``perf_many_beams``)
     - 64 beams of 128 channels, D = 128, three levels
     - 2 grain periods that fill the pipe and 8 measured
     - Passes with 2 measured
   * - Scaled rate (``perf_rate_scaled``)
     - Two beams of 1,024 channels, D = 1,024, three levels
     - As above
     - Passes
   * - Rate (``perf_rate``)
     - Two beams of 4,096 channels, D = 4,096, three levels
     - As above
     - Fails
   * - Hit storm (``perf_hit_storm``)
     - As the rate case, with a candidate threshold of S/N 1 and linking
       lengths of 0
     - 16 grain periods
     - Fails
   * - Latency at the top size (``perf_latency_top``)
     - As the rate case, with 9 level-0 pulses in beam 1
     - 22 grain periods
     - Fails
   * - Latency at every level (``perf_latency_levels``)
     - Two beams of 128 channels, D = 128, with 18 pulses in beam 1 at
       levels 0, 1 and 2
     - 59 grain periods
     - Passes

``NSP_PERF_CASES`` picks cases by the names without ``perf_``, and
``NSP_PERF_GRAINS`` sets the measured grain periods of the three rate
cases. The long test ``test_top_perf_scaled`` runs the scaled rate case on
the reduced build (``pytest -m long``). The 64-beam case fills the grain
buffer of nsp_ladder, but no port or observation point shows the buffer's
fill, so the case reports how late the intake takes each grain's packets
against their slots instead.

Levels 1 and 2 search sweeps above D, so at the top size their first
windows close more than 4,096 input samples after the prime start, over
500 grain periods. The top-size latency case therefore carries level-0
pulses at every position of a grain, and the levels case covers levels 1
and 2 at 128 channels.

The full model takes about 32 minutes to build with two compile jobs on the
shared machine. ``NSP_PERF_THREADS=2`` builds it with two Verilator threads
in a folder of its own, which took 31 minutes with one compile job. The
table gives the speeds of the 64-beam case, measured while other jobs kept
15 to 18 of the machine's 8 cores busy, so the threaded model got about 1.2
cores. The threads gave no gain there, and the cases run on one thread.

.. list-table:: Simulation speed of the full model, 64-beam case
   :header-rows: 1

   * - Model
     - Cycles simulated
     - Speed
   * - One thread
     - 459,476 from reset
     - 148 cycles a second
   * - Two threads
     - 52,639 from reset
     - 135 to 154 cycles a second

The reduced build runs the scaled rate case at 430 to 680 cycles a second.
The top-size rate and hit-storm cases ran at 220 to 390 cycles a second on
one thread, with their runs given a larger share of the loaded machine.

Many-beams case
^^^^^^^^^^^^^^^

The many-beams case ran with ``NSP_PERF_CASES=many_beams
NSP_PERF_GRAINS=2``, two measured grain periods after the two that fill the
pipe. It fails one check, the lateness of the intake. Its four grain
periods give the same figures to within 1%, and the table gives those of
grain period 1. Lateness is counted from the
end of each packet's slot, against a reorder window of 1,164 cycles.

.. list-table:: Many-beams case, grain period 1 (148,945 cycles)
   :header-rows: 1
   :widths: 70 30

   * - Figure
     - Value
   * - Far and boxcar beats of all beams
     - 7,168 and 25,600
   * - Most beats of one beam
     - 512 of 1,172 allowed
   * - Packets past their slot plus the window
     - 216 of 256
   * - Lateness of the grain's packets, average and worst
     - 34,907 and 82,194 cycles
   * - Sender blocked by ingest
     - 92,588 cycles
   * - Far engine blocked by nsp_boxcar
     - 86,889 cycles (58%)

Each beam takes 112 far and 400 boxcar beats, exactly the estimate, so
the memory port is not the limit. The input is. Ingest takes the first 40
packets of each grain on time and then takes the other beams only as the
engines finish their items, so the last beam's packets are taken about
82,000 cycles, 70 reorder windows, after their slots. The lateness does not
grow from grain to grain, because the 192 items of a grain period finish
within it. The grain buffer of nsp_ladder is not in this build, and no port
shows a buffer's fill, so the case reports the intake's lateness instead.

The other checks pass. ``CountReceived`` reads 16 for every beam and 17
for beam 0 with the frame packet, the loss counters read 0, and the last
memory request comes 0.81 grain periods after the last grain's period
began. The run ended with an error of cocotb after the case's result,
because the bench's source file was edited while it ran and cocotb reads it
again to record the result.

Scaled rate case
^^^^^^^^^^^^^^^^

The scaled rate case ran on the reduced build as ``test_top_perf_scaled``
(``pytest -m long``), with eight measured grain periods of 37,236 cycles.
It fails one check. The grains' packets are taken on time up to grain 7.
Then back-pressure holds 8 packets of grain 8 up to 947 cycles and 8 of
grain 9 up to 3,300 cycles past their slot plus the window.

.. list-table:: Scaled rate case, measured grain periods 2 to 9
   :header-rows: 1
   :widths: 70 30

   * - Figure
     - Range over the periods
   * - Beats of one beam
     - 5,890 to 6,807 of 9,375 allowed
   * - Far engine blocked by nsp_boxcar
     - 12,422 to 14,552 cycles (33% to 39%)
   * - Far-to-boxcar beats moved
     - 3,631 to 4,102
   * - nsp_mem blocked on write data
     - 2,659 to 3,286 cycles

The ingest counters show no loss. ``CountReceived`` reads 321 for beam 0
and 320 for beam 1, the 320 packets of the run and the bring-up's frame
packet. The last memory request comes 1.85 grain periods after the last
grain's period began, inside the limit of two. The far engine waits for the
boxcar in over a third of the cycles, the backlog grows, and it reaches the
input after eight grains.

Earlier top-size runs
^^^^^^^^^^^^^^^^^^^^^

The two subsections below come from the bench before the input schedule. It
sent each grain's packets in one burst that ended with the input interval
after the grain's last sample, checked only each grain's last packet
against a reorder window of 16 packets at the pace of one grain period, and
ran three grains in the hit-storm case. They were not repeated on the
schedule.

Rate case
^^^^^^^^^

The block does not sustain the top-size rate. The table below gives the
figures of ``make perf`` with ``NSP_PERF_CASES=rate NSP_PERF_GRAINS=4`` for
the grain periods that ended before this page was written. Lateness is the
time from the end of a grain's delivery interval to the acceptance of its
last packet, against a reorder window of 9,309 cycles.

.. list-table:: Rate case per grain period (148,945 cycles)
   :header-rows: 1

   * - Grain period
     - Beats of beam 0
     - Beats of beam 1
     - Far-to-boxcar beats
     - Far engine blocked (cycles)
     - Sender blocked (cycles)
     - Lateness of the grain (cycles)
   * - 0
     - 34,990
     - 3,547
     - 8,196
     - 45,676
     - 14,884
     - about 15,000
   * - 1
     - 18,438
     - 31,439
     - 11,864
     - 69,223
     - 14,849
     - about 15,000
   * - 2
     - 16,916
     - 34,137
     - 12,166
     - 64,478
     - 42,228
     - about 42,000
   * - 3
     - 34,625
     - 16,320
     - 10,875
     - 61,752
     - 100,081
     - about 100,000
   * - 4
     - 30,669
     - 19,523
     - 12,214
     - 68,140
     - 132,306
     - about 157,000
   * - 5
     - 16,863
     - 34,990
     - 10,900
     - 58,595
     - 144,080
     - about 215,000

Every beam stays below the allowance of 37,500 beats in every grain period.
In grain period 0, which holds beam 0's first items alone, beam 0 takes
22,728 far beats and 12,262 boxcar beats, exactly the estimate of *Memory
beats*. The memory port is not the limit. From grain period 1 on, the two
beams take about 50,000 beats a grain period, two thirds of their
allowance, and the memory model holds back write data in at most 10% of the
cycles.

The limit shows at the observation point. Each beam needs 8,195
far-to-boxcar beats a grain period (three headers and one beat per searched
row), so two beams need 16,390. From grain period 1 on the stream moves
10,875 to 12,214 of them, while the far engine waits for nsp_boxcar in 41%
to 47% of the cycles. The pipeline therefore finishes two thirds to three
quarters of the work that the input brings, back-pressure reaches the input,
and each grain's packets finish later than the last. Even the first two
grains finish about 15,000 cycles late. The bench sends a grain's 4,608
beats in about 4,900 cycles, and ingest takes them in about 19,500, one beat
in four cycles.

Hit-storm case
^^^^^^^^^^^^^^

The hit-storm case sets ``CAND_THRESHOLD`` to S/N 1 and every linking length
to 0, so that nearly every hit closes as a candidate of its own. A window is
searched only when the samples since the prime start cover its sweep and
width (see *Eligibility* in *Search*). In the case's three grains only the
lowest level-0 rows are therefore searched, and their candidates come in a
burst within each level-0 item, not over a whole grain period.

The table below gives the figures of ``make perf`` with
``NSP_PERF_CASES=hit_storm``. Beats are per beam and count reads and writes
together. A beam's total includes half of the ring writes, as in the
allowance check, rounded to whole beats. Grain period 4 ends with the run
after 84,414 cycles.

.. list-table:: Hit-storm case per grain period (148,945 cycles)
   :header-rows: 1

   * - Grain period
     - Far beats of beam 0
     - Boxcar beats of beam 0
     - Far beats of beam 1
     - Boxcar beats of beam 1
     - Ring writes
     - Beats of beam 0
     - Beats of beam 1
   * - 0
     - 22,728
     - 12,262
     - 3,295
     - 244
     - 4
     - 34,992
     - 3,541
   * - 1
     - 12,933
     - 5,546
     - 19,433
     - 12,018
     - 7
     - 18,482
     - 31,454
   * - 2
     - 10,179
     - 6,716
     - 22,728
     - 11,518
     - 13
     - 16,902
     - 34,252
   * - 3
     - 22,344
     - 12,262
     - 12,409
     - 3,784
     - 72
     - 34,642
     - 16,229
   * - 4
     - 0
     - 0
     - 10,319
     - 9,222
     - 14
     - 7
     - 19,548

Every beam stays below the allowance of 37,500 beats in every grain period.
The queue fills and its overflow is counted. The ring holds 110
descriptors with consecutive sequence numbers, 106 normal ones (50 of beam
0 and 56 of beam 1, equal to ``CountCandidates``) and 4 overflow
descriptors that carry 67 lost candidates, equal to ``CountCandOverflow``.
The last memory request is at cycle 948,715, 2.43 grain periods after the
last grain's period began.

The case failed two checks. The grains' last packets were taken 15,109,
15,074 and 41,965 cycles after their delivery intervals, past the reorder
window of 9,309 cycles, as in the rate case. ``CountReceived`` of beam 0
read 385 where the bench expected 384 packets. The extra packet is the
frame packet of beam 0 with which the bring-up applies the geometry. The
window stores it, so ``CountReceived`` counts it as *Packet input*
specifies, and no counter is cleared by a commit. The bench now expects it,
and ``test_top_bringup_counts`` (``make test``) checks every ingest counter
across the bring-up.

Trigger latency
---------------

The packets of a grain arrive by the input schedule of *Packet input*, so
the last of them is taken within one input interval after the grain's last
sample plus the reorder window's 16 slots, 0.002 intervals at the top size.
A level-0 sample then waits at most 7 intervals for its grain to complete
and 1.002 for delivery. The engines handle
the beams in work order, so the last beam's items wait for the three items
of each earlier beam. A beam's three items take as long as their memory
beats need, with the ring's full share and 5% of the port's time for
bubbles, because the memory port is the slowest resource in every mode. The
beam's own items follow at the pace of their slowest unit, and one item
crosses the pipeline in about 0.1 ms. A level-1 sample is complete after 2
input samples and a level-2 sample after 4, so they wait 6 and 4 intervals
for the grain. The figures come from the estimator.

.. list-table:: Worst-case trigger latency in input intervals, 64 x 4,096, D = 4,096 (target 16)
   :header-rows: 1

   * - Level
     - Grain
     - Delivery
     - 63 earlier beams
     - Own items
     - Pipeline
     - Total
   * - 0
     - 7
     - 1.002
     - 7.59
     - 0.07
     - 0.1
     - 15.76
   * - 1
     - 6
     - 1.002
     - 7.59
     - 0.09
     - 0.1
     - 14.79
   * - 2
     - 4
     - 1.002
     - 7.59
     - 0.12
     - 0.1
     - 12.81

.. list-table:: Worst-case trigger latency in input intervals, 256 x 1,024, D = 1,024 (target 16)
   :header-rows: 1

   * - Level
     - Grain
     - Delivery
     - 255 earlier beams
     - Own items
     - Pipeline
     - Total
   * - 0
     - 7
     - 1.002
     - 6.01
     - 0.01
     - 0.1
     - 14.13
   * - 1
     - 6
     - 1.002
     - 6.01
     - 0.02
     - 0.1
     - 13.13
   * - 2
     - 4
     - 1.002
     - 6.01
     - 0.02
     - 0.1
     - 11.14

.. list-table:: Worst-case trigger latency in input intervals, 16 x 16,384, D = 4,096 (target 16)
   :header-rows: 1

   * - Level
     - Grain
     - Delivery
     - 15 earlier beams
     - Own items
     - Pipeline
     - Total
   * - 0
     - 7
     - 1.002
     - 2.26
     - 0.08
     - 0.1
     - 10.45
   * - 1
     - 6
     - 1.002
     - 2.26
     - 0.12
     - 0.1
     - 9.48
   * - 2
     - 4
     - 1.002
     - 2.26
     - 0.15
     - 0.1
     - 7.51

The top size's level-0 figure leaves 0.23 intervals of margin with a full
candidate queue. Bubbles above 5% of the port's time use up that margin.

``test_top_latency`` measures the latency on the reduced build with two
beams of 64 channels and D = 64 (``make test``). The testbench sends at the
input rate of the requirements, one interval being beams x channels / 0.44
cycles, and offers every packet's trailer at the end of its slot in the
input schedule of *Packet input*. The memory model has 300-cycle read
latency and a 50% throttle. Pulses in the last beam complete their boxcars
at every position of a grain that each level has, and each trigger's delay
is counted from the end of the interval of its completing sample.
``test_top_latency_short_window`` (``pytest -m long``) runs the same bench
with two beams of 256 channels and offers every trailer at its deadline, the
end of its slot plus the reorder window. It uses a different seed and one
level-1 pulse ending two samples earlier, so that the model's triggers again
reach every position.

A round of two beams of 64 channels has four packets, so the reorder
window's 16 slots last four intervals, where they last 0.002 intervals in
the three modes. A sender that used the whole window at this size would add
delivery time that no mode has, so the case at 64 channels keeps to the
slots. With 256 channels a round has 16 packets and the window lasts one
interval.

.. list-table:: Measured trigger latency in input intervals on the input schedule (target 16)
   :header-rows: 1

   * - Level
     - Triggers
     - Two beams of 64 channels, trailers at their slots (``make test``)
     - Two beams of 256 channels, trailers at their deadlines (``pytest -m long``)
   * - 0
     - 8
     - 14.96
     - 11.08
   * - 1
     - 4
     - 15.22
     - 10.40
   * - 2
     - 2
     - 13.33
     - 8.57

Every trigger meets the target in both cases, and every packet was taken
within its slot plus the window. The figures at 256 channels were taken on
the plans before their ratios were fitted to the ideal sweeps. With the
fitted plans the same pulses no longer give level-0 triggers at every
position of a grain there, so that case stops at its check of the positions
and is a strict expected failure. The case at 64 channels moved two pulses
for the fitted plans, the level-1 pulse at sweep 100 to end at sample 205
and the level-2 pulse at sweep 156 to end at sample 159.

At this size the fixed pipeline delays of an item are a larger share of an
interval than at the top size, so the measurement does not replace the
estimate for the top-size mode.

``make perf`` repeats the measurement on the full build in
``perf_latency_levels``, with two beams of 128 channels and D = 128, the
largest size at which pulses at all three levels fit the simulation time.
Its 18 pulses in beam 1 give 17 triggers in the model, which reach every
position of a grain at every level, and the trigger port's records match
them. The level-0 case at the top size, ``perf_latency_top``, misses the
target, most likely because the block falls behind the top-size rate (see *Measured
traffic*).

.. list-table:: Measured trigger latency of the full build in input intervals (target 16)
   :header-rows: 1

   * - Level
     - Triggers
     - Worst latency
   * - 0
     - 8
     - 13.34
   * - 1
     - 7
     - 13.99
   * - 2
     - 2
     - 12.63

Storage
-------

``make budget`` prints every table of this part from the RAM sizes of the
full build. Each level's near history is built for the largest need of the
three full modes, rounded up to whole rows of macros (see *Near history* in
*Transform*). The table below sets the words that the plan of this section
needs for 64 beams against the words of the full build. The 64-beam mode
sets every level.

.. list-table:: Near history per level, 64 beams, full build
   :header-rows: 1

   * - Level
     - Tail words needed
     - Tail words built
     - Used
     - Pointer words needed
     - Pointer words built
     - Used
     - Mbit
   * - 0
     - 1,660,544
     - 1,671,168
     - 99%
     - 929,472
     - 929,792
     - 100%
     - 207.5
   * - 1
     - 1,282,240
     - 1,294,336
     - 99%
     - 591,936
     - 593,920
     - 100%
     - 154.8
   * - 2
     - 1,282,240
     - 1,294,336
     - 99%
     - 591,936
     - 593,920
     - 100%
     - 154.8

.. list-table:: On-chip SRAM per unit, full build
   :header-rows: 1
   :widths: 60 40

   * - Unit
     - Mbit with check bits
   * - nsp_fdmt_near
     - 519.42
   * - nsp_boxcar
     - 155.53
   * - nsp_ladder
     - 87.00
   * - nsp_fdmt_far
     - 34.92
   * - nsp_rfi
     - 30.69
   * - nsp_ctrl
     - 6.64
   * - nsp_cluster
     - 1.18
   * - nsp_ingest
     - 0.72
   * - nsp_mem
     - 0.54
   * - nsp_cand
     - 0.03
   * - All units
     - 836.66

The table counts the stored bits of every RAM that sits on macros, with its
check bits, and leaves out the arrays of 4,096 bits or less that the RAM
wrappers keep in flops. The far history and the boxcar tails and ring are
in external memory. The units hold these buffers.

* nsp_ladder holds the grain buffer, one packet span of 32 samples for
  every beam in 9 RAMs of 132,096 words of 72 bits.
* nsp_fdmt_far holds the pair buffer, 524,288 words of 58 bits, and the item
  buffer that it passes to nsp_boxcar, 1.39 Mbit in 4 RAMs of 4,096 x 72 and
  2 of 4,096 x 26 bits.
* nsp_boxcar holds the state records with the 38-bit lagged prefix of the
  noise update, in 5, 4 and 4 words of 68, 67 and 59 bits with check bits
  at levels 0, 1 and 2.

.. list-table:: Pair buffer words per beam, full build
   :header-rows: 1

   * - Mode
     - Stored level-2 rows
     - Words of a beam
     - Used
   * - 64 x 4,096, D = 4,096
     - 5,860
     - 8,192
     - 72%
   * - 256 x 1,024, D = 1,024
     - 956
     - 2,048
     - 47%
   * - 16 x 16,384, D = 4,096
     - 8,098
     - 32,768
     - 25%

The pair buffer's words are shared equally by the configured beams, and
every mode's stored level-2 rows fit a beam's share.

.. list-table:: On-chip SRAM against the plan's limit, full build
   :header-rows: 1
   :widths: 60 40

   * - Store
     - Mbit with check bits
   * - All units, with the grain, pair and item buffers and the lagged noise state
     - 836.66
   * - Limit of the plan at P = 32
     - 905.00

The full build's on-chip SRAM, with the grain, pair and item buffers and the
lagged noise state, fits the plan's limit for a packet span of 32 samples.

.. list-table:: Storage of the layouts at full size
   :header-rows: 1
   :widths: 70 30

   * - Store
     - Size
   * - Boxcar state records, on chip
     - 114.8 Mbit before check bits
   * - Far read-ahead queues and load buffers, on chip
     - 0.17 Mbit
   * - Far history, external, per beam
     - 79.3 MB
   * - Boxcar tails and ring, external, per beam
     - 8.7 MB

The far history takes most of a beam's external data, because every far
buffer is a power of two in items. ``BEAM_STRIDE`` must be 128 MB, and the
data window for 64 beams 8 GB.
