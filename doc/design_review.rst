Design review
=============

Before design work began, the architecture plan (Novara-SPS architecture)
was reviewed against the requirements by
working concrete cases through it. Rows 1 to 12 come from the first review
and rows a to e from a second review of the revised work order. Rows f to j
record the failing cases behind the move to beam-major order and the memory
layout rework. Rows k to p come from an independent review of that rework,
which recomputed the budgets and worked errors and restarts through the new
layouts. Rows q to s come from a review of the streaming far engine, the
ring's fixed share of the memory port and the on-chip buffers, which worked
cases through the specification and then ran them at the top level against
the reference model. Rows t to x come from a review of the budgets after the
third build, which recomputed them from the measured rates. Cases that found
no fault have tests in the *Test plan*
but no row here. The covering tests are listed in the *Test plan*, where
their status is kept.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Latency was counted from the last packet of a 32-sample block. A
       boxcar completed by a block's first sample waits 31 intervals for the
       block, and the last beam then waits behind 63 others, about 63
       intervals against 16.
     - High
     - Work in grains of 8 samples with P = 8, items of every level in every
       grain period in beam-major order, latency counted from the completing
       sample. With the input timing of *Packet input* the estimate meets
       the target while the candidate ring is quiet (see *Budgets*).
     - ``test_top_latency`` (present)
   * - 2
     - Rounding the ladder sums as (a + b + 1) >> 1 biases levels 1 and 2 by
       a quarter and half an LSB. A level-2 row of 4,096 channels sits 4
       sigma high and width 256 reaches 64 sigma, so noise floods the
       candidates.
     - High
     - Exact ladder sums, round half to even in far shifts, the running
       row mean subtracted in the S/N.
     - ``test_top_noise``, ``test_top_snr`` (planned)
   * - 3
     - Eight stored block sums cannot form width 256 at levels 1 and 2,
       which need 16 and 32 blocks.
     - High
     - Prefix sums and counts in a per-row ring, tails for the narrow
       widths.
     - ``test_boxcar[levels_and_widths]`` (present)
   * - 4
     - With a tile-major stream the far engine's two stage buffers fill with
       levels 0 and 1 of one subband, level 2 finds no buffer, and the
       pipeline deadlocks on the first beam.
     - High
     - One global work order, beam by beam within each span and levels 0, 1
       and 2 of each grain together. The ladder holds levels 1 and 2 of one
       beam-grain while it sends the level-0 item.
     - ``test_top_end_to_end`` (planned)
   * - 5
     - A commit that swaps the plan bank or a far shift bit mixes two plans
       or two scales in stored history for a whole sweep, and the old bank
       can be rewritten while in use.
     - High
     - Such commits put every enabled beam in PRIME. A bank in use refuses
       writes with PSLVERR.
     - ``test_ctrl[prime_on_shape_change]``, ``test_ctrl[plan_banks]``
       (present), ``test_top_commit_plan`` (planned)
   * - 6
     - The S/N used only the current block's count. A lost block gives a
       count of 0 and an unbounded scale, and partial loss raises the S/N by
       up to 4, so a dropout fires triggers.
     - High
     - A count per window, the larger neighboring count for unaligned
       windows, ``MIN_COUNT``, reseeding after a poisoned record.
     - ``test_boxcar[dropout_and_min_count]`` (present)
   * - 7
     - Open clusters of a beam that is disabled, quarantined or dropped by a
       mode change never close, so their candidates are lost uncounted or
       appear hours late.
     - High
     - Flush flag on the beam's last item, clusters of unconfigured beams
       closed at an epoch switch.
     - ``test_cluster[flush]``, ``test_cluster[epoch_fewer_beams]``,
       ``test_beam_disabled_with_open_cluster``,
       ``test_mode_change_while_draining``, ``test_quarantine_mode_change``
       (present)
   * - 8
     - A ring write error falls under the memory write-error rule, so a
       healthy beam is quarantined and the error logged twice, and the
       write index either skips the failed slot or stops for good.
     - Medium
     - Responses go to the issuing client, ring errors never quarantine,
       descriptors carry sequence numbers, retries then a ring fault with an
       interrupt.
     - ``test_cand[ring_retry_recovers]``, ``test_cand[ring_fault_and_clear]``,
       ``test_ring_write_retry``, ``test_interrupts`` (present)
   * - 9
     - A scrub or correction write-back lands after a functional write to
       the same SRAM word and restores old data with a valid codeword.
     - Medium
     - Functional writes win, and a queued write-back to the same word is
       cancelled.
     - ``test_ecc_ram`` (present)
   * - 10
     - A separate check beat per transfer doubles the traffic of short
       transfers, about 177,000 beats per 32 samples against 150,000.
     - High
     - Self-checking 64-byte beats, burst reads of adjacent rows, levels 1
       and 2 pruned to their rows. The recount for the revised work order
       is in row g.
     - ``make perf`` (present)
   * - 11
     - Separate data and check reads need 67,000 to 92,000 reads per 300,000
       cycles, and 64 tags at 300 cycles sustain about 64,000.
     - High
     - No check reads, and reads of several beats. The recount after the
       layout rework gives 50% of the tag pool (see *Budgets*).
     - ``make perf``, ``test_mem`` (present)
   * - 12
     - Comparing a hit with 16 clusters and merging in one loop takes about
       7 ns, so one hit a cycle fails and stale tables split events.
     - Medium
     - Compare in one registered stage to a match vector, merge pipelined
       behind it with forwarding.
     - ``test_cluster[hit_storm]`` (present), synthesis timing of
       nsp_cluster
   * - a
     - With level-grains of 8 level samples in the top-size mode, every
       fourth grain period carries levels 1 and 2 of all 64 beams, about
       2.1 M boxcar cycles against 75,000 per beam and grain, so ``tready``
       falls for about 3 ms.
     - High
     - Items of 8, 4 and 2 samples at levels 0, 1 and 2 in every grain
       period, in beam-major order, so every grain period carries the same
       work.
     - ``make perf`` (present)
   * - b
     - One beam whose packetizer skips a sequence number lies a full round
       ahead in the single window, forcing gaps and late drops on healthy
       beams every round.
     - High
     - A jump of one beam is rejected until a second beam confirms it.
     - ``test_ingest[sequence_jump]``, ``test_sequence_jump`` (present)
   * - c
     - An uncorrectable boxcar state record restarts the prefix sum while the
       ring holds prefixes on the old base, giving S/N near 18 on noise for
       up to 32 grains.
     - High
     - A restart grain in the record. Windows that start before it are not
       searched, and the logged span covers them.
     - ``test_boxcar[poisoned_record]`` (present)
   * - d
     - nsp_mem's write-back of a corrected external word races the client's
       rewrite of the same beat and can restore an old record with valid
       check bits.
     - High
     - No write-back of external words. Clients rewrite every word within a
       history depth.
     - ``test_mem_no_writeback`` (present)
   * - e
     - Level-1 and level-2 triggers measured in level intervals allow 32 and
       64 input samples, and a level-2 grain alone waits up to 28 input
       samples.
     - High
     - A budget of 16 input intervals at every level, with items of every
       level in every grain period.
     - ``test_top_latency`` (present)
   * - f
     - With level-major order, a grain period that carries levels 1 and 2
       delays the next period's level-0 work, and the ladder must hold a
       decimated copy of every beam until its level's turn.
     - High
     - Beam-major order, with one item per level for every beam in every
       grain period. The last beam's level-0 item then waits for the three
       items of each earlier beam, so the latency estimate depends on the
       input timing and the memory pace (rows h and i).
     - ``test_top_latency`` (present)
   * - g
     - With items of 8, 4 and 2 samples, every per-item access at levels 1
       and 2 costs as much as for items four times larger. The recount is
       52,751 beats per beam and grain period against 37,500.
     - High
     - Boxcar tails read only at the lags the narrow widths reach, state
       records on chip with the previous item at levels 1 and 2, far beats of
       5 and 8 rows with their counts, narrower prefix entries. Estimate
       36,356 beats (see *Budgets*).
     - ``make budget``, ``make perf`` (present)
   * - h
     - When a grain's packets arrive together at the end of the next grain
       period, the last beam's level-0 trigger leaves after about 20.5
       intervals against 16.
     - High
     - The sender delivers every packet of a grain within one interval of
       its last sample (*Packet input*).
     - ``test_top_latency`` (present)
   * - i
     - Under the 50% memory allowance the port, not the engines, sets the
       pace of a beam. At 72,712 cycles per beam the 63 earlier beams take
       7.6 intervals, leaving 0.2 intervals of latency margin at level 0.
     - Medium
     - None yet. The estimate meets the target, and the margin must be
       confirmed by a performance run.
     - ``test_top_latency`` (present), ``make perf`` (present)
   * - j
     - A far beat holding two items of a row and written in part with
       ``wstrb`` is read back, at the next item, with the half that is not
       yet written. The stale granules fail their check, and the beat comes
       back poisoned.
     - Medium
     - Every far beat holds one item and is written whole.
     - ``test_far`` (present)
   * - k
     - The memory budget leaves out the candidate ring's descriptor writes.
       While a burst keeps the candidate queue full, a request weight of 1
       gives the ring about 3,000 one-beat writes per beam and grain period,
       and the port needs 39,356 beats against 37,500.
     - Medium
     - The arbiter gives the ring a fixed share of one beat every 32 cycles,
       which fits in the margin that the search clients leave. A burst fills
       the candidate queue, which counts its overflow.
     - ``make budget`` and ``test_mem[ring_share_under_burst]`` (present),
       the hit-storm case of ``make perf`` (present, fails on input
       lateness, see *Budgets*)
   * - l
     - A whole lost grain raises the level-0 S/N at low sweeps. On row 12,
       at the last sample of the item after the lost grain, 2,049 channels
       are valid while the item count covers 1,024, so noise S/N is scaled
       by 1.415 although a dropout must never raise an S/N.
     - Medium
     - At each merge the high half's count is the larger of the counts of
       the two items that the window touches (*Transform*, weight plane).
       The far beats already carry both counts.
     - ``test_lost_grain_counts`` and ``test_deep_track_loss`` (present),
       the model's lost-grain check of rows 0 to 64 at level 0
   * - m
     - With the state record on chip, nothing restarted the prefix at a
       prime start. On rejoin the first width-64 window summed the old
       prefix and the true sum.
     - Medium
     - The item at the prime start takes the prefix sum, prefix count and
       previous item as 0 (*Search*, noise estimate).
     - ``test_boxcar[rejoin_wide_widths]`` (present)
   * - n
     - The weight plane rounds the item lag half up, so at level 2 most
       row-channels take their count from an item older than any of their
       samples. The effect on S/N is at most 0.1%.
     - Low
     - The fix of row l removes the rounded lag.
     - The model's lost-grain check at levels 1 and 2 (present)
   * - o
     - *Search* formed wide widths from prefixes modulo 2^32 while *External
       memory* stores them modulo 2^24 and 2^25.
     - Low
     - One modulus, given in *External memory* and referred to from *Search*.
     - ``test_boxcar[prefix_wrap]``, ``test_boxcar[prefix_wrap_all_levels]``
       (present)
   * - p
     - *Boxcar reads per item* gave the window sum at the end of the previous
       item as a prefix difference that covers only m - 1 items.
     - Low
     - The sum adds item g - m from the tail entry at lag m.
     - ``test_boxcar[levels_and_widths]`` (present, on the old layout)
   * - q
     - *Budgets* disagrees with ``make budget``, which it says it copies. The
       estimator gives 34,990 search beats and 2,344 ring writes, 37,334
       beats per beam and grain period (99.6% of the allowance), and with
       the candidate queue full a level-0 trigger latency of 16.004
       intervals against 16, which its table rounds to 16.0. The page shows
       38,700 and 37,987 beats, 103% and 101% of the cycle budget, 16.3 and
       16.1 intervals, two opposite accounts of how the ring's share is
       arbitrated and a stray line of estimator output, so the target's
       margin in a candidate burst is stated three ways and is in fact
       slightly negative.
     - Medium
     - The page now gives the estimator's tables and one account of the
       ring's fixed share. The search clients' aim of about 34,100 beats
       (*Budgets*, memory beats) would restore the latency margin, and until
       then the level-0 miss of 0.004 intervals stays a known issue.
     - ``make budget`` (present). Not testable at the reduced size. The
       hit-storm and top-size latency cases of ``make perf`` were not run.
   * - r
     - A size that every commit check accepts can exceed an on-chip buffer.
       Two beams of 64 channels at D = 512 in the reduced build need 16,671
       level-0 and 12,455 level-1 tail words per beam against shares of
       16,384 and 12,288 (``make test``, ``test_near_history_over_capacity``),
       so both beams leave with ``ErrRegion`` of the near engine at their
       first item. In the full build, 256 beams of 1,024 channels at
       D = 4,096 need 1,048,576 level-0 state records at word b D + r, four
       times the 262,144 of the top-size mode for which *Budgets* gives the
       record SRAM (114.8 Mbit), and no outcome is specified for a record
       beyond the SRAM.
     - Medium
     - A commit that enables a beam is refused with PSLVERR when the plan's
       extent entry, which gives one beam's tail and pointer words per
       level, exceeds a beam's share, and any commit is refused when
       beams x D exceeds the level-0 record SRAM (*Registers*, commit and
       epochs).
     - ``test_near_history_over_capacity`` (``make test``) for the near
       history at the top level and ``test_plan_check`` for every extent
       field. The record rule cannot be reached at the reduced size, whose
       4 beams and D = 1,024 give no more records than its beams x
       channels, so ``test_plan_check_full_build`` checks it on nsp_ctrl of
       the full build.
   * - s
     - *Order and barriers* says every location is written by one client
       only. That holds within one layout, but a commit that doubles D
       moves the boxcar area over the far history of the old layout, and
       the old epoch's far writes (ID 0) and the new epoch's boxcar writes
       (ID 1) are not ordered by nsp_mem or the memory. A far write that
       completes after the boxcar's rewrite of the same beat would leave a
       valid codeword of far data in the boxcar's tail or ring.
     - Low
     - The far engine holds the first item of an epoch that changes the
       channel count, D, the plan bank, the data base or the beam stride
       until its own merges are idle, every far write has its response and
       the boxcar has retired every item sent to it, with every boxcar write
       answered (*External memory*, Order and barriers). No request of
       either client under the new layout leaves before the old layout has
       drained. This also covers the reverse case, a commit that halves D
       and puts the new far history over the old boxcar area while the far
       engine runs ahead of the boxcar.
     - ``test_delay_doubling_barrier`` and ``test_delay_halving_barrier``
       (long) delay one client's write responses by 8,000 cycles and check
       the order of the two layouts' requests and that no beat written
       under the new layout takes the other client's data. Without the
       barrier both fail (``pytest -m long``). In the doubling case a far
       write of the new layout left 1,321 cycles before the response to
       the boxcar's last old write. In the halving case the far engine read
       boxcar data as history, and rows of beam 0 at grain 6 differed from
       the model. In neither run did the boxcar's first access of the new
       layout come before the last old far write response, because the far
       engine's own barrier and its limit of outstanding writes held the
       new item back. ``test_delay_change_under_traffic`` (long) checks that
       no write meets another client's waiting write.
   * - t
     - At the top size every beam's packets of a grain, 147,456 beats, arrive
       within one 600,000-cycle interval. The engines take a beam about
       every 73,000 cycles, and the ladder held one beam-grain, so ingest
       holds ``tready`` low after about two beams and later packets run
       past the reorder window. The two-beam rate cases cannot show it.
     - High
     - A grain buffer in nsp_ladder holds the cleaned samples and weights of
       every configured beam for one packet span in SECDED SRAM, about 21
       Mbit at P = 8 and 85 Mbit at P = 32, so ingest back-pressure depends
       only on that buffer.
     - The ``many_beams`` case of ``make perf`` with 64 beams of 128
       channels at the input rate (present): no packet taken later than its
       schedule plus the reorder window. No port shows the grain buffer's
       fill, so the case reports the intake's lateness instead. Its only run
       predates the grain buffer (*Measured traffic* in *Budgets*).
   * - u
     - When every row-sample is a hit, the boxcar and the cluster take about
       48,000 cycles per beam and grain period. With only a row buffer
       between them the far engine's final stage runs at the boxcar's pace,
       and the two in series take about 84,000 cycles against 75,000.
     - High
     - A double buffer of one whole item of final rows sits between the far
       engine and the boxcar, and the boxcar gets four root units, so its
       rows take 49,155 cycles or 66% at the top size (*Budgets*).
     - ``test_far_pace_direct`` and ``test_far_pace_buffered`` (present):
       with the item buffer the far engine's final stage is held up in under
       10% of its cycles. The ``hit_storm`` case of ``make perf`` held over
       whole grain periods (present, not run on this RTL).
   * - v
     - With a level-2 pair buffer the search clients took 34,077 beats per
       beam and grain period, and the ring's former share of the port took
       2,344 more, which left 2.9% of the allowance for port bubbles.
       Bubbles above 2.2% of the port's time push the level-0 trigger
       latency past 16 intervals.
     - Medium
     - The ring's share drops to one beat every 256 cycles, 293 beats, and
       the latency estimate sets 5% of the port's time aside for bubbles,
       which gives 15.76 intervals at level 0 (*Budgets*).
     - ``make budget`` for every mode, with
       ``test_top_size_estimate_with_ring_writes`` and
       ``test_every_mode_within_limits`` (present).
       ``test_ring_share_in_candidate_burst`` checks the ring's share in a
       burst that fills the queue (present). A top-size latency case of
       ``make perf`` with a full candidate queue (planned).
   * - w
     - Windows of small sweeps are searched inside PRIME from the first
       item while nsp_rfi's spread is still 40% to 50% high, so the
       boxcar's variance settles on the unsettled gain and the S/N of low
       sweeps reads up to 17% low.
     - High
     - nsp_rfi seeds each channel's spread with a ramped shift over a first
       span, and the boxcar then measures its mean and variance with a
       ramped shift over a second span. A window is eligible only after
       both spans. REJOIN keeps both estimates, so the rejoin bound does not
       move.
     - ``test_snr_sweep_model``, whose sixteen pulses end just after the
       settle spans, and ``test_settle.py`` in ``dv/model/tests`` for the
       settled estimates (present). ``test_boxcar[settle_spans]`` for the
       boxcar's hold, ramp and eligibility after a PRIME and their absence
       after a REJOIN (present). The rejoin bound in
       ``test_quarantine_stall``, ``test_quarantine_write_response`` and
       ``test_quarantine_error_limit``, unchanged.
   * - x
     - A width-256 window at level 0 spans 32 items. The clipped noise update
       lets each earlier item of the window raise v by 4v / 1,024, about
       12.8% over the window (5.8% of S/N), and the mean is not clipped at
       all. At level 2 the error is about 22%.
     - High
     - Each row's mean and variance are updated from the item just beyond
       the widest window, so no window is normalized by an estimate that
       its own samples reached. The S/N error budget gives each source a
       share, and the shares sum below 5%.
     - ``test_snr_sources`` with pulses of widths 1 to 256 at S/N 10 to 50
       (present), and the per-source shares in *Search*.
