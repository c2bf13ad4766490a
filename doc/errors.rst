Errors, beam states and configuration
=====================================

Error events
------------

Each unit reports what it detects on its event port to nsp_ctrl as an
``error_event_t``, which holds the kind (``error_kind_e``), the unit
(``unit_e``), the beam, the grain and a 16-bit detail. One event stands for one
detection. Beside the event, the unit gives the number of further grains that
the detection covers (``error_span``, 16 bits, zero for one grain), so an
error that touches grains g to g + n is reported once with grain g and span n.
An error that belongs to no beam, such as one found by the patrol scrub, is
reported with beam 0.

The events of every unit reach nsp_ctrl through one merge in ``nsp_top``,
which takes one event a cycle in round robin and carries each event's span
with it. Ingest holds one event for each of its five sources ahead of an
eight-event queue. An event that finds its source's holder still full is
dropped and added to ``LOG_OVERFLOW``, so no event is lost uncounted. Ingest's packet and tile events (``ErrCrc``, ``ErrHeader``,
``ErrLength``, ``ErrSeqJump``, ``ErrDuplicate``, ``ErrLate`` and ``ErrGap``)
cover every grain of the packet span, so their span is P/8 - 1. Every other
event covers one grain, except the far-history read errors and the
uncorrectable words of nsp_fdmt_far below, the item buffer's uncorrectable
words below, and the boxcar's lost state records and read errors (see
*Boxcar state errors*).

A RAM error that a functional read finds is logged with the beam and grain of
the work item that read the word. An error that a scrub read finds belongs to
no item. It is reported with beam 0, the word address in the grain field and
the RAM number in the detail, as *On-chip memories* describes.

Far-history read errors
~~~~~~~~~~~~~~~~~~~~~~~

The far stages store merged rows in external memory as history, and later
items of the same beam and level read them back at lags of up to the largest
row. A far-history word that reads as poisoned therefore changes the item that
read it and every later item of its beam and level whose rows reach back to
it. nsp_ctrl widens the span of such an event as it takes it, so the log entry
covers every grain whose output the word can change.

The widening applies to ``ErrUncorrectable`` and ``ErrReadResponse`` events of
nsp_mem whose detail names the far engine (client 0 in bits 13:12). With
level L in detail bits 15:14 and D the largest base sweep among the
configurations of the current epoch and every epoch with items in flight, the
span is D x 2^L / 8 grains, which is the largest lag of the final rows at
that level counted in grains of 8 input samples. The entry therefore covers
grains g to g + D x 2^L / 8 for an event of grain g. nsp_mem itself reports a
span of zero, and every other event of nsp_mem keeps its span.

.. list-table:: Span of a far-history read error
   :header-rows: 1
   :widths: 30 23 23 24

   * - D
     - Level 0
     - Level 1
     - Level 2
   * - 64 (smallest)
     - 8 grains
     - 16 grains
     - 32 grains
   * - 4,096 (top size)
     - 512 grains
     - 1,024 grains
     - 2,048 grains

Corrected far-history words change no output and keep a span of zero.

Far engine word errors
~~~~~~~~~~~~~~~~~~~~~~

The stage buffers of nsp_fdmt_far hold the rows of the current item from one
far stage to the next (see *Far engine* in *Transform*). An uncorrectable
stage-buffer word gives its row value 0 and count 0 in the merge that reads
it, and so changes that merge's output rows. If the merge belongs to a stage
before the last, these rows go on through the later stages and into far
history, and later items of the same beam and level read them at their lags.
Every final row that changes also stays in the boxcar's windows, as with the
item buffer below.

The event therefore carries the beam and grain of the item that read the
word and a span that covers every grain whose output the word can change.
Let m be the number of far stages after the stage of the merge that read the
word, n_s = 8 >> L the samples of an item at level L, and D the base sweep of
the item's configuration. The span in grains is

.. math::

   \mathrm{span} = \Big\lfloor \frac{D - 1 + m\,(n_s - 1)}{n_s} \Big\rfloor
   + \frac{256}{n_s} - 1 \qquad (m \ge 1)

and 256 / n_s - 1 for a merge of the final stage (m = 0).

The first term is the history part. A merge's output row is never below its
high half's row plus the lag at which it reads it, so along any track the
lags of the later stages sum to at most D - 1, the largest final row. Each
later stage can also take a count from one item later than the samples that
it reads (see *Weight plane* in *Transform*), which adds up to n_s - 1
samples per stage. The second term is the widest boxcar window after the last
changed row, 256 level samples.

.. list-table:: Span of an uncorrectable stage-buffer word
   :header-rows: 1
   :widths: 40 20 20 20

   * - Merge that reads the word
     - Level 0
     - Level 1
     - Level 2
   * - Final stage, every size
     - 31 grains
     - 63 grains
     - 127 grains
   * - One stage before the last, D = 64
     - 39 grains
     - 79 grains
     - 159 grains
   * - Stage 7 of 16,384 channels, D = 4,096
     - 549 grains
     - 1,092 grains
     - 2,178 grains

