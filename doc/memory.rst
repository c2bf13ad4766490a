External memory
===============

nsp_mem is the only AXI4 master of the block. It serves three clients, the
far engine, the boxcar and nsp_cand, over one 512-bit port.

Memory beat
-----------

Every search transfer moves whole 64-byte beats, and each beat is checked on
its own. A beat has eight 64-bit granules. Granules 0 to 6 (bits 0 to 447)
carry data, and byte k of granule 7 (bits 448 + 8k to 455 + 8k) holds the
check bits of granule k. Byte 7 of granule 7 is zero.

The code is a Hsiao SECDED (72,64) code. Data bits 0 to 55 of a granule take
the 56 eight-bit columns of weight 3 in increasing numeric order, and data
bits 56 to 63 take 8'h1F rotated left by 0 to 7. Check bit j is the XOR of
the data bits whose column has bit j set. The same code protects every
on-chip SRAM word.

.. list-table:: Sample beats
   :header-rows: 1
   :widths: 15 20 65

   * - Level
     - Rows per beat
     - Layout
   * - 0
     - 3
     - Row r (0 to 2) sample k at bits 16 (8r + k), its 18-bit count at bit
       384 + 18r, the rest of bits 384 to 447 zero.
   * - 1
     - 6
     - Row r (0 to 5) sample k at bits 16 (4r + k), bits 384 to 447 zero.
   * - 2
     - 12
     - Row r (0 to 11) sample k at bits 16 (2r + k), bits 384 to 447 zero.

At levels 1 and 2 the counts travel in count beats, each holding the 18-bit
counts of 24 adjacent rows of one item, row r at bit 18r, with the rest zero.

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
level order. Let R_L be the rows the level searches (D at level 0, D -
low_row at levels 1 and 2), p_L the rows per sample beat, and n_s = 8 >> L.
Each block holds, in this order:

.. list-table:: Boxcar block of one level
   :header-rows: 1
   :widths: 18 22 60

   * - Part
     - Beats
     - Layout
   * - State records
     - ceil(R_L / 3)
     - Record of searched row r (counted from the level's first row) in beat
       r div 3, bits 128 (r mod 3) upward.
   * - Tails
     - (ceil(R_L / p_L) + ceil(R_L / 24) for L > 0) x 2^(L+2)
     - The row's last 2^(L+2) items in sample beats (and count beats), item
       g in slot g mod 2^(L+2). Beats of one row group are consecutive over
       the slots, sample groups first, then count groups.
   * - Prefix ring
     - ceil(R_L / 7) x 2^(L+5)
     - Prefix sum and count at the end of item g in slot g mod 2^(L+5). The
       beats of one slot are consecutive over row groups, row r in beat
       r div 7, bits 64 (r mod 7) upward.

.. list-table:: State record (128 bits)
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31:0
     - Prefix sum of the row's samples modulo 2^32, to the end of the last
       item
   * - 63:32
     - Prefix count modulo 2^32
   * - 95:64
     - Variance v, unsigned Q16.16
   * - 119:96
     - Mean mu, signed Q16.8
   * - 127:120
     - Items since the restart grain, held at 255 when no restart applies

.. list-table:: Prefix ring entry (64 bits)
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31:0
     - Prefix sum
   * - 63:32
     - Prefix count

The tails serve widths up to 32, which reach back 31 level samples, four
items at level 0. The ring serves widths 64 to 256, which read it at lags of
w / n_s items, up to 32, 64 and 128 items at levels 0, 1 and 2.

Far history
-----------

Each far merge at level L keeps its high half in a circular buffer at the
entry's base, 2^(depth_log2 + L) items deep, with item g in slot g mod depth.
The stored rows run from the high half's low row at the level to its max_row,
in sample groups of p_L rows and, at levels 1 and 2, count groups of 24 rows.
Group q occupies the beats base + q x depth to base + q x depth + depth - 1,
one per slot, sample groups first and count groups after them. A read of one
group across consecutive items is therefore one burst.

The depth must exceed the largest lag in items plus one, so that the items a
merge reads are still present and the item being written never overwrites
one still to be read. The plan software lays the far buffers out above the
boxcar area and checks that everything fits the beam stride.

Requests
--------

A client request is a burst of 1 to 16 consecutive beats, tagged with its
client, beam, level and grain. A client must never issue a request that
crosses a 4 KB page, and nsp_mem does not split one. Search requests of the
far engine and the boxcar carry check bytes, and nsp_mem encodes and checks
them. nsp_cand's requests are raw.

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
level's previous item has its response. Every location is written by one
client only.

Reads of history older than the beam's prime start are still issued, so
memory traffic does not depend on beam state. The client replaces their data
with value 0 and count 0, and nsp_mem discards their ECC results because the
words may never have been written. An AXI error response on such a read is
still reported.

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
