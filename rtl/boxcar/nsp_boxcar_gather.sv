// Boxcar row gather

`include "nsp_assert.svh"

module nsp_boxcar_gather
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Items in stream order
    input  logic  item_valid_i,
    output logic  item_ready_o,
    input  item_t item_i,

    // Row beats, of which the header and subband fields are zero
    input  logic      row_valid_i,
    output logic      row_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_beat_t row_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Buffered history beats per kind
    input  logic [NumKinds-1:0]                beat_valid_i,
    output logic [NumKinds-1:0]                beat_pop_o,
    input  logic [NumKinds-1:0][BeatDataW-1:0] beat_data_i,
    input  logic [NumKinds-1:0]                beat_poison_i,

    // Record reads
    input  logic                           rows_room_i,
    output logic                           record_valid_o,
    input  logic                           record_ready_i,
    output logic         [RecordAddrW-1:0] record_addr_o,
    output item_header_t                   record_header_o,
    input  logic                           record_valid_i,
    input  record_t                        record_i,
    input  logic                           record_poison_i,

    // Row contexts and item markers, one a cycle
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output logic         out_marker_o,
    output item_t        out_item_o,
    output row_context_t out_row_o
);

  localparam int unsigned PendingDepth = 4;
  localparam int unsigned PendingLevelW = $clog2(PendingDepth + 1);
  localparam int unsigned PendingW = RowW + GrainSamples * RowSampleW + CountW + 1;
  localparam int unsigned RecordEntryW = $bits(record_t) + 1;

  item_t item_q;
  logic active_q;
  logic marker_pending_q;
  logic [OffsetW-1:0] issue_index_q;
  logic issue_done_q;
  logic [OffsetW-1:0] row_index_q;
  logic [3:0] tail_entry_q;
  logic [3:0] ring_entry_q;
  logic [1:0] reads_q;

  logic [LevelW-1:0] level;
  logic [3:0] samples_per_item;
  logic [3:0] tail_entries;
  logic [GrainW-1:0] elapsed;
  logic prime_item;
  logic take_item;
  logic issue;
  logic take_row;
  logic row_ready_all;
  logic last_row;
  logic issue_last;
  logic tail_group_end;
  logic ring_group_end;
  logic [NumKinds-1:0] kind_used;
  logic beats_ready;
  row_context_t context_d;

  assign level = item_q.header.level;
  assign samples_per_item = level_samples(level);
  assign tail_entries = level_tail_entries(level);
  assign elapsed = item_q.elapsed;
  assign prime_item = elapsed == '0;
  assign last_row = row_index_q == item_q.block.rows - OffsetW'(1);
  assign issue_last = issue_index_q == item_q.block.rows - OffsetW'(1);

  // Take a new item when the last one is done and its final row has left the output register,
  // because the output's item comes from item_q
  logic out_valid_q;
  logic out_load;
  assign out_load = !out_valid_q || out_ready_i;
  assign item_ready_o = !active_q && !marker_pending_q && out_load;
  assign take_item = item_valid_i && item_ready_o;

  // Issue record reads in row order, with room for their answers
  logic [PendingLevelW-1:0] pending_level;
  logic pending_room;
  assign pending_room = 32'(pending_level) + 32'(reads_q) < PendingDepth;
  assign record_valid_o = active_q && !issue_done_q && row_valid_i && rows_room_i && pending_room;
  assign record_addr_o = item_q.record_base + RecordAddrW'(issue_index_q);
  assign record_header_o = item_q.header;
  assign issue = record_valid_o && record_ready_i;
  assign row_ready_o = issue;

  // Hold the row beats and their records until the history beats are there
  logic pending_valid;
  logic [PendingW-1:0] pending;
  logic [RowW-1:0] pending_row;
  logic [GrainSamples-1:0][RowSampleW-1:0] pending_samples;
  logic [CountW-1:0] pending_count;
  logic pending_last;
  logic stored_valid;
  logic [RecordEntryW-1:0] stored_entry;
  record_t stored;
  logic stored_poison;

  nsp_fifo_sync #(
      .Width(PendingW),
      .Depth(PendingDepth)
  ) u_rows (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue),
      .in_ready_o(),
      .in_data_i({row_i.row, row_i.sample, row_i.count, row_i.last}),
      .out_valid_o(pending_valid),
      .out_ready_i(take_row),
      .out_data_o(pending),
      .level_o(pending_level)
  );

  nsp_fifo_sync #(
      .Width(RecordEntryW),
      .Depth(PendingDepth)
  ) u_records (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(record_valid_i),
      .in_ready_o(),
      .in_data_i({record_poison_i, record_i}),
      .out_valid_o(stored_valid),
      .out_ready_i(take_row),
      .out_data_o(stored_entry),
      .level_o()
  );

  assign {pending_row, pending_samples, pending_count, pending_last} = pending;
  assign {stored_poison, stored} = stored_entry;

  // Wait for the marker, the record and every history beat of the row
  always_comb begin
    for (int unsigned kind = 0; kind < TailKinds; kind++) begin
      kind_used[kind] = 3'(kind) < level_tail_kinds(level);
    end
    for (int unsigned lane = 0; lane < RingKinds; lane++) begin
      kind_used[TailKinds+lane] = 3'(lane) < level_ring_kinds(level);
    end
  end
  assign beats_ready = (kind_used & ~beat_valid_i) == '0;
  assign row_ready_all = active_q && !marker_pending_q && pending_valid && stored_valid &&
      beats_ready;
  assign take_row = row_ready_all && out_load;

  assign tail_group_end = (tail_entry_q == tail_entries - 4'd1) || last_row;
  assign ring_group_end = (ring_entry_q == 4'(RingEntries - 1)) || last_row;

  always_comb begin
    beat_pop_o = '0;
    if (take_row) begin
      for (int unsigned kind = 0; kind < TailKinds; kind++) begin
        beat_pop_o[kind] = kind_used[kind] && tail_group_end;
      end
      for (int unsigned lane = 0; lane < RingKinds; lane++) begin
        beat_pop_o[TailKinds+lane] = kind_used[TailKinds+lane] && ring_group_end;
      end
    end
  end

  // Track the item, the issue position and the entry positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      marker_pending_q <= 1'b0;
      issue_index_q <= '0;
      issue_done_q <= 1'b0;
      row_index_q <= '0;
      tail_entry_q <= '0;
      ring_entry_q <= '0;
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + 2'(issue) - 2'(record_valid_i);
      if (take_item) begin
        marker_pending_q <= 1'b1;
        active_q <= !item_i.header_only;
        issue_index_q <= '0;
        issue_done_q <= item_i.header_only;
        row_index_q <= '0;
        tail_entry_q <= '0;
        ring_entry_q <= '0;
      end
      if (marker_pending_q && out_load) begin
        marker_pending_q <= 1'b0;
      end
      if (issue) begin
        issue_index_q <= issue_index_q + OffsetW'(1);
        if (issue_last) begin
          issue_done_q <= 1'b1;
        end
      end
      if (take_row) begin
        row_index_q  <= row_index_q + OffsetW'(1);
        tail_entry_q <= tail_group_end ? '0 : tail_entry_q + 4'd1;
        ring_entry_q <= ring_group_end ? '0 : ring_entry_q + 4'd1;
        if (last_row) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_item) begin
      item_q <= item_i;
    end
  end

  // Cut every tail entry of a beat at its level
  function automatic tail_entry_t tail_slice(logic [BeatDataW-1:0] beat, int unsigned at,
                                             int unsigned entry);
    tail_entry_t value;
    int unsigned base;
    int unsigned samples;
    value = '0;
    samples = GrainSamples >> at;
    base = entry * tail_entry_bits(at);
    for (int unsigned k = 0; k < GrainSamples; k++) begin
      if (k < samples) begin
        value.samples[k] = beat[base+RowSampleW*k+:RowSampleW];
      end
    end
    value.count = beat[base+RowSampleW*samples+:CountW];
    return value;
  endfunction

  // Pick the row's tail entry of every kind and its ring entry of every lane. The positions are
  // decoded from the level and entry counters, so each pick is a narrow mux over fixed slices.
  tail_entry_t [TailKinds-1:0] tail_pick;
  ring_entry_t [RingKinds-1:0] ring_pick;

  always_comb begin
    for (int unsigned kind = 0; kind < TailKinds; kind++) begin
      tail_pick[kind] = '0;
      for (int unsigned at = 0; at < NumLevels; at++) begin
        for (int unsigned entry = 0; entry < 32'(level_tail_entries(LevelW'(at))); entry++) begin
          if (level == LevelW'(at) && tail_entry_q == 4'(entry)) begin
            tail_pick[kind] = tail_slice(beat_data_i[kind], at, entry);
          end
        end
      end
    end
    for (int unsigned ring = 0; ring < RingKinds; ring++) begin
      ring_pick[ring] = '0;
      for (int unsigned entry = 0; entry < RingEntries; entry++) begin
        if (ring_entry_q == 4'(entry)) begin
          ring_pick[ring] = beat_data_i[TailKinds+ring][RingEntryW*entry+:RingEntryW];
        end
      end
    end
  end

  // Assemble the row context
  always_comb begin
    record_t record;
    logic old;
    logic lost;
    int unsigned lane;
    context_d = '0;
    record = stored;

    // Place the current item
    for (int unsigned k = 0; k < GrainSamples; k++) begin
      context_d.current.samples[k] = (4'(k) < samples_per_item) ? pending_samples[k] : '0;
    end
    context_d.current.count = pending_count;

    // Take the record, restart on poison, seed at the prime start
    if (prime_item) begin
      record.sum = '0;
      record.count = '0;
      record.previous = '0;
      record.lagged = '0;
      record.restart = NoRestart;
      context_d.seed = item_q.header.state == BeamPrime || stored_poison;
    end else if (stored_poison) begin
      record.sum = '0;
      record.count = '0;
      record.previous = '0;
      record.lagged = '0;
      record.restart = '0;
      context_d.restart = 1'b1;
      context_d.seed = 1'b1;
    end
    if (context_d.seed) begin
      record.mean = MeanW'({{(MeanW - 16) {item_q.mean_seed[15]}}, item_q.mean_seed});
      record.variance = item_q.variance_seed;
    end
    context_d.record  = record;

    // Take the previous item from the record
    context_d.tail[0] = record.previous;

    // Take tail entries by lag, zero before the prime start
    for (int unsigned kind = 0; kind < TailKinds; kind++) begin
      lane = tail_kind_lane(kind);
      old  = GrainW'(1 << lane) > elapsed;
      if (kind_used[kind] && !old) begin
        context_d.tail[lane] = beat_poison_i[kind] ? '0 : tail_pick[kind];
        context_d.tail_poisoned[lane] = beat_poison_i[kind];
      end
    end

    // Take the ring entries, zero before the prime start and before a restart grain. The entry
    // just before the restart grain is the base of the restarted prefix, so it reads as zero.
    for (int unsigned ring = 0; ring < RingKinds; ring++) begin
      old = elapsed < GrainW'(4 << ring);
      lost = !prime_item && !stored_poison && stored.restart != NoRestart &&
          9'(stored.restart) + 9'd1 < 9'(4 << ring);
      if (kind_used[TailKinds+ring] && !old && !lost) begin
        context_d.ring[ring] = beat_poison_i[TailKinds+ring] ? '0 : ring_pick[ring];
        context_d.ring_poisoned[ring] = beat_poison_i[TailKinds+ring];
      end
    end

    context_d.row   = pending_row;
    context_d.index = row_index_q;
    context_d.last  = last_row;
  end

  // Register the row context and the marker
  logic out_marker_q;
  row_context_t out_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_marker_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= marker_pending_q || row_ready_all;
      out_marker_q <= marker_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_row) begin
      out_row_q <= context_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_marker_o = out_marker_q;
  assign out_item_o = item_q;
  assign out_row_o = out_row_q;

  `NSP_ASSERT(RowMatchesItem, take_row |-> pending_last == last_row)
  `NSP_ASSERT(IssueMatchesItem, issue |-> row_i.last == issue_last)
  `NSP_ASSERT(RowsAscend, take_row |-> pending_row == item_q.first_row + RowW'(row_index_q))
  `NSP_ASSERT(NoHeaderInItem, issue |-> !row_i.is_header)
  `NSP_ASSERT(RecordsFollowRows, stored_valid |-> pending_valid)
  `NSP_ASSERT(PendingRoom, issue |-> pending_level < PendingLevelW'(PendingDepth))
  `NSP_ASSERT(OutputStable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_row_o)
                            && $stable(out_item_o) && $stable(out_marker_o))
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