A merge reads a word once for every output row that uses it, and since it
walks its rows upward, those reads follow one another in the word's bank.
The engine reports an uncorrectable word at its first read and leaves out
the reads of the same word that directly follow it, so a lost word gives one
event and one log entry. A corrected word is reported at every read that
finds it before its write-back lands, with a span of zero, because its data
reach the merge unchanged.

A pair buffer word holds the previous item of a stored level-2 row (see
*Pair buffer* in *Transform*). Its loss changes that earlier item of the row,
and the row can be a stage-6 row, which every far stage follows. Its event,
logged with the odd item that reads the word, therefore carries the level-2
span above with m = N - 6 for a configuration of N stages, less one grain
because the changed item is the one before. At 128 channels and D = 128 this
is 190 grains.

The model's ``far_word_span`` and ``pair_word_span`` give these spans, and
``test_derived_spans`` (``make test``) checks for a lost row at every far
stage of three sizes and every level that no final row changes past the
history part.

Item buffer word errors
~~~~~~~~~~~~~~~~~~~~~~~

The far engine's item buffer (see *Transform*) holds each final row of an
item until the boxcar reads it. An uncorrectable word gives its row value 0
and count 0, and the boxcar keeps those samples in its tails and prefixes, so
every window that ends within the widest window of 256 level samples after
the row loses them. nsp_fdmt_far_items reports such a word as
``ErrUncorrectable`` of ``UnitFar`` with the grain of the item and a span of
(256 / n_s) - 1 grains, which is 31, 63 and 127 at levels 0, 1 and 2. A
corrected word is reported as ``ErrCorrectable`` with a span of zero.

.. list-table:: Details of SRAM errors found by functional reads
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Detail
   * - ingest
     - Channel group in bits 15:5 and sample of the span in bits 4:0. The grain
       is the grain of that sample.
   * - nsp_rfi
     - Channel group for a channel state word. Channel group with bit 15 set
       for a span buffer word.
   * - nsp_ladder
     - Channel group for a level buffer word. Channel group with bit 15 set
       for a grain buffer data word. Bits 15 and 14 set for a grain buffer
       header word.
   * - nsp_fdmt_near
     - 0. A row that read a corrected history, count or pointer word gives one
       ``ErrCorrectable`` event.
   * - nsp_fdmt_far
     - Stage buffer word address, bit 15 the bank. For a pair buffer word,
       the stored row number within the item. For the item buffer, the
       row's address in its item in bits 11:0, bit 14 set and bit 15 the
       half.
   * - nsp_cluster
     - See *Search*.

.. list-table:: Errors
   :header-rows: 1
   :widths: 22 16 62

   * - Kind
     - Found by
     - Effect
   * - ``ErrCrc``, ``ErrHeader``, ``ErrLength``
     - ingest
     - Packet dropped. Its tile becomes flagged samples.
   * - ``ErrSeqJump``
     - ingest
     - Packet dropped, or the jump confirmed (see *Packet input*). A confirmed
       jump puts every searching beam in PRIME.
   * - ``ErrDuplicate``, ``ErrLate``
     - ingest
     - Packet dropped.
   * - ``ErrGap``
     - ingest
     - Tile of flagged samples.
   * - ``ErrStall``
     - ctrl
     - Beam quarantined.
   * - ``ErrCorrectable``
     - SRAM wrappers, nsp_mem
     - Data corrected. On-chip words are written back, external words are
       not.
   * - ``ErrUncorrectable``
     - SRAM wrappers, nsp_mem
     - Every window that reads the word gets value 0 and count 0. Counts
       toward ``ERR_LIMIT``.
   * - ``ErrReadResponse``
     - nsp_mem
     - As uncorrectable. Counts toward ``ERR_LIMIT``.
   * - ``ErrWriteResponse``, ``ErrRegion``
     - nsp_mem
     - Beam quarantined at once, because its stored history can no longer
       be trusted.
   * - ``ErrPrefixRestart``
     - boxcar
     - The row's wide windows are withheld (see *Search*).
   * - ``ErrRingWrite``
     - cand
     - Slot retried, then the ring faulted.
   * - ``ErrCandOverflow``, ``ErrTriggerOverflow``
     - cand
     - Counted.
   * - ``ErrLogOverflow``
     - ctrl
     - Counted in ``LOG_OVERFLOW`` with an interrupt. Never queued.
   * - ``ErrScrubCorrectable``
     - scrub
     - Word corrected and written back. Logged with beam 0, the word address
       as grain and the RAM number as detail.
   * - ``ErrScrubUncorrectable``
     - scrub
     - Word stays poisoned until it is next written. Logged like
       ``ErrScrubCorrectable``. It counts toward no beam, because the scrub
       does not know whose data the word holds.

Errors of the control unit's own RAMs are logged with unit ``UnitCtrl`` and
never count toward a beam's ``ERR_LIMIT``.

