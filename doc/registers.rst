Registers
=========

The control unit is an APB4 slave with a 16-bit byte address and 32-bit data. Every register is
one aligned word, and an address that is not listed here returns PSLVERR on both read and write.
The C header ``sw/nsp_regs.h`` holds the same addresses, field positions and values.

Access
------

A plain register answers with two wait states. The first access cycle captures the request, the
second decodes it, and PREADY is high in the third. A window adds the time its table takes, as
listed below. Byte strobes apply to every plain register, so a write changes only the bytes whose
PSTRB bit is set. A window write needs all four strobes and returns PSLVERR otherwise. PPROT is
not checked.

A write to a read-only register is ignored without an error. A write-only register reads as zero.

.. list-table:: Access types
   :header-rows: 1

   * - Type
     - Meaning
   * - RO
     - Read only. Writes are ignored.
   * - RW
     - Read and write. Takes effect at the end of the write.
   * - SH
     - Shadowed read and write. The register reads back the value written, and the value reaches
       the units only when a commit is applied.
   * - W1S
     - Writing a one starts the action. Reads return the state shown in the field description.
   * - W1C
     - Writing a one clears the bit.
   * - WO
     - Write only. Reads return zero.
   * - WC
     - Read only, and any write clears the register to zero.

.. list-table:: Wait states of the windows
   :header-rows: 1

   * - Window
     - Wait states
   * - PLAN_DATA read
     - 8, plus one for every cycle in which an engine reads the same bank
   * - PLAN_DATA write
     - 5, plus one for every cycle in which an engine reads the same bank
   * - MASK_DATA read
     - 8, plus the rest of a mask copy that is under way
   * - MASK_DATA write
     - 5
   * - COUNTER_DATA read
     - 5
   * - BEAM_STATE and BEAM_PRIME_START read
     - 7, plus one for every cycle in which ingest uses the lookup port

Register map
------------

