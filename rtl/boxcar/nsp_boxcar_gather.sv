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

    // Row contexts and item markers, one a cycle
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output logic         out_marker_o,
    output item_t        out_item_o,
    output row_context_t out_row_o
);

  localparam int unsigned Banks = 2;

  typedef logic [MaxSlots-1:0][BeatDataW-1:0] bank_t;

  item_t item_q;
  logic active_q;
  logic marker_pending_q;
  logic [OffsetW-1:0] row_index_q;
  logic [3:0] tail_row_q;
  logic [4:0] count_row_q;
  logic [1:0] record_row_q;
  logic [2:0] ring_row_q;

  // Group banks of the tails and the counts
  bank_t tail_bank_q[Banks];
  bank_t count_bank_q[Banks];
  logic [Banks-1:0][MaxSlots-1:0] tail_poison_q;
  logic [Banks-1:0][MaxSlots-1:0] count_poison_q;
  logic [Banks-1:0] tail_full_q;
  logic [Banks-1:0] count_full_q;
  logic tail_load_bank_q;
  logic tail_use_bank_q;
  logic count_load_bank_q;
  logic count_use_bank_q;
  logic [4:0] tail_slot_q;
  logic [4:0] count_slot_q;
  logic [OffsetW-1:0] tail_groups_left_q;
  logic [OffsetW-1:0] count_groups_left_q;

  logic [LevelW-1:0] level;
  logic [3:0] samples_per_item;
  logic [4:0] slots;
  logic [3:0] rows_per_beat;
  logic [GrainW-1:0] elapsed;
  logic prime_item;
  logic take_item;
  logic take_row;
  logic row_ready_all;
  logic last_row;
  logic tail_load;
  logic count_load;
  logic [3:0] tail_index;
  logic [3:0] count_index;
  logic tail_group_end;
  logic count_group_end;
  row_context_t context_d;

  assign level = item_q.header.level;
  assign samples_per_item = level_samples(level);
  assign slots = level_slots(level);
  assign rows_per_beat = level_rows(level);
  assign elapsed = item_q.elapsed;
  assign prime_item = elapsed == '0;
  assign last_row = row_index_q == item_q.block.rows - OffsetW'(1);

  // Take a new item when the last one is done
  assign item_ready_o = !active_q && !marker_pending_q;
  assign take_item = item_valid_i && item_ready_o;

  // Count the groups each bank loader still has to fetch
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [OffsetW-1:0] groups(item_t item, logic counts);
    logic [OffsetW-1:0] beats;
    beats = counts ? item.block.count_beats : item.block.tail_beats;
    return beats >> (2 + item.header.level);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Store each loaded beat by its distance back from the item, which undoes the slot rotation
  assign tail_index = 4'((item_q.header.grain - GrainW'(1) - GrainW'(tail_slot_q)) & GrainW'(slots - 5'd1));
  assign count_index = 4'((item_q.header.grain - GrainW'(1) - GrainW'(count_slot_q)) & GrainW'(slots - 5'd1));
  assign tail_load = active_q && tail_groups_left_q != '0 && !tail_full_q[tail_load_bank_q] &&
      beat_valid_i[KindTail];
  assign count_load = active_q && count_groups_left_q != '0 && !count_full_q[count_load_bank_q] &&
      beat_valid_i[KindCount];

  // Wait for every part of the row
  assign row_ready_all = active_q && !marker_pending_q && row_valid_i &&
      beat_valid_i[KindRecord] && beat_valid_i[KindRing0] && beat_valid_i[KindRing1] &&
      beat_valid_i[KindRing2] && tail_full_q[tail_use_bank_q] &&
      (level == '0 || count_full_q[count_use_bank_q]);
  assign take_row = row_ready_all && out_ready_i;
  assign row_ready_o = take_row;

  assign tail_group_end = (tail_row_q == rows_per_beat - 4'd1) || last_row;
  assign count_group_end = (count_row_q == 5'(CountRows - 1)) || last_row;

  always_comb begin
    beat_pop_o = '0;
    beat_pop_o[KindTail] = tail_load;
    beat_pop_o[KindCount] = count_load;
    if (take_row) begin
      beat_pop_o[KindRecord] = (record_row_q == 2'(RecordRows - 1)) || last_row;
      for (int unsigned lane = 0; lane < WideWidths; lane++) begin
        beat_pop_o[32'(KindRing0)+lane] = (ring_row_q == 3'(RingRows - 1)) || last_row;
      end
    end
  end

  // Track the item, the row and the group positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      marker_pending_q <= 1'b0;
      row_index_q <= '0;
      tail_row_q <= '0;
      count_row_q <= '0;
      record_row_q <= '0;
      ring_row_q <= '0;
      tail_full_q <= '0;
      count_full_q <= '0;
      tail_load_bank_q <= 1'b0;
      tail_use_bank_q <= 1'b0;
      count_load_bank_q <= 1'b0;
      count_use_bank_q <= 1'b0;
      tail_slot_q <= '0;
      count_slot_q <= '0;
      tail_groups_left_q <= '0;
      count_groups_left_q <= '0;
    end else begin
      if (take_item) begin
        marker_pending_q <= 1'b1;
        active_q <= !item_i.header_only;
        row_index_q <= '0;
        tail_row_q <= '0;
        count_row_q <= '0;
        record_row_q <= '0;
        ring_row_q <= '0;
        tail_groups_left_q <= item_i.header_only ? '0 : groups(item_i, 1'b0);
        count_groups_left_q <= item_i.header_only ? '0 : groups(item_i, 1'b1);
        tail_slot_q <= '0;
        count_slot_q <= '0;
      end
      if (marker_pending_q && out_ready_i) begin
        marker_pending_q <= 1'b0;
      end

      // Load the banks one beat a cycle
      if (tail_load) begin
        if (tail_slot_q == slots - 5'd1) begin
          tail_slot_q <= '0;
          tail_full_q[tail_load_bank_q] <= 1'b1;
          tail_load_bank_q <= !tail_load_bank_q;
          tail_groups_left_q <= tail_groups_left_q - OffsetW'(1);
        end else begin
          tail_slot_q <= tail_slot_q + 5'd1;
        end
      end
      if (count_load) begin
        if (count_slot_q == slots - 5'd1) begin
          count_slot_q <= '0;
          count_full_q[count_load_bank_q] <= 1'b1;
          count_load_bank_q <= !count_load_bank_q;
          count_groups_left_q <= count_groups_left_q - OffsetW'(1);
        end else begin
          count_slot_q <= count_slot_q + 5'd1;
        end
      end

      // Step the row and release finished groups
      if (take_row) begin
        row_index_q  <= row_index_q + OffsetW'(1);
        record_row_q <= (record_row_q == 2'(RecordRows - 1)) ? '0 : record_row_q + 2'd1;
        ring_row_q   <= (ring_row_q == 3'(RingRows - 1)) ? '0 : ring_row_q + 3'd1;
        tail_row_q   <= tail_group_end ? '0 : tail_row_q + 4'd1;
        count_row_q  <= count_group_end ? '0 : count_row_q + 5'd1;
        if (tail_group_end) begin
          tail_full_q[tail_use_bank_q] <= 1'b0;
          tail_use_bank_q <= !tail_use_bank_q;
        end
        if (count_group_end && level != '0) begin
          count_full_q[count_use_bank_q] <= 1'b0;
          count_use_bank_q <= !count_use_bank_q;
        end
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
    if (tail_load) begin
      tail_bank_q[tail_load_bank_q][tail_index]   <= beat_data_i[KindTail];
      tail_poison_q[tail_load_bank_q][tail_index] <= beat_poison_i[KindTail];
    end
    if (count_load) begin
      count_bank_q[count_load_bank_q][count_index]   <= beat_data_i[KindCount];
      count_poison_q[count_load_bank_q][count_index] <= beat_poison_i[KindCount];
    end
  end

  // Assemble the row context
  always_comb begin
    logic [MaxSlots-1:0][BeatDataW-1:0] tails;
    logic [MaxSlots-1:0][BeatDataW-1:0] counts;
    logic [MaxSlots-1:0] tail_poison;
    logic [MaxSlots-1:0] count_poison;
    logic [BeatDataW-1:0] record_beat;
    record_t stored;
    logic record_poison;
    logic old;
    logic lost;
    int unsigned item_back;
    int unsigned sample_index;
    tails = tail_bank_q[tail_use_bank_q];
    counts = count_bank_q[count_use_bank_q];
    tail_poison = tail_poison_q[tail_use_bank_q];
    count_poison = count_poison_q[count_use_bank_q];
    context_d = '0;

    // Place the current samples after the tail
    for (int unsigned k = 0; k < GrainSamples; k++) begin
      context_d.samples[TailSamples+k] = (4'(k) < samples_per_item) ? row_i.sample[k] : '0;
    end
    context_d.counts[0] = row_i.count;

    // Take tail samples and counts by distance back, zero before the prime start
    for (int unsigned back = 1; back <= MaxSlots; back++) begin
      old = GrainW'(back) > elapsed;
      if (back <= 32'(slots) && !old) begin
        context_d.poisoned[back] = tail_poison[back-1] || (level != '0 && count_poison[back-1]);
        if (level == '0) begin
          context_d.counts[back] = tail_poison[back-1] ? '0 :
              tails[back-1][TailBase+CountW*tail_row_q+:CountW];
        end else begin
          context_d.counts[back] = count_poison[back-1] ? '0 :
              counts[back-1][CountW*count_row_q+:CountW];
        end
      end
    end
    for (int unsigned position = 0; position < TailSamples; position++) begin
      item_back = 32'((TailSamples - position + 32'(samples_per_item) - 1) >> (3 - 32'(level)));
      sample_index = position + item_back * 32'(samples_per_item) - TailSamples;
      old = GrainW'(item_back) > elapsed;
      if (!old && !tail_poison[item_back-1]) begin
        context_d.samples[position] = tails[item_back-1][RowSampleW*(32'(samples_per_item) *
            32'(tail_row_q) + sample_index)+:RowSampleW];
      end
    end

    // Take the record, restart on poison, seed at the prime start
    record_beat = beat_data_i[KindRecord];
    stored = record_beat[RecordW*record_row_q+:RecordW];
    record_poison = beat_poison_i[KindRecord];
    context_d.record = stored;
    if (prime_item) begin
      context_d.record.sum = '0;
      context_d.record.count = '0;
      context_d.record.restart = NoRestart;
      context_d.seed = item_q.header.state == BeamPrime || record_poison;
    end else if (record_poison) begin
      context_d.record.sum = '0;
      context_d.record.count = '0;
      context_d.record.restart = '0;
      context_d.restart = 1'b1;
      context_d.seed = 1'b1;
    end
    if (context_d.seed) begin
      context_d.record.mean = MeanW'({{(MeanW - 16) {item_q.mean_seed[15]}}, item_q.mean_seed});
      context_d.record.variance = item_q.variance_seed;
    end

    // Take the ring entries, zero before the prime start and before a restart grain. The entry
    // just before the restart grain is the base of the restarted prefix, so it reads as zero.
    for (int unsigned lane = 0; lane < WideWidths; lane++) begin
      old = elapsed < GrainW'(8 << (lane + 32'(level)));
      lost = !prime_item && !record_poison && stored.restart != NoRestart &&
          9'(stored.restart) + 9'd1 < 9'(8 << (lane + 32'(level)));
      if (!old && !lost) begin
        context_d.ring[lane] = beat_data_i[32'(KindRing0)+lane][RingEntryW*ring_row_q+:RingEntryW];
        context_d.ring_poisoned[lane] = beat_poison_i[32'(KindRing0)+lane];
      end
    end

    context_d.row   = row_i.row;
    context_d.index = row_index_q;
    context_d.last  = last_row;
  end

  assign out_valid_o = marker_pending_q || row_ready_all;
  assign out_marker_o = marker_pending_q;
  assign out_item_o = item_q;
  assign out_row_o = context_d;

  `NSP_ASSERT(RowMatchesItem, take_row |-> row_i.last == last_row)
  `NSP_ASSERT(FirstRowMatches, take_row && row_index_q == '0 |-> row_i.row == item_q.first_row)
  `NSP_ASSERT(RowsAscend,
              take_row && row_index_q != '0 |-> row_i.row == item_q.first_row + RowW'(row_index_q))
  `NSP_ASSERT(NoHeaderInItem, take_row |-> !row_i.is_header)
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