Boxcar state errors
~~~~~~~~~~~~~~~~~~~

The boxcar carries each row's state from one item to the next. The state
record on chip holds the prefix sum and count, the noise estimate, the
restart count, the lagged prefix and the previous item (see *State record* in
*External memory*). The tails and the prefix ring in external memory hold the
items and prefixes that the wider windows reach back to. A word that reads
back uncorrectable changes the item that read it and, through the state that
this item leaves behind, later items of the same row. Its event therefore
covers every grain whose output the word can change.

The reach of a record field is counted in grains after the item that read the
record. In the table, M = 256 / n_s is the widest window in items, which is
32, 64 and 128 at levels 0, 1 and 2.

.. list-table:: Reach of a lost record field
   :header-rows: 1
   :widths: 22 18 60

   * - Field
     - Reach
     - Reason
   * - Previous item
     - 0
     - Only the windows of the item that read it use it.
   * - Prefix sum and count
     - M - 1
     - The row restarts its prefix, and every window that reaches back past
       the restart grain is withheld (see *Lost prefix* in *Search*).
   * - Restart count
     - M - 1
     - The new restart replaces it, and no restart withholds windows for
       more than M items.
   * - Lagged prefix
     - Unbounded
     - The noise update that takes it is skipped.
   * - Mean and variance
     - Unbounded
     - The estimate is reseeded from the registers.

The noise estimate is an exponential average in integers. A reseed or a
skipped update leaves a difference that shrinks by about 2^-k per item, for
k = ``NOISE_SHIFT``, but need not reach zero, so the row's S/N can differ from
an error-free run in every later item. A lost record is therefore reported
with the largest span that an event carries, 65,535 grains.

A tail entry, or a prefix ring entry at a lag below M, is read only by the
windows of the item that reads it. The ring entry at lag M also gives the
lagged item of the noise update, so it reaches as far as a lost lagged
prefix. The detail of nsp_mem's read error names the client and the level but
not the lag, so nsp_ctrl gives every ``ErrUncorrectable`` and
``ErrReadResponse`` event of nsp_mem whose detail names the boxcar (client 1
in bits 13:12) the largest span as it takes it. nsp_mem itself reports a span
of zero.

.. list-table:: Span of boxcar errors
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Span
   * - ``ErrUncorrectable`` of nsp_boxcar, a lost state record
     - The largest
   * - ``ErrCorrectable`` of nsp_boxcar
     - 0
   * - ``ErrPrefixRestart``
     - 0, with one event in every item from the restart grain for M items
   * - ``ErrUncorrectable`` and ``ErrReadResponse`` of nsp_mem for the
       boxcar
     - The largest, given by nsp_ctrl
   * - ``ErrCorrectable`` of nsp_mem for the boxcar
     - 0

A log entry whose span reaches ``LOG_SPAN_MAX`` is pushed at once, so the
entry of such an event is pushed when the event arrives, and the next event of
its key opens a new entry. Scrub finds in the record SRAM are reported as
*On-chip memories* describes, because the scrub does not know whose record it
read. The item that next reads the record reports it again with its beam and
span.

Error log
---------

nsp_ctrl coalesces events into log entries. An entry has the kind, unit and
beam of its events, the first and last grain it covers, the number of events
(saturating at 65,535) and the detail of its first event.

An entry stays open for one (kind, unit, beam) while events of that key keep
arriving for grains up to one past its last grain. Such an event raises the
last grain to the end of its own span. An entry is pushed to the log queue
when:

* an event of the key arrives for a grain more than one past the entry's
  last grain (that event opens a new entry),
* its span, last grain minus first grain plus one, reaches
  ``LOG_SPAN_MAX``,
* the retired grain passes its last grain by two, so no event can extend it
  any more,
* you write ``LOG_CLOSE``, which closes every open entry.

Grains are compared modulo 2^32. The retired grain has passed an entry when
it lies 2 to 2^31 grains after the entry's last grain, so an entry ahead of the
retired grain stays open however far ahead it lies. After a forward sequence
jump the new head's entries therefore coalesce while the old head's items are
still in flight. An event that lies 2^30 grains or more before an entry's last
grain pushes the entry as if it had passed it, and opens a new entry. While the
log queue has room for fewer than four entries, the closing scan drops an aged
entry, one that the retired grain has passed by more than 2^30 grains, and
adds its event count to ``LOG_OVERFLOW``.

A backward move of the retired grain leaves open the entries that now lie
ahead of it. An event of the key less than 2^30 grains behind such an entry
joins it. The entry closes at an event 2^30 grains or more behind it, at
``LOG_CLOSE``, or when the retired grain passes it again. With a packet span
of 8 samples every forward move is shorter than 2^31 grains, so the retired
grain passes the entry before their difference can read as ahead again.

Because the compare sees the grains only modulo 2^32, three cases are read
wrongly:

* A single forward move of more than 2^31 grains, which only a sequence jump
  with a packet span of 16 or 32 samples can make, acts as a backward move.
