Cleaning
========

nsp_rfi turns each present input sample into a cleaned sample, an 8-bit
signed value with a 1-bit weight, scaled so that the noise sigma is 16 LSB. A
flagged sample has value 0 and weight 0. Every step below is integer
arithmetic, and an integer model that follows it matches the RTL bit for bit.

In this section, ``>>>`` is an arithmetic right shift (floor division by a
power of two), and "round half up" of a quotient by 2^k is ``(a + 2^(k-1))
>>> k``.

Channel state
-------------

Each beam and channel has one 64-bit state word, stored with SECDED (72,64).

.. list-table:: Channel state word
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Name
     - Meaning
   * - 23:0
     - M
     - Running mean of the raw power, unsigned Q16.8.
   * - 47:24
     - A
     - Running mean absolute deviation, unsigned Q16.8.
   * - 55:48
     - H
     - Automatic-mask hold counter in grains.
   * - 56
     - seeded
     - M and A hold valid estimates.
   * - 63:57
     - zero
     -

The grains of a packet span are handled in time order. Each grain's samples
are normalized with the state left by the grain before, and the state is then
updated once from the grain.

Seeding
-------

When an item's grain equals the beam's prime start, the stored words of that
beam are ignored and every channel starts from a cleared word (seeded 0,
H 0). This happens on entry to PRIME and to REJOIN. A state word that reads
back uncorrectable is also replaced by a cleared word, so that channel
reseeds from the grain. The error is reported.

A channel whose state is not seeded is seeded from its own grain. Let U be the
present samples of the grain and n their number. With n = 0 the state stays
cleared and every sample of the grain is flagged anyway. Otherwise

.. math::

   M = (\textstyle\sum_U x \cdot R[n] + 2^{15}) \ggg 16

   A = (\textstyle\sum_U |256 x - M| \cdot R[n] + 2^{23}) \ggg 24

and seeded is set. The grain is then normalized with the state it has just
seeded, and the update step is skipped for it. R[n] is the table of
reciprocals round-half-up(2^24 / n):

.. list-table:: Reciprocal table R[n]
   :header-rows: 1

   * - n
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - R[n]
     - 16,777,216
     - 8,388,608
     - 5,592,405
     - 4,194,304
     - 3,355,443
     - 2,796,203
     - 2,396,745
     - 2,097,152

Normalization
-------------

The sigma estimate is the deviation times sqrt(pi/2), held as the constant
K = 20,534 in unsigned Q2.14:

.. math::

   S = \max(1, \min(2^{24} - 1, (A \cdot K + 2^{13}) \ggg 14))

S goes through the shared reciprocal unit (``nsp_recip`` with a 24-bit input
and a 16-bit output). The unit returns a mantissa m and an exponent e with
1/S = m x 2^-15 x 2^-e, where e = floor(log2 S) and 2^14 <= m <= 2^15. Some
inputs return m = 2^14 exactly. The unit computes m as follows, and a model
must do the same:

#. Normalize S to f in [1, 2) as the 16 bits below and including its leading
   one, in Q1.15, dropping lower bits.
#. Take the seed y0 = (floor(2^25 / (513 + 2i)) + 1) >> 1, where i is the 8
   fraction bits of f below the leading one.
#. Form c = bits 30 to 15 of (2^31 + 2^14 - f y0), which is 2 - f y0 rounded
   to Q1.15.
#. Form y1 = y0 c in Q2.30 and round it half up to 16 bits,
   m = ((y1 >> 14) + 1) >> 1.

With d = 256 x - M, a signed value, the scaled sample is

.. math::

   v = (d \cdot m + 2^{10 + e}) \ggg (11 + e)

which is round-half-up(16 (x - mean) / sigma) in cleaned LSB.

Each sample then gets one outcome, checked in this order:

.. list-table:: Sample outcomes
   :header-rows: 1
   :widths: 25 35 40

   * - Case
     - Output
     - State update and counters
   * - Not present (flagged by ingest)
     - Value 0, weight 0
     - Not used
   * - abs(v) > ``CLIP_THRESHOLD``
     - Value 0, weight 0 (excised)
     - Not used. Adds one to the grain's excision count E.
   * - Host mask bit of the channel set, or H > 0 at the start of the grain
     - Value 0, weight 0 (masked)
     - Used
   * - Otherwise
     - v saturated to -128 to 127, weight 1
     - Used