Addresses are byte offsets. Field ranges give the bit positions. Bits not listed read as zero and
ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 8 22 10 12 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4E535053
     - Block identifier.
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Register map version, major in 31:16 and minor in 15:0.
   * - 0x008
     - CONTROL
     - W1S
     - 0
     - 0 COMMIT. Requests that the shadow registers are applied at the next frame boundary. Reads
       as zero. See `Commit and epochs`_.
   * - 0x00C
     - STATUS
     - RO
     - 0
     - 0 INIT_DONE, 1 COMMIT_PENDING, 2 COMMIT_BLOCKED, 5:4 EPOCH (current epoch slot), 9:8
       PLAN_BUSY (one bit per plan bank), 15:12 EPOCH_BUSY (one bit per epoch slot with work
       items in flight).
   * - 0x010
     - MODE
     - SH
     - 0x00000660
     - 3:0 BEAMS_LOG2, 7:4 CHANNELS_LOG2, 11:8 DELAY_LOG2, 13:12 SPAN (0 for 8, 1 for 16, 2 for
       32 samples a packet), 16 PLAN_BANK.
   * - 0x014
     - FRAME_GRAINS
     - SH
     - 16
     - 15:0 grains per frame. Ingest raises a frame boundary every FRAME_GRAINS grains.
   * - 0x018
     - FAR_SHIFT
     - SH
     - 0
     - 23:0 far-stage shift bits, 7:0 for level 0, 15:8 for level 1 and 23:16 for level 2.
   * - 0x01C
     - RFI_CLIP
     - SH
     - 0
     - 15:0 clip threshold.
   * - 0x020
     - RFI_SHIFT
     - SH
     - 0
     - 7:0 mean shift, 15:8 spread shift, 19:16 RFI_SETTLE (nsp_rfi's settle span
       after a prime start, 2^RFI_SETTLE grains, none for 0, a value above 12 acting as 12).
   * - 0x024
     - RFI_SPREAD
     - SH
     - 0
     - 15:0 spread low limit, 31:16 spread high limit.
   * - 0x028
     - RFI_MASK
     - SH
     - 0
     - 7:0 excision limit, 15:8 mask hold in grains.
   * - 0x02C
     - CAND_THRESHOLD
     - SH
     - 0
     - 15:0 candidate S/N threshold.
   * - 0x030
     - TRIG_THRESHOLD
     - SH
     - 0
     - 15:0 trigger S/N threshold.
   * - 0x034
     - MIN_COUNT
     - SH
     - 0
     - 17:0 smallest valid count of a searched window.
   * - 0x038
     - LINK
     - SH
     - 0
     - 15:0 sweep linking length, 31:16 time linking length.
   * - 0x03C
     - LINK_WIDTH
     - SH
     - 0
     - 3:0 width linking length.
   * - 0x040
     - NOISE_VAR_SEED
     - SH
     - 0
     - 31:0 noise variance seed.
   * - 0x044
     - NOISE_MEAN_SEED
     - SH
     - 0
     - 15:0 noise mean seed, 23:16 NOISE_SHIFT (the boxcar noise estimator's shift, a value above
       15 acting as 15), 27:24 NOISE_SETTLE (the boxcar's settle span after a PRIME,
       2^NOISE_SETTLE items, none for 0, a value above 12 acting as 12).
   * - 0x048
     - TRIG_HOLDOFF
     - SH
     - 0
     - 15:0 trigger hold-off.
   * - 0x04C
     - DUMP_WINDOW
     - SH
     - 0
     - 15:0 samples dumped before the pulse, 31:16 samples dumped after it.
   * - 0x050
     - DATA_BASE_LOW
     - SH
     - 0
     - 31:6 bits 31:6 of the data window base. Bits 5:0 read as zero.
   * - 0x054
     - DATA_BASE_HIGH
     - SH
     - 0
     - 7:0 bits 39:32 of the data window base.
   * - 0x058
     - BEAM_STRIDE_LOW
     - SH
     - 0
     - 31:6 bits 31:6 of the beam region stride. Bits 5:0 read as zero.
   * - 0x05C
     - BEAM_STRIDE_HIGH
     - SH
     - 0
     - 7:0 bits 39:32 of the beam region stride.
   * - 0x060 to 0x07C
     - BEAM_ENABLE0 to BEAM_ENABLE7
     - SH
     - 0
     - Bit b of BEAM_ENABLEw enables beam 32w + b. Bits of beams at or above the build's beam
       count read as zero.
   * - 0x080
     - BEAM_SELECT
     - RW
     - 0
     - Beam number used by BEAM_STATE and BEAM_PRIME_START, as wide as the build's beam index.
   * - 0x084
     - BEAM_STATE
     - RO
     - 0
     - 2:0 state of the selected beam at the current grain (0 OFF, 1 PRIME, 2 RUN,
       3 QUARANTINE, 4 REJOIN).
   * - 0x088
     - BEAM_COMMAND
     - WO
     - 0
     - 1:0 command to the selected beam (1 quarantine, 2 release). Other values are
       ignored. See `Beam states`_.
   * - 0x08C
     - BEAM_PRIME_START
     - RO
     - 0
     - 31:0 prime start grain of the selected beam, zero while the beam is OFF. After 2^30
       grains of search the prime start follows the grain 2^30 grains behind (see
       *Errors, beam states and configuration*).
   * - 0x090
     - STALL_GRAINS
     - RW
     - 8
     - 15:0 missing grains that count as a stall. Zero turns stall detection off.
   * - 0x094
     - QUAR_GRAINS
     - RW
     - 64
     - 15:0 shortest quarantine in grains.
   * - 0x098
     - ERR_LIMIT
     - RW
     - 16
     - 15:0 read errors in a frame that quarantine a beam.
   * - 0x09C
     - LOG_SPAN_MAX
     - RW
     - 16
     - 15:0 longest grain span of one log entry.
   * - 0x0A0
     - FLUSH_TIMEOUT
     - RW
     - 0x00100000
     - 31:0 flush timeout in cycles.
   * - 0x0A4
     - SCRUB_INTERVAL
     - RW
     - 0x00001000
     - 31:0 cycles between patrol scrub steps. Zero stops the scrub.
   * - 0x0A8
     - SCRUB_WORDS
     - RO
     - 0
     - 31:0 words read by the patrol scrub, wrapping at 2^32.
   * - 0x0B0
     - RING_BASE_LOW
     - RW
     - 0
     - 31:6 bits 31:6 of the host ring base. Bits 5:0 read as zero.
   * - 0x0B4
     - RING_BASE_HIGH
     - RW
     - 0
     - 7:0 bits 39:32 of the host ring base.
   * - 0x0B8
     - RING_SIZE
     - RW
     - 0
     - 23:0 ring size in descriptors.
   * - 0x0BC
     - RING_READ_INDEX
     - RW
     - 0
     - 23:0 index of the next descriptor the host will read.
   * - 0x0C0
     - RING_WRITE_INDEX
     - RO
     - 0
     - 23:0 index of the next descriptor the candidate writer will fill.
   * - 0x0C4
     - RING_STATUS
     - W1S
     - 0
     - 0 FAULTED. Reads as the candidate writer's fault state. Writing a one sends a clear request
       to the candidate writer.
   * - 0x0C8
     - RING_RETRIES
     - RW
     - 4
     - 7:0 retries of a failed ring slot.
   * - 0x0D0
     - IRQ_STATUS
     - W1C
     - 0
     - One bit per interrupt source, see `Interrupts`_.
   * - 0x0D4
     - IRQ_ENABLE
     - RW
     - 0
     - One bit per interrupt source.
   * - 0x0D8
     - IRQ_RAW
     - RO
     - 0
     - One bit per interrupt source, the source's value in the current cycle.
   * - 0x0E0
     - LOG_LEVEL
     - RO
     - 0
     - 6:0 entries in the error log queue.
   * - 0x0E4
     - LOG_WORD0
     - RO
     - 0
     - Head entry. 4:0 kind, 11:8 unit, 31:16 beam.
   * - 0x0E8
     - LOG_WORD1
     - RO
     - 0
     - Head entry. 31:0 first grain, or the word address of a scrub find.
   * - 0x0EC
     - LOG_WORD2
     - RO
     - 0
     - Head entry. 31:0 last grain, or the word address of a scrub find.
   * - 0x0F0
     - LOG_WORD3
     - RO
     - 0
     - Head entry. 15:0 detail (the RAM number of a scrub find), 31:16 event count.
   * - 0x0F4
     - LOG_POP
     - WO
     - 0
     - Any write removes the head entry. A write to an empty queue has no effect.
   * - 0x0F8
     - LOG_OVERFLOW
     - WC
     - 0
     - 31:0 events lost before they reached the queue. Saturates at 0xFFFFFFFF.
   * - 0x0FC
     - LOG_CLOSE
     - W1S
     - 0
     - 0 writing a one closes every open log entry. Reads 1 until every entry has reached the
       queue, which waits while the queue is full.
   * - 0x100
     - PLAN_ADDRESS
     - RW
     - 0
     - 1:0 word, 15:2 entry index, 16 bank. The index field is as wide as the build's plan index
       (14 bits, 10 bits in the reduced build).
   * - 0x104
     - PLAN_DATA
     - RW
     - none
     - Plan window, see `Plan banks`_.
   * - 0x108
     - MASK_ADDRESS
     - RW
     - 0
     - Mask word index, 8:0 (4:0 in the reduced build).
   * - 0x10C
     - MASK_DATA
     - SH
     - 0
     - Host mask window, see `Host mask`_.
   * - 0x110
     - COUNTER_SELECT
     - RW
     - 0
     - Beam in the low bits (as wide as the build's beam index), 23:16 counter index.
   * - 0x114
     - COUNTER_DATA
     - RO
     - none
     - Counter window, see `Counters`_.

Commit and epochs
-----------------

You change the run-time configuration by writing the SH registers and then setting
CONTROL.COMMIT. The units keep working with the applied values until the next frame boundary, the
cycle in which ingest reports that its grain counter reached a multiple of FRAME_GRAINS. With a
span of 16 or 32 samples, the round whose span holds a multiple of FRAME_GRAINS is the boundary,
and the new epoch and any prime start begin at that span's first grain. At that
boundary every shadow value is applied at once, and STATUS.COMMIT_PENDING falls. Ingest counts
grains as it releases packets, so a commit made while no packets arrive stays pending. How you
apply a new beam count, channel count or packet span is described under Geometry changes in
*Packet input*.

Each applied commit writes the next of four epoch slots and makes it the current epoch
(STATUS.EPOCH). Ingest tags every work item with the current epoch, so an item already in flight
finishes with the configuration it started with. The control unit counts the items of each epoch
between their issue by ingest and their retirement by the last unit. A slot is reused only when
its count is zero. If the next slot still has items in flight at a frame boundary, the commit
stays pending, STATUS.COMMIT_BLOCKED is high, and the commit is applied at the first frame
boundary after the slot drains. A commit that changes the host mask is also blocked until the
mask copy described under `Host mask`_ has finished. After a commit is applied or a sequence jump
is confirmed, the control unit stamps the prime starts one beam a cycle over every beam of the
build, and a new commit is blocked for those 256 cycles (4 in the reduced build) and up to one cycle
more for each REJOIN prime start that an ingest lookup writes meanwhile. A frame boundary in that
time passes without the commit, even with every beam off and no item in flight.

A commit that changes MODE.CHANNELS_LOG2, MODE.DELAY_LOG2, MODE.PLAN_BANK, the data base or the
beam stride (DATA_BASE_LOW, DATA_BASE_HIGH, BEAM_STRIDE_LOW, BEAM_STRIDE_HIGH) moves the areas of
external memory. It is applied at the frame boundary like any other, and STATUS shows it there, but
the first item of its epoch waits at the far engine's input until the items of the old layout have
finished their memory accesses (see Order and barriers in *External memory*). Such a commit also
puts every enabled beam in PRIME (see `Beam states`_).

While a commit is pending, a write to an SH register or to MASK_DATA returns PSLVERR and changes
nothing. This keeps the pending commit exactly what you gave it. Setting COMMIT again while a
commit is pending has no effect.

A commit is refused with PSLVERR, and nothing becomes pending, when the shadow MODE or
FRAME_GRAINS is illegal for the build, or the plan does not suit the boxcar or the near history:

- CHANNELS_LOG2 below 6 or above the log2 of the build's channel limit,
- DELAY_LOG2 below 6 or above the log2 of the build's delay limit,
- BEAMS_LOG2 above the log2 of the build's beam limit,
- BEAMS_LOG2 plus CHANNELS_LOG2 above the log2 of the build's beam-channel limit,
- BEAMS_LOG2 plus DELAY_LOG2 above the log2 of the boxcar's level-0 state records (the smaller of
  the beam limit times the delay limit and the beam-channel limit), because the record of row r of
  beam b lies at b D + r,