* A new head's entry that lies 2^31 grains or more ahead of the retired grain
  reads as passed. That happens when the forward jumps whose items are still
  in flight add up to 2^31 grains or more, for example two jumps of 2^30
  grains within the rounds that the pipeline holds. Each of the entry's events
  is then pushed as an entry of its own until the retired grain comes within
  2^31 grains of it.
* An entry that the retired grain has passed but the scan has not yet pushed,
  because the queue had no room or the pass had not reached its key, reads as
  ahead again if one forward move takes the retired grain more than 2^31
  grains past it. It then stays open like an entry that a backward move leaves
  ahead.

Scrub finds are not coalesced. Each one is pushed at once as an entry of its
own with a count of one, because it carries its own word address.

The retired grain is the first grain of the packet span of the latest item to
leave nsp_cluster, taken with the packet span of that item's epoch. With a
packet span of 8 it is the item's own grain. Within a packet span of 16 or 32
samples the items go beam by beam and their grain steps back at each beam
change, but the first grain of their span does not.

While no item is in flight between ingest and the end of nsp_cluster, the
retired grain follows ingest instead. Ingest gives the epoch and grain of the
oldest item that it holds and has not yet issued. The retired grain is then
the first grain of that item's packet span. When ingest holds no item, every
round before its latest one has been issued, and the retired grain is one less
than the first grain of the latest round. No event can therefore extend an
entry that the retired grain has closed, however far ingest's grain counter
runs ahead of the items it still holds. The retired grain follows ingest by
any distance, forward or back, except one grain back. That step only shows
that the latest round's items have all left nsp_cluster, and taking it would
reopen the entries that the last item closed. A larger move comes from a
sequence jump, a geometry change or a sender whose grains start far from the
reset value of 0. Entries keep closing while every beam is quarantined or off,
and the entries of a run's last grains close once ingest's rounds pass them.
When input stops altogether, write ``LOG_CLOSE`` to close the rest.

Each detected error therefore lies in exactly one entry, and the entries of
one key appear in grain order. The order between keys depends on timing.

Open-entry store
~~~~~~~~~~~~~~~~

The open entries sit in an SRAM with SECDED that holds one entry for every key
that can be open at once, so an event finds its entry by address and no
search is needed. The pairs of kind and unit that report against a beam each
own one entry per beam of the build, at key p x MaxBeams + beam for pair p of
the first table below. The two pairs that report with beam 0 only own one
entry each after them, at key 32 x MaxBeams + q for pair q of the second
table. Key 0 is the first pair's entry for beam 0.

.. list-table:: Pairs with one entry per beam
   :header-rows: 1
   :widths: 10 90

   * - Pair
     - Kind and unit
   * - 0 to 8
     - ``ErrCrc``, ``ErrHeader``, ``ErrLength``, ``ErrSeqJump``,
       ``ErrDuplicate``, ``ErrLate``, ``ErrGap``, ``ErrCorrectable`` and
       ``ErrUncorrectable`` of ingest
   * - 9 to 12
     - ``ErrCorrectable`` and ``ErrUncorrectable`` of nsp_rfi, then of
       nsp_ladder
   * - 13 to 15
     - ``ErrCorrectable``, ``ErrUncorrectable`` and ``ErrRegion`` of
       nsp_fdmt_near
   * - 16 and 17
     - ``ErrCorrectable`` and ``ErrUncorrectable`` of nsp_fdmt_far
   * - 18 to 22
     - ``ErrCorrectable``, ``ErrUncorrectable``, ``ErrReadResponse``,
       ``ErrWriteResponse`` and ``ErrRegion`` of nsp_mem
   * - 23 to 25
     - ``ErrCorrectable``, ``ErrUncorrectable`` and ``ErrPrefixRestart`` of
       nsp_boxcar
   * - 26 and 27
     - ``ErrCorrectable`` and ``ErrUncorrectable`` of nsp_cluster
   * - 28 to 30
     - ``ErrRingWrite``, ``ErrCandOverflow`` and ``ErrTriggerOverflow`` of
       nsp_cand
   * - 31
     - ``ErrStall`` of nsp_ctrl

.. list-table:: Pairs with one entry for beam 0
   :header-rows: 1
   :widths: 10 90

   * - Pair
     - Kind and unit
   * - 0 and 1
     - ``ErrCorrectable`` and ``ErrUncorrectable`` of nsp_ctrl

.. list-table:: Store size
   :header-rows: 1
   :widths: 30 20 50

   * - Build
     - Entries
     - Storage
   * - Reduced (4 beams)
     - 130
     - 130 words of 144 bits in six fakeregfile_128x64 macros, the same again
       for the scan's copy, and 130 closed flags
   * - Full (256 beams)
     - 8,194
     - 8,194 words of 144 bits, about 1.2 Mbit, the same again for the scan's
       copy, and 8,194 closed flags

