External memory
===============

nsp_mem is the only AXI4 master of the block. It serves three clients, the
far engine, the boxcar and nsp_cand, over one 512-bit port.

Memory beat
-----------

Every search transfer moves whole 64-byte beats, and each beat is checked on
its own. A beat has eight 64-bit granules. Granules 0 to 6 (bits 0 to 447)
carry data, and byte k of granule 7 (bits 448 + 8k to 455 + 8k) holds the
check bits of granule k. Byte 7 of granule 7 is written as zero and not
checked.

The code is a Hsiao SECDED (72,64) code. Data bits 0 to 55 of a granule take
the 56 eight-bit columns of weight 3 in increasing numeric order, and data
bits 56 to 63 take 8'h1F rotated left by 0 to 7. Check bit j is the XOR of
the data bits whose column has bit j set. The same code protects every
on-chip SRAM word.

nsp_beat_decode decodes one beat in combinational logic, with the ports
below. nsp_mem decodes its read beats with the same granule decoders as they
leave its reorder buffer and does not instantiate it.

.. list-table:: nsp_beat_decode ports
   :header-rows: 1
   :widths: 24 12 10 54

   * - Port
     - Direction
     - Width
     - Description
   * - ``beat_i``
     - in
     - 512
     - Beat as read from memory
   * - ``data_o``
     - out
     - 448
     - Granules 0 to 6, with a single-bit error corrected
   * - ``corrected_o``
     - out
     - 1
     - A granule was corrected
   * - ``uncorrectable_o``
     - out
     - 1
     - A granule has an uncorrectable error
   * - ``granule_error_o``
     - out
     - 7
     - One bit per data granule with an uncorrectable error, none for a
       corrected one

Far history beats
-----------------

A far history beat holds p rows of one high half. At levels 0 and 1 it holds
one item of each row. At level 2 it holds a pair of items, the even item 2m
and the odd item 2m + 1, so that a window that spans both reads one beat. Row
r (0 to p - 1) of the beat is stored row q p + r of its group q. With n_s =
8 >> L samples per item and i the items of the beat (1, or 2 at level 2),
sample k (0 to n_s - 1) of the beat's item j (0 for the older item) lies at
bits 16 (i n_s r + j n_s + k) upward, and that item's 18-bit count at bit
16 i n_s p + 18 (i r + j). The bits above the last count, up to bit 447, are
zero, and so is every field of a row above the high half's max_row.

.. list-table:: Far history beats
   :header-rows: 1
   :widths: 16 16 16 22 30

   * - Level
     - Rows p
     - Items i
     - Samples per row
     - Counts from bit
   * - 0
     - 3
     - 1
     - 8
     - 384
   * - 1
     - 5
     - 1
     - 4
     - 320
   * - 2
     - 4
     - 2
     - 4
     - 256

Every beat is written whole. A level-2 pair is written once, by its odd item,
which takes the even item from the pair buffer of nsp_fdmt_far (see *Far
engine* in *Transform*). Counts travel in the same beat as their samples,
because the counts that the weight plane reads for an output row belong to
the items that the row's sample window touches.

Descriptors for the host ring are written raw: 512 bits of data and no check
bytes.

Beam regions
------------

All search data live in the data window. Beam b owns the bytes from
``DATA_BASE`` + b ``BEAM_STRIDE`` up to the next beam's base. ``DATA_BASE``
and ``BEAM_STRIDE`` must be multiples of 4 KB. Every search request is checked
against the region of the beam it is tagged with. Offsets below count beats
from the beam's base.

Boxcar area
-----------

The boxcar area starts at offset 0 and holds three blocks, one per level, in
level order. Let R_L be the rows that level L searches (D at level 0, D -
low_row at levels 1 and 2). Each block holds the tails and then the prefix
ring. Both are laid out slot by slot, and the beats of one slot are
consecutive over the row groups, so a read of one slot for every row is a
single run of beats.