- SPAN equal to 3,
- FRAME_GRAINS equal to zero,
- a beam below 2^BEAMS_LOG2 enabled in BEAM_ENABLE while entry 2^CHANNELS_LOG2 - 2 of the plan bank
  that MODE.PLAN_BANK selects does not hold max_row = 2^DELAY_LOG2 - 1 and low_row_level1 =
  low_row_level2 = 2^(DELAY_LOG2 - 1),
- a beam below 2^BEAMS_LOG2 enabled while the extent entry 2^CHANNELS_LOG2 - 1 of that bank gives
  any level more tail words or pointer words than the level's near history size shifted right by
  BEAMS_LOG2, which is one beam's share (see *Transform*, near history).

In the reduced build the record rule never applies, because its beam and delay limits give no more
records than its beam-channel limit.

Beam states
-----------

A beam is OFF when its BEAM_ENABLE bit is clear or its number is at or above 2^BEAMS_LOG2 in the
applied configuration. An enabled beam enters PRIME at the frame boundary where the commit that
enables it is applied. Every enabled beam enters PRIME again when an applied commit changes any
MODE field or FAR_SHIFT, because these change the shape or scale of the stored history, or changes
DATA_BASE or BEAM_STRIDE, because the history then lies at the old place and the new place holds
none of it. A commit that changes only thresholds, RFI settings, linking lengths, seeds or the host
mask leaves the beam states alone.

