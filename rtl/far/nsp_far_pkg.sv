// Far engine definitions

package nsp_far_pkg;

  import nsp_pkg::*;

  // Geometry
  localparam int unsigned Buffers = 2;
  localparam int unsigned Banks = 2;
  localparam int unsigned BlockCount = MaxChannels / NearChannels;
  localparam int unsigned BufferDepth = MaxDelay + BlockCount;
  localparam int unsigned BufferAddrW = $clog2(BufferDepth);
  localparam int unsigned BackW = RowW + 1;
  localparam int unsigned RunBeats = MaxBurstBeats;
  localparam int unsigned RunW = $clog2(RunBeats + 1);
  localparam int unsigned RunIndexW = $clog2(RunBeats);
  localparam int unsigned HistoryGroupW = RowW + 1;
  localparam int unsigned PageBeats = 64;
  localparam int unsigned PlanRowW = 13;
  localparam int unsigned RatioW = 16;
  localparam int unsigned ProductW = PlanRowW + RatioW;
  localparam int unsigned StageW = 4;
  localparam int unsigned SubbandW = ChannelW;
  localparam int unsigned SaturationW = 4;
  localparam int unsigned SaturationCountW = 32;
  localparam int unsigned DepthShiftW = 5;
  localparam int unsigned MaxRowsPerBeat = 8;
  localparam int unsigned LoadBuffers = 2;
  localparam int unsigned MarkW = 16;

  // Level-2 pair buffer: one word per stored row, two words per configured channel
  localparam int unsigned PairLevel = 2;
  localparam int unsigned PairSamples = GrainSamples >> PairLevel;
  localparam int unsigned PairDepth = 2 * MaxBeamChannels;
  localparam int unsigned PairAddrW = $clog2(PairDepth);
  localparam int unsigned PairSlot = PairSamples;
  localparam int unsigned PairRows = 4;

  // Configuration fields that place a client's data in external memory
  typedef struct packed {
    logic [3:0]          channels_log2;
    logic [3:0]          delay_log2;
    logic                plan_bank;
    logic [AxiAddrW-1:0] data_base;
    logic [AxiAddrW-1:0] beam_stride;
  } layout_t;

  typedef logic [GrainSamples-1:0][RowSampleW-1:0] samples_t;
  typedef logic [BeatDataW-1:0] beat_t;

  // One row of one item in a stage buffer
  typedef struct packed {
    samples_t sample;
    logic [CountW-1:0] count;
  } row_word_t;

  // The previous item of a stored level-2 row, which an odd item's stage buffer word carries in
  // the sample slots above its own
  typedef struct packed {
    logic [CountW-1:0] count;
    logic [PairSamples-1:0][RowSampleW-1:0] sample;
  } previous_t;

  function automatic previous_t row_previous(samples_t sample);
    previous_t previous;
    for (int unsigned index = 0; index < $bits(previous_t); index++) begin
      previous[index] = sample[PairSlot+index/RowSampleW][index%RowSampleW];
    end
    return previous;
  endfunction

  function automatic row_word_t with_previous(row_word_t word, previous_t previous);
    logic [$bits(samples_t)-1:0] flat;
    row_word_t result;
    flat = word.sample;
    flat[PairSlot*RowSampleW+:$bits(previous_t)] = previous;
    result.sample = flat;
    result.count = word.count;
    return result;
  endfunction

  // Bits of the even item in a level-2 beat: samples 0 and 1 of every row and its first count
  function automatic logic [BeatDataW-1:0] pair_even_mask();
    logic [BeatDataW-1:0] mask;
    mask = '0;
    for (int unsigned row = 0; row < PairRows; row++) begin
      mask[RowSampleW*(2*PairSamples*row)+:PairSamples*RowSampleW] = '1;
      mask[PairRows*2*PairSamples*RowSampleW+CountW*2*row+:CountW] = '1;
    end
    return mask;
  endfunction

  localparam logic [BeatDataW-1:0] PairEvenMask = pair_even_mask();

  // Spans of derived errors

  localparam int unsigned WidestItems = 256 / GrainSamples;

  // Grains after an item's own whose boxcar windows still reach one of its final rows
  function automatic logic [EventSpanW-1:0] window_span(logic [LevelW-1:0] level);
    return EventSpanW'((WidestItems << level) - 1);
  endfunction

  // Span of a changed row with one far stage after its own: D / n_s grains of history lags, then
  // the boxcar's windows
  function automatic logic [EventSpanW-1:0] reach_span(logic [LevelW-1:0] level,
                                                       logic [3:0] delay_log2);
    return (EventSpanW'(1) << (delay_log2 + 4'(level) - 4'd3)) + window_span(level);
  endfunction

  // Grains that the later stages' count rounding adds. The lags of the later stages sum to at
  // most D - 1 level samples, but each stage can take its count from one item later than its
  // samples, so m later stages reach (D - 1 + m (n_s - 1)) / n_s items, rounded down.
  function automatic logic [3:0] rounding_span(logic [LevelW-1:0] level, logic [StageW-1:0] later);
    logic [3:0] late_samples;
    logic [7:0] slack;
    late_samples = (4'd8 >> level) - 4'd1;
    slack = 8'(later) * 8'(late_samples) - 8'd1;
    return 4'(slack >> (2'd3 - level));
  endfunction

  // Span of an uncorrectable word that changes a row with `later` far stages after its own
  function automatic logic [EventSpanW-1:0] derived_span(
      logic [LevelW-1:0] level, logic [EventSpanW-1:0] reach, logic [StageW-1:0] later);
    return later == '0 ? window_span(level) : reach + EventSpanW'(rounding_span(level, later));
  endfunction

  // Items of one row in a far history beat, two at level 2
  function automatic logic [1:0] beat_items(logic [LevelW-1:0] level);
    return level == LevelW'(PairLevel) ? 2'd2 : 2'd1;
  endfunction

  // Fields that every merge of one item shares
  typedef struct packed {
    logic [BeamW-1:0]  beam;
    logic [LevelW-1:0] level;
    logic [GrainW-1:0] grain;
    logic [EpochW-1:0] epoch;
    logic [GrainW-1:0] prime_start;
    logic [MarkW-1:0]  barrier_mark;
  } item_context_t;

  // One merge of one subband, from the sequencer to the merge unit
  typedef struct packed {
    logic                   item;
    logic                   item_first;
    logic [BeamW-1:0]       beam;
    logic [MarkW-1:0]       barrier_mark;
    logic [LevelW-1:0]      level;
    logic [GrainW-1:0]      grain;
    logic [EpochW-1:0]      epoch;
    logic [GrainW-1:0]      prime_start;
    logic [RatioW-1:0]      ratio;
    logic [RowW-1:0]        low_row;
    logic [RowW-1:0]        max_row;
    logic [StageW-1:0]      later_stages;
    logic [EventSpanW-1:0]  reach;
    logic [RowW-1:0]        high_low_row;
    logic [RowW-1:0]        low_low_row;
    logic [BufferAddrW-1:0] high_base;
    logic [BufferAddrW-1:0] low_base;
    logic [BeatAddrW-1:0]   history_base;
    logic [DepthShiftW-1:0] depth_shift;
    logic                   shift;
    logic                   source;
    logic                   stage_first;
  } merge_t;

  // One row walked by the generator, in output order
  typedef struct packed {
    logic                   item;
    logic [LevelW-1:0]      level;
    logic                   input_wait;
    logic [RowW-1:0]        row;
    logic [BufferAddrW-1:0] high_addr;
    logic [BufferAddrW-1:0] low_addr;
    logic [RowW-1:0]        lag;
    logic [3:0]             position;
    logic                   segment_start;
    logic                   stage_first;
    logic                   source;
    logic                   shift;
    logic                   last;
  } row_step_t;

  // One segment of rows that share one history read
  typedef struct packed {
    logic                     item;
    logic [HistoryGroupW-1:0] group;
    logic [BeatAddrW-1:0]     history_base;
    logic [DepthShiftW-1:0]   depth_shift;
    logic [BackW-1:0]         oldest;
    logic [RunW-1:0]          beats;
  } segment_t;

  // The part of a segment that its load needs
  typedef struct packed {
    logic             item;
    logic [BackW-1:0] oldest;
    logic [RunW-1:0]  beats;
  } load_t;

  // One merged output row
  typedef struct packed {
    logic                   item;
    logic [RowW-1:0]        row;
    samples_t sample;
    logic [CountW-1:0]      count;
    logic [SaturationW-1:0] saturated;
    logic                   last;
  } row_result_t;

  // One history beat to write
  typedef struct packed {
    logic [BeamW-1:0]     beam;
    logic [LevelW-1:0]    level;
    logic [GrainW-1:0]    grain;
    logic [EpochW-1:0]    epoch;
    logic [BeatAddrW-1:0] beat_addr;
    logic [BeatDataW-1:0] data;
  } history_write_t;

  // History write target of one subband
  typedef struct packed {
    logic                   enable;
    logic [BeamW-1:0]       beam;
    logic [LevelW-1:0]      level;
    logic [GrainW-1:0]      grain;
    logic [EpochW-1:0]      epoch;
    logic [BeatAddrW-1:0]   base;
    logic [DepthShiftW-1:0] depth_shift;
  } history_target_t;

  // Where the rows of one merge go, in merge order
  typedef struct packed {
    history_target_t  target;
    logic             item;
    logic [BeamW-1:0] beam;
    logic             source;
    logic             bank;
    logic             final_stage;
    logic             last_subband;
  } route_t;

endpackage
