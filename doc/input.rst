Packet input
============

Packet format
-------------

Packets arrive on a 256-bit AXI4-Stream. Bytes are little-endian within a
beat, so byte j of a beat is bits 8j + 7 to 8j. A packet carries 32 channels
of one beam for up to 32 time samples and has one header beat, 2n payload
beats and one trailer beat with ``tlast``, 2n + 2 beats in all.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Format code, ``8'h4E``
   * - 15:8
     - Sample count n
   * - 31:16
     - Beam
   * - 47:32
     - First channel, a multiple of 32
   * - 79:48
     - Sequence number s
   * - 255:80
     - Zero. Covered by the CRC and not checked.

The payload is sample-major. Time sample k (0 to n - 1) takes beats 2k and
2k + 1 after the header. Beat 2k holds channels first + 0 to first + 15 and
beat 2k + 1 channels first + 16 to first + 31, channel i of a beat in bits
16i + 15 to 16i as unsigned 16-bit power.

The trailer holds the CRC-32 of IEEE 802.3 (the value of ``zlib.crc32``) in
bits 31:0, computed over the 32 bytes of every header and payload beat in
order. The rest of the trailer is zero and not checked.

Channels are numbered from the top of the band, so channel 0 has the highest
frequency. The same numbering holds everywhere in the block.

Packet span and global order
----------------------------

The packet span P is 8, 16 or 32 samples, set by the mode register. Packet s
of a beam covers input samples sP to sP + P - 1, so it carries grains sP/8 to
(s + 1)P/8 - 1. A packet with n < P has its samples n to P - 1 missing.

With B configured beams and G = channels / 32 channel groups, the packets are
expected in the global order of (sequence, beam, channel group). The global
index of a packet is

.. math::

   i = (s \cdot B + b) \cdot G + c / 32

for sequence number s, beam b and first channel c. One round is B x G
packets, the packets of one span for every beam. Every packet should arrive
within 16 places of its position in this order. Packets of beams that are
configured but not enabled keep their places in the order, and the sender
may omit them.

Sequence numbers wrap at 2^32, and the global order wraps with them, so the
round of sequence 0 follows the round of sequence 2^32 - 1. Ingest takes
every position and distance in the rules below modulo the length of the
order, 2^32 x B x G, and counts a distance from the head as negative when it
lies half of that length or more ahead.

Input timing
------------

You send the packets of a span in global order, spread over the P/8 input
intervals that follow the span's last sample. The input schedule divides
that time evenly among the N = B x G packets of the round, so packet i of
the round (0 to N - 1 in global order) has the slot that ends i + 1 N-ths of
the way through it. A packet keeps the schedule when its trailer is taken no
later than the end of its slot plus the time of the reorder window, which is
16 slots. With t_s the end of the span's last sample interval and T the
input interval, the deadline of packet i is

.. math::

   t_i = t_s + (i + 17) \cdot \frac{P}{8} \cdot \frac{T}{N}

You may send faster than the schedule, and you may send a packet out of
order within its 16 places of the window, as long as every packet meets its
own deadline.

The front end (ingest, nsp_rfi and the grain buffer of nsp_ladder) takes
packets at no less than 1.3 times the schedule's rate, headers and trailers
counted. It therefore takes every packet of a sender that keeps the schedule
and makes no sequence jump by the packet's deadline (see *Flow control*). A
packet of P samples has 2P + 2 beats over P/8 intervals, so the schedule's
rate in beats is highest with P = 8, where the header and trailer weigh most.
The table gives the figures of the top-size mode at 600 MHz with P = 8.

.. list-table:: Input schedule at the top size
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Packets in a round
     - 8,192
   * - Slot of a packet
     - 73.2 cycles
   * - Reorder window
     - 1,172 cycles
   * - Schedule rate
     - 0.246 beats a cycle
   * - Least rate of the front end
     - 0.32 beats a cycle

The trigger latency target holds only for a sender that keeps the schedule
with a packet span of 8 (see *Budgets*). In the three modes the reorder
window lasts less than 0.01 input intervals. At sizes with few packets in a
round it lasts longer, four intervals at two beams of 64 channels, and a
sender that uses it adds that time to the latency of its beam's triggers. A
later packet is still taken while its window place is open, but the latency
of its beam's triggers is then not bounded.

Checks
------

Ingest takes a packet as every beat up to and including the beat with
``tlast``. The last beat is the trailer. It checks the packet in this order
and rejects it at the first check that fails:

.. list-table:: Packet checks
   :header-rows: 1
   :widths: 20 50 30

   * - Error kind
     - Rejected when
     - Detail field
   * - ``ErrCrc``
     - The CRC over every beat before the trailer differs from the trailer.
     - 0
   * - ``ErrHeader``
     - The format code is wrong, n is 0 or above P, the beam is not below B,
       or the first channel is not a multiple of 32 below the channel count.
     - Bit 0 format, bit 1 count, bit 2 beam, bit 3 channel
   * - ``ErrLength``
     - The packet does not have exactly 2n + 2 beats. Beats past 66 are
       discarded as they arrive.
     - Beat count, saturated at 65,535
   * - ``ErrSeqJump``
     - The packet meets the sequence-jump rule (see below).
     - 0 rejected, 1 jump confirmed