The prime start is the grain of that frame boundary. A beam stays in PRIME for one largest sweep,
4 x D input samples or D / 2 grains with D = 2^DELAY_LOG2, and reads as RUN from grain
prime start + D / 2 onward. A lookup for a grain before the prime start reads as PRIME.

A commit that primes a beam also ends its quarantine, and a commit that turns a beam off clears
it. A searching beam enters QUARANTINE through the reactions in *Errors, beam states and
configuration*, or when you write 1 to BEAM_COMMAND with the beam in BEAM_SELECT. Writing 2
releases a quarantined beam to REJOIN, which reads like PRIME but with state 4 and the noise
estimate kept. BEAM_PRIME_START of a beam in REJOIN shows the current grain until ingest looks
the beam up, and from then on the grain of that lookup. A command applies at the beam's next
packet span, and a command to a beam in another state has no effect.

Plan banks
----------

Two plan banks hold one plan each. An entry is 128 bits, seen as four words, word 0 holding bits
31:0. You select the bank, entry and word in PLAN_ADDRESS, and every PLAN_DATA access that
completes without PSLVERR advances the word and entry index by one. A write of words 0 to 2 is
held in the control unit, and the write of word 3 stores the whole entry, so you write an entry
as four consecutive words. A read returns the stored word.

A bank is busy while an epoch that uses it has items in flight, and the bank of the current epoch
is busy while any beam is enabled. A PLAN_DATA write to a busy bank returns PSLVERR and changes
nothing. STATUS.PLAN_BUSY shows which banks are busy. To replace a plan in use, write the other
bank, commit with MODE.PLAN_BANK pointing at it, and write the old bank once its items have
retired. A bank holds one entry for every index that PLAN_ADDRESS can give, the merges of the
largest plan and its extent entry. After the last entry index the address wraps to entry 0 of the
same bank.

