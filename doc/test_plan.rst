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
     - The (72,64) code against an independent model, every single and double
       error
     - Memory beat
     - present
   * - ``test_beat_encoder``, ``test_beat_decoder``, ``test_beat_layouts``
     - Beat layout, check bytes per granule, poison
     - Memory beat
     - present
   * - ``test_crc32``
     - CRC-32 at 256 bits a cycle against ``zlib.crc32``
     - Packet format
     - present
   * - ``test_ram_1rw``, ``test_ram_1r1w``, ``test_fifo_sync``,
       ``test_skid_buffer``, ``test_rr_arbiter``, ``test_wrr_arbiter``,
       ``test_reset_sync``
     - RAM wrappers, queues, arbiters and the reset synchronizer under random
       traffic and reset
     - Common library
     - present
   * - ``test_ecc_ram``
     - Correction, functional write and write-back in every order, from reads
       and from scrubs, and random traffic with injected errors
     - Review 9
     - present
   * - ``test_recip``, ``test_rsqrt``
     - Reciprocal for every input below 2^16 and random wide inputs against
       Python arithmetic, and the reciprocal square root likewise
     - Cleaning, Search
     - present
   * - ``test_ctrl[reset_values]``, ``[access_types]``,
       ``[unmapped_addresses]``, ``[wait_states]``
     - Register reset values, access types, failing accesses and wait states
     - Registers
     - present
   * - ``test_ctrl[shadow_commit]``, ``[epochs_and_inflight]``,
       ``[prime_on_shape_change]``
     - Commit at frame boundaries, four live epochs, PRIME on shape changes
     - Review 5
     - present
   * - ``test_ctrl[prime_on_layout_move]``
     - Each change of ``DATA_BASE`` or ``BEAM_STRIDE`` puts every enabled
       beam in PRIME at its frame boundary, a disabled beam stays off, and a
       commit of the same addresses changes no prime start
     - Registers
     - present
   * - ``test_ctrl[plan_banks]``, ``[host_mask]``, ``[counters]``
     - Table windows, busy bank refuses writes with PSLVERR
     - Review 5
     - present
   * - ``test_ctrl[error_log]``
     - Event queue, overflow count and interrupt
     - Error log
     - present
   * - ``test_ctrl[init_sequence]``, ``[reset_mid_transfer]``,
       ``test_top[top_init_and_quiet_ports]``,
       ``test_top[top_reset_mid_transfer]``
     - PSLVERR on table windows during initialization, quiet ports, reset in
       mid access
     - Reset
     - present
   * - ``test_header_matches_package``
     - The C register header, the register package and the testbench's register table agree on every address and code
     - Registers
     - present
   * - ``test_fault[beam_states_random]``, ``[error_limit_burst]``,
       ``[stall_and_rejoin]``, ``[reset_mid_events]``,
       ``[jump_after_quarantine]``, ``[jump_behind_release]``
     - Every transition of the beam state machine, stall, ``ERR_LIMIT``,
       rejoin conditions, reset among events, a confirmed jump right behind
       a quarantine, and right behind the stall and the commit that the
       spans of its release carry, against a model of the specification
     - Beam states
     - present
   * - ``test_fault[long_search_follows]``
     - Beams looked up past 2^30 and 2^31 grains of search and across the
       wrap of the grain index stay in RUN with a prime start that follows
       2^30 grains behind, also back to back, around a quarantine longer
       than 2^31 grains, and under a commit and a jump that stamp the beam
       while lookups are in flight
     - Beam states
     - present
   * - ``test_fault[log_coalescing_random]``, ``[log_queue_overflow]``,
       ``[log_every_key]``, ``[log_events_every_cycle]``,
       ``[log_store_word_errors]``, ``[log_copy_word_errors]``,
       ``[log_close_command]``, ``[log_close_at_first_key]``,
       ``[log_close_waits_for_room]``, ``[log_far_history_span]``,
       ``[log_retired_grain_exact]``, ``[log_retired_grain_idle]``,
       ``[log_retired_grain_pending]``, ``[log_ingest_drops_counted]``,
       ``[log_cand_drops_counted]``
     - Coalescing, closing rules, every key of the store open at once, an
       event taken in every cycle with closed entries queued within the
       closing bound meanwhile, store and copy word errors each logged once,
       ``LOG_CLOSE``, ``LOG_CLOSE`` at every lead around the scan's read of
       key 0 and ``LOG_CLOSE`` with a full queue, the far-history
       span at two values of D and the span of a boxcar read error, the retired grain at packet spans of 8, 16
       and 32, with no item in flight and with an item that ingest still
       holds one round behind, and a full queue and the dropped events of
       ingest and nsp_cand in ``LOG_OVERFLOW``
     - Error log
     - present
   * - ``test_fault[log_full_queue_ages]``, ``[log_large_moves]``,
       ``[log_retired_grain_idle_far]``
     - An entry dropped and counted in ``LOG_OVERFLOW`` once the retired
       grain has passed it by 2^30 grains while the queue is full, a new
       head's events coalescing 2^30 and nearly 2^31 grains ahead of the
       retired grain, also with the queue full, entries left open by a
       backward move and a forward move of more than 2^31 grains until an
       event far behind them or the returning retired grain closes them, and
       the idle retired grain following ingest far from 0 after reset and
       back by a million grains
     - Error log
     - present
   * - ``test_fault[scrub_pacing]``, ``[scrub_repairs_mask_word]``
     - One scrub read every ``SCRUB_INTERVAL`` cycles, a planted bit error
       found and corrected by the scrub alone
     - Patrol scrub
     - present
   * - ``test_plan_check``
     - A commit that enables a beam on a plan whose final entry is not
       D - 1 with low rows D/2 is refused. So is one whose extent entry has
       any field one word above a beam's share, for one beam and for two,
       and the commit at the shares is taken.
     - Search, plan, review (r)
     - present
   * - ``test_plan_check_full_build``
     - nsp_ctrl of the full build. A commit of 256 or 128 beams at
       D = 4,096 is refused, because beams x D exceeds the 2^18 level-0
       state records, and 64 beams at D = 4,096 and 256 beams at D = 1,024
       are taken.
     - Review (r)
     - present
   * - ``test_mem[out_of_order_reads]``, ``[writes_then_read_back]``,
       ``[mixed_random_traffic]``
     - Out-of-order IDs, reorder, write-response routing
     - Review 11
     - present
   * - ``test_mem[ecc_errors]``, ``[axi_error_responses]``,
       ``[region_violations]``
     - ECC and AXI errors, region violations and their events
     - External memory
     - present
   * - ``test_mem[throttled_bandwidth]``, ``[reset_in_flight]``,
       ``[init_busy_holds_issue]``
     - Throttled memory, reset in flight, no issue during initialization
     - Review 11, reset
     - present
   * - ``test_mem[ring_share_under_burst]``
     - A candidate burst against one-beat search traffic gets one ring beat
       every 256 cycles, no more in any window of 2,560 cycles
     - External memory, review k
     - present
   * - ``test_mem_no_writeback``
     - Corrected and poisoned reads cause no write on the port, and a client
       rewrite of the same beat lands as written, whether it follows the
       corrected data at once, 100 cycles later, or races the read in either
       order. Every write address on the port is one of the clients' own.
     - Review (d)
     - present
   * - ``test_ingest[in_order_throughput]``, ``[permuted_order]``,
       ``[duplicates_and_late]``, ``[flush_timer]``
     - Reorder within 16 places, duplicates in and below the window, late
       packets, flush timer
     - Packet input
     - present
   * - ``test_ingest[rejections]``, ``test_ingest_payload_errors``
     - CRC, header and length errors with their details, rejected slots
     - Packet input
     - present
   * - ``test_ingest[sequence_jump]``, ``[sequence_restart]``
     - A jump of one beam is rejected, a second beam confirms it
     - Review (b)
     - present
   * - ``test_ingest[old_jump_record]``, ``[jump_of_every_beam]``
     - A jump record behind or ahead of the head expires once the head has
       moved 2J places, so a later jump packet of the other beam confirms
       nothing. A jump of both beams still confirms after old packets that
       arrive behind the first jump packet move the head 31 places.
     - Packet input
     - present
   * - ``test_ingest[jump_after_released_spans]``, ``[jump_primes_new_head]``
     - A confirmed jump leaves after every lookup, span report and frame
       boundary of the slots that it releases, and no span of the new head is
       looked up before the beam states take it. The beams prime at the first
       grain of the new head, and that round's packets stored after the
       confirmation are searched.
     - Packet input
     - present
   * - ``test_ingest[jump_flow_control_8]``, ``[jump_flow_control_16]``,
       ``[jump_flow_control_32]``
     - After a confirmed jump the input is held until the beam states take it,
       and ``s_axis_tready_o`` rises again within the bound of *Packet input*
       for the span, and after more than half of it. Four beams of 1,024
       channels release a full window and the slots behind its head at
       nsp_rfi's pace, the last slot starts a round at a frame boundary, and
       the jump waits for the walk of the full build that a commit applied
       there starts. Beams of 32 channel groups cross one span end and one
       frame boundary in those slots, as beams of 128 do at the top size, so
       the bound applies there unchanged.
     - Packet input
     - present
   * - ``test_ingest[wrap_in_order]``, ``[wrap_permuted]``
     - Packets across the wrap of the sequence number, in order and permuted
       with a duplicate and a late packet, give no jump, gap or loss
     - Packet input
     - present
   * - ``test_ingest[wrap_frames]``
     - Frame boundaries fall on multiples of ``FRAME_GRAINS`` = 3 on both
       sides of the wrap of the sequence number
     - Commit and epochs
     - present
   * - ``test_ingest[stalled_beam]``, ``[beam_states]``, ``[mode_change]``,
       ``[long_random]``, ``[reset_mid_traffic]``, ``[event_backpressure]``
     - Accounting under loss, corruption, beam states and mode changes, reset
       in traffic
     - Accounting
     - present
   * - ``test_rfi[rfi_spans_of_8]``, ``[rfi_spans_of_16]``,
       ``[rfi_spans_of_32]``, ``[rfi_reset_mid_span]``, ``test_rfi_lane``
     - Cleaned samples against the model at every packet span with excision,
       host and automatic masks, reset in a span
     - Cleaning
     - present
   * - ``test_rfi[rfi_intake_pace]``
     - Two spans of one beam of 1,024 channels offered back to back at spans
       of 8, 16 and 32 samples are taken in exactly the cycles of the intake
       model of the ingest bench
     - Packet input
     - present
   * - ``test_rfi[rfi_scrub_span_buffers]``, ``[rfi_scrub_meets_fill]``
     - A single-bit error in an idle span buffer word corrected and written
       back by the patrol scrub, a double-bit error reported on every pass,
       spans cleaned under the scrub equal to the model, and a write-back
       that gives way to a fill two cycles after its scrub read
     - Patrol scrub
     - present
   * - ``test_ladder[ladder_random_items]``, ``[ladder_full_rate]``,
       ``[ladder_reset_mid_item]``
     - Ladder sums, weights and work order under backpressure and reset,
       with no error event from clean words
     - Ladder
     - present
   * - ``test_ladder[ladder_buffer_empty]``, ``[ladder_buffer_full]``,
       ``[ladder_back_to_back_spans]``
     - Grain buffer empty, filled to its depth with the input refused, and
       spans of four beams back to back with header-only items, every beat
       against the model
     - Grain buffer
     - present
   * - ``test_ladder[ladder_poisoned_words]``, ``[ladder_scrub_finds]``
     - Single-bit and double-bit errors in grain buffer data and header
       words, with the flagged samples and the events of the model, and scrub
       finds in the grain buffer with the bank and the word address
     - Grain buffer errors
     - present
   * - ``test_ladder[ladder_error_merge]``
     - Corrected level buffer and grain buffer words of the same items
       reported through a slow event port, the port compared in every cycle
       with a model that takes level buffer events first and holds a shown
       event until it is taken, and every planted error reported once
     - Grain buffer errors
     - present
   * - ``test_near[level0_small]``, ``[levels_two_beams]``, ``[deep_lags]``,
       ``[wide_band]``
     - Rows and counts of stages 1 to 6 at three levels against the model
     - Row invariant
     - present
   * - ``test_near[header_only]``, ``[reset_mid_item]``,
       ``[uncorrectable_history]``
     - Header-only items, reset in an item, poisoned history read as 0
     - Row invariant
     - present
   * - ``test_near[before_prime_start]``
     - Gap items and an item of samples before a later prime start, as a
       sequence jump releases them, on two beams with their history across
       the wrap of the grain index. Every lag reads as value 0 and count 0,
       so a gap item's rows are all 0, and the rows from the later prime
       start on match the model
     - Transform, History before prime start
     - present
   * - ``test_near[reduced_sizes]``, ``[full_rate]``
     - Cycles per item at the reduced sizes, and 16 row-samples a cycle in
       steady state (strict expected failure)
     - Budgets
     - present
   * - ``test_near_row_sizes[levels_two_beams]``, ``[deep_lags]``
     - Three levels and two beams, and deep lags, with history sizes that
       are neither powers of two nor three times one
     - Row invariant
     - present
   * - ``test_near_sizes`` (model)
     - The full build's near history holds the need of every full mode in
       whole macro rows, and the model's sizes match the near package
     - Budgets
     - present
   * - ``test_far[pass_through_64]``, ``[one_stage_level0]``,
       ``[two_stages_shift_saturation]``, ``[all_levels_prime_poison]``,
       ``[beatless_groups_pass_waiting_segment]``
     - Far stages through the memory model, shift rounding, saturation
       counts, history before prime start and poisoned words read as 0, and
       history groups without beats that pass a segment waiting for its reads
     - Row invariant
     - present
   * - ``test_far[prime_across_grain_wrap]``
     - A beam primed eight grains before the grain index wraps reads its
       history across the wrap, and a beam primed at grain 1 after it reads
       the grains before it, on both sides of the wrap, as 0
     - Transform, History before prime start
     - present
   * - ``test_far[throttled_memory]``, ``[slow_memory_count_beats]``,
       ``[traffic_per_item]``, ``[write_error_isolated]``,
       ``[stage_buffer_ecc]``
     - 300-cycle latency with a 50% throttle, beats per item against the
       estimator, write errors, stage buffer errors, rows a cycle
     - Review (g), budgets
     - present
   * - ``test_far[stage_buffer_spans]``
     - Double-bit errors in a stage-6 row read by the first far stage and in
       a stage-7 row read by the final stage, planted behind the wrapper.
       One event each with the item's beam and grain and the span of its
       stage and level, rows against the model, and every item that the
       model shows changed inside the span's history part
     - Far engine word errors
     - present
   * - ``test_derived_spans`` (model)
     - A row lost at every far stage of three sizes at every level changes
       no final row past the history part of its span
     - Far engine word errors
     - present
   * - ``test_far[streaming_rate_ready]``, ``[streaming_rate_throttled]``
     - Items back to back at 1,024 channels, with the memory always ready
       and at 300-cycle latency with a 50% throttle. At least 0.9 far rows a
       cycle over the items, and beats per item, and per pair of
       items at level 2, equal to the estimator's
     - Budgets
     - present
   * - ``test_far[pair_buffer_words]``, ``[reset_mid_pair]``
     - Level-2 items back to back through the pair buffer at 128 channels
       with 300-cycle reads and a 50% throttle, a corrected and a poisoned
       pair word with their events and spans, the read-ahead queue full and
       empty, and a reset while an odd item reads ahead. Rows against the
       model.
     - Pair buffer, review v
     - present
   * - ``test_budget``
     - The estimator's far reads against a brute-force walk, the search
       clients within 34,100 beats and the port and the level-0 latency
       within bounds with the ring's full share, every mode's units under
       75% and port under 92%, and the pair buffer's share of every mode.
       The tag pool share above one half is a strict expected failure. Far
       history with the level-0 rings of two groups interleaved, which is
       not built, keeps the level-0 beats and the reads within half the pool.
     - Budgets, review v
     - present
   * - ``test_far_items[back_to_back_levels]``, ``[full_and_empty]``,
       ``[poisoned_words]``, ``[reset_mid_item]``
     - Item buffer against its model: items of every level and flush items
       back to back, no beat before its item is complete, both halves full,
       poisoned and corrected words in both halves with their events, reset
       in mid-item and a header in the first cycle after it
     - Review (u), row invariant
     - present
   * - ``test_far_pace_direct``, ``test_far_pace_buffered``
     - The far engine at 1,024 channels and D = 1,024 against a sink at the
       boxcar's row costs, scaled to the top size's balance, without and
       with the item buffer. With it, the final stage is held up in under
       10% of the cycles from the far engine's first beat to its last
     - Review (u), budgets
     - present
   * - ``test_boxcar[levels_and_widths]``
     - Every width at every level against the model, including width 256 at
       level 2
     - Review 3
     - present
   * - ``test_boxcar[before_prime_start]``
     - Two gap items and an item with a strong pulse before a later prime
       start, over memory with power-up contents. Every read of them is
       marked stale, so no never-written beat is read as history and no
       error is reported, they give no hit, and the hits from the later
       prime start on match the model
     - Search, Boxcar
     - present
   * - ``test_boxcar[dropout_and_min_count]``
     - Whole grain lost, 15 of 16 groups lost, automatic-mask edge. No noise
       hit, miss counts match.
     - Review 6
     - present
   * - ``test_boxcar[poisoned_record]``, ``[reset_in_traffic]``
     - Poisoned state record restarts the prefix, no window before the
       restart, logged span, reset in traffic
     - Review (c)
     - present
   * - ``test_boxcar[record_loss_span]``
     - Level-2 records of beam 2 read back uncorrectable and corrected. Each
       event carries the beam, the row and the span of *Boxcar state
       errors*, and the restart events cover the widest window's items.
     - Errors
     - present
   * - ``test_boxcar[rejoin_wide_widths]``
     - A rejoin after 56 grains with a mean offset and a gap of 16 grains,
       at half the counts. Widths 64, 128 and 256 at the first windows that
       become eligible at levels 0 and 1, and widths 64 and 128 at level 2,
       including the level-0 windows whose ring entries lie before the prime
       start, and narrow widths inside the prime item, with their widths and
       S/N against the model
     - Review (m)
     - present
   * - ``test_boxcar[settle_spans]``
     - With ``RFI_SETTLE`` 1 and ``NOISE_SETTLE`` 2, a beam primed at grain
       0 holds its estimate while the lagged item lies in nsp_rfi's span,
       ramps the shift over the boxcar's span and is first searched at item
       38, then rejoins and is searched at once on the kept estimate. A
       second beam continues nearly 2^31 grains after its prime start, at
       the last grains that lie after it. Hits and
       S/N of every item against the model, with hits in each of the three
       phases
     - Review (w)
     - present
   * - ``test_boxcar[prefix_wrap]``, ``[prefix_wrap_all_levels]``
     - Prefix counts that pass 2^25 and prefix sums that pass multiples of
       2^24, upward at level 1, and in the long case upward at level 0 and
       downward at levels 1 and 2. Each width that reads the prefix ring has
       a pulse whose window straddles each wrap, with its width and S/N
       against the model.
     - Review (o)
     - present
   * - ``test_boxcar[long_latency]``, ``[sustained_level0]``
     - Cycles per row-sample at 300-cycle read latency, against one a cycle
       at level 0 and the rate of the four root units at every level
     - Budgets
     - present
   * - ``test_boxcar[root_rate]``
     - Items of every level in work order at 300-cycle latency with a 50%
       throttle. At most 1.02 cycles per row-sample at level 0 and 4.1
       cycles per row at levels 1 and 2
     - Review (u), budgets
     - present
   * - ``test_cluster[single_hits]``, ``[across_items_and_levels]``,
       ``[merges]``, ``[three_way_merge]``, ``[table_overflow]``,
       ``[trigger_once]``
     - Linking, closing, merging, forced close, one trigger per cluster.
       Every cluster case also checks one progress event per item sent, in
       item order and ahead of the item's trigger events
     - Clustering
     - present
   * - ``test_cluster[flush]``, ``[epoch_fewer_beams]``
     - Flush items and epoch switches close clusters as flushed
     - Review 7
     - present
   * - ``test_cluster[hit_storm]``, ``[back_pressure]``
     - One hit a cycle against the reference model, backpressure
     - Review 12
     - present
   * - ``test_cluster_random_stress``, ``test_cluster[unseen_levels]``,
       ``[returning_beam]``
     - Random hit streams with merges, forced closes, flushes and epoch
       switches at one hit a cycle with back-pressure on five seeds, levels
       with no item yet, a beam returning after a flush
     - Clustering
     - present
   * - ``test_cluster[reset_in_traffic]``, ``[random_initial_state]``,
       ``[table_errors]``
     - Reset in traffic, random initial state, SECDED errors in the tables
     - Clustering
     - present
   * - ``test_cluster[level_ties]``, ``[return_after_flush]``,
       ``[time_wrap]``, ``[trigger_event_fields]``,
       ``[lost_triggered_cluster]``
     - Equal hits of two levels in either order, a beam returning with its
       prime-start flush whose level-0 hit waits for the level-1 hit of the
       same grain, an event across the wrap of the grain index, every field
       of a trigger event, and a triggered cluster lost to an uncorrectable
       table word whose event then opens and triggers a new cluster, all
       against the model
     - Clustering
     - present
   * - ``test_cluster_progress[aged_progress]``, ``[aged_progress_wrap]``,
       ``[pause_under_half]``, ``[short_pause]``, ``[earlier_restart]``,
       ``[unseen_levels_at_flush]``, ``test_cluster_progress_random``
     - Beams that restart with a flush item after a header-only flush item
       or after no items, 2^31 grains or more later, across the wrap of the
       grain index, 2^31 - 1 grains later, three grains later and three
       grains earlier. Each event of three levels gives one candidate,
       against the model. A flush item leaves the levels that have had no
       item unseen. Random events across pauses of the search of up to
       nearly the whole wrap and absences of beams on three seeds
     - Clustering
     - present
   * - ``test_cand[descriptors_random]``, ``test_cand_seeds``
     - Descriptor layout and order on several seeds
     - Candidate descriptors
     - present
   * - ``test_cand[ring_full_burst]``, ``[ring_retry_recovers]``,
       ``[ring_fault_and_clear]``
     - Ring full, retries, fault and ring clear, write index over
       acknowledged slots
     - Review 8
     - present
   * - ``test_cand[trigger_holdoff]``, ``[trigger_backpressure]``,
       ``[event_queues_overflow]``, ``[reset_in_traffic]``
     - Trigger hold-off, queue overflow counts, overflow events that find
       their event queue full counted on ``error_lost_o``, reset in traffic
     - Overflow
     - present
   * - ``test_cand[trigger_wrap_pair]``, ``[trigger_wrap_held]``,
       ``[trigger_wrap_end]``, ``[trigger_wrap_beams]``,
       ``[trigger_wrap_random]``
     - Trigger hold-off across the wrap of the sample time against the
       model: triggers before and after the wrap more than the hold-off
       apart, triggers held off by a hold-off that began before the wrap,
       hold-off ends that wrap, beams whose hold-offs cross the wrap apart,
       random triggers of every beam and epoch (also in ``test_cand_seeds``),
       and the dump windows of their records
     - Trigger records
     - present
   * - ``test_cand[holdoff_lapse_forward]``, ``[holdoff_lapse_quiet_beam]``,
       ``[holdoff_ends_across_progress]``, ``[holdoff_window_edges]``,
       ``[holdoff_backward_move]``, ``[holdoff_decision_passed]``,
       ``[holdoff_after_reset]``, ``[holdoff_lapse_random]``
     - Hold-off ends and progress events against the model: forward jumps
       and a quiet beam that carry the sample time past an end by half a
       wrap and by nearly a whole wrap, ends that keep counting across steps,
       jumps and the wrap, the edges of the hold window, ends at the drop
       bounds behind and ahead of the progress, backward moves, triggers far
       behind the progress decided at once after the jump that passed their
       end, no drop before the first progress event after a reset, and
       random progress and triggers of every beam and epoch (also in
       ``test_cand_seeds``), with the walk's time before a jump left idle or
       filled with events
     - Trigger records
     - present

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 27 45 16 12

   * - Test
     - Checks
     - Covers
     - Status
   * - ``test_package_constants``, ``test_register_names``,
       ``test_packets_match_model_builder``, ``test_global_order_and_window``,
       ``test_fault_bookkeeping``
     - Testbench components against the package and the reference model
     - Testbench
     - present
   * - ``test_reset_and_id``, ``test_init_sequence``,
       ``test_first_cycle_access``, ``test_reset_mid_traffic``,
       ``test_commit_shadow``
     - Reset under traffic, initialization, an access in the first cycle
       after reset, commit through the ports
     - Reset
     - present
   * - ``test_commit_frame``
     - A commit in mid-run applies at a frame boundary at every level
     - Commit, epochs
     - present
   * - ``test_datapath_64_channels``, ``test_datapath_256_channels``
     - Every far-to-boxcar beat against the model for two beams at 64 and
       256 channels, with the plan loaded, the geometry applied and the beams
       enabled through the ports
     - Row invariant
     - present
   * - ``test_pulses_64_channels``
     - Noise with one dispersed pulse in each level's sweep range, two beams
       of 64 channels at D = 64. Every far-to-boxcar beat, every host-ring
       descriptor and every trigger record against the model, three levels
       from the first grain, progress watchdog
     - Review 4, row invariant
     - present
   * - ``test_pulses_256_channels``, ``test_pulses_1024_channels``
     - As ``test_pulses_64_channels`` on four beams at D = 64, with pulses at
       the low end, the middle and the top of every level's sweep range. Long
       cases.
     - Review 4, row invariant
     - present
   * - ``test_top_latency``
     - P = 8, two beams of 64 channels at the input rate, every packet's
       trailer offered at the end of its slot in the input schedule, memory
       at 300-cycle latency and a 50% throttle. Pulses whose triggers
       complete at every position of a grain at each level in the last
       beam, records against the model, no packet past its slot plus the
       window, latency in input intervals at every level against 16
     - Review 1, review (e), (f), (h), (i)
     - present
   * - ``test_top_latency_short_window``
     - The same with two beams of 256 channels and every trailer at its
       deadline, where the window lasts one interval, outside CI
       (``pytest -m long``). A strict expected failure, because with the
       fitted plans its pulses no longer reach every level-0 position
     - Review 1, input schedule
     - present
   * - ``test_top_noise``
     - Noise only at three levels, hit rate per level and width within the
       Gaussian expectation
     - Review 2
     - planned
   * - ``test_snr_sweep_model``, ``test_snr_sweep_block``
     - Four beams of 256 channels at D = 64, one pulse per beam at S/N 10 to
       50 over widths and sweeps at every level, with ``MEAN_SHIFT`` and
       ``SPREAD_SHIFT`` of 8. The highest S/N of each beam from the model
       within 5% of the floating-point reference, a strict expected failure
       on eight of the ten sets. The block case is long and requires the
       host ring's S/N of every beam to equal the model's.
     - Review 2
     - present
   * - ``test_snr_sources``
     - 36 pulses of S/N 10, 15, 25 and 50 and widths 1 to 256 in the model,
       with each source of S/N error made ideal in turn. The error table, the
       model's own S/N on two pulses and the reference's S/N on every pulse
       when all sources are ideal.
     - Review 2
     - present
   * - ``test_memory_at_half_bandwidth``
     - Two beams of 128 channels with one far stage, memory throttled to 50%
       of port peak at 300-cycle latency. No input loss in the ingest
       counters, and rows, descriptors and triggers against the model.
     - Review 10, 11
     - present
   * - ``make perf``
     - Outside CI. The full build at the input rate, sent by the worst case
       of the input schedule, with the memory throttled to 50% at 300-cycle
       latency. Rate cases at 64 beams of 128 channels, at two beams of
       1,024 channels and at the top size, a hit storm that holds the
       candidate queue full, and trigger latency cases. The cases and their
       pass rules are in *Measured traffic* in *Budgets*.
     - Review 10, 11, (a), (g), (h), (i), (k), (q)
     - present
   * - ``test_top_perf_scaled``
     - The scaled rate case of ``make perf`` (two beams of 1,024 channels,
       D = 1,024) on the reduced build with its pass rules. Long case.
     - Review 10, 11
     - present
   * - ``test_top_bringup_counts``
     - Every ingest counter of every beam after the bring-up and after four
       rounds without a fault, once with a geometry that the bring-up
       applies with a frame packet of beam 0 and once in the reset geometry.
       Beam 0 counts the frame packet as received, flagged OFF and dropped
       OFF.
     - Accounting invariant
     - present
   * - ``test_quarantine_and_release``
     - Two beams of 64 channels. A single-bit error in the first word of every
       unit's scrub group is found by the patrol scrub and logged once with
       beam 0. Beam 1 is then quarantined and released through
       ``BEAM_COMMAND`` while beam 0 searches. Its state, its one header-only
       flush item, no memory traffic and its quarantine-flagged samples while
       quarantined, and its first item after the release in REJOIN with the
       prime start at that grain
     - Beam states, scrub, error log
     - present
   * - ``test_plan_bank_and_shift_commit``
     - Two beams of 128 channels. A commit under traffic switches to plan
       bank 1, loaded with another band's plan, and sets a far shift bit at
       every level. Rows before the frame boundary follow the old plan, rows
       from it the new plan with the history before it read as empty, and
       every beam's prime start is the boundary.
     - Review 5
     - present
   * - ``test_data_base_moved``
     - One beam of 128 channels at D = 64. After ten rounds the block goes
       idle, ``DATA_BASE_LOW`` moves two beam strides higher and a commit
       follows, then twelve more rounds run. The beam primes at the frame
       boundary that applies the commit, and every row equals the model with
       the history before that boundary read as empty.
     - Memory layout change
     - present
   * - ``test_quarantine_stall``, ``test_quarantine_write_response``,
       ``test_quarantine_error_limit``
     - Beam 1 of two beams of 64 channels at D = 64 is quarantined by a
       stall, by one SLVERR write response or by double-bit read errors above
       ``ERR_LIMIT``, serves ``QUAR_GRAINS`` and rejoins. Beam 0's row stream,
       candidates and triggers equal an error-free run of the same input,
       beam 1's row stream equals the model of its state changes, and beam 1
       triggers on a pulse at the largest sweep within one largest sweep plus
       64 input samples of the rejoin. The test prints that delay. The run
       invariants close each case.
     - Isolation target, rejoin target
     - present
   * - ``test_quarantine_region``
     - A commit shrinks ``BEAM_STRIDE`` below the beam layout. The layout is
       the same for every beam, so both beams leave with ``ErrRegion`` and
       their row stream follows the model up to the quarantine.
     - Region check
     - present
   * - ``test_straddling_pulse``
     - A pulse of beam 1 that starts before a stall quarantine and ends after
       the rejoin gives no candidate, while the model finds it in an
       error-free run
     - Corner case
     - present
   * - ``test_far_word_double_bit``, ``test_far_read_response``
     - Two beams of 256 channels at D = 64, so that two far stages run and
       the first one's rows are stored as history. Two bits of one written
       far-history beat of beam 1 are flipped on the read data channel, or
       the beat is answered with SLVERR. Beam 0's rows are bit-exact against
       the error-free model, the error is logged in exactly one entry of
       beam 1, at least one row grain of beam 1 changes, every row grain of
       beam 1 that differs from the error-free model lies inside that
       entry's grains, and no count rises above the model's. Items are
       paired by grain and level and rows by their fields.
     - Corner case, poisoned beat, read response
     - present
   * - ``test_far_stage_buffer_input_word``,
       ``test_far_stage_buffer_merged_word``, ``test_far_pair_buffer_word``,
       ``test_far_item_buffer_word``
     - Two beams run the same input twice, error-free and then, after a
       reset, with two bits flipped in one word that beam 1's item writes
       and a later read of the same RAM takes. The word is a high-half word
       of a stage buffer (256 channels), written by the first far stage of
       the level-0 item of grain 3 or just after the level-1 item's first
       input row, a stored row of an even level-2 item in the pair buffer
       (128 channels), or row 10 of an item in the item buffer (64
       channels). The planted
       word must be read. Exactly one ``ErrUncorrectable`` entry of the far
       engine is logged, on beam 1, every item of beam 1 whose rows or hits
       differ from the error-free run lies inside that entry's grains, and
       beam 0's rows and hits equal the error-free run. Both runs set the
       candidate threshold to S/N 1, so that nearly every row-sample gives a
       hit, stop the patrol scrub, and raise ``ERR_LIMIT`` to 65,535 so that
       an event on every read of the word cannot quarantine the beam.
       ``test_far_item_buffer_word`` is a strict expected failure, because
       the zeroed row's skipped noise update changes hits after the logged
       span.
     - Each error once, error spans of derived data
     - present
   * - ``test_boxcar_record_word``, ``test_boxcar_tail_beat``,
       ``test_noise_lagged_prefix_beat``
     - The same two runs at 64 channels with one error read by beam 1's
       boxcar: two bits of the first SECDED word of a row's state record,
       or two bits of the level-0 tail beat read at a lag of 2 items or of
       the prefix ring beat that the noise update reads at a lag of 32
       items. The noise update's lagged prefix is a field of the state
       record, not a store of its own, so its case poisons the ring beat
       that the prefix is taken from. The record gives one
       ``ErrUncorrectable`` entry of the boxcar, and its differing items
       must lie inside that entry or the row's ``ErrPrefixRestart``
       entries. The beats give one ``ErrUncorrectable`` entry of nsp_mem,
       whose grains must hold every differing item. A word that changes no
       output is reported in the test's log, and then only the entry's beam
       and unit are checked.
     - Each error once, error spans of derived data
     - present
   * - ``test_payload_word_double_bit``
     - The head packet of grain 3 is held back while two bits of one stored
       payload word of beam 1 are flipped in the macro model. The sample's
       32 channels are flagged and counted as rejected, one
       ``ErrUncorrectable`` entry of ingest carries the grain and the
       detail, every row grain equals the model, and the accounting holds
       with the lost channel-samples as its extra term.
     - Sample invariant, payload store
     - present
   * - ``test_log_copy_word_errors``
     - While beam 1's gap entry is open, one bit of its word in the closing
       scan's copy and two bits of an idle key's copy word are flipped.
       Each damaged word is logged once as a scrub find of RAM 8 with the
       key as word address, and the gap entry still closes whole.
     - Each error once, log store
     - present
   * - ``test_log_closing_bound``
     - Every memory read of beam 0 returns with a corrected bit, so nsp_mem
       reports an event on every read beat, while beam 1's gap entry waits
       for its closing grain. The entry reaches the log queue within the
       store depth plus eight cycles of the cycle in which the closing item
       leaves nsp_cluster, polled through ``LOG_LEVEL``. The corrected beats
       do not reach the cycles just before the close in this run, so events
       in every cycle are checked by the control unit's own test.
     - Closing bound
     - present
   * - ``test_log_close_with_full_queue``
     - 64 single-grain gap entries fill the log queue and a gap entry of
       beam 0 stays open. ``LOG_CLOSE`` stays busy while the queue is full,
       nothing is counted in ``LOG_OVERFLOW``, and after eight pops the open
       entry arrives and the command completes. Every lost tile is found in
       the log.
     - ``LOG_CLOSE``, full queue
     - present
   * - ``test_scrub_word_address_and_ram``
     - Single-bit errors past word 2,048 of the near engine's first history
       RAM and in nsp_rfi's span buffer 0 of an idle block are each logged
       once by the scrub, with the whole word address as the entry's grains
       and RAM numbers 0 and 32 as details, and written back corrected.
     - Patrol scrub
     - present
   * - ``test_lost_grain_counts``
     - Every packet of beam 1's grain 2 is lost on two beams of 256 channels
       at D = 128. Every row grain equals the model, every level-0 row grain
       of both beams equals its track sum, and on rows 0 to 64 no count
       falls below n_s times the valid samples behind one level sample.
     - Review l, sample invariants
     - present
   * - ``test_scrub``
     - A single-bit error planted in an idle word of plan bank 1 through the
       macro model is corrected by the patrol scrub alone and logged once. A
       double-bit error is logged once per scrub pass that reads it.
     - Patrol scrub
     - present
   * - ``test_interrupts``
     - INIT_DONE, COMMIT_DONE, QUARANTINE, RING_FAULT, CAND_OVERFLOW and
       LOG_NOT_EMPTY raised, masked and cleared through ``IRQ_ENABLE``,
       ``IRQ_STATUS``, ``IRQ_RAW`` and ``irq_o``, level sources set again
       after a clear while still high. The failed ring writes are the log's
       only entries.
     - Interrupts
     - present
   * - ``test_reset_with_quarantine``
     - Reset alone in mid-traffic with beam 1 quarantined. An APB read and a
       packet start in the first cycle after reset, the read is served, the
       packet waits for initialization, and every register, counter, beam
       state and the log are back to their reset values.
     - Reset
     - present
   * - ``test_plan_bank_busy``
     - Two beams of 64 channels on plan bank 0. Under traffic and again
       after it, with the beams still enabled, ``STATUS.PLAN_BUSY`` shows
       bank 0 only, every ``PLAN_DATA`` write to bank 0 returns PSLVERR and
       leaves the entry as it was, and bank 1 takes the same writes. Every
       row follows bank 0's plan.
     - Review 5
     - present
   * - ``test_beam_disabled_with_open_cluster``,
       ``test_plain_commit_with_open_cluster``
     - A commit at a frame boundary while a pulse's cluster is open, one
       disabling the beam and one changing nothing but the epoch. Rows with
       the flush item, descriptors with the flushed candidate, and triggers
       against the model, read once ``STATUS.EPOCH_BUSY`` shows no item in
       flight.
     - Review 7
     - present
   * - ``test_mode_change_while_draining``
     - Both beams of a run of two beams of 64 channels are disabled by a
       commit while each has an open cluster. While they drain, a geometry of
       one beam of 128 channels is committed as *Geometry changes* describes.
       The first run's rows, flush items, flushed candidates and triggers and
       every row of the new geometry against the model. A strict expected
       failure.
     - Review 7
     - present
   * - ``test_trigger_backpressure``
     - ``trig_ready_i`` low for the whole run, then random. Records plus
       ``CountTriggerOverflow`` equal the model's trigger events, and the
       records taken equal the model's in order.
     - Nothing lost
     - present
   * - ``test_ring_fills_in_rfi_burst``
     - A broadband burst in nsp_rfi's input fills a ring of four slots that
       the host reads only after the run, with linking lengths of 0 so that
       every hit is a candidate of its own. With no item in flight the ring
       holds three descriptors and candidates have been dropped. The model
       lists the windows inside the S/N band of ``CAND_THRESHOLD``. Every
       written candidate is a hit of the model with its S/N in the contract,
       written plus ``CountCandOverflow`` lies between the model's
       candidates outside the band and all of its candidates, the overflow
       descriptors report every dropped candidate, each drop is logged once
       as ``ErrCandOverflow``, and sequence numbers are consecutive.
     - Overflow, nothing lost
     - present
   * - ``test_overflow_events_logged``
     - Two beams of 64 channels with twenty level-0 pulses each, a ring of
       two slots that the host does not read and ``trig_ready_i`` low, so
       that both of nsp_cand's queues overflow in bursts.
       ``CountCandOverflow`` plus ``CountTriggerOverflow`` equals the events
       of the ``ErrCandOverflow`` and ``ErrTriggerOverflow`` entries plus
       ``LOG_OVERFLOW``, and a lost event raises the log-overflow interrupt.
     - Overflow, nothing lost
     - present
   * - ``test_quarantine_mode_change``
     - Beam 1 is quarantined with a cluster open, and a commit that doubles D
       and switches the plan bank applies while its flush item is in flight.
       Items before the switch follow the old configuration, items after it
       the new one with both beams primed, and the flushed candidate appears
       once.
     - Review 7, corner case
     - present
   * - ``test_ring_write_retry``
     - One SLVERR on the first descriptor's slot with ``RING_RETRIES`` of 2,
       while the host polls ``RING_WRITE_INDEX`` and reads every slot below
       it at once. Rows, descriptors with their sequence numbers and triggers
       against the model, no ring fault, no lost candidate, no quarantine, and
       one ``ErrRingWrite`` entry with the candidate's beam and the slot as
       detail. ``test_interrupts`` covers the fault after the last retry.
     - Review 8
     - present
   * - ``test_reset_in_traffic_then_rerun``
     - Reset with packets arriving at the input rate, items in flight and
       memory requests outstanding, quiet ports during the new
       initialization, then a new run from bring-up against the model,
       counters included
     - Reset
     - present
   * - ``test_first_cycle_after_init``
     - A packet held from reset release is taken by the first cycle of the
       init-done interrupt and counted, and a plan window read started in
       that cycle succeeds
     - Reset
     - present
   * - ``test_startup``, ``test_input_faults``, ``test_stall_quarantine``
     - Packet loss, duplicates, late packets, CRC and header errors and a
       stalled beam on two beams of 64 channels, brought up as *Geometry
       changes* describes. Accounting of every released sample, ingest
       counters and every row grain against the model, untouched beams
       against a clean run. Every run ends at least three clean rounds
       after its last fault, so that the retired grain closes every entry,
       and the whole log must then equal the model's coalesced entries. In
       ``test_stall_quarantine`` the model of the beam states decides the
       quarantine, the counters of both beams and the ``ErrStall`` entry.
       ``test_startup`` checks the counters that the bring-up packet leaves.
     - Sample invariant, input faults
     - present
   * - ``test_deep_track_loss``
     - A lost packet of the top channel group read by the deepest level-2
       row over 36 rounds. Every row grain of every level equals the model
       and the sum along its own track, no count of beam 1 at any level
       falls below n_s times the valid samples behind one level sample, and
       the accounting, the counters and the log equal the model.
     - Input faults, both sample invariants
     - present
   * - ``test_log_overflow``
     - Every packet of two beams sent three times with ``LOG_SPAN_MAX`` of
       1, so each duplicate is an entry of its own and 72 entries meet a
       queue of 64 that the host does not read. The queued entries are the
       first of each key in the model's order, ``LOG_OVERFLOW`` counts the
       rest, and the LOG_OVERFLOW interrupt drives ``irq_o`` while enabled
       and clears, as does the count.
     - Interrupts, log queue full
     - present
   * - ``test_sequence_jump``
     - Beam 1 sends one packet ten rounds ahead, and no other beam confirms
       the jump. Beam 0's rows and counters equal a clean run, so it sees no
       gap or late drop. Beam 1 loses only the jumped tile, and the log,
       closed with ``LOG_CLOSE``, holds the unconfirmed ``ErrSeqJump`` and
       the gap once each.
     - Review (b)
     - present
   * - ``test_jump_reads_no_unwritten_history``
     - One beam of 64 channels at ``STALL_GRAINS`` 0, with memory that was
       never written reading as random words. After rounds 0 to 2 and a
       pause, rounds from 103 on confirm a jump at once. The released slots
       keep their old prime start, no memory error is logged, and the beam
       primes at grain 103 and searches.
     - Sequence jumps
     - present
   * - ``test_jump_head_item_empty``
     - Two beams of 64 channels. After rounds 0 and 1, beam 0 jumps to
       sequence 1,001 and beam 1 confirms at 1,002. Both prime starts are
       1,001, the first grain of the new head, and every row and tail entry
       of that grain is value 0 and count 0.
     - Sequence jumps
     - present
   * - ``test_commit_in_jump_release``, ``test_commit_in_jump_release_near``
     - Four beams of 64 channels at ``FRAME_GRAINS`` 4. A commit that
       enables the beams is applied at a frame boundary inside the release of
       a confirmed jump, with the new geometry sent from round 32 or 28. The
       jump primes every beam at the new head, no memory error is logged and
       the rows after it equal the model.
     - Sequence jumps, commit and epochs
     - present
   * - ``test_sequence_wrap``
     - One beam of 64 channels sent in order from sequence 2^32 - 16 across
       the wrap. No jump, gap or lost item is logged, and the rows and hits
       equal the model on both sides of the wrap.
     - Packet span and global order
     - present
   * - ``test_trigger_holdoff_across_wrap``
     - One beam of 64 channels at D = 64, ``FRAME_GRAINS`` 4,
       ``TRIGGER_HOLDOFF`` 30 and linking lengths of 8 in sweep and time,
       searched from sequence 2^32 - 48 to 95. Two pulses along row D/4 of
       level 0 end at samples 2^35 - 29 and 323. Both trigger records are
       sent, ``CountTriggerHoldoff`` stays 0, and the records, descriptors,
       candidate and trigger counters and rows equal the model.
     - Trigger records
     - present
   * - ``test_search_across_wrap``
     - The same settings from sequence 2^32 - 160 to 127, with eleven pulses
       at levels 0, 1 and 2 around the wrap of the sample time. Triggers and
       hold-offs fall before and after the wrap, one cluster's box spans it,
       and a trigger exactly ``TRIGGER_HOLDOFF`` samples after the one
       before the wrap is sent. Every descriptor, trigger record, candidate
       and trigger counter and row equals the model.
     - Clustering, trigger records
     - present
   * - ``test_trigger_holdoff_lapse_after_jumps``
     - The settings of ``test_trigger_holdoff_across_wrap`` with
       ``STALL_GRAINS`` 64, searched from sequence 4,096 to 4,155 and
       after two forward jumps of about 2^30 sequences. Two pulses along
       row D/4 of level 0 end at samples 33,123 and 17,179,943,243, more
       than 2^34 samples apart. Both trigger records are sent, and the
       records, descriptors, counters, log and rows equal the model.
     - Trigger records
     - present
   * - ``test_trigger_holdoff_across_short_jump``
     - The same settings with ``TRIGGER_HOLDOFF`` 65,535, and a forward jump
       from sequence 4,155 to 12,257, whose new head lies short of the first
       trigger's hold-off end. A trigger before the end is held off although
       the beam primed again at the jump, and one after the end is sent.
     - Trigger records
     - present
   * - ``test_trigger_holdoff_lapse_after_wrap``
     - The same settings from sequence 4,096, with four forward jumps of
       2^30 sequences that bring the sample time once around its wrap. The
       second pulse's trigger lies a few samples before the first trigger's
       hold-off end modulo 2^35, but the search has passed that end, so
       both records are sent. The log and rows equal the model across the
       gaps that the jumps release.
     - Trigger records, sequence jumps
     - present
   * - ``test_span_at_port_peak``, ``test_span_of_32_at_port_peak``,
       ``test_many_beams_at_port_peak``
     - One span of 8 samples of four beams of 1,024 channels, one span of 32
       samples of two such beams, and four spans of 8 samples of four beams
       of 256 channels, sent back to back at port peak. The last case gives
       every beam's grain eight channel groups, as a mode of many beams of
       few channels does. The beats taken per cycle from the first to the
       last beat of the spans must reach 1.3 times the rate of the input schedule at that size,
       every packet must be taken with no gap, late, duplicate or rejected
       count, every cleaned beat must reach the grain buffer, and the grain
       buffer must keep room. The working, blocked and starved cycles of
       every front-end handshake are printed.
     - Front-end intake
     - present
   * - ``test_far_late_write_responses``, ``test_far_full_tag_pool``,
       ``test_far_stalling_port``
     - The far engine's items back to back against a memory that makes a
       write visible only with its response and takes read data at the
       address handshake. One beam of 256 channels at D = 64 with write
       responses 5,000 to 5,300 cycles late, longer than three items, one
       beam of 1,024 channels with reads of 1,500 to 3,000 cycles that use
       all 64 tags, and two beams with the address and write data channels
       ready in about a third of the cycles. Rows against the model, no
       search read issued while a write to the same beat waits for its
       response, no write while a read of it waits for its data, and no
       write while another client's write to it waits.
     - Order and barriers, far engine
     - present
   * - ``test_far_items_pace``
     - Two beams of 1,024 channels at D = 64 through the whole block. The
       row stream at the boxcar's input against the model, the same beats
       on both sides of the item buffer, and the far engine blocked by the
       buffer in under 10% of the cycles from its first beat to its last
     - Review (u), row invariant
     - present
   * - ``test_item_buffer_word_error``
     - Two beams of 64 channels at D = 64. A double-bit error is planted in
       the item buffer word of one row of beam 1's level-0 item of grain 2,
       after the far engine has written it. That row reaches the boxcar
       with every sample 0 and count 0, every other row of both beams
       against the model, and exactly one log entry, ``ErrUncorrectable``
       of ``UnitFar`` for beam 1 over grains 2 to 33, with the row's
       address and half in the detail.
     - Item buffer word errors, error invariant
     - present
   * - ``test_far_fetch_beatless_groups``
     - One beam of 512 channels at D = 128 with the f^-2 shares, except the
       two merges of stage 8 at ratios 48,662 and 60,512, so that groups of
       the second merge that read no beats pass while a group of the first
       waits for its history. Five rounds, every row against the model.
     - Far history, row invariant
     - present
   * - ``test_far_rejoin_reads_ahead``
     - Two beams of 256 channels with random power-up contents in external
       memory and late write responses. Beam 1 is quarantined and released
       through ``BEAM_COMMAND`` while its items run. Both beams' rows
       against the model, the same three hazard checks and an empty error
       log, because every read of history before a prime start is taken as
       empty.
     - History before prime start, far engine
     - present
   * - ``test_ring_share_in_candidate_burst``
     - A broadband burst on two beams of 64 channels with linking lengths
       of 0, so that every hit is a candidate of its own, while the host
       reads the ring at once. No more than one ring write in every 256
       cycles over any 5,120 cycles, at least one candidate dropped, written
       plus dropped between the model's certain and possible candidates,
       every written candidate a hit of the model with its S/N in the
       contract, consecutive sequence numbers, and the dropped candidates
       logged once as ``ErrCandOverflow``. Rows against the model.
     - External memory, overflow accounting
     - present
   * - ``test_ring_burst_over_far_history``
     - The same kind of burst on two beams of 256 channels while the far
       engine reads and writes its history, with write responses 600 to 900
       cycles late, so that the ring's responses arrive among the far
       engine's. Rows against the model, the hazard checks above, the ring's
       share and written plus dropped candidates within the model's.
     - Order and barriers, external memory
     - present
   * - ``test_hits_across_quarantine_and_rejoin``
     - Two beams of 64 channels with random power-up contents in external
       memory, input at the input rate, linking lengths of 0 and
       ``CAND_THRESHOLD`` at S/N 4, which the ring's share of one beat every
       256 cycles can write at this size. Beam 1 is quarantined and released
       through ``BEAM_COMMAND`` while its items run, and pulses end soon
       after its rejoin. Every hit of both beams
       against the model, which checks the state records, their previous
       items and prefixes, and the near history around both prime starts.
       Beam 0 equals an error-free run, nothing is dropped and the log stays
       empty. Widths of 64 and more give no hit in this run.
     - Boxcar, beam states
     - present
   * - ``test_hits_after_reset_mid_item``
     - Two beams of 64 channels with random power-up contents in external
       memory, input at the input rate and ``CAND_THRESHOLD`` at S/N 4.
       Reset arrives while an item of beam 1 crosses the
       far-to-boxcar stream with memory requests outstanding, and a new run
       from bring-up reads the first run's history and the random contents
       before its prime start. Rows and every hit of both beams against the
       model with linking lengths of 0, nothing dropped and an empty log.
     - Reset, boxcar
     - present
   * - ``test_delay_change_under_traffic``
     - Two beams of 256 channels. A commit under traffic doubles D and
       switches the plan bank, with write responses 1,500 to 3,500 cycles
       late. Rows and every hit against the model of each epoch, and the
       hazard checks above.
     - Review (s), commit and epochs
     - present
   * - ``test_delay_doubling_barrier``
     - Two beams of 256 channels. A commit under traffic doubles D and
       switches the plan bank, with the far engine's write responses 8,000
       cycles later than the boxcar's. No request of either client under
       the new layout starts before the response to the other client's
       last write under the old layout. Every beat that a client writes
       under the new layout keeps that client's data, and every read of it
       finds that data. Rows against the model of each epoch and the
       hazard checks above.
     - Review (s), order and barriers
     - present
   * - ``test_delay_halving_barrier``
     - As ``test_delay_doubling_barrier``, with a commit that halves D, so
       that the new far history lies over the old boxcar area, and the
       boxcar's write responses 8,000 cycles later than the far engine's.
     - Review (s), order and barriers
     - present
   * - ``test_near_history_over_capacity``
     - Two beams of 64 channels at D = 512, whose tails exceed each beam's
       share of the near history at every level. The commit that enables
       them is refused with PSLVERR, nothing is pending and both beams stay
       OFF. The same plan with one beam configured is taken.
     - Review (r), near history
     - present

