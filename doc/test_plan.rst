Test plan
=========

You run the tests with ``make test``. They are cocotb benches on Verilator,
run on the reduced build with assertions on, from random initial state and on fixed seeds.
Expected values come from the Python reference model or from an independent
implementation, never from the RTL. A test named ``name[case]`` is one case
of a parametrized test. Status "present" means the test exists in ``dv/``,
and "planned" means it is still to be written. Whether a present test passes
is reported by ``make test`` and the known-issues list, not here.

Tests
-----

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 27 45 16 12

   * - Test
     - Checks
     - Covers
     - Status
   * - ``test_secded_encoder``, ``test_secded_decoder``
     - The (72,64) code against an independent model, every single and
       double error
     - Memory beat
     - present
   * - ``test_beat_encoder``, ``test_beat_decoder``
     - Beat layout, check bytes per granule, poison
     - Memory beat
     - present
   * - ``test_crc32``
     - CRC-32 at 256 bits a cycle against ``zlib.crc32``
     - Packet format
     - present
   * - ``test_ram``, ``test_fifo_sync``, ``test_skid_buffer``
     - RAM wrappers and queues under random traffic and reset
     - Common library
     - present
   * - ``test_ecc_ram_writeback``
     - Correctable error, functional write and write-back in every order.
       No write-back follows a functional write to its word.
     - Review 9
     - planned
   * - ``test_recip``, ``test_rsqrt``
     - Every step of the reciprocal against the algorithm in Cleaning, and
       the square root within its tolerance
     - Cleaning, Search
     - planned
   * - ``test_ctrl[reset_values]``, ``[access_types]``,
       ``[unmapped_addresses]``
     - Register reset values, access types and failing accesses
     - Registers
     - present
   * - ``test_ctrl[shadow_commit]``, ``[epochs_and_inflight]``,
       ``[prime_on_shape_change]``
     - Commit at frame boundaries, four live epochs, PRIME on shape changes
     - Review 5
     - present
   * - ``test_ctrl[plan_banks]``, ``[host_mask]``, ``[counters]``
     - Table windows, busy bank refuses writes with PSLVERR
     - Review 5
     - present
   * - ``test_ctrl[error_log]``
     - Coalescing by key, ``LOG_SPAN_MAX``, queue overflow count and
       interrupt
     - Error log
     - present
   * - ``test_ctrl[init_sequence]``, ``[reset_mid_transfer]``
     - PSLVERR on table windows during initialization, reset in mid access
     - Reset
     - present
   * - ``test_ctrl_beam_states``
     - Every transition of the beam state machine, stall, ``ERR_LIMIT``,
       rejoin conditions
     - Beam states
     - planned
   * - ``test_mem``
     - Out-of-order IDs, reorder, write-response routing, ECC and AXI errors,
       region violations, stale reads, reset in flight, throttling
     - Review 11
     - present
   * - ``test_mem_no_writeback``
     - Corrected and poisoned reads cause no write on the port, and a client
       rewrite of the same beat lands as written
     - Review (d)
     - planned
   * - ``test_ingest_window``
     - Reorder within 16 places, duplicates in and below the window, late
       packets, flush timer
     - Packet input
     - planned
   * - ``test_ingest_rejections``
     - CRC, header and length errors with their details, rejected slots
     - Packet input
     - planned
   * - ``test_ingest_sequence_jump``
     - A jump of one beam is rejected, a second beam confirms it, one
       configured beam accepts at once
     - Review (b)
     - planned
   * - ``test_ingest_accounting``
     - Accounting invariant under random loss, corruption and beam states
     - Accounting
     - planned
   * - ``test_rfi_numerics``
     - Every cleaned sample and state word bit for bit against the model,
       seed grains, shifts 0 to 15
     - Cleaning
     - planned
   * - ``test_rfi_masks``
     - Excision, host mask, automatic mask trips and hold, zero-DM ties
     - Cleaning
     - planned
   * - ``test_ladder``
     - Ladder sums, weights and work order under backpressure and reset
     - Ladder
     - present
   * - ``test_fdmt_near_rows``
     - Every row and count of stages 1 to 6 at three levels for random plans,
       history before prime start empty
     - Row invariant
     - planned
   * - ``test_fdmt_far_rows``
     - Far stages through the memory model, shift rounding, saturation
       counts, poisoned words read as 0
     - Row invariant
     - planned
   * - ``test_boxcar_widths``
     - Every width at every level against the model, including width 256 at
       level 2
     - Review 3
     - planned
   * - ``test_boxcar_dropout``
     - Whole grain lost, 15 of 16 groups lost, automatic-mask edge. No noise
       hit, miss counts match.
     - Review 6
     - planned
   * - ``test_boxcar_prefix_restart``
     - Poisoned state record restarts the prefix, no window before the
       restart, logged span
     - Review (c)
     - planned
   * - ``test_cluster[merges]``, ``[three_way_merge]``,
       ``[table_overflow]``, ``[trigger_once]``
     - Linking, merging, forced close, one trigger per cluster
     - Clustering
     - present
   * - ``test_cluster[flush]``, ``[epoch_fewer_beams]``
     - Flush items and epoch switches close clusters as flushed
     - Review 7
     - present
   * - ``test_cluster[hit_storm]``
     - One hit a cycle against the sequential model
     - Review 12
     - present
   * - ``test_cand_ring``
     - Descriptor layout, write index over acknowledged slots, retries,
       fault, one log entry per failure burst
     - Review 8
     - planned
   * - ``test_cand_overflow_trigger``
     - Overflow descriptors, trigger hold-off and queue overflow counts
     - Overflow
     - planned

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 27 45 16 12

   * - Test
     - Checks
     - Covers
     - Status
   * - ``test_reset_and_id``, ``test_init_sequence``,
       ``test_first_cycle_access``, ``test_reset_mid_traffic``,
       ``test_commit_shadow``
     - Reset under traffic, initialization, an access in the first cycle
       after reset, commit through the ports
     - Reset
     - present
   * - ``test_top_end_to_end``
     - Every far-to-boxcar beat against the model, candidates and triggers at
       the ports, three levels from the first grain, progress watchdog
     - Review 4, row invariant
     - planned
   * - ``test_top_latency``
     - P = 8, pulses completing at every position of a grain and in the last
       beam, latency in input intervals at every level
     - Review 1, review (e)
     - planned
   * - ``test_top_noise``
     - Noise only at three levels, hit rate per level and width within the
       Gaussian expectation
     - Review 2
     - planned
   * - ``test_top_snr``
     - Injected pulses at S/N 10 and above within 5% of the floating-point
       model at every level
     - Review 2
     - planned
   * - ``test_top_throughput``
     - Memory throttled to 50%: input loss, beats and read transactions per
       item and cycles per beam and grain period, scaled to the top size with
       the budget formulas
     - Review 10, 11, (a)
     - planned
   * - ``test_top_quarantine``
     - One beam quarantined, the others identical to an error-free run, a
       pulse straddling the quarantine, trigger after rejoin within one
       largest sweep plus 64
     - Isolation target
     - planned
   * - ``test_top_commit_plan``
     - New plan bank and far shift bit under traffic, busy bank refusal
     - Review 5
     - planned
   * - ``test_top_mode_drain``
     - Mode change while a beam drains, one flushed candidate per open
       cluster
     - Review 7
     - planned
   * - ``test_top_ring_faults``
     - Ring SLVERR, ring full during an RFI burst
     - Review 8, overflow
     - planned
   * - ``test_top_faults``
     - Lost top-channel packet on the deepest ladder track, double-bit error
       in a far word in flight, one log entry each
     - Error log
     - planned
   * - ``test_top_sequence_jump``
     - One beam skips a sequence number, healthy beams see no gap or late
       drop
     - Review (b)
     - planned