A packet rejected for CRC or header errors is logged against the beam in its
header when that beam is below B, and otherwise against beam 0 with bit 15 of
the detail set. The header fields are in range when the beam is below B and
the first channel is a multiple of 32 below the channel count, because these
fields and the sequence number place the packet in the global order. The
format code and the sample count take no part in this. The logged grain is the
packet's first grain when the header fields are in range, and the window
head's grain otherwise. A confirmed jump is logged as *Sequence jumps*
describes.

Reorder window
--------------

The window has 16 slots and a head, the global index h of the oldest packet
not yet released. A packet with global index i that passes the checks is
handled as follows.

.. list-table:: Window outcomes
   :header-rows: 1
   :widths: 35 65

   * - Position
     - Outcome
   * - h <= i < h + 16, slot empty
     - Stored in slot i mod 16.
   * - h <= i < h + 16, slot full
     - Dropped as a duplicate (``ErrDuplicate``).
   * - h - 16 <= i < h, released full
     - Dropped as a duplicate (``ErrDuplicate``). Ingest keeps the filled
       bit of the 16 indices below the head for this.
   * - h - J <= i < h otherwise
     - Dropped as late (``ErrLate``).
   * - h + 16 <= i < h + J
     - The head advances to i - 15, releasing every slot it passes, and the
       packet is stored.
   * - i >= h + J or i < h - J
     - Sequence jump, see below.

After reset, as after a geometry change, the first packet stored sets the
head to the first index of its round.
The head slot is released as soon as it is full, and the head then moves on.
Released slots leave in global order, full or empty. An empty slot becomes a
tile of flagged samples, logged as ``ErrGap`` except in the cases listed
under accounting. Duplicates and late packets are logged with the packet's
beam and first grain and the channel group as detail.

A packet that fails a check but whose header fields are in range and whose
index lies in the window marks its slot as rejected. If no good packet fills
that slot before it is released, its samples are counted as rejected rather
than as a gap, and no gap is logged for it.

Flush timer
-----------

When no packet has been stored for ``FLUSH_TIMEOUT`` cycles and the window
holds a full slot, the head advances past the newest full slot and releases
every slot on the way. The timer restarts after every stored packet and after
every flush. An empty window is left alone, so when the input stops
altogether no items are produced and no beam counts the time as a stall.

Sequence jumps
--------------

The jump distance J is one round (B x G packets) or 32 packets, whichever is
larger, so that a small configuration still has the whole window for
reordering. A packet with global index i is a sequence jump when
i >= h + J or i < h - J, the rule of the window table. It is rejected as
``ErrSeqJump`` against its beam, and ingest records its beam and index in a
single jump record.

A later jump packet of a different configured beam confirms the jump. The
window then releases every slot, empty ones as gaps, and the head moves to
the first index of the round that holds the earlier of the two recorded
indices. Once every released slot has been looked up, reported and has
raised its frame boundary, ``ErrSeqJump`` is logged once more, with detail 1
and the first grain of the new head. Every beam that was searching re-enters
PRIME at the first grain of the new head (see *Errors, beam states and
configuration*), because its history no longer joins the new samples. The
window waits until the beam states have taken the jump, and then stores the
confirming packet and the later packets of the new head's round. The skipped
sequence numbers produce no items and no sample counts. With one configured
beam a jump is confirmed at once.

A jump packet of the same beam as the record replaces the record. The record
is cleared once the head has moved 2J places since the record was made, or
sooner when its index no longer meets the jump rule for the current head, so
an old record cannot confirm a later jump of another beam. This rule keeps
one beam whose packetizer skips a sequence number from pushing the shared
window ahead of every other beam.

A sender that moves every beam at once still has its jump confirmed. When it
loses no packet, the packets of the old order that arrive after its first
jump packet move the head by at most 32 places, fewer than 2J, so the first
jump packet of another beam confirms the jump. Lost packets of the old order
can let the head move further and the record expire. Every later packet of
the new order is then a jump packet and is recorded in turn, and the jump is
confirmed by a later pair from two beams.

Geometry changes
----------------

The beam count B, the channel count and the packet span P set the global
order, so ingest checks every packet against the values applied when it takes
the packet. When an applied commit changes one of them, the window waits
until its head slot is empty, releases every slot up to the newest full one
in the old order and then starts again, empty, in the new order. The first
packet that it stores afterwards sets the head to the first index of that
packet's round.

Packets taken before the change were checked against the old values, so a
packet of a beam at or above the old B is rejected with ``ErrHeader``.
Positions of the old order past the newest full slot produce no tile and are
not counted as gaps. Ingest holds up to four received packets ahead of its
window, and a packet that the window takes after the commit is applied is
checked in the new geometry. The commit is applied up to 35 cycles after
the release that makes the boundary, and a packet that the window takes in
that time is still checked in the old one.

Ingest raises a frame boundary only when it releases a round, so a commit is
applied only while packets arrive. To bring the block up in a geometry other
than the reset one, you:

#. write ``MODE`` and the other shadow registers with every beam disabled
   and set ``COMMIT``,
#. send one packet in the reset geometry (beam 0, first channel 0,
   sequence 0), whose release makes the frame boundary,
#. wait until ``STATUS.COMMIT_PENDING`` is clear,
#. write ``BEAM_ENABLE``, set ``COMMIT``, wait until
   ``STATUS.COMMIT_BLOCKED`` is clear and send the packets of the new
   geometry from a round whose first grain starts a frame.

The beams then prime at the first grain of the new packets. A later change
of geometry follows the same steps, with the beams disabled by a commit
before the geometry changes. A geometry change while beams are enabled is
not supported in this revision, because the round at the frame boundary was
stored in the old order and would be released under the new epoch.

Flagged samples and accounting
------------------------------

A released tile has 32 channels by P samples, and each of its channel-samples
is passed on or counted as flagged with exactly one cause. The counters are
kept per beam and read through the counter window described with the
registers. ``CountReceived`` counts packets, and the flagged counters count
channel-samples.

.. list-table:: Accounting per beam
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Counts
   * - ``CountReceived``
     - Packets stored in the window, whatever the beam's state.
   * - ``CountFlaggedGap``
     - Channel-samples of an empty slot not marked rejected.
   * - ``CountFlaggedReject``
     - Channel-samples of an empty slot marked rejected, and of stored
       samples lost to an uncorrectable payload word.
   * - ``CountFlaggedShort``
     - Samples n to P - 1 of a stored packet of a searching beam, 32 channels
       each.
   * - ``CountFlaggedOff``
     - Channel-samples of a stored packet, short or not, while the beam is
       OFF.
   * - ``CountFlaggedQuar``
     - Channel-samples of a stored packet, short or not, while the beam is
       QUARANTINE.

The payload store keeps each time sample of a packet in eight SECDED words.
When a searching beam's tile is released and one of a sample's words reads
back uncorrectable, the sample's 32 channels are flagged and counted in
``CountFlaggedReject``, and one ``ErrUncorrectable`` event of ingest is
logged for the sample (see *Errors, beam states and configuration*). These
channel-samples U were also received, so they appear once in each equation
below, with 32 in U for every such event.

For every beam, with T released tiles and passed-on channel-samples N,

.. math::

   32 P \cdot T = 32 P \cdot \text{Received} + \text{FlaggedGap} + \text{FlaggedReject} - U

   32 P \cdot \text{Received} = N + \text{FlaggedShort} + \text{FlaggedOff} + \text{FlaggedQuar} + U

Empty slots of a beam in OFF or QUARANTINE are counted as gaps but not
logged, and stored packets of an OFF beam are also counted once each in
``CountDroppedOff``. Duplicate, late and rejected packets are counted once
each in ``CountDuplicate``, ``CountLate``, ``CountCrcFail`` and
``CountHeaderFail`` (header, length and jump errors). They add nothing to
the sums above, because their tile is counted when its slot is released.

A searching beam's tiles pass to nsp_rfi with every flagged sample marked not
present. Of the N channel-samples passed on, nsp_rfi counts its removals in
``CountExcised`` and ``CountMasked``, and every other one leaves with weight 1
and reaches the rows of the transform.

Flow control
------------

Ingest holds ``s_axis_tready_o`` low only while its window and output buffer
are full, while the block is in reset or initializing, and from the packet
that confirms a sequence jump until the slots that the jump releases have left
the window and the beam states have taken the jump (see *Sequence jumps*). At
the top size the window takes packets again at most 6,114 cycles (10.2
microseconds) after it takes the confirming packet, with a packet span of 32
and as long as the grain buffer of nsp_ladder takes what nsp_rfi cleans. That
time is nsp_rfi's cleaning of up to 32 released slots and the two tiles and
two grains ahead of them at one grain every 40.5 cycles, plus one span end in
nsp_rfi, one frame boundary with its lookup, the walk over the 256 prime
starts of the full build that a commit applied at that boundary starts, and
the drain of the event queue through the error merge. Each bound in the table
is longer than the reorder window at its span, so packets that you send on
schedule after a jump can miss their deadlines.

.. list-table:: Input hold after a confirmed jump at the top size
   :header-rows: 1
   :widths: 14 26 18 42

   * - Packet span
     - Bound
     - Measured
     - Case of ``make test``
   * - 8
     - 1,980 cycles (3.3 microseconds)
     - 1,411 cycles
     - ``test_ingest[jump_flow_control_8]``
   * - 16
     - 3,358 cycles (5.6 microseconds)
     - 2,542 cycles
     - ``test_ingest[jump_flow_control_16]``
   * - 32
     - 6,114 cycles (10.2 microseconds)
     - 4,799 cycles
     - ``test_ingest[jump_flow_control_32]``

The cases send four beams of 1,024 channels, whose released slots cross one
span end and one frame boundary as at the top size, with models of nsp_rfi's
intake and of the full build's walk. They measure from the confirming
packet's last beat until ``s_axis_tready_o`` rises again. The intake model
takes every beat in the same cycle as nsp_rfi at each span
(``test_rfi[rfi_intake_pace]``).