Long cases
----------

Cases that need more than about 90 seconds of simulation carry the pytest
marker ``long``. The ``conftest.py`` of ``dv/tests`` deselects them unless
the marker expression names them, so ``make test`` and CI never run them.
You run them with

.. code-block:: sh

   build/venv/bin/python -m pytest -n 2 -q -m long dv/tests

.. list-table:: Long cases
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Why it is long
   * - ``test_pulses_256_channels``, ``test_pulses_1024_channels``
     - Level 2's top sweep needs 44 grains of four beams.
   * - ``test_snr_sweep_block``
     - The channel statistics settle with shifts of 8, so each run is 100
       grains of four beams of 256 channels.
   * - ``test_far_full_tag_pool``
     - Loading the plan of 1,024 channels and four items of that size take
       about four minutes in a ``pytest -n 2`` run.
   * - ``test_delay_change_under_traffic``
     - Two plans of 256 channels are loaded and the items after the switch
       run at D = 128, which took three to six minutes in a ``pytest -n 2``
       run.
   * - ``test_delay_doubling_barrier``, ``test_delay_halving_barrier``
     - As ``test_delay_change_under_traffic``, and each grain waits for the
       delayed write responses of 8,000 cycles.
   * - ``test_quarantine_error_limit``, ``test_quarantine_write_response``
     - After the rejoin the beam needs one largest sweep before its trigger,
       so each run takes about ten minutes. ``test_quarantine_stall`` checks
       the same rejoin in CI.
   * - ``test_far_stage_buffer_input_word`` and the other cases of
       ``test_top_derived_spans.py``
     - Each case runs its input twice, error-free and faulted, over 16 to
       56 grains. In a ``pytest`` run of two cases side by side a case took
       6 to 15 minutes.
   * - ``test_boxcar[prefix_wrap_all_levels]``
     - The prefix counts pass 2^25 only after 256 items at the largest
       count, so the case runs 340 grains at three levels.
       ``test_boxcar[prefix_wrap]`` runs the same grains at level 1 in CI.