An excised sample is counted in ``CountMasked`` when the channel is masked
and in ``CountExcised`` otherwise. Masked samples are counted in
``CountMasked``.

Zero-DM subtraction
-------------------

For each time sample of a beam, let V be the channels whose weight is 1 and n
their number. When n > 0, the zero-DM mean is

.. math::

   z = \mathrm{rhe}\left(\textstyle\sum_V \text{value} \,/\, n\right)

rounded half to even, exactly. Every channel in V gets value sat8(value - z)
and keeps weight 1. Channels outside V stay at 0. A time sample with no valid
channel is unchanged.

The cleaned samples of a span wait for this pass in a span buffer with
SECDED. A buffer word that reads back uncorrectable flags all 32 channels of
its time sample (value 0, weight 0) before the zero-DM mean is formed, and
the error is reported. The RTL forms the quotient with a reciprocal of n from a
table and corrects the last bit with a multiply, so the result is the exact
rounded quotient and no divide operator is used.

After reset both span buffers are written with zero codewords. The patrol
scrub walks both buffers in the cycles that their fill and drain leave free,
and writes a corrected word back unless a fill reaches the word first (see
*Errors, beam states and configuration*).

State update
------------

After its samples, the grain updates a seeded state that it did not seed. Let
U be the samples marked "used" above and n their number. With n = 0, M and A
are unchanged. Otherwise, with the mean shift ``MEAN_SHIFT`` = a and the
spread shift ``SPREAD_SHIFT`` = b,

.. math::

   G = (\textstyle\sum_U x \cdot R[n] + 2^{15}) \ggg 16

   D = (\textstyle\sum_U |256 x - M| \cdot R[n] + 2^{23}) \ggg 24

   M' = M + ((G - M + 2^{a-1}) \ggg a)

   A' = A + ((D - A + 2^{b-1}) \ggg b)

where the deviations use the old mean M. A shift of 0 replaces the value
outright (M' = G, A' = D). Shifts run from 0 to 15, and a larger register
value acts as 15.

