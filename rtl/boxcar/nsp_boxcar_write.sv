// Boxcar history writes

`include "nsp_assert.svh"

module nsp_boxcar_write
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
#(
    parameter int unsigned Depth = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Items as they are accepted, to place their runs
    input logic                  item_valid_i,
    input logic  [ItemSlotW-1:0] item_slot_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input item_t                 item_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row results and their items
    input logic                        result_valid_i,
    // The record fields go to the record SRAM, not to memory
    /* verilator lint_off UNUSEDSIGNAL */
    input row_result_t                 result_i,
    input item_t       [ItemSlots-1:0] items_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Beats waiting per write kind, for credit checks
    output logic [NumWriteKinds-1:0][$clog2(Depth+1)-1:0] level_o,

    // Item bookkeeping in beats
    output logic                 push_valid_o,
    output logic [ItemSlotW-1:0] push_slot_o,
    output logic [          1:0] push_beats_o,
    output logic                 done_valid_o,
    output logic                 ack_valid_o,
    output logic [ItemSlotW-1:0] ack_slot_o,
    output logic [   BurstW-1:0] ack_beats_o,

    // Write requests and data
    output logic         req_valid_o,
    input  logic         req_ready_i,
    output mem_request_t req_o,
    output logic         write_valid_o,
    input  logic         write_ready_i,
    output mem_write_t   write_o,
    input  logic         released_i,
    input  logic         response_valid_i
);

  localparam int unsigned AckDepth = 64;
  localparam int unsigned DataDepth = 2;
  localparam int unsigned DataLevelW = $clog2(DataDepth + 1);
  localparam int unsigned PageBeats = 64;
  localparam int unsigned KindSelectW = $clog2(NumWriteKinds);
  localparam int unsigned QueueLevelW = $clog2(Depth + 1);

  // Write beat with the run it belongs to
  typedef struct packed {
    logic [ItemSlotW-1:0] slot;
    logic [BeamW-1:0]     beam;
    logic [LevelW-1:0]    level;
    logic [GrainW-1:0]    grain;
    logic [EpochW-1:0]    epoch;
    logic [BeatAddrW-1:0] addr;
    logic                 first;
    logic [OffsetW-1:0]   run_beats;
    logic [BeatDataW-1:0] data;
  } write_beat_t;

  // Writes take only the header, region and layout of the item
  /* verilator lint_off UNUSEDSIGNAL */
  item_t item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LevelW-1:0] level;
  logic [3:0] tail_entries;
  logic first;

  logic [3:0] tail_entry_q;
  logic [3:0] ring_entry_q;
  logic [OffsetW-1:0] tail_group_q;
  logic [OffsetW-1:0] ring_group_q;
  logic [BeatAddrW-1:0] tail_addr_q;
  logic [BeatAddrW-1:0] ring_addr_q;
  logic [BeatDataW-1:0] tail_beat_q;
  logic [BeatDataW-1:0] ring_beat_q;

  logic [3:0] tail_entry;
  logic [3:0] ring_entry;
  logic [OffsetW-1:0] tail_group;
  logic [OffsetW-1:0] ring_group;
  logic [BeatAddrW-1:0] tail_addr;
  logic [BeatAddrW-1:0] ring_addr;
  logic [BeatDataW-1:0] tail_beat;
  logic [BeatDataW-1:0] ring_beat;
  logic [NumWriteKinds-1:0] emit;
  write_beat_t [NumWriteKinds-1:0] emit_beat;

  assign item = items_i[result_i.slot];
  assign level = result_i.level;
  assign tail_entries = level_tail_entries(level);
  assign first = result_i.index == '0;

  // Restart the positions at the item's first row
  assign tail_entry = first ? '0 : tail_entry_q;
  assign ring_entry = first ? '0 : ring_entry_q;
  assign tail_group = first ? '0 : tail_group_q;
  assign ring_group = first ? '0 : ring_group_q;

  // Place each item's write runs in four stages, long before its first row result. The region
  // is added here, so the beats carry their full address.
  logic [2:0] place_q;
  logic [ItemSlotW-1:0] place_slot_q[1:3];
  logic [BeatAddrW-1:0] place_region_q[1:3];
  logic [5:0] place_tail_slot_q;
  logic [8:0] place_ring_slot_q;
  block_t place_block_q[1:2];
  logic [OffsetW-1:0] tail_product_q;
  logic [OffsetW-1:0] ring_product_q;
  logic [OffsetW-1:0] tail_offset_q;
  logic [OffsetW-1:0] ring_offset_q;
  logic [ItemSlots-1:0][BeatAddrW-1:0] tail_start_q;
  logic [ItemSlots-1:0][BeatAddrW-1:0] ring_start_q;

  assign tail_addr = first ? tail_start_q[result_i.slot] : tail_addr_q;
  assign ring_addr = first ? ring_start_q[result_i.slot] : ring_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q <= '0;
    end else begin
      place_q <= {place_q[1:0], item_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    place_slot_q[1] <= item_slot_i;
    place_region_q[1] <= item_i.region;
    place_block_q[1] <= item_i.block;
    place_tail_slot_q <= 6'(item_i.header.grain) & 6'(level_tail_slots(item_i.header.level) - 6'd1);
    place_ring_slot_q <= 9'(item_i.header.grain) & 9'(level_ring_slots(item_i.header.level) - 9'd1);
    place_slot_q[2] <= place_slot_q[1];
    place_region_q[2] <= place_region_q[1];
    place_block_q[2] <= place_block_q[1];
    tail_product_q <= place_block_q[1].tail_beats * OffsetW'(place_tail_slot_q);
    ring_product_q <= place_block_q[1].ring_beats * OffsetW'(place_ring_slot_q);
    place_slot_q[3] <= place_slot_q[2];
    place_region_q[3] <= place_region_q[2];
    tail_offset_q <= place_block_q[2].tail_base + tail_product_q;
    ring_offset_q <= place_block_q[2].ring_base + ring_product_q;
    if (place_q[2]) begin
      tail_start_q[place_slot_q[3]] <= place_region_q[3] + BeatAddrW'(tail_offset_q);
      ring_start_q[place_slot_q[3]] <= place_region_q[3] + BeatAddrW'(ring_offset_q);
    end
  end

  // Place the row's entries in their beats. Every position is decoded from the level and the
  // entry counter, so each beat bit takes one of a few fixed sources.
  always_comb begin
    int unsigned base;
    int unsigned samples;
    tail_beat = (tail_entry == '0) ? '0 : tail_beat_q;
    for (int unsigned at = 0; at < NumLevels; at++) begin
      samples = GrainSamples >> at;
      for (int unsigned entry = 0; entry < 32'(level_tail_entries(LevelW'(at))); entry++) begin
        base = entry * tail_entry_bits(at);
        if (level == LevelW'(at) && tail_entry == 4'(entry)) begin
          for (int unsigned k = 0; k < GrainSamples; k++) begin
            if (k < samples) begin
              tail_beat[base+RowSampleW*k+:RowSampleW] = result_i.current.samples[k];
            end
          end
          tail_beat[base+RowSampleW*samples+:CountW] = result_i.current.count;
        end
      end
    end
    ring_beat = (ring_entry == '0) ? '0 : ring_beat_q;
    for (int unsigned entry = 0; entry < RingEntries; entry++) begin
      if (ring_entry == 4'(entry)) begin
        ring_beat[RingEntryW*entry+:RingEntryW] = result_i.ring;
      end
    end
  end

  // Emit each beat when its entries are full or the item ends
  always_comb begin
    emit[WriteTail] = result_valid_i && (tail_entry == tail_entries - 4'd1 || result_i.last);
    emit[WriteRing] = result_valid_i && (ring_entry == 4'(RingEntries - 1) || result_i.last);
    for (int unsigned kind = 0; kind < NumWriteKinds; kind++) begin
      emit_beat[kind].slot  = result_i.slot;
      emit_beat[kind].beam  = item.header.beam;
      emit_beat[kind].level = level;
      emit_beat[kind].grain = item.header.grain;
      emit_beat[kind].epoch = item.header.epoch;
    end
    emit_beat[WriteTail].addr = tail_addr;
    emit_beat[WriteTail].first = tail_group == '0;
    emit_beat[WriteTail].run_beats = item.block.tail_beats;
    emit_beat[WriteTail].data = tail_beat;
    emit_beat[WriteRing].addr = ring_addr;
    emit_beat[WriteRing].first = ring_group == '0;
    emit_beat[WriteRing].run_beats = item.block.ring_beats;
    emit_beat[WriteRing].data = ring_beat;
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      tail_beat_q <= tail_beat;
      ring_beat_q <= ring_beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_entry_q <= '0;
      ring_entry_q <= '0;
      tail_group_q <= '0;
      ring_group_q <= '0;
      tail_addr_q  <= '0;
      ring_addr_q  <= '0;
    end else if (result_valid_i) begin
      tail_addr_q  <= tail_addr + BeatAddrW'(emit[WriteTail]);
      ring_addr_q  <= ring_addr + BeatAddrW'(emit[WriteRing]);
      tail_entry_q <= emit[WriteTail] ? '0 : tail_entry + 4'd1;
      ring_entry_q <= emit[WriteRing] ? '0 : ring_entry + 4'd1;
      tail_group_q <= tail_group + OffsetW'(emit[WriteTail]);
      ring_group_q <= ring_group + OffsetW'(emit[WriteRing]);
    end
  end

  // Report the beats of each item
  assign push_valid_o = result_valid_i;
  assign push_slot_o  = result_i.slot;
  assign push_beats_o = 2'(emit[WriteTail]) + 2'(emit[WriteRing]);
  assign done_valid_o = result_valid_i && result_i.last;

  // Register each beat before its queue. The level of the row result fans out to every entry
  // position of the beats, so the macros' write pins must start at a flop. The credit level
  // counts a registered beat, and the burst size sees only the beats in the queue.
  logic [NumWriteKinds-1:0] emit_q;
  write_beat_t [NumWriteKinds-1:0] emit_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= '0;
    end else begin
      emit_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned kind = 0; kind < NumWriteKinds; kind++) begin
      if (emit[kind]) begin
        emit_beat_q[kind] <= emit_beat[kind];
      end
    end
  end

  // Queue the beats per kind
  logic [NumWriteKinds-1:0] queue_valid;
  logic [NumWriteKinds-1:0] queue_pop;
  logic [NumWriteKinds-1:0] queue_ready;
  logic [NumWriteKinds-1:0][QueueLevelW-1:0] queue_level;
  write_beat_t [NumWriteKinds-1:0] queue_beat;

  for (genvar kind = 0; kind < NumWriteKinds; kind++) begin : gen_queue
    nsp_fifo_sync #(
        .Width($bits(write_beat_t)),
        .Depth(Depth)
    ) u_queue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(emit_q[kind]),
        .in_ready_o(queue_ready[kind]),
        .in_data_i(emit_beat_q[kind]),
        .out_valid_o(queue_valid[kind]),
        .out_ready_i(queue_pop[kind]),
        .out_data_o(queue_beat[kind]),
        .level_o(queue_level[kind])
    );

    assign level_o[kind] = queue_level[kind] + QueueLevelW'(emit_q[kind]);
  end

  // Size the next burst of each kind: up to 16 beats of its run, within the page. The run left
  // after the burst is formed beside the compare with the cap, so that no subtract follows the
  // burst's select on the way to the run counter.
  logic [NumWriteKinds-1:0][OffsetW-1:0] run_left_q;
  logic [NumWriteKinds-1:0][OffsetW-1:0] run_left;
  logic [NumWriteKinds-1:0][BurstW-1:0] burst;
  logic [NumWriteKinds-1:0] burst_ready;

  always_comb begin
    logic [OffsetW-1:0] remaining;
    logic [6:0] page_room;
    logic [BurstW-1:0] cap;
    for (int unsigned kind = 0; kind < NumWriteKinds; kind++) begin
      remaining = queue_beat[kind].first ? queue_beat[kind].run_beats : run_left_q[kind];

      // Cap the burst at 16 beats and at the page end
      page_room = 7'(PageBeats) - 7'(queue_beat[kind].addr[5:0]);
      cap = (page_room < 7'(MaxBurstBeats)) ? BurstW'(page_room) : BurstW'(MaxBurstBeats);

      // Take the cap from a longer run, else the whole run
      if (remaining > OffsetW'(cap)) begin
        burst[kind] = cap;
        run_left[kind] = remaining - OffsetW'(cap);
      end else begin
        burst[kind] = BurstW'(remaining);
        run_left[kind] = '0;
      end
      burst_ready[kind] = queue_valid[kind] && 32'(queue_level[kind]) >= 32'(burst[kind]);
    end
  end

  // Issue one burst at a time, the lowest ready kind first, keeping a waiting request in place
  logic hold_q;
  logic [KindSelectW-1:0] hold_kind_q;
  logic [KindSelectW-1:0] pick;
  logic [KindSelectW-1:0] issue_kind;
  logic sending_q;
  logic [KindSelectW-1:0] send_kind_q;
  logic [BurstW-1:0] send_left_q;
  logic ack_ready;
  logic data_ready;
  logic issue;
  logic send;
  // The head gives the request its address and tags, its data leave through the send path
  /* verilator lint_off UNUSEDSIGNAL */
  write_beat_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pick = '0;
    for (int index = NumWriteKinds - 1; index >= 0; index--) begin
      if (burst_ready[index]) begin
        pick = KindSelectW'(index);
      end
    end
  end

  assign issue_kind = hold_q ? hold_kind_q : pick;
  assign head = queue_beat[issue_kind];
  assign req_valid_o = burst_ready[issue_kind] && !sending_q && ack_ready;
  assign issue = req_valid_o && req_ready_i;

  always_comb begin
    req_o = '0;
    req_o.client = ClientBoxcar;
    req_o.write = 1'b1;
    req_o.search = 1'b1;
    req_o.beat_addr = head.addr;
    req_o.beats = burst[issue_kind];
    req_o.beam = head.beam;
    req_o.level = head.level;
    req_o.grain = head.grain;
    req_o.epoch = head.epoch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_kind_q <= '0;
      sending_q <= 1'b0;
      send_kind_q <= '0;
      send_left_q <= '0;
      run_left_q <= '0;
    end else begin
      hold_q <= req_valid_o && !req_ready_i;
      hold_kind_q <= issue_kind;
      if (issue) begin
        sending_q <= 1'b1;
        send_kind_q <= issue_kind;
        send_left_q <= burst[issue_kind];
        run_left_q[issue_kind] <= run_left[issue_kind];
      end else if (send) begin
        send_left_q <= send_left_q - BurstW'(1);
        if (send_left_q == BurstW'(1)) begin
          sending_q <= 1'b0;
        end
      end
    end
  end

  // Stream the burst's beats behind its request. The request waits in a register before the port,
  // so the beats start only once the port has taken it (released_i), because no write beat may
  // reach the port ahead of its request.
  logic released_q;
  logic [BeatDataW-1:0] data;
  logic data_last;
  logic data_valid;
  logic [DataLevelW-1:0] data_level;
  assign send = sending_q && released_q && data_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else if (released_i) begin
      released_q <= 1'b1;
    end else if (send && send_left_q == BurstW'(1)) begin
      released_q <= 1'b0;
    end
  end

  always_comb begin
    queue_pop = '0;
    queue_pop[send_kind_q] = send;
  end

  nsp_fifo_sync #(
      .Width(BeatDataW + 1),
      .Depth(DataDepth)
  ) u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(send),
      .in_ready_o(data_ready),
      .in_data_i({send_left_q == BurstW'(1), queue_beat[send_kind_q].data}),
      .out_valid_o(data_valid),
      .out_ready_i(write_ready_i),
      .out_data_o({data_last, data}),
      .level_o(data_level)
  );

  // Drive write_valid_o from a flop of its own, because the queue's output flag also enables
  // every bit of its output register. The queue's head is valid whenever it holds a beat, so the
  // flag follows the next level.
  logic write_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= send || data_level > DataLevelW'(1)
          || (data_level == DataLevelW'(1) && !write_ready_i);
    end
  end

  assign write_valid_o = write_valid_q;

  always_comb begin
    write_o = '0;
    write_o.data[BeatDataW-1:0] = data;
    write_o.last = data_last;
  end

  // Match responses to items in request order
  nsp_fifo_sync #(
      .Width(ItemSlotW + BurstW),
      .Depth(AckDepth)
  ) u_ack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(issue),
      .in_ready_o(ack_ready),
      .in_data_i({head.slot, burst[issue_kind]}),
      .out_valid_o(),
      .out_ready_i(response_valid_i),
      .out_data_o({ack_slot_o, ack_beats_o}),
      .level_o()
  );
  assign ack_valid_o = response_valid_i;

  `NSP_ASSERT(NoLostBeat, (emit_q & ~queue_ready) == '0)
  `NSP_ASSERT(TailCreditFits, 32'(queue_level[WriteTail]) + 32'(emit_q[WriteTail]) <= Depth)
  `NSP_ASSERT(RingCreditFits, 32'(queue_level[WriteRing]) + 32'(emit_q[WriteRing]) <= Depth)
  `NSP_ASSERT(SendHasBeat, send |-> queue_valid[send_kind_q])
  `NSP_ASSERT(WriteValidMatchesQueue, write_valid_o == data_valid)
  `NSP_ASSERT(ReleaseOnePending, released_i |-> sending_q && !released_q)
  `NSP_ASSERT(ResponseExpected, response_valid_i |-> u_ack.out_valid_o)
  `NSP_ASSERT(RequestStable, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `NSP_ASSERT(RegionPageAligned, place_q[2] |-> place_region_q[3][5:0] == '0)
  `NSP_ASSERT(BurstInPage, req_valid_o |-> 32'(head.addr[5:0]) + 32'(req_o.beats) <= PageBeats)

endmodule