Invariants
----------

The scoreboard checks these in every top-level test and in the unit tests
where they apply. The fault tests check the first three at the end of each
run with ``dv/tb/nsptb/invariants.py``. There the samples that ingest passes
on are compared with row 0 of every level-0 item plus the excised and masked
counts, because row 0 has no delay and its count is the grain's valid
channel-samples. An injected fault whose grain depends on pipeline timing is
given as the window of grains it may be logged in.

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
     - Every row value on the far-to-boxcar stream equals the integer sum
       along the quantized track that the plan defines, computed by
       unrolling the recursion, and every count equals the weight plane of
       *Transform* run row by row over the whole record.
   * - Each error once
     - Every injected or detected error lies in exactly one log entry with
       its beam and grain, and the counts of a key's entries add up to its
       events.
   * - Nothing lost
     - Candidates written plus lost counts equal clusters closed, and
       triggers sent plus hold-off and overflow counts equal trigger events.
   * - Ring order
     - The write index never passes a slot whose write was not acknowledged.
   * - Outputs equal the model
     - Descriptors and trigger records equal the model's field by field. The
       S/N field must lie within the contract of *Search*, 0.2% plus one LSB
       of the model's floating-point value for the same hit, and every other
       field must be equal.

Cover points
------------

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Points
   * - Ingest
     - Each window outcome, flush timer expiry, jump rejected and confirmed,
       jump record expired by age, each reject cause, P = 8, 16 and 32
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

