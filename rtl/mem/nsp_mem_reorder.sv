// Memory read reorder buffer

`include "nsp_assert.svh"

// The formal proof sets OrderDepth to its own limit of reads in flight plus IssueStages, so that
// order_room_o behaves as it does at the full depth.
module nsp_mem_reorder
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
#(
    parameter int unsigned OrderDepth = ReadOrderDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // Read order entries from the issue stage
    input  logic                             order_push_i,
    input  mem_client_e                      order_client_i,
    input  mem_read_order_t                  order_i,
    output logic            [NumClients-1:0] order_room_o,

    // AXI read data
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,

    // Tags whose data have left
    output logic            release_valid_o,
    output logic [TagW-1:0] release_tag_o,

    // Client read data
    output logic      [NumClients-1:0] read_valid_o,
    input  logic      [NumClients-1:0] read_ready_i,
    output mem_read_t [NumClients-1:0] read_o,

    // Read errors
    input  logic         event_room_i,
    output logic         event_valid_o,
    output error_event_t event_o
);

  localparam int unsigned ArriveW = BeatIndexW + 1;
  localparam int unsigned OrderLevelW = $clog2(OrderDepth + 1);
  localparam int unsigned OutLevelW = $clog2(ReadOutDepth + 1);
  localparam int unsigned StoreW = AxiDataW + 2;

  typedef struct packed {
    logic [1:0]          resp;
    logic [AxiDataW-1:0] data;
  } stored_beat_t;

  // Capture stage
  logic capture_valid_q;
  logic [TagW-1:0] capture_tag_q;
  logic [AxiDataW-1:0] capture_data_q;
  logic [1:0] capture_resp_q;
  logic [ArriveW-1:0] arrived_q[ReadTags];
  logic [ArriveW-1:0] capture_count;
  stored_beat_t store_in;

  // Selection stage
  logic [NumClients-1:0] head_valid;
  mem_read_order_t [NumClients-1:0] head;
  logic [NumClients-1:0] head_pop;
  logic [NumClients-1:0][BeatIndexW-1:0] index_q;
  logic [NumClients-1:0] available;
  logic [NumClients-1:0] pick;
  logic [NumClients-1:0] out_room;
  logic [NumClients-1:0] out_valid;
  mem_read_order_t picked;
  logic [BeatIndexW-1:0] picked_beat;
  mem_client_e picked_client;
  logic picked_last;
  logic any_pick;

  // Return pipeline
  logic [ReturnStages:1] return_valid_q;
  mem_return_meta_t meta_q[ReturnStages-1:1];
  stored_beat_t stored;
  stored_beat_t stored_q;
  logic [BeatDataW-1:0] decoded;
  logic [BeatGranules-1:0] corrected;
  logic [BeatGranules-1:0] uncorrectable;
  mem_read_t beat_d;
  mem_read_t beat_q;
  mem_client_e beat_client_q;
  logic event_d;
  logic event_q;
  error_event_t event_data_d;
  error_event_t event_data_q;
  logic [NumClients-1:0] out_ready;

  // Accept R on every cycle out of reset
  assign m_axi_rready_o = live_i;

  // The beat count of each tag, not RLAST, ends a read, so RLAST is not used.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_last;
  assign unused_last = m_axi_rlast_i;
  // verilator lint_on UNUSEDSIGNAL

  // Capture R beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= m_axi_rvalid_i && m_axi_rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    capture_tag_q  <= TagW'(m_axi_rid_i);
    capture_data_q <= m_axi_rdata_i;
    capture_resp_q <= m_axi_rresp_i;
  end

  assign capture_count = arrived_q[capture_tag_q];

  // Count arrived beats per tag; a release clears the count for reuse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tag = 0; tag < ReadTags; tag++) begin
        arrived_q[tag] <= '0;
      end
    end else begin
      for (int unsigned tag = 0; tag < ReadTags; tag++) begin
        if (capture_valid_q && capture_tag_q == TagW'(tag)) begin
          arrived_q[tag] <= arrived_q[tag] + 1'b1;
        end else if (release_valid_o && release_tag_o == TagW'(tag)) begin
          arrived_q[tag] <= '0;
        end
      end
    end
  end

  assign store_in.resp = capture_resp_q;
  assign store_in.data = capture_data_q;

  // Store beats in the slot of their tag
  nsp_ram_1r1w #(
      .Width(StoreW),
      .Depth(ReorderSlots)
  ) u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(capture_valid_q),
      .write_addr_i({capture_tag_q, capture_count[BeatIndexW-1:0]}),
      .write_data_i(store_in),
      .read_i(any_pick && !picked.poison),
      .read_addr_i({picked.tag, picked_beat}),
      .read_data_o(stored)
  );

  // Keep each client's reads in request order
  for (genvar client = 0; client < NumClients; client++) begin : gen_client
    logic [OrderLevelW-1:0] order_level;
    logic [OutLevelW-1:0] out_level;
    logic order_ready;
    logic out_push;
    logic out_pop;
    logic pushed_q;
    logic valid_q;

    nsp_fifo_sync #(
        .Width($bits(mem_read_order_t)),
        .Depth(OrderDepth)
    ) u_order (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(order_push_i && order_client_i == mem_client_e'(client)),
        .in_ready_o(order_ready),
        .in_data_i(order_i),
        .out_valid_o(head_valid[client]),
        .out_ready_i(head_pop[client]),
        .out_data_o(head[client]),
        .level_o(order_level)
    );

    assign order_room_o[client] = order_level < OrderLevelW'(OrderDepth - IssueStages);

    // Offer the next beat when it has arrived and the output has room
    assign available[client] = head_valid[client] && out_room[client] && event_room_i
        && (head[client].poison
            || arrived_q[head[client].tag] > ArriveW'(index_q[client]));

    assign head_pop[client] = pick[client]
        && index_q[client] == BeatIndexW'(head[client].beats - 1'b1);

    // Step through the beats of the head read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q[client] <= '0;
      end else if (head_pop[client]) begin
        index_q[client] <= '0;
      end else if (pick[client]) begin
        index_q[client] <= index_q[client] + 1'b1;
      end
    end

    // Buffer returned beats for the client
    nsp_fifo_sync #(
        .Width($bits(mem_read_t)),
        .Depth(ReadOutDepth)
    ) u_out (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(out_push),
        .in_ready_o(out_ready[client]),
        .in_data_i(beat_q),
        .out_valid_o(out_valid[client]),
        .out_ready_i(read_ready_i[client]),
        .out_data_o(read_o[client]),
        .level_o(out_level)
    );

    assign out_push = return_valid_q[ReturnStages] && beat_client_q == mem_client_e'(client);
    assign out_pop = out_valid[client] && read_ready_i[client];
    assign out_room[client] = out_level < OutLevelW'(ReadOutDepth - ReturnStages);

    // Register the client buffer's next valid for the port
    // The buffer's own valid drives the load enables of every held bit, a tree too deep for the
    // unit's output budget. An entry of this buffer, which lies in RAM, reaches the output three
    // cycles after its push, so the output is valid next cycle when an entry stays that was not
    // pushed in this cycle or the one before.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pushed_q <= 1'b0;
        valid_q  <= 1'b0;
      end else begin
        pushed_q <= out_push;
        valid_q  <= out_level != OutLevelW'(out_pop) + OutLevelW'(pushed_q);
      end
    end

    assign read_valid_o[client] = valid_q;

    // Hold a beat while the client's buffer is full
    `NSP_COVER(CoverReorderFull, head_valid[client] && !out_room[client])

    `NSP_ASSERT(OrderNeverFull,
                order_push_i && order_client_i == mem_client_e'(client) |-> order_ready)
    `NSP_ASSERT(ValidMatchesBuffer, read_valid_o[client] == out_valid[client])
    `NSP_ASSERT(OutNeverFull,
                return_valid_q[ReturnStages] && beat_client_q == mem_client_e'(client)
                |-> out_ready[client])
    `NSP_ASSERT(ReadHeldUntilReady,
                read_valid_o[client] && !read_ready_i[client] |=> read_valid_o[client] && $stable(
                    read_o[client]
                ))
  end

  // Choose one client beat per cycle
  nsp_rr_arbiter #(
      .Num(NumClients)
  ) u_arbiter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (available),
      .ready_i(1'b1),
      .gnt_o  (pick)
  );

  always_comb begin
    picked = '0;
    picked_beat = '0;
    picked_client = ClientFar;
    for (int unsigned client = 0; client < NumClients; client++) begin
      if (pick[client]) begin
        picked = head[client];
        picked_beat = index_q[client];
        picked_client = mem_client_e'(client);
      end
    end
  end

  assign any_pick = |pick;
  assign picked_last = |head_pop;

  // Free the tag once its last beat is read from the store
  assign release_valid_o = any_pick && picked_last && !picked.poison;
  assign release_tag_o = picked.tag;

  // Advance the return pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= {return_valid_q[ReturnStages-1:1], any_pick};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[1].client <= picked_client;
    meta_q[1].poison <= picked.poison;
    meta_q[1].last <= picked_last;
    meta_q[1].raw <= picked.raw;
    meta_q[1].search <= picked.search;
    meta_q[1].stale <= picked.stale;
    meta_q[1].beam <= picked.beam;
    meta_q[1].level <= picked.level;
    meta_q[1].grain <= picked.grain;
    meta_q[2] <= meta_q[1];
    stored_q <= stored;
  end

  // Decode every data granule
  for (genvar granule = 0; granule < BeatGranules; granule++) begin : gen_granule
    // The syndrome itself is not reported.
    // verilator lint_off UNUSEDSIGNAL
    logic [CheckW-1:0] syndrome;
    // verilator lint_on UNUSEDSIGNAL

    nsp_secded_72_64_dec u_decode (
        .code_i({
          stored_q.data[BeatDataW+granule*CheckW+:CheckW], stored_q.data[granule*GranuleW+:GranuleW]
        }),
        .data_o(decoded[granule*GranuleW+:GranuleW]),
        .syndrome_o(syndrome),
        .corrected_o(corrected[granule]),
        .uncorrectable_o(uncorrectable[granule])
    );
  end

  // Classify the beat
  always_comb begin
    beat_d.last = meta_q[2].last;
    beat_d.data = '0;
    beat_d.status = MemOkay;
    event_d = 1'b0;
    event_data_d.kind = ErrReadResponse;
    event_data_d.unit = UnitMem;
    event_data_d.beam = meta_q[2].beam;
    event_data_d.grain = meta_q[2].grain;
    event_data_d.detail = event_detail('0, stored_q.resp, meta_q[2].client, meta_q[2].level);

    if (meta_q[2].poison) begin
      beat_d.status = MemPoison;
    end else if (meta_q[2].raw) begin
      beat_d.data = stored_q.data;
      beat_d.status = stored_q.resp[1] ? MemPoison : MemOkay;
      event_d = stored_q.resp[1] && meta_q[2].search;
    end else if (stored_q.resp[1]) begin
      beat_d.status = MemPoison;
      event_d = meta_q[2].search;
    end else if (meta_q[2].stale) begin
      beat_d.data = AxiDataW'(decoded);
    end else if (|uncorrectable) begin
      beat_d.status = MemPoison;
      event_d = meta_q[2].search;
      event_data_d.kind = ErrUncorrectable;
      event_data_d.detail =
          event_detail(uncorrectable, RespOkay, meta_q[2].client, meta_q[2].level);
    end else if (|corrected) begin
      beat_d.data = AxiDataW'(decoded);
      beat_d.status = MemCorrected;
      event_d = meta_q[2].search;
      event_data_d.kind = ErrCorrectable;
      event_data_d.detail = event_detail(corrected, RespOkay, meta_q[2].client, meta_q[2].level);
    end else begin
      beat_d.data = AxiDataW'(decoded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= 1'b0;
    end else begin
      event_q <= return_valid_q[ReturnStages-1] && event_d;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q <= beat_d;
    beat_client_q <= meta_q[2].client;
    event_data_q <= event_data_d;
  end

  assign event_valid_o = event_q;
  assign event_o = event_data_q;

  `NSP_ASSERT(BeatArrivesForBusyTag, capture_valid_q |-> capture_count < ArriveW'(MaxBurstBeats))
  `NSP_ASSERT(ReleaseOnlyComplete,
              release_valid_o |-> arrived_q[release_tag_o] == ArriveW'(picked.beats))
  `NSP_ASSERT(NoCaptureOnRelease,
              capture_valid_q && release_valid_o |-> capture_tag_q != release_tag_o)
  `NSP_ASSERT_KNOWN(ReturnValidKnown, return_valid_q)
  `NSP_ASSERT_KNOWN(RreadyKnown, m_axi_rready_o)

endmodule