.. list-table:: Boxcar block of one level
   :header-rows: 1
   :widths: 14 16 18 52

   * - Part
     - Entries per beat
     - Slots
     - Layout
   * - Tails
     - 3, 5 and 8 at levels 0, 1 and 2
     - 8, 16 and 32
     - Item g of searched row r (counted from the level's first row) in slot
       g mod slots, beat r div e of the slot for e entries per beat, entry
       r mod e. The entry holds the n_s samples, sample k at bit 16k, and
       the row's 18-bit count for the item at bit 16 n_s. Entry i of a beat
       starts at bit i (16 n_s + 18).
   * - Prefix ring
     - 9
     - 64, 128 and 256
     - Prefix sum and count at the end of item g in slot g mod slots, beat r
       div 9 of the slot, entry r mod 9 at bit 49 (r mod 9).

With T_L tail slots, N_L ring slots, a_L = ceil(R_L / e) tail beats per slot
and b_L = ceil(R_L / 9) ring beats per slot, a block takes a_L T_L + b_L N_L
beats. Relative to the block's first beat, item g of row r has its tail
entry in beat a_L (g mod T_L) + (r div e) and its ring entry in beat
a_L T_L + b_L (g mod N_L) + (r div 9). Unused entries and bits of a beat are
zero.

.. list-table:: Prefix ring entry (49 bits)
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 23:0
     - Prefix sum of the row's samples modulo 2^24, to the end of the item
   * - 48:24
     - Prefix count of the row modulo 2^25, to the end of the item

The moduli keep every difference exact. A window sum fits 24 signed bits
(see *Search*), and the count of a width-256 window at level 2 is at most
128 items of 131,072 valid samples, 2^24.

Boxcar reads per item
---------------------

For item g the boxcar reads, for every searched row, the tail entries and
ring entries at the lags below. A narrow width w of at least one item
(m = w / n_s items) updates its sum with x(t - w), which lies in item g - m,
and its window sum at the end of the previous item is the prefix at the end
of item g - 1 less the prefix at the end of item g - m, plus the sum of item
g - m from the tail entry at lag m. Up to m = 2 the items
between are already at hand, so only lags of 4 items or more read the ring.
Widths below one item read x(t - w) from item g - 1, which the state record
holds, so no level reads the tail at lag 1.

.. list-table:: Lags read per item
   :header-rows: 1
   :widths: 12 44 44

   * - Level
     - Tail entries at item lags
     - Prefix ring entries at item lags
   * - 0
     - 2, 4
     - 4, 8, 16, 32
   * - 1
     - 2, 4, 8
     - 4, 8, 16, 32, 64
   * - 2
     - 2, 4, 8, 16
     - 4, 8, 16, 32, 64, 128

Each lag is read as one run of the slot's beats, in bursts of up to 16 beats
that never cross a 4 KB page. The boxcar writes item g's tail entries and
ring entries once per item, in the same runs. Tail slots are twice the
largest tail lag, so an item's writes never reach a slot that the same item
still reads.

At D = 64 the boxcar's read and write beats per item equal the count of the
budget estimator at every level, and its read and write requests equal the
bursts of this layout (``test_boxcar[long_latency]``, ``make test``).

The state record of every row is kept on chip in an SRAM with SECDED, one
per searched row of every beam and level, and causes no memory traffic. The
record also holds the row's previous item, its n_s samples and its count,
which replaces the tail read at lag 1.

.. list-table:: State record
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Content
   * - Prefix sum
     - 24
     - Modulo 2^24, to the end of the last item
   * - Prefix count
     - 25
     - Modulo 2^25, to the end of the last item
   * - Variance v
     - 32
     - Unsigned Q16.16
   * - Mean mu
     - 24
     - Signed Q16.8
   * - Restart
     - 8
     - Items since the restart grain, held at 255 when no restart applies
   * - Lagged prefix
     - 38
     - The low 19 bits of the prefix sum and 18 bits of the prefix count at
       the end of item g - M - 1, and a flag set when that ring entry read
       back uncorrectable (see *Noise estimate* in *Search*)
   * - Previous item
     - 146, 82 or 50
     - In the layout of a tail entry at the record's level

The record is 297 bits at level 0, 233 at level 1 and 201 at level 2.

Each level has its own record SRAM, with the record of row r of beam b at
word b D + r at level 0 and b D / 2 + r - D / 2 at levels 1 and 2. A record
is split into 5, 4 and 4 SECDED words of 60, 59 and 51 bits at levels 0, 1
and 2, which are read and written together. The boxcar reads a row's record
when the row enters its pipeline and writes it back when the row leaves, and
it holds a row back while 31 rows are between the two, so a read never
overtakes the write of the same row by the previous item.

.. list-table:: Record SRAM ports of nsp_boxcar
   :header-rows: 1
   :widths: 25 12 63

   * - Port
     - Direction
     - Meaning
   * - ``init_i``
     - in
     - Starts the initialization walk, which writes a valid codeword of zero
       to every record. Input is refused until it ends.
   * - ``init_done_o``
     - out
     - Every record SRAM has been initialized.
   * - ``scrub_req_i``, ``scrub_answer_o``
     - in, out
     - The ``ScrubBoxcar`` group of the patrol scrub bus. One scrub step
       reads one record, and the walk runs over the records of level 0, then
       level 1, then level 2.
   * - ``error_span_o``
     - out
     - The largest span with a lost record and zero with every other event
       (see *Boxcar state errors* in *Errors, beam states and configuration*).

A record that reads back uncorrectable is reported as ``ErrUncorrectable``
with the item's beam and grain, the row in the detail and the span of a lost
record, and a corrected one as ``ErrCorrectable`` with a span of zero. The row then restarts as *Lost prefix* in *Search*
describes. An error that a scrub read finds is reported as
``ErrScrubCorrectable`` or ``ErrScrubUncorrectable`` with beam 0 and the word
within its level in the detail.

Far history
-----------

Each far merge at level L keeps its high half in a circular buffer at the
entry's base, 2^(depth_log2 + L) items deep. A level-0 or level-1 buffer has
one slot per item, with item g in slot g mod depth. A level-2 buffer has one
slot per pair, half as many slots as items, with the pair of item g in slot
floor(g / 2) mod (depth / 2). The stored rows run from the high half's low
row at the level to its max_row, in groups of p rows. Group q occupies the
beats base + q x slots to base + q x slots + slots - 1, one per slot. A read
of one group across consecutive beats is therefore one run of beats, cut
only where the buffer wraps, at a 4 KB page or at 16 beats.

For item g, a group reads every stored beat that holds an item that the
windows and counts of its output rows touch. Output row dt reads samples
n_s g - dt_l to n_s g + n_s - 1 - dt_l of high row dt_h, which lie in items
g - ceil(dt_l / n_s) to g - floor(dt_l / n_s), and the counts of the same
items. The current item comes from the stage buffer and is never read. At
level 2 the beat of the current item's pair is never read either. When g is
odd, item g - 1 comes from the stage buffer word of its row, where the pair
buffer has placed it.

The depth must exceed the largest lag in items plus one, so that the items a
merge reads are still present and the item being written never overwrites
one still to be read. A buffer's base is a multiple of its slots, or of 64
beats when it has more, so a group never crosses a page except at a
multiple of 64 slots. The plan software lays the far buffers out above the
boxcar area and checks that everything fits the beam stride.

Requests
--------

A client request is a burst of 1 to 16 consecutive beats, tagged with its
client, beam, level and grain. The beat address of a search request counts
beats from ``DATA_BASE``, so the client adds its beam's base, b
``BEAM_STRIDE``, to the offsets of its layout. A client must never issue a
request that crosses a 4 KB page, and nsp_mem does not split one. Search
requests of the far engine and the boxcar carry check bytes, and nsp_mem
encodes and checks them. nsp_cand's requests are raw.

Search read data reach the client with the check bytes removed, so bits 511
to 448 of every beat are zero. A poisoned beat reaches the client with all
its data bits zero and its poison mark set.

.. list-table:: AXI use
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Rule
   * - Read IDs
     - A tag from a pool of 64 (``arid`` 0 to 63). The memory may return
       different IDs in any order.
   * - Write IDs
     - One per client (``awid`` 0 far, 1 boxcar, 2 cand), so each client's
       writes complete in order.
   * - Bursts
     - INCR, ``awsize`` and ``arsize`` 6 (64 bytes), length 1 to 16 beats,
       ``wstrb`` all ones.

Far and boxcar requests meet at a weighted round-robin arbiter together with
nsp_cand's ring writes. The weights are 4 for the far engine, 3 for the
boxcar and 1 for nsp_cand, set by parameters of nsp_mem. nsp_mem imposes no
order between the requests of different clients, nor between a read and a
write of the same client.

The ring has a fixed share of the port. Once a ring request of n beats is
granted, the arbiter passes over the ring for the next 256 n - 1 cycles, so
the ring takes at most one beat in every 256 cycles (parameter
``RingInterval`` of nsp_mem). The share fits in the margin that the search
clients leave below the memory allowance (see *Budgets*), so a candidate
burst never takes the port past one beat every two cycles. The candidate
queue fills instead, and nsp_cand counts every candidate that it cannot
queue. The ring waits out its interval even when no search client is
waiting.

A read is issued only when the reorder buffer has room for all its beats,
which is reserved at issue. ``rready`` is therefore always high, and each
client receives its read data in its own request order. Write responses go
back to the client that issued the write, in its request order. The ring's
responses go only to nsp_cand.

Order and barriers
------------------

Because nsp_mem keeps no order between reads and writes, each client orders
its own accesses to one location. The far engine and the boxcar start
reading history for an item only after every write of the same beam and
level's previous item has its response. With 64 beams in rotation the
previous item of a beam and level finished a whole grain period earlier, so
the barrier costs nothing at the top size. Within one layout every location
is written by one client only.

The far engine counts the history beats it queues and the write responses it
receives. When an item has queued its last beat, the count becomes the mark
of its beam and level. The next item of that beam and level takes the mark
with its header, and none of its reads is issued before as many responses
have arrived. Reads of any other item are not held back, so the far engine
issues the reads of the next item while the current one still runs and
while the current item's writes still wait in its write queue.

A commit that changes MODE.CHANNELS_LOG2, MODE.DELAY_LOG2, MODE.PLAN_BANK,
``DATA_BASE`` or ``BEAM_STRIDE`` moves the areas of the layout, so a location
that the old layout gave one client can belong to the other client under the
new one. When D doubles, for example, the boxcar area grows over the far
history of the old layout. The two clients write with different IDs, and
neither nsp_mem nor the memory orders them. A far write of the old layout
that completes late would leave a valid codeword of far data in the boxcar's
tails or prefix ring. The far engine therefore holds the first item of such
an epoch at its input until the old layout has drained:

- the far engine's merges have finished, so every history read of the old
  layout has its data,
- every far write has its response, and
- the boxcar has retired every item that the far engine sent it. The boxcar
  retires an item once its last row is done and every write of the item has
  its response.

No request of either client under the new layout is issued before the last
response to a write of the other client under the old layout. The far
engine compares the layout fields of the waiting item's epoch with those of
the last item it took. A commit that changes none of them costs nothing, and
an epoch that passed no item through the engine hides no change.

The drain takes the boxcar's items in flight and the latency of the last
write responses, once per such commit. Every such commit also puts every
enabled beam in PRIME at its frame boundary, so no item under the new layout
reads history that the old layout wrote, and the settle spans of PRIME
outlast the drain. The drain is still needed, because the new layout's
writes must not be overtaken by late writes of the old one.

Reads of history older than the beam's prime start are still issued, so
memory traffic does not depend on beam state. The client replaces their data
with value 0 and count 0, and nsp_mem discards their ECC results because the
words may never have been written. An AXI error response on such a read is
still reported. A level-2 beat counts as older than the prime start when its
odd item is. When the prime start is an odd item, the beat of its pair is
read as usual and its even item is replaced with value 0 and count 0.

Errors on external data
-----------------------

.. list-table:: External memory errors
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Correctable granule
     - Corrected data go to the client and ``ErrCorrectable`` is reported.
       The word is not written back.
   * - Uncorrectable granule
     - The beat is marked poisoned, and the client reads every sample in it
       as value 0 and every count as 0. ``ErrUncorrectable`` is reported.
   * - SLVERR or DECERR on a search read
     - As an uncorrectable beat, reported as ``ErrReadResponse``.
   * - SLVERR or DECERR on a search write
     - ``ErrWriteResponse``, and the beam is quarantined at once.
   * - Search request outside its beam's region
     - Not issued. Read data return poisoned and write data are dropped.
       ``ErrRegion``, and the beam is quarantined at once.

nsp_mem reports a read error once per beat, as the most severe kind that
the beat shows (AXI error response, then uncorrectable, then correctable).
It reports a write error response once per burst and a region violation once
per request, and the poisoned beats of a violating read raise no further
event. Raw requests of nsp_cand raise
no events in nsp_mem, because nsp_cand reports its own ring errors. Every
event carries its unit, beam and grain. The detail holds the mask of affected
granules in bits 6:0, the AXI response in bits 8:7, the client in bits 13:12
and the level in bits 15:14.

nsp_mem never writes back a corrected external word. A write-back would race
the client's own rewrite of the same beat, and a late write-back can restore
an old record with valid check bits. Every external word is rewritten by its
client within one history depth anyway (far buffers wrap, boxcar records are
rewritten every item), so a write-back would buy little.