Verification
------------

Formal proofs
~~~~~~~~~~~~~

``make formal`` proves with SymbiYosys the properties that simulation
misses most easily, which are order, exclusive ownership of a tag or slot,
and items that are neither lost nor duplicated. The properties sit in
checker modules in ``dv/formal/``, one per unit, which are attached to the
unit with ``bind``. A checker names only its unit's ports, with four
exceptions. The ring checker reads the ring's internal ``retire`` signal,
because a retired overflow descriptor shows at no port. The ingest window
checker reads the store of a packet in its slot, which shows at no port
either. The reorder checker reads the buffer's beat count per tag and its
capture stage, and the log store checker reads the events in its pipeline
stages, its write-back, its RAM ports and its closing scan. Both state the
helper invariants that their induction needs.

Each property is written once with the ``NSP_CHECK`` macro of
``dv/formal/nsp_check.svh``, which gives it two forms. In the proof it is an
immediate assertion checked in every cycle out of reset. In simulation it is
a concurrent assertion, and ``dv/nsp_sim.py`` binds every checker into each
unit build that holds its module, so the unit tests run the same
properties. The nsp_top build runs without the checkers. A lemma, written
with ``NSP_CHECK_LEMMA``, is a property that one proof assumes and another
proof proves on its own unit. Simulation checks it as an assertion.