An entry holds its first and last grain, its span limit (the first grain plus
``LOG_SPAN_MAX`` minus one, fixed when it opens), its count and its detail,
128 bits in two SECDED words. A count of zero marks the entry empty, and so
does a set closed flag (see *Closing scan*). The key gives the kind, unit and
beam. Because every key has its own entry, nothing is pushed early and a key
never has two open entries.

An event whose pair is in neither table, or that gives a beam other than 0
for a pair of the second table, is not kept. It is pushed at once as an entry
of its own with a count of one.

The store takes one event in every cycle once it is initialized, and
``error_ready_o`` is never held low for the store. The event is registered with
its key, its last grain and its span limit, the key's entry is read, the word
is registered and decoded, the entry is updated and the decision is
registered, and the entry is written back in the next cycle while a closed
entry is pushed. An event that follows an event of the same key within four
cycles takes the newer entry from the pipeline instead of the RAM word, so
back-to-back events of one key are all counted.

Closing scan
~~~~~~~~~~~~

An event applies the first two rules itself. The closing scan applies the
third rule and the ``LOG_CLOSE`` command, and it does so beside the events.
It reads a copy of every entry, kept in a RAM of its own that the event
pipeline writes with every entry it writes back, on the copy's own read port.
The scan reads one key in every cycle, in key order, and never stops once the
store is initialized, so it comes back to every key once per pass of
``LogStoreDepth`` cycles (130 in the reduced build, 8,194 in the full build).

A key whose copy shows an open entry that the retired grain has passed by two
(or that is full, or that ``LOG_CLOSE`` is closing) is pushed from the copy
straight to the log queue, and the key's closed flag is set. The closed flags
are flops, one per key. An event or visit that reads a key whose flag is set
takes the entry as empty, and every write-back of the key clears the flag. So
the scan closes an entry without a write to the entry RAM, whose write port
the events may use in every cycle.

The scan leaves a key alone in a pass when the event pipeline is updating it
or has written it since the copy was read, because the copy may then be
stale. An event that meets an entry that the retired grain has closed pushes
that entry itself, and the next pass finds the rest.
The scan also leaves a key alone while the log queue has room for fewer than
four entries, and finds it again in a later pass. An aged entry is the
exception. The scan drops it in that case, sets its closed flag and adds its
event count to ``LOG_OVERFLOW``.

This gives the bound below. It holds while events arrive in every cycle,
because the scan uses neither the entry RAM nor a cycle of the events.

.. list-table:: Closing bound
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Bound
   * - An entry that the retired grain has closed
     - Reaches the log queue within ``LogStoreDepth`` + 8 cycles of the cycle
       in which the item that closes it leaves nsp_cluster (138 cycles in the
       reduced build, 8,202 in the full build).
   * - Exceptions
     - The bound starts again at an event of the entry's key (that event
       pushes a closed entry itself), while the log queue has room for fewer
       than four entries (an aged entry is then dropped and counted within the
       same bound from the item that ages it), and while the entry's copy
       word holds an uncorrectable error (see *Store word errors*).

Assertions check in every cycle that the scan has read the next key in order,
and that it never sets a closed flag for a key that the event pipeline is
writing.

Closing every entry
~~~~~~~~~~~~~~~~~~~

A write to ``LOG_CLOSE`` starts a pass from the first key in which every
open entry is pushed, and ``LOG_CLOSE`` reads 1 until the command is
complete. Events that arrive during the pass open new entries as usual. An
event of a key that the pass has not reached yet joins the entry that the pass
pushes.

When the pass leaves an open entry behind, because the log queue had room for
fewer than four entries or because an event was updating the key, the
command stays busy and starts another pass once the queue has room. It
completes with the first pass that leaves nothing behind. So the command
loses no entry to a full queue except an aged one, which the scan drops and
counts as *Error log* describes. It waits until you pop the queue, and
``LOG_CLOSE`` reads 1 until then. Poll ``LOG_CLOSE`` and pop the log while it
reads 1. A key that receives an event in every cycle is closed once its
events pause.

Store visits
~~~~~~~~~~~~

The patrol scrub of the store and the repair of damaged copy words use
visits. A visit enters the event pipeline in a cycle without an event, reads
the whole entry, corrects a single-bit error, pushes the entry if it is
closed and the queue has room, and writes the entry back, which also rewrites
its copy. Repairs go first, and the scrub's store target is granted only in a
cycle without an event and without a repair waiting.

Store word errors
~~~~~~~~~~~~~~~~~

A correctable error in an entry word is corrected and the entry written back.
An uncorrectable error loses the entry. The store writes an empty entry in its
place, and an event that found it opens a new entry. The loss is never
silent. It is logged as ``ErrUncorrectable`` when an event found the word,
with unit ``UnitCtrl``, beam 0, table 3 in detail bits 15:14 and the key in
the bits below, so the counts of those entries add up to the number of store
words lost. A visit that finds it logs a scrub find (``ErrScrubUncorrectable``)
of RAM 7 with the key as word address. Correctable errors are logged the same
way as ``ErrCorrectable`` and ``ErrScrubCorrectable``.