After a prime start both shifts ramp over a settle span of R grains, so that
every channel's estimates settle to a running average of the span before
they move at their configured pace. R is 2^s for ``RFI_SETTLE`` = s from 1
to 12, and 0 when ``RFI_SETTLE`` is 0. A value above 12 acts as 12.
``RFI_SETTLE`` is bits 19:16 of ``RFI_SHIFT``. The grain n grains after the prime
start (n = 0 for the prime start's own grain and for a grain before it) uses

.. math::

   a_n = \min(a, \lfloor \log_2 (n + 1) \rfloor), \qquad
   b_n = \min(b, \lfloor \log_2 (n + 1) \rfloor) \qquad (n < R)

and a and b from n = R on. The seed grain replaces the state as before, the
next grain takes half of the difference, and so on. The ramp applies after
every prime start, in PRIME and in REJOIN, because both start from cleared
state words. nsp_boxcar starts to measure its own estimate after this span
(see *Noise estimate* in *Search*).

Automatic mask
--------------

At the end of every grain, including a seed grain, the channel trips its
automatic mask when E > ``EXCISION_LIMIT``, or when the state is seeded and
the integer part of the new deviation, A' >> 8, is below ``SPREAD_LOW`` or
above ``SPREAD_HIGH``. A trip loads H with ``MASK_HOLD``. Otherwise H counts
down by one if it is above 0. The mask applies to every grain that starts
with H > 0, so a trip masks the next ``MASK_HOLD`` grains, and a channel that
keeps tripping stays masked. Masked samples still update the state, so the
spread test can release the mask.

The host mask has one bit per channel and applies to every beam.

Limitation
----------

Excised samples never update the state. If a channel's spread collapses,
for example after a run of constant samples, then with a small
``CLIP_THRESHOLD`` every later sample of the channel can exceed the threshold
and be excised. The state then stops updating, and the channel stays excised
until the beam next primes. This is a property of the cleaning algorithm, not
of the implementation. The automatic mask cannot recover the channel either,
because excision is checked before the mask and the deviation it tests stays
frozen.

Grain pipeline
--------------

nsp_rfi cleans a grain of one channel group at a time. It takes the grain's
eight samples, reads the group's channel states, feeds the 32 channels
through one lane pipeline at one channel a cycle, writes the eight cleaned
samples into the span buffer and stores the updated states. The lane
pipeline is 34 cycles deep, so a grain handled alone takes about 90 cycles.

Two grain slots overlap these steps. Each slot has an input buffer, which is
free again once its grain has been fed, and a state bank, which is free once
the grain's states are stored. The next grain's samples are taken and its
states are read while the current grain is in the lanes, and its feed starts
as soon as the lanes are free. Store and read share the state port, and the
store goes first.

Consecutive grains of one group (spans of 16 and 32 samples) would read a
state that the grain before has not yet stored. The later grain therefore
takes its states from the earlier grain's bank as they leave the lanes. Its
feed starts one cycle after the earlier grain's first channel has left the
lanes, and since both grains move one channel a cycle, every channel's state
is in the bank before it is fed again. The slots work within one span. A
span's last grain is stored before the next span's header is taken, because
the zero-DM sums and the configuration belong to the span.

Ladder
------

nsp_ladder forms level 1 and level 2 per beam and channel within each grain.
Level-1 sample k (0 to 3) is the sum of cleaned samples 2k and 2k + 1 of the
grain, 9 bits signed, and level-2 sample k (0 or 1) is the sum of level-1
samples 2k and 2k + 1, 10 bits signed. A level sample's weight is the number
of weight-1 input samples behind it (0 to 2 at level 1, 0 to 4 at level 2).
Flagged samples add 0. No level sample crosses a grain, so the ladder keeps
no state between grains.

In work order the ladder sends a beam-grain's level-0 item while it forms
the level-1 and level-2 samples, and then sends the level-1 and level-2
items. It holds those samples for one beam-grain, all channels, in level
buffers protected by SECDED. The flush flag stays on the level-0 item only,
and a header-only item passes through unchanged.

Grain buffer
~~~~~~~~~~~~

The near engine takes a beam's items at its own pace, about one beam per
73,000 cycles at the top size, while every beam of a grain arrives within one
input interval. The ladder therefore takes the cleaned samples from nsp_rfi
into a grain buffer, which holds one packet span of every configured beam, and
forms the levels from the buffer's output. Back-pressure toward nsp_rfi and
ingest then depends only on the room in the grain buffer.

The grain buffer is a circular queue of 576-bit words, written in the order
that nsp_rfi sends and read in the same order, which is the work order. Each
item takes one header word and one word for every pair of samples (2k and
2k + 1) of a channel group, the 32 values and 32 weights of each sample side
by side. A header word holds the item header, the item's last channel group
and whether the item is header-only, so the read side rebuilds every beat's
group, sample and ``last`` without a tag per word. nsp_rfi puts the item's
last channel group in the ``group`` field of its header beat for this
purpose. A header word holds four copies of its fields in separate bank
pairs.

The words sit in nine banks of 64 data bits behind ``nsp_ecc_ram``, one
granule each, which work in lockstep. A write takes the port first and a read
takes the cycles that no write needs. The words of a beam's part of span s + 1
can be written as soon as the words of that part of span s have been read, so
the buffer never waits for a span to complete, and a read never waits for
input of another beam. A write needs one free word, and the input is refused
only while every word is held.

.. list-table:: Grain buffer size
   :header-rows: 1

   * - Build
     - Words
     - Arithmetic
     - Mbit with check bits
   * - Full
     - 132,096
     - 262,144 channels / 32 x 32 samples / 2, plus 256 beams x 4 grains
     - 85.6
   * - Reduced
     - 2,064
     - 4,096 channels / 32 x 32 samples / 2, plus 4 beams x 4 grains
     - 1.34

The buffer is sized for spans of 32 samples. At a span of 8 samples a
quarter of it, about 21 Mbit, holds a whole span. A word costs 648 stored
bits, nine granules and their check bytes.

A corrected word is written back by its bank's wrapper unless a write reaches
the word first. An uncorrectable data word flags the samples whose bits it
holds (value 0, weight 0) before the levels are formed, so the level sums see
them as lost samples. The fifth bank holds bits of both samples of a pair,
so an uncorrectable fifth bank flags both. A header word is taken from its
first copy whose two banks decode, and it is reported as corrected when a
later copy serves. Only when every copy is uncorrectable is the item's
length lost. The read side then uses the first copy as it reads, and the
stream of that beam and the items after it are no longer reliable until a
reset.

After reset the banks are written with zero codewords together with the
level buffers, and ``in_ready`` stays low until both are done. The read side
keeps at most six words read ahead and a beat in its output register. The
header of an item that reaches an empty buffer leaves the ladder 7 cycles
after it arrives (``test_ladder``, ``make test``).