Most checkers follow one item from its entry to its exit and count the items
ahead of it. The solver chooses the item freely, so the proof covers every
item, and in simulation the choice is random. What a unit's neighbors
guarantee is stated with ``NSP_CHECK_ASSUME``, which exists only in the
proof. Every proof holds reset in its first cycle and then lets reset come
at any time.

``make formal`` runs two proofs at a time, longest first. Each proof has a
wall-clock limit of three times the seconds that it took in a ``make
formal`` run on the shared machine, and at least 300 seconds. In CI the
proofs run beside ``make test``, whose simulators run at a lower priority
(``nice -n 10``), so the factor of three only has to cover other work of the
same priority. A proof that reaches its limit, stays undecided or cannot
run fails the target, unless it carries a known-issue mark. No proof
carries one at present.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 18 22 60

   * - Proof
     - Unit and size
     - Properties
   * - ``fifo_depth2``, ``fifo_depth5``
     - nsp_fifo_sync with flops, depth 2 and 5, 4 bits wide
     - The level counts pushes less pops, the FIFO is ready exactly below
       its depth, the output is valid only when an entry is held, and every
       entry leaves in order with its data within one cycle of reaching the
       head.
   * - ``skid_buffer``
     - nsp_skid_buffer, 4 bits wide
     - The same order, contents and room properties for two entries.
   * - ``ctrl_beam``
     - nsp_ctrl_beam, 4 beams
     - A beam's enable changes only at a commit. Quarantine is entered only
       by a fault action for a searching beam and only where ``entered_o``
       says so, and it ends only by a rejoin or a commit. A lookup reports
       OFF, QUARANTINE or a searching state as the flags were at the lookup.
       The first lookup after a rejoin reports REJOIN, unless a commit is
       still stamping prime starts, in which case the beam keeps the
       commit's prime start.
   * - ``cand_ring``
     - nsp_cand_ring, 2 slots in flight
     - The table never holds more than its depth, and an entry leaves it
       once, in order, either written (retired after an acknowledged write
       of it or of a younger entry) or counted lost, never both.
   * - ``mem_tag_pool``
     - nsp_mem_read_issue, 64 tags
     - A tag is handed out only when free, and its read address leaves once
       and only while the tag is in use.
   * - ``mem_reorder``
     - nsp_mem_reorder, 4 tags
     - Every tag is released once, and only after all its beats arrived.
       Every read is answered with exactly its beat count, in request order
       for its client, each beat after its data arrived and the last marked,
       and a poisoned read returns poisoned beats. No client sees a beat it
       did not ask for, and each client's registered read valid equals the
       valid of its output buffer. As helpers, a free tag holds no beats,
       and a busy tag's arrived, captured and outstanding beats add up to
       its burst.
   * - ``ingest_counts``
     - nsp_ingest_window, record FIFO of 2
     - A dropped packet is counted and logged, and a stored one is counted
       as received.
   * - ``ingest_window``
     - nsp_ingest_window, record FIFO of 2
     - The same counts. A packet leaves once, either dropped before its
       store or in its own tile after it, never both. No tile passes the
       place of a stored packet, and the tile at that place carries it, so
       nothing stored is released as a gap or out of order.
   * - ``log_store``
     - nsp_ctrl_log_store, 4 beams, one beam pair, so 6 keys
     - For one kind, unit and beam, chosen freely, no push counts more
       events than are outstanding, so no event is counted in two entries.
       Every pushed entry holds at least one event. After a close that
       starts once the events have settled, no event is outstanding, so
       every event sits in exactly one entry. As helpers, the outstanding
       events equal those in the four stages before the write-back, in the
       key's entry and in the pushes of the cycle, the walk ends before
       events are taken, every key in flight lies in the store, and an
       armed close reaches the key, then sweeps it or runs again, and leaves
       it empty.
   * - ``ram_1r1w``
     - nsp_ram_1r1w, 6 words of 144 bits, the log store's RAMs
     - A read of an address, chosen freely, returns the word last written
       to it, and the old word when the write meets it in one cycle.
   * - ``secded_codec``
     - nsp_secded_72_64_enc and nsp_secded_72_64_dec
     - Every encoded word decodes to itself with a zero syndrome and no
       flag.

