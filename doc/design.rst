Design
======

Structure
---------

The block runs on one clock, ``clk_i``, at 600 MHz, with one active-low
asynchronous reset, ``rst_ni``. The reset is synchronized inside ``nsp_top``
(asserted asynchronously, released on a clock edge).

.. code-block:: text

    AXI4-Stream  +--------+  +-----+  +--------+  +-----------+  +----------+  +--------+  +---------+  +------+  trigger
   ------------->| ingest |->| rfi |->| ladder |->| fdmt_near |->| fdmt_far |->| boxcar |->| cluster |->| cand |-------->
                 +--------+  +-----+  +--------+  +-----------+  +----------+  +--------+  +---------+  +------+
                                                                      |             |                        |
                                                                 +------------------------------------------------+  AXI4
                                                                 |                   nsp_mem                      |<------>
                                                                 +------------------------------------------------+
    APB  +----------------------------------------------------------------------------------------------------+
   ----->| ctrl: registers, plan banks, beam states, error log, interrupts, patrol scrub, initialization      |--> irq_o
         +----------------------------------------------------------------------------------------------------+

.. list-table:: Units
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Work
   * - nsp_ingest
     - Checks packets, orders them in a 16-slot reorder window and releases
       tiles of 32 channels by one packet span. Missing and rejected packets
       become flagged samples.
   * - nsp_rfi
     - Normalizes every sample to the cleaned format with a running mean and
       mean absolute deviation per beam and channel, excises outliers,
       applies the host and automatic masks and subtracts the zero-DM mean.
   * - nsp_ladder
     - Holds one packet span of every beam's cleaned samples in a SECDED
       grain buffer, forms the level-1 and level-2 samples and hands the
       three levels of a beam-grain to the near engine in work order.
   * - nsp_fdmt_near
     - Stages 1 to 6 of the transform in on-chip SRAM with 16 adder lanes.
   * - nsp_fdmt_far
     - The remaining stages, with their history in external memory.
   * - nsp_boxcar
     - Nine boxcar widths on every searched row, a noise estimate per row and
       the S/N of each width.
   * - nsp_cluster
     - Friends-of-friends grouping of hits into events, one candidate per
       event, its trigger event, and a progress event for every item it
       takes.
   * - nsp_cand
     - Candidate descriptors to the host ring, trigger records to the
       trigger port and overflow accounting.
   * - nsp_mem
     - The 512-bit AXI4 master for every external access, with SECDED, region
       checks and read reordering.
   * - nsp_ctrl
     - APB registers, plan banks, host mask, beam states, error log,
       interrupts, patrol scrub and initialization after reset.

Modes and sizes
---------------

The mode is chosen at run time from the mode register. Each full mode carries
262,144 channel-samples per millisecond, about 0.44 per cycle.

.. list-table:: Full-size modes
   :header-rows: 1

   * - Mode
     - Beams
     - Channels
     - Base sweep D
     - Largest sweep
     - Far stages
     - Cycles per beam and grain period
   * - Top size
     - 64
     - 4,096
     - 4,096
     - 16,384
     - 6
     - 75,000
   * - Many beams
     - 256
     - 1,024
     - 1,024
     - 4,096
     - 4
     - 18,750
   * - Many channels
     - 16
     - 16,384
     - 4,096
     - 16,384
     - 8
     - 300,000

Any smaller size is legal when every figure is a power of two within the
build maximums below. Tests run at such reduced sizes.

.. list-table:: Build maximums
   :header-rows: 1

   * - Build
     - Beams
     - Channels
     - Beams times channels
     - D
   * - Full (default)
     - 256
     - 16,384
     - 262,144
     - 4,096
   * - Reduced (``NSP_REDUCED`` defined)
     - 4
     - 1,024
     - 4,096
     - 1,024

At run time the beam count is 1 or more, the channel count at least 64 and D
at least 64. Unit and top-level simulations use the reduced build, and lint
and elaboration cover both builds.

Grains and work items
---------------------

A grain is 8 consecutive input samples. Grain g covers input samples 8g to
8g + 7, and its grain period is the time those samples take at the input.

The block searches at three levels of time resolution. Level 0 works on the
input samples. A level-1 sample is the exact sum of two consecutive level-0
samples and a level-2 sample the exact sum of two consecutive level-1
samples, so a level-L sample spans 2^L input samples.

The unit of work is the work item, which covers one beam, one level and one
grain across all channels or rows. A level-L item holds the 8 >> L samples of that level
that fall in the grain (8, 4 or 2), and level sample k of the item covers
input samples 8g + k 2^L to 8g + (k + 1) 2^L - 1. Every grain period has one
item per searching beam and level.

Work order
----------

Every unit after ingest handles items in one global order, so no unit
reorders work and the reference model can follow the design item by item.
Within one packet span (see *Packet input*) the order is:

#. beam 0, grain by grain in time order, and for each grain its level-0
   item, then its level-1 item, then its level-2 item,
#. beam 1 in the same way, and so on over the configured beams.

With a packet span of 8 samples this is, per grain period, beam 0 at levels
0, 1 and 2, then beam 1 at levels 0, 1 and 2, and so on. Every grain period
carries the same work, so no period is heavier than another. The ladder's
grain buffer holds the cleaned samples of every beam until the near engine
reaches them, and the ladder holds the level-1 and level-2 samples of one
beam-grain only while it sends that grain's level-0 item. Beams
that are not searching (see *Errors, beam states and configuration*) have no items, apart from the
header-only flush item described below.

Work-item header
----------------

A work-item header goes ahead of every item on every stream after ingest. It
has the fields of ``item_header_t`` in the shared package.

.. list-table:: Work-item header
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``beam``
     - Beam index.
   * - ``grain``
     - Grain index g, 32 bits, taken from the packet sequence numbers (see
       *Packet input*).
   * - ``level``
     - Level 0, 1 or 2.
   * - ``epoch``
     - Configuration epoch that the item runs under (see *Errors, beam states and configuration*).
   * - ``state``
     - Beam state at the item's grain (``beam_state_e``).
   * - ``prime_start``
     - The beam's prime start grain. History of grains before it reads as
       empty. Grains wrap at 2^32, so a grain lies before the prime start
       when the grain minus the prime start, taken modulo 2^32, is 2^31 or
       more. An item whose own grain lies before its prime start reads all
       of its transform and boxcar history as empty and is never searched.
   * - ``flush``
     - Asks the cluster to close every open cluster of the beam before it
       takes the item's hits.

The flush flag is set in two cases. The first item of a beam whose grain
equals its prime start carries it, which closes clusters left from an
earlier search. When a beam leaves the search (to OFF or QUARANTINE), ingest
sends one header-only item for the beam at level 0 of the first grain of the
new state, with the flush flag set and no samples or rows. It is the beam's
last item until it searches again.

With a packet span of 16 or 32 the flag set for a span goes on the item of
the span's first grain only. Of a grain's three items only the level-0 item
carries the flag, and the units after ingest pass a header-only item on
unchanged.

Streams
-------

Units pass valid/ready streams of packed structs from the shared package.
Every stream can stall, and a unit stalls its input when its output is full.
Data are dropped in only two places. Ingest drops a packet it rejects, and
nsp_cand drops a candidate or trigger it cannot queue. Both count what they
drop. The stream from nsp_fdmt_far to nsp_boxcar is an observation point for
the testbench and is defined bit for bit in *Transform*.
