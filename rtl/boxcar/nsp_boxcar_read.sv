// Boxcar history reads

`include "nsp_assert.svh"

module nsp_boxcar_read
  import nsp_pkg::*;
  import nsp_boxcar_pkg::*;
#(
    // Buffers cover a 300-cycle read latency at the slowest consumption of each kind
    parameter int unsigned TailDepth = 64,
    parameter int unsigned RingDepth = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Items whose reads may start
    input  logic  item_valid_i,
    output logic  item_ready_o,
    input  item_t item_i,

    // Read requests
    output logic         req_valid_o,
    input  logic         req_ready_i,
    output mem_request_t req_o,

    // Read data in request order
    input  logic      read_valid_i,
    output logic      read_ready_o,
    input  mem_read_t read_i,

    // Buffered beats per kind
    output logic [NumKinds-1:0]                beat_valid_o,
    input  logic [NumKinds-1:0]                beat_pop_i,
    output logic [NumKinds-1:0][BeatDataW-1:0] beat_data_o,
    output logic [NumKinds-1:0]                beat_poison_o
);

  localparam int unsigned PageBeats = 64;
  localparam int unsigned CreditW = 10;
  localparam int unsigned OrderDepth = 64;
  localparam int unsigned BeatW = BeatDataW + 1;
  localparam int unsigned SettleCycles = 2;

  function automatic int unsigned kind_depth(int unsigned kind);
    return (kind < TailKinds) ? TailDepth : RingDepth;
  endfunction

  // Requests carry only the header fields and the region of the item
  /* verilator lint_off UNUSEDSIGNAL */
  item_t item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumKinds-1:0] busy_q;
  logic [NumKinds-1:0][BeatAddrW-1:0] addr_q;
  logic [NumKinds-1:0][OffsetW-1:0] remaining_q;
  logic [NumKinds-1:0][CreditW-1:0] outstanding_q;
  logic [NumKinds-1:0][BurstW-1:0] burst_q;
  logic [NumKinds-1:0] final_q;
  logic [NumKinds-1:0] can_issue_q;
  logic [NumKinds-1:0] grant;
  logic [NumKinds-1:0][CreditW-1:0] level;
  logic [NumKinds-1:0] push;
  logic [NumKinds-1:0] arrive;
  logic order_push;
  logic order_ready;
  logic order_valid;
  logic [KindW-1:0] order_kind;
  logic [KindW-1:0] grant_kind;
  logic grant_any;
  logic [NumKinds-1:0][8:0] start_slot;
  logic [NumKinds-1:0][OffsetW-1:0] start_beats;
  logic [NumKinds-1:0] start_stale;
  logic [NumKinds-1:0][8:0] slot_q;
  logic [NumKinds-1:0][OffsetW-1:0] product_q;
  logic [NumKinds-1:0][OffsetW-1:0] offset_q;
  logic [NumKinds-1:0] stale_q;
  logic [1:0] stage_q;
  logic [1:0] settle_q;
  logic [GrainW-1:0] elapsed;
  logic [LevelW-1:0] item_level;
  logic [5:0] tail_mask;
  logic [8:0] ring_mask;

  assign elapsed = item_i.elapsed;
  assign item_level = item_i.header.level;
  assign tail_mask = level_tail_slots(item_level) - 6'd1;
  assign ring_mask = level_ring_slots(item_level) - 9'd1;

  // Find the slot of every lag the item reads
  always_comb begin
    logic [7:0] lag;
    logic [5:0] tail_slot;
    for (int unsigned kind = 0; kind < TailKinds; kind++) begin
      lag = 8'(1 << tail_kind_lane(kind));
      tail_slot = (6'(item_i.header.grain) - 6'(lag)) & tail_mask;
      start_slot[kind] = 9'(tail_slot);
      start_beats[kind] = (3'(kind) < level_tail_kinds(item_level)) ? item_i.block.tail_beats : '0;
      start_stale[kind] = elapsed < GrainW'(lag);
    end
    for (int unsigned lane = 0; lane < RingKinds; lane++) begin
      start_slot[TailKinds+lane] = (9'(item_i.header.grain) - 9'(4 << lane)) & ring_mask;
      start_beats[TailKinds+lane] = (3'(lane) < level_ring_kinds(item_level)) ?
          item_i.block.ring_beats : '0;
      start_stale[TailKinds+lane] = elapsed < GrainW'(4 << lane);
    end
  end

  // Take an item once the last one has issued every run, then place its runs in three stages
  assign item_ready_o = busy_q == '0 && stage_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      stage_q <= '0;
    end else begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        if (grant[kind] && final_q[kind]) begin
          busy_q[kind] <= 1'b0;
        end
      end
      if (item_valid_i && item_ready_o) begin
        stage_q <= 2'd1;
      end else if (stage_q != '0) begin
        stage_q <= stage_q + 2'd1;
      end
      if (stage_q == 2'd3) begin
        for (int unsigned kind = 0; kind < NumKinds; kind++) begin
          busy_q[kind] <= remaining_q[kind] != '0;
        end
      end
    end
  end

  // The region is page aligned, so the full beat address keeps the page offset of the run
  always_ff @(posedge clk_i) begin
    if (item_valid_i && item_ready_o) begin
      item_q <= item_i;
      slot_q <= start_slot;
      remaining_q <= start_beats;
      stale_q <= start_stale;
    end else if (stage_q == 2'd1) begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        product_q[kind] <= ((kind < TailKinds) ? item_q.block.tail_beats :
            item_q.block.ring_beats) * OffsetW'(slot_q[kind]);
      end
    end else if (stage_q == 2'd2) begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        offset_q[kind] <= ((kind < TailKinds) ? item_q.block.tail_base :
            item_q.block.ring_base) + product_q[kind];
      end
    end else if (stage_q == 2'd3) begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        addr_q[kind] <= item_q.region + BeatAddrW'(offset_q[kind]);
      end
    end else begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        if (grant[kind]) begin
          addr_q[kind] <= addr_q[kind] + BeatAddrW'(burst_q[kind]);
          remaining_q[kind] <= remaining_q[kind] - OffsetW'(burst_q[kind]);
        end
      end
    end
  end

  // Size each burst: up to 16 beats of the run, within the page
  always_ff @(posedge clk_i) begin
    logic [OffsetW-1:0] page_room;
    logic [OffsetW-1:0] size;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      page_room = OffsetW'(PageBeats) - OffsetW'(addr_q[kind][5:0]);
      size = remaining_q[kind];
      if (size > OffsetW'(MaxBurstBeats)) begin
        size = OffsetW'(MaxBurstBeats);
      end
      if (size > page_room) begin
        size = page_room;
      end
      burst_q[kind] <= BurstW'(size);
      final_q[kind] <= size == remaining_q[kind];
    end
  end

  // Check each burst against its buffer credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_issue_q <= '0;
    end else begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        can_issue_q[kind] <= busy_q[kind] &&
            (32'(level[kind]) + 32'(outstanding_q[kind]) + 32'(burst_q[kind]) <= kind_depth(kind));
      end
    end
  end

  // Grant the lowest kind that can issue into an empty request register. A grant changes the
  // address, run and credit of its kind, and the burst and credit stages take two cycles to see
  // the change, so the next grant waits that long. Placing an item's runs waits the same way.
  logic req_valid_q;
  mem_request_t req_q;

  always_comb begin
    grant = '0;
    grant_kind = '0;
    for (int kind = NumKinds - 1; kind >= 0; kind--) begin
      if (can_issue_q[kind]) begin
        grant = '0;
        grant[kind] = 1'b1;
        grant_kind = KindW'(kind);
      end
    end
    if (req_valid_q || settle_q != '0 || stage_q != '0 || !order_ready) begin
      grant = '0;
    end
  end
  assign grant_any = grant != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      req_valid_q <= 1'b0;
    end else begin
      if (grant_any || stage_q == 2'd3) begin
        settle_q <= 2'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 2'd1;
      end
      if (grant_any) begin
        req_valid_q <= 1'b1;
      end else if (req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // Register the granted request
  always_ff @(posedge clk_i) begin
    if (grant_any) begin
      req_q <= '0;
      req_q.client <= ClientBoxcar;
      req_q.write <= 1'b0;
      req_q.search <= 1'b1;
      req_q.stale <= stale_q[grant_kind];
      req_q.beat_addr <= addr_q[grant_kind];
      req_q.beats <= burst_q[grant_kind];
      req_q.beam <= item_q.header.beam;
      req_q.level <= item_q.header.level;
      req_q.grain <= item_q.header.grain;
      req_q.epoch <= item_q.header.epoch;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign order_push = grant_any;

  // Count beats requested and not yet arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        outstanding_q[kind] <= outstanding_q[kind]
            + (grant[kind] ? CreditW'(burst_q[kind]) : '0)
            - (arrive[kind] ? CreditW'(1) : '0);
      end
    end
  end

  // Remember the kind of each request
  nsp_fifo_sync #(
      .Width(KindW),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(order_push),
      .in_ready_o(order_ready),
      .in_data_i(grant_kind),
      .out_valid_o(order_valid),
      .out_ready_i(read_valid_i && read_i.last),
      .out_data_o(order_kind),
      .level_o()
  );

  // Check a granted burst against the credit of the same cycle
  logic [NumKinds-1:0] fits_now;
  always_comb begin
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      fits_now[kind] = 32'(level[kind]) + 32'(outstanding_q[kind]) + 32'(burst_q[kind])
          <= kind_depth(kind);
    end
  end

  // Take read data whenever out of reset, because buffer space is reserved at issue. The flag
  // drives the port alone. A beat can only arrive for a queued request, and none is queued in the
  // first cycle after reset, so the steering needs no gate with it.
  logic running_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end
  assign read_ready_o = running_q;

  // Steer each beat to its kind's buffer
  always_comb begin
    arrive = '0;
    if (read_valid_i && order_valid) begin
      arrive[order_kind] = 1'b1;
    end
  end
  assign push = arrive;

  for (genvar kind = 0; kind < NumKinds; kind++) begin : gen_buffer
    localparam int unsigned Depth = kind_depth(kind);
    logic [$clog2(Depth+1)-1:0] fifo_level;
    logic [BeatW-1:0] out_beat;

    nsp_fifo_sync #(
        .Width(BeatW),
        .Depth(Depth)
    ) u_buffer (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(push[kind]),
        .in_ready_o(),
        .in_data_i({read_i.status == MemPoison, read_i.data[BeatDataW-1:0]}),
        .out_valid_o(beat_valid_o[kind]),
        .out_ready_i(beat_pop_i[kind]),
        .out_data_o(out_beat),
        .level_o(fifo_level)
    );

    assign level[kind] = CreditW'(fifo_level);
    assign beat_data_o[kind] = out_beat[BeatDataW-1:0];
    assign beat_poison_o[kind] = out_beat[BeatDataW];
  end

  // Read data bits above the beat data carry check bytes that nsp_mem has consumed
  logic unused_read;
  assign unused_read = ^read_i.data[AxiDataW-1:BeatDataW];

  `NSP_ASSERT(ReadHasOrder, read_valid_i && read_ready_o |-> order_valid)
  `NSP_ASSERT(OrderOnlyWhenRunning, order_valid |-> read_ready_o)
  `NSP_ASSERT(RequestStable, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `NSP_ASSERT(PopHasBeat, (beat_pop_i & ~beat_valid_o) == '0)
  `NSP_ASSERT(BeforePrimeStartReadsStale,
              item_valid_i && item_ready_o && item_i.before_prime |=> &stale_q)
  `NSP_ASSERT(RegionPageAligned, stage_q == 2'd3 |-> item_q.region[5:0] == '0)
  `NSP_ASSERT(BurstInPage,
              req_valid_o |-> 32'(req_o.beat_addr[5:0]) + 32'(req_o.beats) <= PageBeats)
  `NSP_ASSERT(BurstWithinCredit, grant_any |-> (grant & ~fits_now) == '0)
  `NSP_ASSERT_KNOWN(RequestValidKnown, req_valid_o)

endmodule