Tag count and burst length are package constants. Both memory proofs hold
at most four reads in flight, so the tag pool hands out only its four
lowest tags. The tag pool proof keeps the 64 tags. The reorder proof
defines ``NSP_PROOF_READ_TAGS`` as 4, which shrinks the pool to those four
tags, so that a bounded run fills the whole pool. It also sets the formal
parameter ``OrderDepth`` to 10, four reads plus the issue stages, so the
order queues take a push exactly when they do at their full depth of 64.
The checker's ``RoomForFewReads`` shows this in the proof and the unit
tests. The reorder proof checks no data, so it cuts out the store's RAM
macros and every column of the client output RAMs except the one that holds
each beat's last flag and status. The beam proof assumes that a commit
arrives only while no prime-start walk runs, which nsp_ctrl guarantees.

The ingest window proof assumes what the parser guarantees, that a record
arrives only when the record FIFO has room and that a payload buffer holds
one packet until its drop or its tile. The configuration, the flush timer
and the tile and counter handshakes are free.

The log store proof runs with the formal parameter ``BeamPairs`` set to 1,
so the store keeps the first beam pair of *Open-entry store* and the two
pairs for beam 0, 6 keys in all. Events of the other pairs are pushed at
once, as events outside both tables are, so the proof covers that path too.
The proof cuts the read data of both store RAMs, and the lemmas
``StoreReturnsLastWrite`` and ``CopyReturnsLastWrite`` tie a read of the
watched key to the last entry written to it, which ``ram_1r1w`` proves for
the same RAM. It also replaces the SECDED codec by a pass-through that
keeps the data and flags nothing, which ``secded_codec`` justifies, because
no word of the proof is ever corrupted. The checkers of these two lemma
proofs are not bound into the unit tests, because the fault tests flip RAM
bits on purpose. In simulation the RAM lemma runs as the log store
checker's two lemmas, which excuse a word with a flipped bit, and the codec
is checked by ``test_secded_encoder`` and ``test_secded_decoder``.