A read that meets an uncorrectable RAM error returns PSLVERR. The error is also logged.

Host mask
---------

The host mask has one bit per channel, 32 channels per word, and a set bit masks the channel.
MASK_ADDRESS selects the word, and every MASK_DATA access that completes without PSLVERR advances
it by one, wrapping at the last word. MASK_DATA reads and writes a shadow copy. The mask is
cleared by the initialization after reset.

After you set COMMIT with a changed mask, the control unit copies the shadow into a spare bank,
which takes one cycle per mask word. The spare bank can be taken only once no epoch with items in
flight uses it. The commit then applies the new mask together with the other shadow values, and
work items of older epochs keep reading the mask of their own epoch.

Counters
--------

COUNTER_SELECT picks a beam and a counter index, and a read of COUNTER_DATA returns the counter.
An index that is not listed below returns PSLVERR. Counters are free-running 32-bit values and are
not cleared by reading. Counters marked global ignore the beam field.

.. list-table::
   :header-rows: 1
   :widths: 10 30 15 45

   * - Index
     - Counter
     - Unit
     - Counts
   * - 0
     - RECEIVED
     - ingest
     - Packets accepted for the beam.
   * - 1
     - FLAGGED_GAP
     - ingest
     - Samples flagged because their tile never arrived.
   * - 2
     - FLAGGED_REJECT
     - ingest
     - Samples flagged because their packet was rejected.
   * - 3
     - FLAGGED_SHORT
     - ingest
     - Samples flagged because their packet was short.
   * - 4
     - FLAGGED_OFF
     - ingest
     - Samples flagged while the beam was OFF.
   * - 5
     - FLAGGED_QUAR
     - ingest
     - Samples flagged while the beam was in quarantine.
   * - 6
     - DUPLICATE
     - ingest
     - Duplicate packets dropped.
   * - 7
     - LATE
     - ingest
     - Late packets dropped.
   * - 8
     - CRC_FAIL
     - ingest
     - Packets dropped for a CRC mismatch.
   * - 9
     - HEADER_FAIL
     - ingest
     - Packets dropped for a bad header or length.
   * - 10
     - DROPPED_OFF
     - ingest
     - Packets dropped while the beam was OFF.
   * - 16
     - EXCISED
     - rfi
     - Samples excised by the clip threshold.
   * - 17
     - MASKED
     - rfi
     - Samples removed by the host or automatic mask.
   * - 32
     - SATURATED
     - far
     - Samples that saturated in the far engine's merge.
   * - 48
     - MIN_COUNT_MISS
     - boxcar
     - Windows not searched because their count was below MIN_COUNT.
   * - 64
     - CAND_OVERFLOW
     - cand
     - Candidates that could not be queued (global).
   * - 65
     - TRIGGER_OVERFLOW
     - cand
     - Triggers that could not be sent (global).
   * - 66
     - TRIGGER_HOLDOFF
     - cand
     - Triggers suppressed by the hold-off.
   * - 67
     - CANDIDATES
     - cand
     - Candidates written to the ring.
   * - 68
     - TRIGGERS
     - cand
     - Triggers sent.

Ingest, nsp_rfi, nsp_fdmt_far, nsp_boxcar and nsp_cand answer their own indexes. An index whose
unit keeps no such counter yet reads as zero.

Interrupts
----------