A word error in the scan's copy is logged once, as a scrub find of RAM 8 with
the key as word address. The scan keeps the keys of up to four damaged copy
words until a visit has rewritten them, and a key that it already keeps is not
logged again. A damaged word found while four keys are kept is logged in a
later pass. A correctable copy word still closes its entry on time, from the
corrected data. An entry whose copy word is uncorrectable closes only after its
visit, which needs a cycle without an event.

Log queue
~~~~~~~~~

The queue holds 64 entries and is read through the log registers. It takes a
push from the scan and one from the event pipeline in the same cycle. An entry
that an event pushes while the queue is full is lost, its event count is added
to ``LOG_OVERFLOW`` and the log-overflow interrupt is raised. An aged entry
that the scan drops is counted the same way. Events dropped in ingest's
holders and internal events lost while one of their own kind waits are added
and raise the interrupt the same way.

nsp_cand can also lose events before they reach the log. It queues its
``ErrCandOverflow``, ``ErrTriggerOverflow`` and ``ErrRingWrite`` events in a
queue of four events for each kind ahead of its event port, and an event that
finds its queue full is dropped. In a burst of dropped candidates or
triggers most of their events can be lost this way, while
``CountCandOverflow`` and ``CountTriggerOverflow`` still count every lost
candidate and trigger. Every event that nsp_cand drops is added to
``LOG_OVERFLOW`` and raises the log-overflow interrupt.

The count of a lost entry follows the lost push by one cycle, so you see it
one cycle after the entry would have reached the queue, and a drop in ingest
or nsp_cand reaches the count within four cycles. A clear of
``LOG_OVERFLOW`` in that cycle leaves the late count in the register. The
log-not-empty interrupt is raised while the queue holds an entry.

Beam states
-----------

Every beam has a state in nsp_ctrl. Ingest looks the state up at the first
tile of each of the beam's packet spans, so a state change takes effect at
the start of the beam's next packet span, which is every grain with P = 8.
The state travels to every unit on the work-item header.

.. list-table:: Beam states
   :header-rows: 1
   :widths: 15 40 45

   * - State
     - Entered when
     - Behavior
   * - OFF
     - Reset, or a commit clears the beam's enable
     - No items. Stored packets are counted as flagged (off) and dropped.
   * - PRIME
     - A commit enables the beam, a commit changes the shape, scale or
       place of stored history, or a sequence jump is confirmed
     - Prime start = this grain. RFI state, transform history and boxcar
       prefixes start empty, and the noise estimate is seeded from the
       registers and settles before the search starts.
   * - RUN
     - PRIME or REJOIN has lasted one largest sweep, 4D input samples
     - Normal search.
   * - QUARANTINE
     - Stall, search write error, region violation, uncorrectable and
       read-response errors above ``ERR_LIMIT`` in a frame, or the host's
       quarantine command
     - No items, so the beam causes no memory traffic and no hits,
       candidates or triggers. Stored packets are counted as flagged
       (quarantine).
   * - REJOIN
     - QUARANTINE has lasted ``QUAR_GRAINS`` grains and a whole span of the
       beam has arrived without a gap, or the host's release command
     - Prime start = this grain. The boxcar noise estimate is kept.

The shape or scale of stored history changes when a commit changes the mode
(beams, channels, D or packet span), the plan bank or a far shift bit, and
its place changes when a commit changes ``DATA_BASE`` or ``BEAM_STRIDE``. A
stall is ``STALL_GRAINS`` consecutive grains in which every tile of a
searching beam was missing (a gap or a rejected packet).

After 2^30 grains of search the prime start follows the grain 2^30 grains
behind, so that no item of a beam that searches without a break comes to lie
2^31 grains past it and read as before the prime start. Every ingest lookup
that finds the beam searching at least 2^30 and less than 2^31 grains past
its prime start moves the prime start to the lookup's grain minus 2^30, and
the item headers carry the moved value.

A beam that leaves the search (to OFF or QUARANTINE) sends its header-only
flush item, so its open clusters close as flushed candidates. History older
than the prime start reads as empty everywhere, and a row is eligible only
once the samples since the prime start cover its sweep plus the width and,
after a PRIME, once the noise estimate has settled (see *Settling* in
*Search*). A pulse that straddles a quarantine therefore yields no candidate, and after a
rejoin a pulse of width up to 16 at the largest sweep triggers within one
largest sweep plus 64 input samples. No other beam is touched, so the other
beams' outputs stay identical to an error-free run.

Fault reactions
---------------

Ingest reports every span of every configured beam after the span's last
tile, with two flags: every tile of the span was missing (a gap or a
rejected packet), and every tile arrived without a gap. nsp_ctrl keeps a
record for every beam with a stall count, the quarantine grains still to
serve and the read errors of the current frame. The records sit in a RAM
that a four-stage pipeline reads, updates and writes back, one request a
cycle. A request that follows a request for the same beam within three
cycles takes the newer record from the pipeline, so back-to-back events of
one beam are all counted.

