// Far history reads of one merge

`include "nsp_assert.svh"

module nsp_fdmt_far_fetch
  import nsp_pkg::*;
  import nsp_far_pkg::*;
#(
    parameter int unsigned ReadDepth = 256
) (
    input logic clk_i,
    input logic rst_ni,
    input item_context_t [1:0] context_i,
    input logic [MarkW-1:0] written_i,
    input logic [MarkW-1:0] answered_i,
    // Segments to fetch
    input logic fetch_valid_i,
    output logic fetch_ready_o,
    input segment_t fetch_i,
    // Segments to load, in the same order
    input logic use_valid_i,
    output logic use_ready_o,
    input load_t use_i,
    // Row side, with the segment being read and the one loaded behind it
    input logic row_start_pop_i,
    output logic next_loaded_o,
    output logic current_o,
    output logic [LoadBuffers-1:0][BackW-1:0] oldest_o,
    output beat_t [LoadBuffers-1:0][RunBeats-1:0] sample_beats_o,
    output logic idle_o,
    // History reads
    output logic req_valid_o,
    input logic req_ready_i,
    output mem_request_t req_o,
    input logic read_valid_i,
    output logic read_ready_o,
    input mem_read_t read_i
);

  localparam int unsigned ReadLevelW = $clog2(ReadDepth + 1);
  localparam int unsigned ExtendW = GrainW + 1;

  typedef struct packed {
    beat_t       data;
    mem_status_e status;
  } read_word_t;

  // Barrier of each item in flight

  logic [1:0] barrier_ok_q;

  // Pass an item once every history write before its mark has its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_ok_q <= '0;
    end else begin
      for (int unsigned item = 0; item < 2; item++) begin
        barrier_ok_q[item] <= written_i - context_i[item].barrier_mark >= written_i - answered_i;
      end
    end
  end

  // Count level-2 history in beats of two items. A beat holds no item at or after the prime start
  // exactly when it lies below the beat of the prime start's odd item.
  function automatic logic [ExtendW-1:0] beat_of(logic [LevelW-1:0] level,
                                                 logic [GrainW-1:0] grain);
    return beat_items(level) == 2'd2 ? ExtendW'(grain >> 1) : ExtendW'(grain);
  endfunction

  // Measure a beat's distance from the prime start's beat in the level's beat space. Grains wrap
  // at 2^32, so beats of two items wrap at 2^31, and a distance in the upper half of the space
  // puts the beat before the prime start.
  function automatic logic [ExtendW-1:0] beat_distance(
      logic [LevelW-1:0] level, logic [ExtendW-1:0] from_beat, logic [ExtendW-1:0] to_beat);
    logic [GrainW-1:0] distance;
    distance = GrainW'(to_beat - from_beat);
    return beat_items(level) == 2'd2 ? ExtendW'(distance[GrainW-2:0]) : ExtendW'(distance);
  endfunction

  function automatic logic beat_before(logic [LevelW-1:0] level, logic [ExtendW-1:0] beat,
                                       logic [ExtendW-1:0] prime_beat);
    logic [ExtendW-1:0] half;
    half = (beat_items(level) == 2'd2) ? ExtendW'(1) << (GrainW - 2) : ExtendW'(1) << (GrainW - 1);
    return beat_distance(level, prime_beat, beat) >= half;
  endfunction

  // Segment stages ahead of the reads

  logic segment_valid_q;
  segment_t segment_q;
  item_context_t segment_context_q;
  logic segment_take;
  logic prepared_valid_q;
  logic prepared_take;
  logic prepared_load;
  item_context_t prepared_context_q;
  logic [ExtendW-1:0] prepared_item_q;
  logic [RunW-1:0] prepared_beats_q;
  logic [BeatAddrW-1:0] prepared_base_q;
  logic [BeatAddrW-1:0] prepared_depth_q;
  logic [BeatAddrW-1:0] prepared_mask_q;

  assign fetch_ready_o = fetch_valid_i && barrier_ok_q[fetch_i.item]
      && (!segment_valid_q || segment_take);

  // Drop a segment without beats, because nothing is read for it
  assign segment_take = segment_valid_q
      && (segment_q.beats == '0 || !prepared_valid_q || prepared_take);

  // Load only a segment with beats. A beatless segment is taken while a prepared segment waits
  // and must leave it alone.
  assign prepared_load = segment_take && segment_q.beats != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_valid_q  <= 1'b0;
      prepared_valid_q <= 1'b0;
    end else begin
      if (fetch_ready_o) begin
        segment_valid_q <= 1'b1;
      end else if (segment_take) begin
        segment_valid_q <= 1'b0;
      end
      if (prepared_load) begin
        prepared_valid_q <= 1'b1;
      end else if (prepared_take) begin
        prepared_valid_q <= 1'b0;
      end
    end
  end

  logic [ExtendW-1:0] segment_beat;

  assign segment_beat = beat_of(segment_context_q.level, segment_context_q.grain);

  // Register the segment with its item, then form its first item and group base
  always_ff @(posedge clk_i) begin
    if (fetch_ready_o) begin
      segment_q <= fetch_i;
      segment_context_q <= context_i[fetch_i.item];
    end
    if (prepared_load) begin
      prepared_context_q <= segment_context_q;
      prepared_item_q <= segment_beat - ExtendW'(segment_q.oldest);
      prepared_beats_q <= segment_q.beats;
      prepared_base_q <= segment_q.history_base
          + (BeatAddrW'(segment_q.group) << segment_q.depth_shift);
      prepared_depth_q <= BeatAddrW'(1) << segment_q.depth_shift;
      prepared_mask_q <= (BeatAddrW'(1) << segment_q.depth_shift) - 1'b1;
    end
  end

  // History read requests

  typedef enum logic [1:0] {
    FetchIdle,
    FetchAddress,
    FetchLimit,
    FetchIssue
  } fetch_state_e;

  fetch_state_e fetch_state_q;
  item_context_t fetch_context_q;
  logic [ExtendW-1:0] fetch_item_q;
  logic [RunW-1:0] fetch_left_q;
  logic [BeatAddrW-1:0] fetch_group_base_q;
  logic [BeatAddrW-1:0] fetch_depth_q;
  logic [BeatAddrW-1:0] fetch_mask_q;
  logic [BeatAddrW-1:0] fetch_addr_q;
  logic [BeatAddrW-1:0] wrap_limit_q;
  logic fetch_stale_q;
  logic [ExtendW-1:0] fetch_to_prime_q;
  logic [RunW-1:0] fetch_piece_q;
  logic [ReadLevelW-1:0] credit_q;
  logic [BeatAddrW-1:0] slot;
  logic [BeatAddrW-1:0] page_limit;
  logic [BeatAddrW-1:0] piece;
  logic [ExtendW-1:0] prime_extended;
  logic issue;
  logic last_piece;
  logic unused_fetch_mark;

  assign unused_fetch_mark = ^fetch_context_q.barrier_mark;
  logic read_pop;

  assign prime_extended = beat_of(fetch_context_q.level, fetch_context_q.prime_start);
  assign slot = BeatAddrW'(fetch_item_q) & fetch_mask_q;
  assign page_limit = BeatAddrW'(PageBeats) - BeatAddrW'(fetch_addr_q[$clog2(PageBeats)-1:0]);

  // Take the smallest limit
  always_comb begin
    piece = BeatAddrW'(fetch_left_q);
    if (wrap_limit_q < piece) begin
      piece = wrap_limit_q;
    end
    if (page_limit < piece) begin
      piece = page_limit;
    end
    if (fetch_stale_q && fetch_to_prime_q < ExtendW'(piece)) begin
      piece = BeatAddrW'(fetch_to_prime_q);
    end
  end

  assign issue = req_valid_o && req_ready_i;

  assign last_piece = fetch_left_q == fetch_piece_q;

  // Start the next segment in the cycle that the last piece of this one issues
  assign prepared_take = prepared_valid_q
      && (fetch_state_q == FetchIdle || (fetch_state_q == FetchIssue && issue && last_piece));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q <= FetchIdle;
    end else begin
      unique case (fetch_state_q)
        FetchIdle: begin
          if (prepared_take) begin
            fetch_state_q <= FetchAddress;
          end
        end
        FetchAddress: fetch_state_q <= FetchLimit;
        FetchLimit: fetch_state_q <= FetchIssue;
        FetchIssue: begin
          if (issue) begin
            if (!last_piece || prepared_take) begin
              fetch_state_q <= FetchAddress;
            end else begin
              fetch_state_q <= FetchIdle;
            end
          end
        end
        default: fetch_state_q <= FetchIdle;
      endcase
    end
  end

  // Track the run, with the wrap limit registered at the address step
  always_ff @(posedge clk_i) begin
    if (prepared_take) begin
      fetch_context_q <= prepared_context_q;
      fetch_item_q <= prepared_item_q;
      fetch_left_q <= prepared_beats_q;
      fetch_group_base_q <= prepared_base_q;
      fetch_depth_q <= prepared_depth_q;
      fetch_mask_q <= prepared_mask_q;
    end else if (issue) begin
      fetch_left_q <= fetch_left_q - fetch_piece_q;
      fetch_item_q <= fetch_item_q + ExtendW'(fetch_piece_q);
    end
    if (fetch_state_q == FetchAddress) begin
      fetch_addr_q <= fetch_group_base_q + slot;
      wrap_limit_q <= fetch_depth_q - slot;
      fetch_stale_q <= beat_before(fetch_context_q.level, fetch_item_q, prime_extended);
      fetch_to_prime_q <= beat_distance(fetch_context_q.level, fetch_item_q, prime_extended);
    end
    if (fetch_state_q == FetchLimit) begin
      fetch_piece_q <= RunW'(piece);
    end
  end

  // Keep room for every beat in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= ReadLevelW'(ReadDepth);
    end else begin
      credit_q <= credit_q - (issue ? ReadLevelW'(fetch_piece_q) : '0) + ReadLevelW'(read_pop);
    end
  end

  assign req_valid_o = fetch_state_q == FetchIssue && credit_q >= ReadLevelW'(fetch_piece_q);
  always_comb begin
    req_o = '0;
    req_o.client = ClientFar;
    req_o.write = 1'b0;
    req_o.raw = 1'b0;
    req_o.search = 1'b1;
    req_o.stale = fetch_stale_q;
    req_o.beat_addr = fetch_addr_q;
    req_o.beats = BurstW'(fetch_piece_q);
    req_o.beam = fetch_context_q.beam;
    req_o.level = fetch_context_q.level;
    req_o.grain = fetch_context_q.grain;
    req_o.epoch = fetch_context_q.epoch;
  end

  logic read_word_valid;
  read_word_t read_word;
  read_word_t read_in;
  logic unused_read_last;

  // Count beats rather than bursts, so the last flag goes unused
  assign unused_read_last = read_i.last;
  assign read_in.data = read_i.data[BeatDataW-1:0];
  assign read_in.status = read_i.status;

  logic read_queue_ready;
  logic [ReadLevelW-1:0] read_level;
  logic [ReadLevelW-1:0] read_level_d;
  logic read_ready_q;

  nsp_fifo_sync #(
      .Width($bits(read_word_t)),
      .Depth(ReadDepth)
  ) u_reads (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_valid_i),
      .in_ready_o (read_queue_ready),
      .in_data_i  (read_in),
      .out_valid_o(read_word_valid),
      .out_ready_i(read_pop),
      .out_data_o (read_word),
      .level_o    (read_level)
  );

  // Register read_ready_o from the queue's next level, because the level's top bit also feeds the
  // queue's own count and pointers
  assign read_level_d = read_level + ReadLevelW'(read_valid_i && read_queue_ready)
      - ReadLevelW'(read_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ready_q <= 1'b1;
    end else begin
      read_ready_q <= read_level_d < ReadLevelW'(ReadDepth);
    end
  end

  assign read_ready_o = read_ready_q;

  // Load segments into two buffers, so that one segment loads while the rows of the segment
  // before it issue
  beat_t [LoadBuffers-1:0][RunBeats-1:0] sample_beats_q;
  logic [LoadBuffers-1:0][BackW-1:0] oldest_q;
  logic [LoadBuffers-1:0] full_q;
  logic fill_q;
  logic current_q;
  logic started_q;
  logic [RunW-1:0] load_beats_q;
  logic loading_q;
  logic [RunW-1:0] load_index_q;
  logic [ExtendW-1:0] load_item_q;
  logic [ExtendW-1:0] load_prime_q;
  logic load_done;
  logic load_zero;
  logic load_half_q;
  logic load_pair_q;
  logic load_before;
  logic load_zero_even;

  item_context_t use_context;
  logic [ExtendW-1:0] use_beat;

  assign use_context = context_i[use_i.item];

  // Leave the item's tags to the requests
  logic unused_use_fields;

  assign unused_use_fields = ^{use_context.beam, use_context.epoch, use_context.barrier_mark};
  assign use_beat = beat_of(use_context.level, use_context.grain);
  assign use_ready_o = !loading_q && !full_q[fill_q] && use_valid_i;
  assign read_pop = loading_q && read_word_valid && load_index_q < load_beats_q;
  assign load_before = beat_before(
      load_pair_q ? LevelW'(PairLevel) : '0, load_item_q, load_prime_q
  );
  assign load_zero = read_word.status == MemPoison || load_before;
  assign load_zero_even = load_half_q && load_item_q[GrainW-2:0] == load_prime_q[GrainW-2:0];
  assign load_done = loading_q && load_index_q == load_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= 1'b0;
      load_index_q <= '0;
      full_q <= '0;
      fill_q <= 1'b0;
      current_q <= 1'b1;
      started_q <= 1'b0;
    end else begin
      if (use_ready_o) begin
        loading_q <= 1'b1;
        load_index_q <= '0;
      end else if (load_done) begin
        loading_q <= 1'b0;
        fill_q <= !fill_q;
      end else if (read_pop) begin
        load_index_q <= load_index_q + 1'b1;
      end

      // Release the finished segment's buffer when the next segment starts. Before the first
      // start the other buffer holds no segment and may already be loaded.
      if (row_start_pop_i) begin
        current_q <= !current_q;
        started_q <= 1'b1;
      end
      for (int unsigned buffer = 0; buffer < LoadBuffers; buffer++) begin
        if (load_done && fill_q == 1'(buffer)) begin
          full_q[buffer] <= 1'b1;
        end else if (row_start_pop_i && started_q && current_q == 1'(buffer)) begin
          full_q[buffer] <= 1'b0;
        end
      end
    end
  end

  // Zero stale and poisoned beats as they land, and the even item of the pair that holds the
  // prime start's odd item
  always_ff @(posedge clk_i) begin
    if (use_ready_o) begin
      load_beats_q <= use_i.beats;
      oldest_q[fill_q] <= use_i.oldest;
      load_item_q <= use_beat - ExtendW'(use_i.oldest);
      load_prime_q <= beat_of(use_context.level, use_context.prime_start);
      load_half_q <= use_context.level == LevelW'(PairLevel) && use_context.prime_start[0];
      load_pair_q <= beat_items(use_context.level) == 2'd2;
    end else if (read_pop) begin
      load_item_q <= load_item_q + 1'b1;
      sample_beats_q[fill_q][load_index_q[RunIndexW-1:0]] <= load_zero ? '0
          : load_zero_even ? read_word.data & ~PairEvenMask : read_word.data;
    end
  end

  assign next_loaded_o = full_q[!current_q];
  assign current_o = current_q;
  assign oldest_o = oldest_q;
  assign sample_beats_o = sample_beats_q;
  assign idle_o = fetch_state_q == FetchIdle && !segment_valid_q && !prepared_valid_q && !loading_q;

  `NSP_ASSERT(ReadsNeverOverflow, read_valid_i |-> read_ready_o)
  `NSP_ASSERT(ReadReadyMatchesQueue, read_ready_o == read_queue_ready)
  `NSP_ASSERT(RequestHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `NSP_ASSERT(RunFitsBuffer, use_ready_o |-> use_i.beats <= RunW'(RunBeats))
  `NSP_ASSERT(CreditsNeverExceeded, credit_q <= ReadLevelW'(ReadDepth))
  `NSP_ASSERT(SegmentHeld, segment_valid_q && !segment_take |=> $stable(segment_q))
  `NSP_ASSERT(PreparedHeld, prepared_valid_q && !prepared_take |=> $stable(prepared_base_q))
  `NSP_ASSERT(PreparedRunHeld, prepared_valid_q && !prepared_take |=> $stable(prepared_beats_q))
  `NSP_ASSERT(PreparedItemHeld, prepared_valid_q && !prepared_take |=> $stable(prepared_item_q))
  `NSP_ASSERT(PreparedHasBeats, prepared_valid_q |-> prepared_beats_q != '0)
  `NSP_ASSERT(PieceWithinSegment, issue |-> fetch_piece_q != '0 && fetch_piece_q <= fetch_left_q)


  // Zero a poisoned beat and a beat before prime start
  `NSP_COVER(CoverPoisonedBeat, read_pop && read_word.status == MemPoison)
  `NSP_COVER(CoverBeforePrimeStart, read_pop && load_before)

  // Pass a waiting prepared segment with a beatless one
  `NSP_COVER(CoverBeatlessPassesPrepared,
             segment_take && segment_q.beats == '0 && prepared_valid_q && !prepared_take)

endmodule
