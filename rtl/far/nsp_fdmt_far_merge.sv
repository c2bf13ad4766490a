// Far merge pipeline

`include "nsp_assert.svh"

module nsp_fdmt_far_merge
  import nsp_pkg::*;
  import nsp_far_pkg::*;
#(
    parameter int unsigned RowDepth  = 512,
    parameter int unsigned ReadDepth = 256
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           merge_valid_i,
    output logic                           merge_ready_o,
    input  merge_t                         merge_i,
    input  logic         [      MarkW-1:0] written_i,
    input  logic         [      MarkW-1:0] answered_i,
    input  logic                           input_done_i,
    input  logic                           hold_i,
    output logic                           idle_o,
    output logic         [      BeamW-1:0] issue_beam_o,
    output logic         [     GrainW-1:0] issue_grain_o,
    output logic                           issue_item_o,
    output logic         [ EventSpanW-1:0] issue_span_o,
    // Stage buffer reads
    output logic                           ram_req_o,
    output logic                           ram_source_o,
    output logic                           arrive_source_o,
    output logic         [BufferAddrW-1:0] high_addr_o,
    output logic         [BufferAddrW-1:0] low_addr_o,
    input  logic                           ram_valid_i,
    input  row_word_t                      high_data_i,
    input  logic                           high_poison_i,
    input  row_word_t                      low_data_i,
    input  logic                           low_poison_i,
    // History reads
    output logic                           req_valid_o,
    input  logic                           req_ready_i,
    output mem_request_t                   req_o,
    input  logic                           read_valid_i,
    output logic                           read_ready_o,
    input  mem_read_t                      read_i,
    // Merged rows
    output logic                           out_valid_o,
    input  logic                           out_ready_i,
    output row_result_t                    out_o
);

  localparam int unsigned OutDepth = 16;
  localparam int unsigned SegmentDepth = 128;
  localparam int unsigned RowLevelW = $clog2(RowDepth + 1);
  localparam int unsigned SegmentLevelW = $clog2(SegmentDepth + 1);
  localparam int unsigned OutLevelW = $clog2(OutDepth + 1);
  localparam int unsigned SumW = RowSampleW + 1;
  // Stage buffer reads take the route's request register and the ECC RAM's three cycles
  localparam int unsigned RamLatency = 4;


  merge_t merge_q;
  logic merge_take;
  logic [2:0] walk_shift;
  logic [2:0] walk_floor_add;
  logic [3:0] walk_ceil_add;
  logic [3:0] rows_per_beat;
  logic walk_even_pair;
  item_context_t [1:0] context_q;
  logic [1:0][StageW-1:0] later_stages_q;
  logic [1:0][EventSpanW-1:0] reach_q;
  logic unused_merge_fields;

  // Leave the item's shared fields to the contexts
  assign unused_merge_fields = ^{merge_q.beam, merge_q.barrier_mark, merge_q.grain, merge_q.epoch,
                                 merge_q.prime_start, merge_q.later_stages, merge_q.reach};

  // Take the merge and decode its level once, off the segment path. A level-2 beat holds an even
  // item and the odd one after it, and the beat of the current item is never read, so the walk
  // counts level-2 items back in beats with one more shift and, at an even item, two samples more.
  assign walk_even_pair = beat_items(merge_i.level) == 2'd2 && !merge_i.grain[0];

  always_ff @(posedge clk_i) begin
    if (merge_take) begin
      merge_q <= merge_i;
      walk_shift <= 3'd3 - 3'(merge_i.level) + 3'(beat_items(merge_i.level) == 2'd2);
      walk_floor_add <= walk_even_pair ? 3'd2 : 3'd0;
      walk_ceil_add <= (4'd8 >> merge_i.level) - 4'd1 + (walk_even_pair ? 4'd2 : 4'd0);
      rows_per_beat <= merge_i.level == 2'd2 ? 4'd4 : merge_i.level == 2'd1 ? 4'd5 : 4'd3;
    end
  end

  // Keep the shared fields of the two items that can be in flight
  always_ff @(posedge clk_i) begin
    if (merge_take) begin
      context_q[merge_i.item].beam <= merge_i.beam;
      context_q[merge_i.item].level <= merge_i.level;
      context_q[merge_i.item].grain <= merge_i.grain;
      context_q[merge_i.item].epoch <= merge_i.epoch;
      context_q[merge_i.item].prime_start <= merge_i.prime_start;
      context_q[merge_i.item].barrier_mark <= merge_i.barrier_mark;
      later_stages_q[merge_i.item] <= merge_i.later_stages;
      reach_q[merge_i.item] <= merge_i.reach;
    end
  end

  // Row walk

  logic walk_q;
  logic [RowW-1:0] walk_row_q;
  logic walk_flush_q;
  logic walk_first_q;
  logic walk_issue;
  logic [RowLevelW-1:0] row_level;
  logic [SegmentLevelW-1:0] fetch_level;
  logic [SegmentLevelW-1:0] use_level;
  logic [1:0] walk_valid_q;
  logic [1:0][RowW-1:0] walk_rows_q;
  logic [1:0] walk_flushes_q;
  logic [1:0] walk_firsts_q;
  logic [1:0] walk_lasts_q;
  logic [ProductW-1:0] product_q;
  logic [RowW-1:0] high_row_q;
  logic [RowW-1:0] lag_q;

  assign walk_issue = walk_q
      && 32'(row_level) + 4 < RowDepth
      && 32'(fetch_level) + 4 < SegmentDepth
      && 32'(use_level) + 4 < SegmentDepth;

  // Take the next merge once the walk pipeline is empty
  assign merge_ready_o = !walk_q && walk_valid_q == '0;
  assign merge_take = merge_valid_i && merge_ready_o;

  // Walk rows low to max, then one flush token
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      walk_row_q <= '0;
      walk_flush_q <= 1'b0;
      walk_first_q <= 1'b0;
    end else if (merge_take) begin
      walk_q <= 1'b1;
      walk_row_q <= merge_i.low_row;
      walk_flush_q <= 1'b0;
      walk_first_q <= 1'b1;
    end else if (walk_issue) begin
      walk_first_q <= 1'b0;
      if (walk_flush_q) begin
        walk_q <= 1'b0;
      end else if (walk_row_q == merge_q.max_row) begin
        walk_flush_q <= 1'b1;
      end else begin
        walk_row_q <= walk_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= '0;
    end else begin
      walk_valid_q <= {walk_valid_q[0], walk_issue};
    end
  end

  // Multiply by the ratio, then split the row
  always_ff @(posedge clk_i) begin
    walk_rows_q[0] <= walk_row_q;
    walk_flushes_q[0] <= walk_flush_q;
    walk_firsts_q[0] <= walk_first_q;
    walk_lasts_q[0] <= walk_row_q == merge_q.max_row;
    product_q <= ProductW'(walk_row_q) * ProductW'(merge_q.ratio);
    walk_rows_q[1] <= walk_rows_q[0];
    walk_flushes_q[1] <= walk_flushes_q[0];
    walk_firsts_q[1] <= walk_firsts_q[0];
    walk_lasts_q[1] <= walk_lasts_q[0];
    high_row_q <= RowW'((product_q + ProductW'(1 << (RatioW - 1))) >> RatioW);
    lag_q <= walk_rows_q[0] - RowW'((product_q + ProductW'(1 << (RatioW - 1))) >> RatioW);
  end

  // Group rows into segments
  logic [BackW-1:0] lag_floor;
  logic [BackW-1:0] lag_ceil;
  logic [RowW-1:0] previous_high_q;
  logic [3:0] position_q;
  logic [3:0] position_d;
  logic [HistoryGroupW-1:0] group_q;
  logic [HistoryGroupW-1:0] group_d;
  logic high_step;
  logic group_change;
  logic new_segment;
  logic [BackW-1:0] segment_oldest_q;
  logic [BackW-1:0] segment_newest_q;
  logic [HistoryGroupW-1:0] segment_group_q;
  logic [BackW-1:0] first_newest;
  logic segment_push;
  segment_t segment;
  logic row_push;
  row_step_t step;
  logic walk_token;

  assign walk_token = walk_valid_q[1];

  // Count the beats back with one add and one shift
  assign lag_floor = (BackW'(lag_q) + BackW'(walk_floor_add)) >> walk_shift;
  assign lag_ceil = (BackW'(lag_q) + BackW'(walk_ceil_add)) >> walk_shift;
  assign first_newest = lag_floor == '0 ? BackW'(1) : lag_floor;

  assign high_step = !walk_firsts_q[1] && high_row_q != previous_high_q;

  always_comb begin
    position_d = position_q;
    group_d = group_q;
    if (walk_firsts_q[1]) begin
      position_d = '0;
      group_d = '0;
    end else if (high_step) begin
      if (position_q == rows_per_beat - 1'b1) begin
        position_d = '0;
        group_d = group_q + 1'b1;
      end else begin
        position_d = position_q + 1'b1;
      end
    end
  end

  assign group_change = high_step && position_q == rows_per_beat - 1'b1;
  assign new_segment = walk_firsts_q[1] || group_change
      || (lag_ceil != '0 && lag_ceil + 1'b1 - segment_newest_q > BackW'(RunBeats));

  // Close a segment before a new one opens and at the flush token
  assign segment_push = walk_token && (walk_flushes_q[1] || (new_segment && !walk_firsts_q[1]));
  assign row_push = walk_token && !walk_flushes_q[1];

  always_comb begin
    segment.item = merge_q.item;
    segment.group = segment_group_q;
    segment.history_base = merge_q.history_base;
    segment.depth_shift = merge_q.depth_shift;
    segment.oldest = segment_oldest_q;
    segment.beats = segment_oldest_q == '0 ? '0 : RunW'(segment_oldest_q - segment_newest_q + 1'b1);
  end

  always_ff @(posedge clk_i) begin
    if (walk_token && !walk_flushes_q[1]) begin
      previous_high_q <= high_row_q;
      position_q <= position_d;
      group_q <= group_d;
      if (new_segment) begin
        segment_group_q  <= group_d;
        segment_newest_q <= first_newest;
      end
      segment_oldest_q <= lag_ceil;
    end
  end

  assign step.item = merge_q.item;
  assign step.level = merge_q.level;
  assign step.input_wait = merge_q.item_first && walk_firsts_q[1];
  assign step.row = walk_rows_q[1];
  assign step.high_addr = merge_q.high_base + BufferAddrW'(high_row_q - merge_q.high_low_row);
  assign step.low_addr = merge_q.low_base + BufferAddrW'(lag_q - merge_q.low_low_row);
  assign step.lag = lag_q;
  assign step.position = position_d;
  assign step.segment_start = new_segment;
  assign step.stage_first = merge_q.stage_first && walk_firsts_q[1];
  assign step.source = merge_q.source;
  assign step.shift = merge_q.shift;
  assign step.last = walk_lasts_q[1];

  logic row_valid;
  logic row_pop;
  logic row_start_pop;
  row_step_t row_head;

  nsp_fifo_sync #(
      .Width($bits(row_step_t)),
      .Depth(RowDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (row_push),
      .in_ready_o (),
      .in_data_i  (step),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row_head),
      .level_o    (row_level)
  );

  logic fetch_valid;
  logic fetch_pop;
  segment_t fetch_head;

  nsp_fifo_sync #(
      .Width($bits(segment_t)),
      .Depth(SegmentDepth)
  ) u_fetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (segment_push),
      .in_ready_o (),
      .in_data_i  (segment),
      .out_valid_o(fetch_valid),
      .out_ready_i(fetch_pop),
      .out_data_o (fetch_head),
      .level_o    (fetch_level)
  );

  logic  use_valid;
  logic  use_pop;
  load_t segment_load;
  load_t use_head;

  assign segment_load.item   = segment.item;
  assign segment_load.oldest = segment.oldest;
  assign segment_load.beats  = segment.beats;

  nsp_fifo_sync #(
      .Width($bits(load_t)),
      .Depth(SegmentDepth)
  ) u_use (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (segment_push),
      .in_ready_o (),
      .in_data_i  (segment_load),
      .out_valid_o(use_valid),
      .out_ready_i(use_pop),
      .out_data_o (use_head),
      .level_o    (use_level)
  );

  // History reads and segment loads

  logic next_loaded;
  logic current_buffer;
  logic fetch_idle;
  logic [LoadBuffers-1:0][BackW-1:0] buffer_oldest;
  beat_t [LoadBuffers-1:0][RunBeats-1:0] buffer_beats;

  nsp_fdmt_far_fetch #(
      .ReadDepth(ReadDepth)
  ) u_history_reads (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .context_i      (context_q),
      .written_i      (written_i),
      .answered_i     (answered_i),
      .fetch_valid_i  (fetch_valid),
      .fetch_ready_o  (fetch_pop),
      .fetch_i        (fetch_head),
      .use_valid_i    (use_valid),
      .use_ready_o    (use_pop),
      .use_i          (use_head),
      .row_start_pop_i(row_start_pop),
      .next_loaded_o  (next_loaded),
      .current_o      (current_buffer),
      .oldest_o       (buffer_oldest),
      .sample_beats_o (buffer_beats),
      .idle_o         (fetch_idle),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o),
      .read_valid_i   (read_valid_i),
      .read_ready_o   (read_ready_o),
      .read_i         (read_i)
  );

  // Row issue

  logic [OutLevelW-1:0] out_level;
  logic [3:0] pending_q;
  logic [BackW-1:0] floor_back;
  logic [2:0] offset;
  logic [RunIndexW-1:0] older_index;
  logic [RunIndexW-1:0] newer_index;
  logic row_buffer;
  logic [BackW-1:0] load_oldest;
  logic drained_q;
  logic [2:0] item_shift;
  logic [3:0] item_samples;
  logic [8:0] count_base;
  logic issue_paired;
  logic issue_odd;
  logic [BackW-1:0] newer_back;
  logic [BackW-1:0] older_back;
  logic newer_second;
  logic [4:0] row_words;

  // Decode the level of the row at the head
  always_comb begin
    unique case (row_head.level)
      2'd1: begin
        item_shift   = 3'd2;
        item_samples = 4'd4;
        count_base   = 9'd320;
      end
      2'd2: begin
        item_shift   = 3'd1;
        item_samples = 4'd2;
        count_base   = 9'd256;
      end
      default: begin
        item_shift   = 3'd3;
        item_samples = 4'd8;
        count_base   = 9'd384;
      end
    endcase
  end

  // Hold the first row of a stage until every row of the stage before it is in the stage buffer.
  // The first row of an item waits only for the item's input, because the item before it writes
  // no stage buffer in its final stage and has issued every read of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else begin
      drained_q <= pending_q == '0 && !out_valid_o && !row_pop;
    end
  end

  assign row_start_pop = row_pop && row_head.segment_start;
  assign row_pop = row_valid && !hold_i && (!row_head.segment_start || next_loaded)
      && (row_head.input_wait ? input_done_i : !row_head.stage_first || drained_q)
      && 32'(out_level) + 32'(pending_q) + 1 < OutDepth;

  // Read the segment's buffer, which is the next one on a segment's first row
  assign row_buffer = row_head.segment_start ? !current_buffer : current_buffer;
  assign load_oldest = buffer_oldest[row_buffer];

  assign floor_back = BackW'(row_head.lag) >> item_shift;
  assign offset = 3'(row_head.lag) & 3'(item_samples - 1'b1);

  // Find the beats of the two items that the window reads, and for a pair which item of its beat
  assign issue_paired = beat_items(row_head.level) == 2'd2;
  assign issue_odd = context_q[row_head.item].grain[0];
  assign newer_back = issue_paired ? (floor_back + BackW'(!issue_odd)) >> 1 : floor_back;
  assign older_back = issue_paired ? (floor_back + 1'b1 + BackW'(!issue_odd)) >> 1
      : floor_back + 1'b1;
  assign older_index = RunIndexW'(load_oldest - older_back);
  assign newer_index = RunIndexW'(load_oldest - newer_back);
  assign newer_second = issue_paired && (issue_odd ^ floor_back[0]);
  assign row_words = 5'(row_head.position) * 5'(item_samples) * (issue_paired ? 5'd2 : 5'd1);

  typedef struct packed {
    logic                 item;
    logic [3:0]           samples;
    logic [RowW-1:0]      row;
    logic                 last;
    logic                 buffer;
    logic [3:0]           position;
    logic [8:0]           count_base;
    logic [RunIndexW-1:0] older_index;
    logic [RunIndexW-1:0] newer_index;
    logic [4:0]           newer_word;
    logic [4:0]           older_word;
    logic [3:0]           newer_count_slot;
    logic [3:0]           older_count_slot;
    samples_t             older;
    samples_t             newer;
    logic                 newer_current;
    logic                 newer_previous;
    logic                 older_previous;
    logic [2:0]           offset;
    logic [CountW-1:0]    reached;
    logic [CountW-1:0]    newer_count;
    logic [CountW-1:0]    count;
    logic                 shift;
    logic                 source;
    logic [StageW-1:0]    later;
  } issue_t;

  issue_t [RamLatency:1] issue_q;
  logic [RamLatency:1] issue_valid_q;
  issue_t picked;
  issue_t counted;
  logic [StageW-1:0] later_q;
  logic [StageW-1:0] row_later;

  // Count the far stages after the row's own, from the item's first row on
  assign row_later = !row_head.stage_first ? later_q
      : row_head.input_wait ? later_stages_q[row_head.item] : later_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      later_q <= '0;
    end else if (row_pop) begin
      later_q <= row_later;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= {issue_valid_q[RamLatency-1:1], row_pop};
    end
  end

  // Pick the row's words out of its beats a cycle after the issue. The beat indices fan out to
  // every bit of both load buffers, so they leave from flops. The fetch frees a buffer no earlier
  // than the first row of the next segment and refills it a cycle later still, so the buffer
  // that the last row of a segment reads is intact in the cycle after that row issues.
  always_comb begin
    beat_t older_beat;
    beat_t newer_beat;
    logic [CountW-1:0] older_count;

    picked = issue_q[1];
    older_beat = buffer_beats[issue_q[1].buffer][issue_q[1].older_index];
    newer_beat = buffer_beats[issue_q[1].buffer][issue_q[1].newer_index];
    picked.older = '0;
    picked.newer = '0;
    for (int unsigned k = 0; k < GrainSamples; k++) begin
      for (int unsigned word = 0; word < BeatWords; word++) begin
        if (k < 32'(issue_q[1].samples) && 32'(issue_q[1].older_word) + k == word) begin
          picked.older[k] = older_beat[RowSampleW*word+:RowSampleW];
        end
        if (k < 32'(issue_q[1].samples) && 32'(issue_q[1].newer_word) + k == word) begin
          picked.newer[k] = newer_beat[RowSampleW*word+:RowSampleW];
        end
      end
    end
    older_count = '0;
    picked.newer_count = '0;
    for (int unsigned slot = 0; slot < MaxRowsPerBeat; slot++) begin
      if (32'(issue_q[1].older_count_slot) == slot) begin
        older_count = older_beat[32'(issue_q[1].count_base)+CountW*slot+:CountW];
      end
      if (32'(issue_q[1].newer_count_slot) == slot) begin
        picked.newer_count = newer_beat[32'(issue_q[1].count_base)+CountW*slot+:CountW];
      end
    end

    // Count the older item only when the window reaches into it. An older item from the stage
    // buffer word is compared at the merge.
    picked.reached = (issue_q[1].offset != '0 && !issue_q[1].older_previous) ? older_count : '0;
  end

  // Take the larger count of the two items that the window reads, a stage after the pick. The
  // newer item is compared at the merge when it is the current item, whose count arrives with
  // its read.
  always_comb begin
    counted = issue_q[2];
    if (issue_q[2].newer_current || issue_q[2].newer_previous
        || issue_q[2].newer_count < issue_q[2].reached) begin
      counted.count = issue_q[2].reached;
    end else begin
      counted.count = issue_q[2].newer_count;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_q[1] <= '0;
    issue_q[1].item <= row_head.item;
    issue_q[1].samples <= item_samples;
    issue_q[1].row <= row_head.row;
    issue_q[1].last <= row_head.last;
    issue_q[1].buffer <= row_buffer;
    issue_q[1].position <= row_head.position;
    issue_q[1].count_base <= count_base;
    issue_q[1].older_index <= older_index;
    issue_q[1].newer_index <= newer_index;
    issue_q[1].newer_word <= row_words + (newer_second ? 5'(item_samples) : 5'd0);
    issue_q[1].older_word <= row_words + (issue_paired && !newer_second ? 5'(item_samples) : 5'd0);
    issue_q[1].newer_count_slot <= issue_paired ? {row_head.position[2:0], newer_second}
        : row_head.position;
    issue_q[1].older_count_slot <= issue_paired ? {row_head.position[2:0], !newer_second}
        : row_head.position;
    issue_q[1].newer_current <= floor_back == '0;
    issue_q[1].newer_previous <= issue_paired && issue_odd && floor_back == BackW'(1);
    issue_q[1].older_previous <= issue_paired && issue_odd && floor_back == '0;
    issue_q[1].offset <= offset;
    issue_q[1].shift <= row_head.shift;
    issue_q[1].source <= row_head.source;
    issue_q[1].later <= row_later;
    issue_q[2] <= picked;
    issue_q[3] <= counted;
    for (int unsigned stage = 4; stage <= RamLatency; stage++) begin
      issue_q[stage] <= issue_q[stage-1];
    end
  end

  assign ram_req_o = row_pop;
  assign ram_source_o = row_head.source;
  assign high_addr_o = row_head.high_addr;
  assign low_addr_o = row_head.low_addr;

  // Add, shift and saturate

  samples_t high_current;
  samples_t low_current;
  logic [CountW-1:0] high_count;
  logic [CountW-1:0] low_count;
  samples_t newer_window;
  samples_t high_window;
  logic [GrainSamples-1:0][SumW-1:0] sum_q;
  logic [CountW-1:0] count_q;
  logic [RowW-1:0] sum_row_q;
  logic sum_last_q;
  logic sum_shift_q;
  logic sum_valid_q;
  logic sum_item_q;
  issue_t arrived;

  assign arrived = issue_q[RamLatency];

  // Leave the pick's and the compare's fields to their stages
  logic unused_arrived_fields;

  assign unused_arrived_fields = ^{arrived.buffer, arrived.position, arrived.count_base,
                                   arrived.older_index, arrived.newer_index, arrived.reached,
                                   arrived.newer_count, arrived.newer_word, arrived.older_word,
                                   arrived.newer_count_slot, arrived.older_count_slot,
                                   arrived.later};
  assign arrive_source_o = arrived.source;

  // Name the item whose read arrives, for its stage buffer error events
  logic [EventSpanW-1:0] arrived_span_q;

  always_ff @(posedge clk_i) begin
    arrived_span_q <= derived_span(
        context_q[issue_q[RamLatency-1].item].level,
        reach_q[issue_q[RamLatency-1].item],
        issue_q[RamLatency-1].later
    );
  end

  assign issue_beam_o = context_q[arrived.item].beam;
  assign issue_grain_o = context_q[arrived.item].grain;
  assign issue_item_o = arrived.item;
  assign issue_span_o = arrived_span_q;
  assign high_current = high_poison_i ? '0 : high_data_i.sample;
  assign high_count = high_poison_i ? '0 : high_data_i.count;
  assign low_current = low_poison_i ? '0 : low_data_i.sample;
  assign low_count = low_poison_i ? '0 : low_data_i.count;

  // Take the previous item of an odd level-2 item from the high half's stage buffer word
  previous_t high_previous;
  samples_t previous_samples;
  samples_t older_window;
  logic [CountW-1:0] newer_arrival_count;
  logic [CountW-1:0] older_arrival_count;
  logic [CountW-1:0] high_window_count;

  assign high_previous = high_poison_i ? '0 : row_previous(high_data_i.sample);

  always_comb begin
    previous_samples = '0;
    previous_samples[PairSamples-1:0] = high_previous.sample;
  end

  assign newer_window = arrived.newer_current ? high_current
      : arrived.newer_previous ? previous_samples : arrived.newer;
  assign older_window = arrived.older_previous ? previous_samples : arrived.older;

  // Take the larger count of the two items at the merge when either comes from the stage buffer
  assign newer_arrival_count = arrived.newer_previous ? high_previous.count : high_count;
  assign older_arrival_count = !arrived.older_previous ? arrived.count
      : arrived.offset != '0 ? high_previous.count : '0;
  always_comb begin
    high_window_count = arrived.count;
    if (arrived.newer_current || arrived.newer_previous) begin
      high_window_count = newer_arrival_count > older_arrival_count ? newer_arrival_count
          : older_arrival_count;
    end
  end

  // Read the high half at t minus the lag
  always_comb begin
    high_window = '0;
    for (int unsigned t = 0; t < GrainSamples; t++) begin
      for (int unsigned b = 0; b < GrainSamples; b++) begin
        if (32'(arrived.offset) == b && t < 32'(arrived.samples)) begin
          if (t < b) begin
            high_window[t] = older_window[(32'(arrived.samples)-b+t)%GrainSamples];
          end else begin
            high_window[t] = newer_window[(t-b)%GrainSamples];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= issue_valid_q[RamLatency];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < GrainSamples; t++) begin
      sum_q[t] <= t < 32'(arrived.samples) ?
          SumW'($signed(low_current[t])) + SumW'($signed(high_window[t])) : '0;
    end
    count_q <= low_count + high_window_count;
    sum_item_q <= arrived.item;
    sum_row_q <= arrived.row;
    sum_last_q <= arrived.last;
    sum_shift_q <= arrived.shift;
  end

  localparam logic signed [SumW-1:0] SampleMax = SumW'(32767);
  localparam logic signed [SumW-1:0] SampleMin = -SumW'(32768);

  row_result_t result;
  logic signed [SumW-1:0] shifted;

  always_comb begin
    result.item = sum_item_q;
    result.row = sum_row_q;
    result.count = count_q;
    result.last = sum_last_q;
    result.sample = '0;
    result.saturated = '0;
    for (int unsigned t = 0; t < GrainSamples; t++) begin
      shifted = $signed(sum_q[t]);
      if (sum_shift_q) begin
        shifted = $signed(sum_q[t]) >>> 1;
        shifted = shifted + $signed({{(SumW - 1) {1'b0}}, sum_q[t][0] & sum_q[t][1]});
      end
      if (shifted > SampleMax) begin
        result.sample[t] = 16'h7fff;
        result.saturated = result.saturated + 1'b1;
      end else if (shifted < SampleMin) begin
        result.sample[t] = 16'h8000;
        result.saturated = result.saturated + 1'b1;
      end else begin
        result.sample[t] = RowSampleW'(shifted);
      end
    end
  end

  nsp_fifo_sync #(
      .Width($bits(row_result_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (sum_valid_q),
      .in_ready_o (),
      .in_data_i  (result),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .level_o    (out_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + 4'(row_pop) - 4'(sum_valid_q);
    end
  end

  assign idle_o = !walk_q && walk_valid_q == '0 && !row_valid && !fetch_valid && !use_valid
      && fetch_idle && pending_q == '0 && !out_valid_o;

`ifndef SYNTHESIS
  // Count the merges of each item in flight, so that an item's context is never replaced while
  // it is in use
  logic [1:0][PlanIndexW-1:0] merges_in_flight_q;
  logic result_last;

  assign result_last = out_valid_o && out_ready_i && out_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merges_in_flight_q <= '0;
    end else begin
      for (int unsigned item = 0; item < 2; item++) begin
        merges_in_flight_q[item] <= merges_in_flight_q[item]
            + PlanIndexW'(merge_take && merge_i.item == 1'(item))
            - PlanIndexW'(result_last && out_o.item == 1'(item));
      end
    end
  end

  `NSP_ASSERT(ContextFreeAtItemStart,
              merge_take && merge_i.item_first |-> merges_in_flight_q[merge_i.item] == '0)
`endif

  `NSP_ASSERT(RowsNeverOverflow, row_push |-> 32'(row_level) < RowDepth)
  `NSP_ASSERT(SegmentsNeverOverflow, segment_push |-> 32'(fetch_level) < SegmentDepth)
  `NSP_ASSERT(OutNeverOverflow, sum_valid_q |-> 32'(out_level) < OutDepth)
  `NSP_ASSERT(WalkWithinRows, walk_issue && !walk_flush_q |-> walk_row_q >= merge_q.low_row)
  `NSP_ASSERT(SegmentLoadedBeforeRow, row_pop && row_head.segment_start |-> next_loaded)
  `NSP_ASSERT(RamInStep, ram_valid_i == issue_valid_q[RamLatency])
  `NSP_ASSERT(LaterStageLeft,
              row_pop && row_head.stage_first && !row_head.input_wait |-> later_q != '0)
  `NSP_ASSERT(ContextKeptInFlight,
              merge_take && !merge_i.item_first |-> merge_i.item == merge_q.item)


  // Shift on and off, and saturation
  `NSP_COVER(CoverShiftOn, sum_valid_q && sum_shift_q)
  `NSP_COVER(CoverShiftOff, sum_valid_q && !sum_shift_q)
  `NSP_COVER(CoverSaturation, sum_valid_q && result.saturated != '0)

endmodule
