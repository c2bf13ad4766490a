// Boxcar history writes

`include "nsp_assert.svh"

module nsp_boxcar_write
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Row results and their items
    input logic                        result_valid_i,
    // The row's restart and noise fields travel inside the record
    /* verilator lint_off UNUSEDSIGNAL */
    input row_result_t                 result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input item_t       [ItemSlots-1:0] items_i,

    // Beats waiting per write kind, for credit checks
    output logic [NumWriteKinds-1:0][$clog2(Depth+1)-1:0] level_o,

    // Item bookkeeping
    output logic                 push_valid_o,
    output logic [ItemSlotW-1:0] push_slot_o,
    output logic [          2:0] push_count_o,
    output logic                 done_valid_o,
    output logic                 ack_valid_o,
    output logic [ItemSlotW-1:0] ack_slot_o,

    // Write requests and data
    output logic         req_valid_o,
    input  logic         req_ready_i,
    output mem_request_t req_o,
    output logic         write_valid_o,
    input  logic         write_ready_i,
    output mem_write_t   write_o,
    input  logic         response_valid_i
);

  localparam int unsigned AckDepth = 64;

  // Writes take only the header and layout of the item
  /* verilator lint_off UNUSEDSIGNAL */
  item_t item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LevelW-1:0] level;
  logic [4:0] slots;
  logic [3:0] rows_per_beat;
  logic [OffsetW-1:0] slot_offset;
  logic [7:0] ring_slot;

  logic [1:0] record_row_q;
  logic [2:0] ring_row_q;
  logic [3:0] tail_row_q;
  logic [4:0] count_row_q;
  logic [OffsetW-1:0] record_group_q;
  logic [OffsetW-1:0] ring_group_q;
  logic [OffsetW-1:0] tail_group_q;
  logic [OffsetW-1:0] count_group_q;
  logic [OffsetW-1:0] ring_base_q;
  logic [BeatDataW-1:0] record_beat_q;
  logic [BeatDataW-1:0] ring_beat_q;
  logic [BeatDataW-1:0] tail_beat_q;
  logic [BeatDataW-1:0] count_beat_q;

  logic first;
  logic [1:0] record_row;
  logic [2:0] ring_row;
  logic [3:0] tail_row;
  logic [4:0] count_row;
  logic [OffsetW-1:0] record_group;
  logic [OffsetW-1:0] ring_group;
  logic [OffsetW-1:0] tail_group;
  logic [OffsetW-1:0] count_group;
  logic [OffsetW-1:0] ring_base;
  logic [BeatDataW-1:0] record_beat;
  logic [BeatDataW-1:0] ring_beat;
  logic [BeatDataW-1:0] tail_beat;
  logic [BeatDataW-1:0] count_beat;
  logic [NumWriteKinds-1:0] emit;
  write_beat_t [NumWriteKinds-1:0] emit_beat;

  assign item = items_i[result_i.slot];
  assign level = result_i.level;
  assign slots = level_slots(level);
  assign rows_per_beat = level_rows(level);
  assign slot_offset = OffsetW'(item.header.grain) & OffsetW'(slots - 5'd1);
  assign ring_slot = 8'(item.header.grain) & (level_ring_slots(level) - 8'd1);
  assign first = result_i.index == '0;

  // Restart the positions at the item's first row
  assign record_row = first ? '0 : record_row_q;
  assign ring_row = first ? '0 : ring_row_q;
  assign tail_row = first ? '0 : tail_row_q;
  assign count_row = first ? '0 : count_row_q;
  assign record_group = first ? '0 : record_group_q;
  assign ring_group = first ? '0 : ring_group_q;
  assign tail_group = first ? '0 : tail_group_q;
  assign count_group = first ? '0 : count_group_q;
  assign ring_base = first ? item.block.ring_base + OffsetW'(ring_slot) * item.block.ring_beats :
      ring_base_q;

  // Place the row in each beat
  always_comb begin
    record_beat = (record_row == '0) ? '0 : record_beat_q;
    record_beat[RecordW*record_row+:RecordW] = result_i.record;
    ring_beat = (ring_row == '0) ? '0 : ring_beat_q;
    ring_beat[RingEntryW*ring_row+:RingEntryW] = result_i.ring;
    tail_beat = (tail_row == '0) ? '0 : tail_beat_q;
    for (int unsigned k = 0; k < GrainSamples; k++) begin
      if (4'(k) < level_samples(level)) begin
        tail_beat[RowSampleW*(32'(level_samples(level))*32'(tail_row)+k)+:RowSampleW] =
            result_i.samples[k];
      end
    end
    if (level == '0) begin
      tail_beat[TailBase+CountW*tail_row+:CountW] = result_i.count;
    end
    count_beat = (count_row == '0) ? '0 : count_beat_q;
    count_beat[CountW*count_row+:CountW] = result_i.count;
  end

  // Emit each beat when its group fills or the item ends
  always_comb begin
    emit[WriteRecord] = result_valid_i && (record_row == 2'(RecordRows - 1) || result_i.last);
    emit[WriteRing] = result_valid_i && (ring_row == 3'(RingRows - 1) || result_i.last);
    emit[WriteTail] = result_valid_i && (tail_row == rows_per_beat - 4'd1 || result_i.last);
    emit[WriteCount] = result_valid_i && level != '0 &&
        (count_row == 5'(CountRows - 1) || result_i.last);
    for (int unsigned kind = 0; kind < NumWriteKinds; kind++) begin
      emit_beat[kind].slot   = result_i.slot;
      emit_beat[kind].beam   = item.header.beam;
      emit_beat[kind].level  = level;
      emit_beat[kind].grain  = item.header.grain;
      emit_beat[kind].region = item.region;
    end
    emit_beat[WriteRecord].addr = item.block.record_base + record_group;
    emit_beat[WriteRecord].data = record_beat;
    emit_beat[WriteRing].addr = ring_base + ring_group;
    emit_beat[WriteRing].data = ring_beat;
    emit_beat[WriteTail].addr = item.block.tail_base + (tail_group << (2 + level)) + slot_offset;
    emit_beat[WriteTail].data = tail_beat;
    emit_beat[WriteCount].addr = item.block.count_base + (count_group << (2 + level)) + slot_offset;
    emit_beat[WriteCount].data = count_beat;
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      record_beat_q <= record_beat;
      ring_beat_q   <= ring_beat;
      tail_beat_q   <= tail_beat;
      count_beat_q  <= count_beat;
      ring_base_q   <= ring_base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_row_q <= '0;
      ring_row_q <= '0;
      tail_row_q <= '0;
      count_row_q <= '0;
      record_group_q <= '0;
      ring_group_q <= '0;
      tail_group_q <= '0;
      count_group_q <= '0;
    end else if (result_valid_i) begin
      record_row_q <= emit[WriteRecord] ? '0 : record_row + 2'd1;
      ring_row_q <= emit[WriteRing] ? '0 : ring_row + 3'd1;
      tail_row_q <= emit[WriteTail] ? '0 : tail_row + 4'd1;
      count_row_q <= (count_row == 5'(CountRows - 1)) ? '0 : count_row + 5'd1;
      record_group_q <= record_group + OffsetW'(emit[WriteRecord]);
      ring_group_q <= ring_group + OffsetW'(emit[WriteRing]);
      tail_group_q <= tail_group + OffsetW'(emit[WriteTail]);
      count_group_q <= count_group + OffsetW'(count_row == 5'(CountRows - 1));
    end
  end

  // Report pushes and finished items
  always_comb begin
    push_count_o = '0;
    for (int unsigned kind = 0; kind < NumWriteKinds; kind++) begin
      push_count_o = push_count_o + 3'(emit[kind]);
    end
  end
  assign push_valid_o = result_valid_i;
  assign push_slot_o  = result_i.slot;
  assign done_valid_o = result_valid_i && result_i.last;

  // Queue the beats per kind
  logic [NumWriteKinds-1:0] queue_valid;
  logic [NumWriteKinds-1:0] queue_pop;
  write_beat_t [NumWriteKinds-1:0] queue_beat;
  logic [NumWriteKinds-1:0] queue_ready;

  for (genvar kind = 0; kind < NumWriteKinds; kind++) begin : gen_queue
    nsp_fifo_sync #(
        .Width($bits(write_beat_t)),
        .Depth(Depth)
    ) u_queue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(emit[kind]),
        .in_ready_o(queue_ready[kind]),
        .in_data_i(emit_beat[kind]),
        .out_valid_o(queue_valid[kind]),
        .out_ready_i(queue_pop[kind]),
        .out_data_o(queue_beat[kind]),
        .level_o(level_o[kind])
    );
  end

  // Issue one request a cycle, the lowest waiting kind first, keeping a waiting request in place
  localparam int unsigned DataDepth = 2;

  logic hold_q;
  logic [1:0] hold_kind_q;
  logic [1:0] pick;
  logic [1:0] issue_kind;
  logic ack_ready;
  logic data_ready;
  logic issue;
  write_beat_t beat;

  always_comb begin
    pick = '0;
    for (int index = NumWriteKinds - 1; index >= 0; index--) begin
      if (queue_valid[index]) begin
        pick = 2'(index);
      end
    end
  end

  assign issue_kind = hold_q ? hold_kind_q : pick;
  assign beat = queue_beat[issue_kind];
  assign req_valid_o = queue_valid[issue_kind] && data_ready && ack_ready;
  assign issue = req_valid_o && req_ready_i;

  always_comb begin
    req_o = '0;
    req_o.client = ClientBoxcar;
    req_o.write = 1'b1;
    req_o.search = 1'b1;
    req_o.beat_addr = beat.region + BeatAddrW'(beat.addr);
    req_o.beats = BurstW'(1);
    req_o.beam = beat.beam;
    req_o.level = beat.level;
    req_o.grain = beat.grain;
  end

  always_comb begin
    queue_pop = '0;
    queue_pop[issue_kind] = issue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_kind_q <= '0;
    end else begin
      hold_q <= req_valid_o && !req_ready_i;
      hold_kind_q <= issue_kind;
    end
  end

  // Send each beat's data after its request
  logic [BeatDataW-1:0] data;

  nsp_fifo_sync #(
      .Width(BeatDataW),
      .Depth(DataDepth)
  ) u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue),
      .in_ready_o(data_ready),
      .in_data_i(beat.data),
      .out_valid_o(write_valid_o),
      .out_ready_i(write_ready_i),
      .out_data_o(data),
      .level_o()
  );

  always_comb begin
    write_o = '0;
    write_o.data[BeatDataW-1:0] = data;
    write_o.last = 1'b1;
  end

  // Match responses to items in request order
  nsp_fifo_sync #(
      .Width(ItemSlotW),
      .Depth(AckDepth)
  ) u_ack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue),
      .in_ready_o(ack_ready),
      .in_data_i(beat.slot),
      .out_valid_o(),
      .out_ready_i(response_valid_i),
      .out_data_o(ack_slot_o),
      .level_o()
  );
  assign ack_valid_o = response_valid_i;

  `NSP_ASSERT(NoLostBeat, (emit & ~queue_ready) == '0)
  `NSP_ASSERT(ResponseExpected, response_valid_i |-> u_ack.out_valid_o)
  `NSP_ASSERT(RequestStable, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `NSP_ASSERT(RegionPageAligned, req_valid_o |-> beat.region[5:0] == '0)

endmodule