.. list-table:: Reactions
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Reaction
   * - Span of a searching beam with every tile missing
     - The stall count grows by the span's grains. When it reaches
       ``STALL_GRAINS`` the beam is quarantined and ``ErrStall`` is logged
       with the first missing grain, a span covering every missing grain and
       the number of grains in the detail. ``STALL_GRAINS`` of zero turns
       stall detection off.
   * - Any other span of a searching beam
     - The stall count returns to zero.
   * - Span of a quarantined beam that ingest looked up in QUARANTINE
     - The grains still to serve drop by the span's grains. Once none are
       left, the first span that arrived whole rejoins the beam.
   * - Span of a quarantined beam that ingest looked up before the
       quarantine
     - Nothing. The span was searched, so it does not count toward
       ``QUAR_GRAINS``.
   * - ``ErrUncorrectable`` or ``ErrReadResponse`` of a searching beam
     - Counted for the beam in the current frame, which starts at every
       frame boundary. The event that finds ``ERR_LIMIT`` events already
       counted quarantines the beam.
   * - ``ErrWriteResponse`` or ``ErrRegion`` of a searching beam
     - Quarantine.
   * - Confirmed ``ErrSeqJump`` (detail bit 0 set)
     - Every searching beam enters PRIME with the first grain of the new
       head, the event's grain, as its prime start. The spans that the jump
       releases are earlier than the jump, and so is a commit applied at
       their frame boundaries. The event is taken only once the reactions to
       every earlier event, span and command have reached the beam states,
       so a beam quarantined just before the jump stays quarantined.
   * - Host quarantine command
     - Quarantine, if the beam is searching.
   * - Host release command
     - REJOIN, if the beam is quarantined.

Entering quarantine loads ``QUAR_GRAINS`` as the grains to serve and raises
the QUARANTINE interrupt. A quarantine that arrives between ingest's lookup
of a span and the span's report takes effect at the next span, so the
quarantine lasts ``QUAR_GRAINS`` grains from its first quarantined span.
Ingest always reports a beam's span before it looks the beam up for the next
one. A beam that rejoins takes as its prime start the
grain of the first span that ingest looks up after the rejoin, so its history
starts exactly where its items start again. An event of a beam that is OFF or
already quarantined changes nothing.

Configuration and epochs
------------------------

Run-time settings are written to shadow registers. Setting ``COMMIT`` in the
control register asks for them to apply together at the next frame boundary,
the start of a grain whose index is a multiple of ``FRAME_GRAINS``. A commit
opens a new epoch, and every item from that grain on carries it. Items still
in flight under the old epoch finish with the old configuration, because
each unit looks its settings up by the item's epoch.

Four epochs can be live. A commit waits while all four are in use, and the
status register shows that it is pending and why. Thresholds, masks, linking
lengths and the dump window apply without re-priming. Changes to the shape,
scale or place of stored history put every enabled beam in PRIME, and beams that
the new mode no longer configures stop, with their clusters closed as
flushed at the first item of the new epoch.

A plan bank that any live epoch uses refuses APB writes with PSLVERR and
keeps its contents. The host loads the other bank and commits a switch to
it.

On-chip memories
----------------

Every on-chip SRAM word carries SECDED. A wrapper corrects a single-bit error
on read, reports it and queues a write-back of the corrected word. Functional
writes have priority on the port, and a queued write-back is cancelled when a
functional write reaches its word first, so a write-back never restores old
data.

A patrol scrub in nsp_ctrl reads every SECDED SRAM word in turn with the
same correction and write-back rules. Every ``SCRUB_INTERVAL`` cycles it
requests one word from the next target in a fixed rotation over the RAM
groups of ingest, nsp_rfi, nsp_ladder, nsp_fdmt_near, nsp_fdmt_far,
nsp_cluster and nsp_boxcar, then the plan banks, the host mask and the error
log's open-entry store. A ``SCRUB_INTERVAL`` of
zero stops the scrub. ``SCRUB_WORDS`` counts the words read.

.. list-table:: Scrub bus, one pair per group
   :header-rows: 1
   :widths: 25 12 63

   * - Signal
     - Direction
     - Meaning
   * - ``scrub_req``
     - to group
     - High from the step until the grant. The group reads one word.
   * - ``scrub_answer.gnt``
     - to nsp_ctrl
     - High for one cycle while ``scrub_req`` is high, when a wrapper of the
       group has taken the scrub read. Ingest, nsp_rfi, nsp_ladder and
       nsp_cluster answer from a register, in the cycle after the read.
   * - ``scrub_answer.wrapped``
     - to nsp_ctrl
     - With ``gnt``, the word was the group's last, so the next grant starts
       a new pass.

The group keeps its own position, the RAM and the word, and steps over every
word of every SECDED RAM it owns, one word per grant. A request left waiting
does not hold back the other targets. Each target has at most one step
outstanding, and its next step comes one rotation later.