Invariants
----------

The scoreboard checks these in every top-level test and in the unit tests
where they apply.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 25 75

   * - Invariant
     - Check
   * - Accounting
     - Per beam, the two accounting sums of *Packet input* hold, and every
       channel-sample passed on leaves nsp_rfi with weight 1 or is counted as
       excised or masked.
   * - Row equals direct sum
     - Every row value and count on the far-to-boxcar stream equals the
       integer sum along the quantized track that the plan defines, computed
       by unrolling the recursion.
   * - Each error once
     - Every injected or detected error lies in exactly one log entry with
       its beam and grain, and the counts of a key's entries add up to its
       events.
   * - Nothing lost
     - Candidates written plus lost counts equal clusters closed, and
       triggers sent plus hold-off and overflow counts equal trigger events.
   * - Ring order
     - The write index never passes a slot whose write was not acknowledged.

Cover points
------------

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Points
   * - Ingest
     - Each window outcome, flush timer expiry, jump rejected and confirmed,
       each reject cause, P = 8, 16 and 32
   * - Cleaning
     - Seed grain with 0 and 8 present samples, each sample outcome, mask
       trip by spread low, spread high and excisions, zero-DM tie
   * - Transform
     - Far shift on and off, saturation, read before prime start, poisoned
       beat, every level
   * - Boxcar
     - Each width hit at each level, unaligned count rule taking the previous
       count, ``MIN_COUNT`` miss, restart, eligibility edge
   * - Clustering
     - Three-way merge, force close, flush with open clusters, trigger on
       merge
   * - Candidates
     - Ring full, retry success, fault, overflow descriptor, hold-off
   * - Memory
     - All 64 tags in use, reorder buffer full, write barrier wait, each
       response code
   * - Control
     - Each beam transition, commit waiting for an epoch, log queue full,
       PSLVERR cases