The interrupt line irq_o is a level. A status bit is set in every cycle in which its source is
high, stays set until you write a one to it, and drives irq_o while its enable bit is set. Level
sources set their status bit again after a clear if they are still high.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Kind
   * - 0
     - LOG_NOT_EMPTY, the error log queue holds an entry
     - Level
   * - 1
     - LOG_OVERFLOW, an event was lost before it reached the queue
     - Event
   * - 2
     - RING_FAULT, the host ring is marked faulted
     - Level
   * - 3
     - QUARANTINE, a beam entered quarantine
     - Event
   * - 4
     - CAND_OVERFLOW, the candidate writer lost a candidate or trigger
     - Event
   * - 5
     - INIT_DONE, memory initialization finished
     - Event
   * - 6
     - COMMIT_DONE, a commit was applied
     - Event

Error log
---------

The error log queue holds 64 coalesced entries, built as *Errors, beam states and configuration*
describes. LOG_WORD0 to LOG_WORD3 show the oldest entry, and LOG_POP removes it. LOG_OVERFLOW
counts the events of entries lost to a full queue and the events dropped before they reached the
log, in ingest's event holders or while an internal event of the same kind waited. Write LOG_CLOSE
at the end of a run to push the entries that are still open, and pop the queue while LOG_CLOSE
reads 1. The command completes once every open entry has reached the queue, so with a full queue it
waits for your pops and loses nothing.

A scrub find (kind 18 or 19) is never coalesced. Its entry gives the word address in LOG_WORD1 and
LOG_WORD2 and the RAM number in the detail, with the numbers of *Errors, beam states and
configuration*. The control unit's own RAMs are numbered 0 to 3 for the plan bank halves, 4 to 6
for the host mask RAMs (shadow, bank 0, bank 1), 7 for the log's open-entry store and 8 for the
closing scan's copy of it.

An error that a functional read finds in the control unit's own RAMs is logged with unit 9 (ctrl),
beam 0, kind 8 or 9 and the grain at which it was found. Its detail holds the table in bits 15:14
(0 plan bank 0, 1 plan bank 1, 2 host mask, 3 the log's open-entry store) and the word address or
store key in the low bits. For the host mask, bits 13:12 name the RAM (0 shadow, 1 bank 0, 2 bank
1).

A read error of the far engine's history in nsp_mem (kind 9 or 10, unit 5, client 0 in detail bits
13:12) is logged with a span of D x 2^level / 8 grains, as *Errors, beam states and configuration*
describes.

A read error of the boxcar's tails or prefix ring in nsp_mem (kind 9 or 10, unit 5, client 1 in
detail bits 13:12) and a lost boxcar state record (kind 9, unit 6) are logged with the largest span
that an event carries, as *Boxcar state errors* in *Errors, beam states and configuration*
describes.

Unit ports of the control unit
------------------------------