.. list-table:: Scrub groups and RAM numbers
   :header-rows: 1
   :widths: 18 52 30

   * - Group
     - RAMs in walk order
     - RAM number
   * - ingest
     - Payload store, 8 banks of 64-bit words, the four banks of the lower
       half sample first
     - Bank 0 to 7
   * - nsp_rfi
     - Channel state, one RAM per lane, then span buffer 0 and span buffer 1
     - Lane 0 to 31, then 32 and 33
   * - nsp_ladder
     - Level-1 buffer, then level-2 buffer, then grain buffer banks 0 to 8
     - 0 and 1, then 2 to 10
   * - nsp_fdmt_near
     - History sample and count RAM of banks 0 to 7 in turn, then the two
       pointer RAMs
     - 0 to 15, then 16 and 17
   * - nsp_fdmt_far
     - Stage buffer 0 banks 0 and 1, then stage buffer 1 banks 0 and 1. The
       three RAMs of a bank are read together.
     - 0 to 3
   * - nsp_cluster
     - Table banks 0 to 3
     - Bank 0 to 3
   * - nsp_boxcar
     - State records of levels 0, 1 and 2
     - Level 0 to 2
   * - nsp_ctrl
     - Plan bank 0 halves 0 and 1, plan bank 1 halves 0 and 1, host mask
       RAMs (shadow, bank 0, bank 1), the log's open-entry store, then the
       scan's copy of it
     - 0 to 3, 4 to 6, 7, 8

A scrub find gives the whole word address of the word in the event's grain
field, and the RAM number in the detail, so every RAM of a unit has its own
number and every word its own address. The log entry of a find therefore
shows the word address as both its first and its last grain, and the RAM
number as its detail. nsp_ctrl reports the scan's copy errors of
*Store word errors* in the same form.

A unit keeps one scrub read in flight and takes a scrub step only while it
has room to queue what the read may find, so a scrub find is never lost.
nsp_ladder does not write a scrub find in a level buffer back, because each
level buffer word is written again by the next item before it is read. Its
grain buffer writes corrected words back like every other wrapper. The far
engine's item buffer is not scrubbed and has no RAM number, because each of
its words is written again by the next item before it is read.

A scrub read never delays a functional access. The wrapper gives its port to
a functional request first, then to a queued write-back, and only then to the
scrub, so a scrub read takes only a cycle that no functional access wanted. A
RAM whose port is busy in every cycle is therefore not scrubbed while it is
busy. The group reports an error that a scrub read finds (the wrapper reports
it without read data) as ``ErrScrubCorrectable`` or
``ErrScrubUncorrectable`` with beam 0, the word address and the RAM number.
An uncorrectable word is reported once per read that finds it and stays
poisoned until it is next written.

After reset, the initialization sequencer writes a valid codeword to every
SRAM word, because power-up contents would read as errors.

Fault cases at the top level
----------------------------

The top-level tests below drive each fault through the ports of
``nsp_top`` and check its effect, its counters and its log entries against
the reference model. Where a fault belongs to one beam, the other beam must
stay bit-exact to an error-free run. The *Test plan* describes every case and
keeps its status.

.. list-table:: Fault cases and their tests
   :header-rows: 1
   :widths: 55 45

   * - Fault
     - Test
   * - Lost, duplicate, late, CRC and header-failed packets, stalled beam
     - ``test_input_faults``
   * - Lost packet of the top channel group on the deepest level-2 row
     - ``test_deep_track_loss``
   * - Whole grain lost
     - ``test_lost_grain_counts``
   * - Sequence jump of one beam that no other beam confirms
     - ``test_sequence_jump``
   * - Double-bit error in a stored payload word
     - ``test_payload_word_double_bit``
   * - Double-bit error in a far-history word
     - ``test_far_word_double_bit``
   * - SLVERR on a far-history read
     - ``test_far_read_response``
   * - Stall, search write error and read errors above ``ERR_LIMIT``
     - ``test_quarantine_stall``, ``test_quarantine_write_response``,
       ``test_quarantine_error_limit``, ``test_stall_quarantine``
   * - Region violation
     - ``test_quarantine_region``
   * - Pulse across a quarantine and rejoin
     - ``test_straddling_pulse``
   * - Mode change while a quarantined beam drains
     - ``test_quarantine_mode_change``
   * - Ring write error
     - ``test_ring_write_retry``, ``test_interrupts``
   * - Candidate ring full during an RFI burst
     - ``test_ring_fills_in_rfi_burst``
   * - Log queue full
     - ``test_log_overflow``, ``test_log_close_with_full_queue``
   * - Errors in the log's own store
     - ``test_log_copy_word_errors``
   * - SRAM words found by the patrol scrub
     - ``test_scrub``, ``test_scrub_word_address_and_ram``
   * - Reset while a beam is quarantined
     - ``test_reset_with_quarantine``