The checker takes an entry as empty when its closed flag is set or on its
way, through ``log_key_closed`` of the register package. The store's two
reads of the flags, by the scan's copy and by the event pipeline, use the
same function, so the proof and the RTL share one definition of the flag.

The log store proof assumes that the log queue always has room, so that no
entry is lost. A full queue is covered by the unit tests. An uncorrectable
store word loses its entry's events and is logged as a word error, so the
counts are not checked after one. A count saturates at 65,535 events, so
the checker also stops once that many events of the key are outstanding.
The proof does not cover store word errors, retries after a full queue or
the full build's 130 keys.

.. list-table:: Results of ``make formal``
   :header-rows: 1
   :widths: 20 18 18 14 30

   * - Proof
     - Engine
     - Depth
     - Seconds
     - Result
   * - ``mem_reorder``
     - smtbmc bitwuzla
     - 13 cycles
     - 399
     - Pass
   * - ``mem_tag_pool``
     - abc pdr
     - unbounded
     - 44
     - Pass
   * - ``log_store``
     - smtbmc yices
     - unbounded, k-induction over 12 cycles
     - 32
     - Pass
   * - ``ingest_window``
     - abc bmc3
     - 16 cycles
     - 12
     - Pass
   * - ``ram_1r1w``
     - abc pdr
     - unbounded
     - 6
     - Pass
   * - ``secded_codec``
     - abc pdr
     - unbounded
     - 1
     - Pass
   * - ``ingest_counts``
     - abc pdr
     - unbounded
     - 6
     - Pass
   * - ``cand_ring``
     - abc pdr
     - unbounded
     - 10
     - Pass
   * - ``ctrl_beam``
     - abc pdr
     - unbounded
     - 2
     - Pass
   * - ``fifo_depth5``
     - abc pdr
     - unbounded
     - 2
     - Pass
   * - ``fifo_depth2``
     - abc pdr
     - unbounded
     - 1
     - Pass
   * - ``skid_buffer``
     - abc pdr
     - unbounded
     - 1
     - Pass

The seconds are wall time of the ``formal`` target in the CI run that the
README gives, two proofs at a time beside the tests, where the whole target
took 6.7 minutes. The time of ``mem_tag_pool`` varies most between runs. It
has taken from 44 seconds to its former limit of 1,011 seconds, where it
failed the target beside the reorder proof, so its limit is now 1,800
seconds.

The reorder proof did not close in earlier runs of 420 and 600 seconds, nor
as a bounded proof of 12 cycles with smtbmc and boolector in 600 seconds.
The second attempt added the helper invariants of the Proofs table, which
tie the buffer's beat count per tag to the checker's mirror. abc pdr then
proved 120 of its 137 properties within 600 seconds and left the other 17
undecided. A proof of the tag properties and helpers alone was also
undecided in 600 seconds. With the order queues cut to 10 entries, Yosys
builds the model in under a minute rather than three, but abc pdr still
proves the same 120 properties and leaves the 17 that relate the order
queues and the client output buffers to the watched read. abc bmc3 reached
only 10 cycles in about eight minutes on the loaded machine, too few for a
read of more than one beat to reach its client. Helper invariants over the
stored entries of the order queues, for the tag properties alone, did not
close by k-induction either, which still found states that no run reaches,
such as a poisoned read at the head of a queue with a beat count above the
burst limit. With the tag pool shrunk to four tags, abc pdr still left the
properties undecided when it was stopped after 10 minutes, and abc bmc3
took 168 seconds to reach 10 cycles.

The reorder proof is therefore bounded, with the pool of four tags and
smtbmc with bitwuzla, which reached 10 cycles in about two minutes. A cover
run of the same environment found the first cycle of each state that the
bound must include, counting from cycle 0: every tag busy in cycle 5, a read
released and a beat delivered with the pool full in cycle 10, and a
released tag handed out again while the others are busy in cycle 12. The
bound of 13 cycles includes all three. It does not reach a read of 16 beats
from a full pool, or a reused tag's whole second read, which the
concurrent twins of the properties check in the nsp_mem unit tests.
The bounded proof took 1,143 seconds when run alone, which makes it the
longest proof of ``make formal``, and it fails on the planted reorder fault
below at cycle 2.

The ingest window proof is unbounded only for its counts
(``ingest_counts``). With every property, abc pdr proved the counts and left
the others undecided in 600 seconds, so ``ingest_window`` is bounded at 16
cycles. Cycle 18 alone took abc bmc3 about three minutes, and smtbmc with
yices more than a minute. The planted fault below fails at
cycle 13, within that depth.

The log store proof is unbounded by k-induction over 12 cycles. Its first
form counted the events and the pushed counts in two tallies and was
bounded. That form could not close, because a bounded proof must first pass
the initialization walk of the store and then a scan pass. With 6 keys abc
bmc3 and smtbmc both slowed to about half a minute a cycle near 18 cycles,
each cycle taking about twice as long as the one before, since the solver
has to rebuild the sums of the counts at every depth. The present checker
keeps one count of outstanding events and states where every one of them
is, which makes each cycle's step local. A bounded run of the first form,
with ``BeamPairs`` set to 0 so that the store held only the two keys of beam
0, found a fault in the closing scan. A close pass that starts while the
scan is at key 0 reads key 0 in two consecutive cycles, and the second read
took the key's closed flag before the first had set it, so a dead entry of
key 0 was pushed twice. The scan now passes the flag that it sets to the
read behind it. The planted fault below restores the old flag, and
``test_fault[log_close_at_first_key]`` fails on it at a lead of 3 cycles.

The nsp_fifo_sync proofs cover only the flop variant. The RAM variant
starts above 4,096 bits, a limit fixed inside the FIFO and the RAM
wrapper, so no small parameters select it. It runs the same checker in the
unit tests.

Every proof but ``ingest_counts`` was shown once to fail on a copy of its
unit with a fault planted in it. The reorder fault was planted before the
helper invariants were added. With the log store's planted fault the
induction fails, but the trace is longer than its base case of 12 cycles,
so the fault was shown as a bounded proof of 26 cycles, which fails at cycle
19. No planted copy is kept in the repository.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 18 52 30

   * - Proof
     - Fault
     - Failing property
   * - ``fifo_depth5``
     - The output register loads the entry at the write pointer instead of
       the read pointer.
     - ``WatchedInOrder``
   * - ``fifo_depth2``
     - ``in_ready_o`` stays high at the full depth.
     - ``ReadyBelowDepth``
   * - ``skid_buffer``
     - The output register always loads the input, skipping the skid entry.
     - ``WatchedInOrder``
   * - ``ctrl_beam``
     - A rejoin no longer sets the beam's rejoin flag.
     - ``ReplyRejoinAfterRelease``
   * - ``cand_ring``
     - A slot retires without its acknowledgement.
     - ``WatchedWrittenAfterAck``
   * - ``mem_tag_pool``
     - An allocated tag is never taken out of the free set.
     - ``TagFreeAtIssue``
   * - ``mem_reorder``
     - A beat is offered once as many beats have arrived as its index,
       rather than one more.
     - ``ReleaseWatchedWhenArrived``
   * - ``ingest_window``
     - A released tile takes its filled flag from the slot of the packet
       being placed instead of the slot being released.
     - ``PlaceCarriesWatched``, at cycle 13
   * - ``log_store``
     - The scan's copy takes the closed flag from the flops alone, without
       the flag that the scan sets in the same cycle.
     - ``OutstandingHeld``, at cycle 19
   * - ``ram_1r1w``
     - A read that meets a write of its address returns the new word.
     - ``ReadReturnsLastWrite``
   * - ``secded_codec``
     - The decoder flips data bit 0 when code bits 0 and 5 are set.
     - ``RoundTrip``