The units reach the control unit through the ports below. Every struct is defined in
``nsp_reg_pkg`` or ``nsp_pkg``, and every latency is counted from the cycle in which the request is
valid to the cycle in which the answer is valid.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Port
     - Direction
     - Use
   * - grain_i, frame_tick_i
     - in
     - Ingest's grain counter, and a one-cycle pulse in the cycle it reaches the first grain of a
       frame. A pending commit is applied at that edge, and the beams it primes take grain_i as
       their prime start.
   * - config_o[4], epoch_o, frame_grains_o
     - out
     - The four epoch slots of config_t, the current epoch and the applied FRAME_GRAINS.
   * - issue_i, retire_i
     - in
     - epoch_pulse_t pulses, one per work item. Ingest sends the items of a beam span one a cycle
       after it emits the span's header, three for every grain of the span or one for a
       header-only item, and the last unit sends one when it retires an item. Both may come in
       the same cycle.
   * - beam_query_i, beam_reply_o
     - in, out
     - Ingest asks for a beam and grain (beam_query_t) and gets the state and prime start
       (beam_reply_t) 3 cycles later. One query can be made every cycle. A lookup port is used
       instead of arrays over all beams because a 256-beam build would otherwise route 9,000
       state and grain wires to ingest and hold the prime starts in flops. The prime starts sit in
       a 256 x 32 RAM. The fault reactions note whether each beam's latest lookup saw
       QUARANTINE, to tell the spans that count toward QUAR_GRAINS.
   * - jump_taken_o
     - out
     - A one-cycle pulse in the cycle after the control unit takes a confirmed ``ErrSeqJump``
       event, when every lookup already sees the new prime starts. Ingest looks up no span of the
       new head before this pulse.
   * - plan_read_i, plan_valid_o, plan_data_o, plan_poison_o
     - in, out
     - The transform engines read one plan entry (plan_read_t) and get it 3 cycles later, with
       poison set for an uncorrectable word. One read can be made every cycle, and it always wins
       the bank over the host window.
   * - mask_read_i, mask_valid_o, mask_data_o
     - in, out
     - The RFI unit reads one mask word of an epoch (mask_read_t) and gets it 3 cycles later.
       The epoch must have items in flight. An uncorrectable word reads as all channels masked.
   * - counter_read_o, counter_data_i
     - out, in
     - The control unit sends a counter select (counter_read_t, a one-cycle valid with beam and
       index) to every unit. The unit that owns the index drives counter_data_i exactly 2 cycles
       later, and the other units drive zero, so the top level can OR the answers.
   * - init_o, init_done_i, init_busy_o
     - out, in, out
     - init_o is a one-cycle request to every unit, and init_done_i is the AND of the units' done
       flags. init_busy_o stays high until the units and the control unit's own RAMs are done.
   * - error_valid_i, error_ready_o, error_i, error_span_i
     - in, out, in, in
     - Error events (error_event_t) with the further grains each covers. The port takes one event a
       cycle and is not ready while the control unit initializes. An event that the control unit
       cannot take at once waits in a two-entry buffer behind the port. That happens while an
       event of its own (a RAM error or a stall) waits to be logged, in a cycle with a span report
       or a pending beam command, and for a confirmed sequence jump while a prime walk runs or an
       earlier reaction is still on its way to the beam states. The port is not ready while both
       entries are full, and error_ready_o leaves from a register. The error log itself takes an
       event in every cycle. A full queue drops and counts entries rather than stalling the units.
   * - span_report_i
     - in
     - span_report_t from ingest, one cycle per finished span of a configured beam, with the beam,
       the span's first grain and the all-missing and complete flags.
   * - retire_grain_i
     - in
     - Grain of the latest item to leave nsp_cluster, valid the cycle after its retire_i pulse.
       The control unit rounds it down to the item's packet span to form the retired grain that
       *Errors, beam states and configuration* defines.
   * - pending_i, pending_grain_i
     - in
     - epoch_pulse_t and grain of the oldest item that ingest holds and has not issued, with valid
       low when it holds none. While no item is in flight the control unit takes the first grain
       of that item's packet span as the retired grain.
   * - event_lost_i
     - in
     - Running count of the events that ingest's event holders dropped, saturating at
       0xFFFFFFFF. Each increase is added to LOG_OVERFLOW.
   * - cand_event_lost_i
     - in
     - Running count of the events that nsp_cand's event queues dropped, saturating at
       0xFFFFFFFF. Each increase is added to LOG_OVERFLOW.
   * - scrub_req_o, scrub_answer_i
     - out, in
     - Patrol scrub bus, one request and scrub_answer_t per scrub_group_e, as described in *Errors,
       beam states and configuration*.
   * - ring_config_o, ring_write_index_i, ring_fault_i, ring_clear_o, cand_overflow_i
     - out, in, in, out, in
     - Host-ring settings (ring_config_t) to the candidate writer, its write index and fault
       state back, a one-cycle clear request a cycle after the write to RING_STATUS, and a pulse
       for each lost candidate or trigger.
   * - fault_limits_o
     - out
     - The fault limit registers (fault_limits_t).

Initialization and reset
------------------------

After reset the control unit pulses the initialization request to every unit and to its own RAMs,
and waits until all of them report done. Until then STATUS.INIT_DONE is low, the packet input
holds tready low, and a PLAN_DATA, MASK_DATA or COUNTER_DATA access returns PSLVERR. Every other
register works during initialization. INIT_DONE rises when the last RAM finishes, and the windows
accept an access from the next cycle.

A reset in the middle of an APB transfer abandons it. A write that had not completed has no effect,
and PREADY stays low while the control unit is in reset. Every register returns to its reset
value, the error log and its open entries are emptied, every beam returns to OFF and its fault
record is cleared, the patrol scrub starts again from the first word of every target, the epoch
counts return to zero and the plan banks and host mask are initialized again. The error event port
takes no event until initialization is done.
