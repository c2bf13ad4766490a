Errors, beam states and configuration
=====================================

Error events
------------

Each unit reports what it detects on its event port to nsp_ctrl as an
``error_event_t``, which holds the kind (``error_kind_e``), the unit
(``unit_e``), the beam, the grain and a 16-bit detail. One event stands for one detection.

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
     - Packet dropped, or the jump confirmed (see *Packet input*).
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
     - SRAM wrappers, nsp_mem, scrub
     - Data corrected. On-chip words are written back, external words are
       not.
   * - ``ErrUncorrectable``
     - SRAM wrappers, nsp_mem, scrub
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

Error log
---------

nsp_ctrl coalesces events into log entries. An entry has the kind, unit and
beam of its events, the first and last grain it covers, the number of events
(saturating at 65,535) and the detail of its first event.

An entry stays open for one (kind, unit, beam) while events of that key keep
arriving for the same or the next grain. It is pushed to the log queue when:

* an event of the key arrives for a grain more than one past the entry's
  last grain (that event opens a new entry),
* its span, last grain minus first grain plus one, reaches
  ``LOG_SPAN_MAX``,
* the grain of the items leaving nsp_cluster passes its last grain by two,
  so no event can extend it any more.

Each detected error therefore lies in exactly one entry, and the entries of
one key appear in grain order. The order between keys depends on timing.

The queue holds 64 entries and is read through the log registers. An entry
that finds the queue full is lost, counted in ``LOG_OVERFLOW`` and raises the
log-overflow interrupt. The log-not-empty interrupt is raised while the queue
holds an entry.

Beam states
-----------

Every beam has a state in nsp_ctrl. A state change takes effect at the start
of the beam's next packet span, which is every grain with P = 8.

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
     - A commit enables the beam, a commit changes the shape or scale of
       stored history, or a sequence jump is confirmed
     - Prime start = this grain. RFI state, transform history and boxcar
       prefixes start empty, and the noise estimate is seeded from the
       registers.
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

A stall is ``STALL_GRAINS`` consecutive grains in which every tile of a
searching beam was missing (a gap or a rejected packet). The shape or scale of
stored history changes when a commit changes the mode (beams, channels, D or
packet span), the plan bank or a far shift bit.

A beam that leaves the search (to OFF or QUARANTINE) sends its header-only
flush item, so its open clusters close as flushed candidates. History older
than the prime start reads as empty everywhere, and a row is eligible only
once the samples since the prime start cover its sweep plus the width. A
pulse that straddles a quarantine therefore yields no candidate, and after a
rejoin a pulse of width up to 16 at the largest sweep triggers within one
largest sweep plus 64 input samples. No other beam is touched, so the other
beams' outputs stay identical to an error-free run.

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
lengths and the dump window apply without re-priming. Changes to the shape
or scale of stored history put every enabled beam in PRIME, and beams that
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

A patrol scrub in nsp_ctrl reads every SECDED SRAM word in turn, one word
every ``SCRUB_INTERVAL`` cycles, with the same correction and write-back
rules. An uncorrectable word is reported once per read that finds it and
stays poisoned until it is next written.

After reset, the initialization sequencer writes a valid codeword to every
SRAM word, because power-up contents would read as errors.