Mutants
~~~~~~~

``make mutants`` runs each row of ``dv/mutants/mutants.tsv`` against its
test. ``dv/mutants/mutate.py draw`` adds the rows of a unit, on lines drawn
once with ``shuf`` from a fixed random source, half of them in control
logic, and each fault is the first operator of a fixed list that applies to
its line. Later draws only add rows, and no row ever leaves the table.

A row's line is looked for nearest its recorded place in its own file, so
an edit that moves it is followed. Only when the file itself is gone, after
a split or a rename, is the line looked for in the other files of its unit.
A copy of the same text in a file that still exists is a different line and
is never taken. A row whose line is found nowhere is retired. It stays in
the table, is reported as retired, neither runs nor fails, and no longer
counts among the table's faults, so a later draw adds a row in its place.
Rows 28 and 29, in the boxcar's read unit, are retired this way, and rows 54
and 55 were drawn in their place. The text of row 29 still stands in the
boxcar's write unit, which is another line and not the row's. Row 36 retired
when the log store's end compare was rewritten per entry candidate, and row
56 puts the same fault on the new line (``candidate_reaches_past``).
``test_fault[log_coalescing_random]`` kills it. Rows 57 to 64 put faults
in the far engine's item buffer, pair buffer and merge and in the boxcar's
root units.

``dv/mutants/draw_lines.py`` limits a draw to some lines. It uses the
runner's line filter, operators and random source, and draws among the lines
that ``git blame`` gives to the commits you name, or among every line of a
file that you name without commits. Rows 65 to 72 were drawn with it, one
control row and one data row for each area below, as
``draw_lines.py 2`` followed by the area's files.

.. list-table:: Limited draws of rows 65 to 72
   :header-rows: 1
   :widths: 10 30 60

   * - Rows
     - Area
     - Files and commits
   * - 65, 66
     - Grain buffer
     - ``rtl/ladder/nsp_ladder_buffer.sv``, every line
   * - 67, 68
     - nsp_rfi's collection over two grain slots
     - ``rtl/rfi/nsp_rfi_collect.sv:f8eeefe,999d59e``
   * - 69, 70
     - Noise update from the lagged item
     - ``rtl/boxcar/nsp_boxcar_core.sv:810c88f``,
       ``rtl/boxcar/nsp_boxcar_gather.sv:810c88f`` and
       ``rtl/boxcar/nsp_boxcar_noise.sv``, every line
   * - 71, 72
     - Settle spans
     - ``rtl/rfi/nsp_rfi_collect.sv:b294993``,
       ``rtl/rfi/nsp_rfi_lane.sv:317450a``,
       ``rtl/boxcar/nsp_boxcar.sv:317450a`` and
       ``rtl/boxcar/nsp_boxcar_core.sv:317450a``

The lines of the lagged update hold no control line by the runner's rule,
so the noise area takes in the noise unit, whose scaling function holds the
only one. The settle lines of the collection are blamed on the merge that
joined the settle spans to the overlapped collection, so that merge is the
file's commit. The texts of rows 65 and 67 to 72 stand once in their files,
so the runner follows them wherever an edit moves them. Row 66's text also
stands on the reset line ten lines above it. An edit that adds more than
five lines above both makes the runner take the reset line, so check the
row's place after such an edit.

With ``--revision e867e41^``, the tree before rows 57 to 64 were added, and
the files and commits of the item buffer (``020516e``), the four root units
(``2715e16``) and the pair buffer (``695c277``), the script draws rows 57 to
63 again. Row 64 is the fourth of the far merge's data lines in the same
shuffled order. Why the three lines ahead of it were passed over is not
recorded.

Rows 65 to 72 were run with ``mutate.py run --jobs 2`` and their numbers,
on the results that a run of the ladder, nsp_rfi and boxcar unit tests had
recorded for the same tree. The run took 23.9 minutes and killed every row.
Rows 71 and 72 passed the five boxcar cases ahead of ``settle_spans``,
which was added to kill them and passes on the product.

.. list-table:: Outcome of rows 65 to 72
   :header-rows: 1
   :widths: 8 50 42

   * - Row
     - Fault
     - Killed by
   * - 65
     - A grain buffer header copy is taken only when one of its banks is
       poisoned
     - ``ladder_poisoned_words`` in ``test_ladder``, by its cycle watchdog
   * - 66
     - The first beat after an item's header counts as an odd beat
     - Every case of ``test_ladder`` but ``ladder_scrub_finds``, by the
       cycle watchdog
   * - 67
     - A header that finds the collection idle leaves the span's sums and
       counts as they were
     - ``test_rfi``, cleaned values against the model
   * - 68
     - The fill stays in one grain slot
     - Every case of ``test_rfi``, by the cycle watchdog
   * - 69
     - The noise update's scaling swaps its branches for k = 0 and for every
       other shift
     - ``test_boxcar[levels_and_widths]``
   * - 70
     - The lagged item updates the estimate only when its count is 0
     - ``test_boxcar[noise_hit_rate]``, S/N against the model
   * - 71
     - A beam's settle bit is set by a REJOIN instead of a PRIME
     - ``test_boxcar[settle_spans]``, a hit inside the settle span of the
       beam primed at grain 0
   * - 72
     - The settle count takes the elapsed grains in 31 bits
     - Waived. A grain 2^31 or more after the prime start lies before it,
       so the elapsed count stays below 2^31 and the cut changes no value

Rows 3, 7 to 11, 27, 41, 52, 53 and 55 name the lines that their text now
holds. Row 52's text, a reset branch, stands on 29 lines of the cleaning
lane. The settle spans had added lines above it, so the runner took the
reset branch of the power sum, the nearest copy, instead of the row's own
branch of the seed mean 27 lines further down. Rows 7, 8, 9, 11, 52 and 53
were run again with ``mutate.py run --jobs 2`` on their own lines and were
all killed in 2.2 minutes.
Once ``test_ladder`` also checked that clean items raise no error event,
rows 65 and 66 were run again and were killed as before, in 1.6 minutes.
Row 65 changes nothing while no header bank is poisoned, so the new check
does not reach it.

A row that no test can kill carries a proof that the mutant equals the
product, or at most two rows carry a written waiver. ``dv/mutants/prove.py``
builds a miter of the product and the mutant with Yosys and proves it with
SymbiYosys (abc pdr) on the full and the reduced build. The registers of both
copies keep no initial value, and an assumption at the first cycle makes
every register of one copy equal its namesake in the other, so the proof
covers every pair of equal starting states. A register without a namesake
starts free, which can make a proof fail but never pass wrongly. The RAM
macros are cut out of both copies. Their inputs become outputs that the
miter compares, and their outputs become inputs that the copies share, so
equal macro inputs stand for equal macro contents.

The proofs need no test results, so ``make mutant-proofs`` runs them beside
the tests, two rows at a time, with the two builds of a row proved at the
same time. It records the results for the tree, and ``make mutants``, which
depends on it, takes them and proves only rows that the record lacks. The
mutant tests, like ``make test``, run at a lower priority (``nice -n 10``)
than the proofs, so that the simulators never take the cores that a proof's
time limit counts on.

A mutant's test stops at its first failing case, and each bench of that
run stops at its first failing cocotb test, because one failure already
kills the row. Without the second stop a killed mutant of nsp_mem ran all
eleven tests of ``test_mem``. The baseline runs always run every test.

.. list-table:: Rows closed by proof or waiver
   :header-rows: 1
   :widths: 8 22 70

   * - Row
     - Unit
     - Outcome
   * - 6
     - nsp_mem_reorder
     - Waived. The mutant also reads the store on idle and poisoned picks,
       whose read data no beat ever takes. The proof cuts the store's
       macros, so it sees different macro inputs and cannot close.
   * - 10
     - nsp_rfi_lane
     - Proved equal. Yosys reduces both copies to the same logic.
   * - 12
     - nsp_cluster_convert
     - Proved equal with 53 register pairs.
   * - 13
     - nsp_cluster_convert
     - Proved equal with 53 register pairs.
   * - 51
     - nsp_ctrl_plan
     - Proved equal with every plan macro input compared. Eight registers
       have no namesake and start free.
   * - 60
     - nsp_boxcar_gain
     - Waived. With ``unit`` equal to ``RootUnits`` the loop indexes past
       the end of both packed arrays. The read of ``product_q`` gives a
       value that is never used and the write to ``rounded`` is ignored, so
       no bit that leaves the loop changes. This is argued, not proved. A
       proof found a counterexample from registers that the miter could not
       pair and that start free, and the counterexample was not explained.
   * - 72
     - nsp_boxcar_core
     - Waived. nsp_boxcar gives an item before its prime start an elapsed
       count of 0, so the count that reaches the core is always below 2^31
       and a cut to 31 bits changes no value. A proof of the core alone
       cannot close, because its input may carry any count.

Rows 6, 10, 12, 13 and 51 were run with ``dv/mutants/mutate.py run``.
Every one survived its test, rows 10, 12, 13 and 51 closed their proofs on
both builds, and row 6 stands on its waiver. Row 60 is the table's second
waiver, and row 72 a third, past the limit of two. No run of rows 56 to 64
is recorded here. The proof of row 51 is the longest. With its two builds
proved at the same time, ``mutate.py prove 51`` took 16.1 minutes (967
seconds for the full build and 769 for the reduced one), where the two
builds one after the other had taken 15 and 11 minutes.
Each build's proof has a limit of 1,800 seconds. The proofs of rows 12 and
13 take about half a minute per build.

.. list-table:: Subset run of the proof, priority and retirement rules
   :header-rows: 1
   :widths: 12 58 30

   * - Row
     - Step
     - Outcome
   * - 12
     - Proof taken from ``mutate.py prove 12``, then its test at nice 10
     - Survived, proved equivalent
   * - 19, 20
     - Baseline and mutant runs of their tests at nice 10
     - Killed
   * - 28, 29
     - Line looked for and not found
     - Retired, line gone

The subset ran with ``mutate.py run --jobs 2 12 19 20 28 29`` on a copy of
the tree, after ``mutate.py prove 12`` had recorded its proof. It took 6.2
minutes, and every row passed. The whole ``make mutants`` and ``.ci/run``
were not run.
