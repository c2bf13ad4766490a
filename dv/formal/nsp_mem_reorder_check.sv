// Read reorder checker

`include "nsp_check.svh"

// Follow one read, chosen freely, from its order entry to its last beat at the client
module nsp_mem_reorder_check
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             order_push_i,
    input mem_client_e                      order_client_i,
    input mem_read_order_t                  order_i,
    input logic            [NumClients-1:0] order_room_o,
    input logic                             m_axi_rvalid_i,
    input logic                             m_axi_rready_o,
    input logic            [    AxiIdW-1:0] m_axi_rid_i,
    input logic                             release_valid_o,
    input logic            [      TagW-1:0] release_tag_o,
    input logic            [NumClients-1:0] read_valid_o,
    input logic            [NumClients-1:0] read_ready_i,
    input mem_read_t       [NumClients-1:0] read_o,

    // The valid of each client's output buffer, which the port's valid register follows
    input logic [NumClients-1:0] buffer_valid_i,

    // The buffer's beat count per tag and its capture stage
    input logic [BeatIndexW:0] arrived_i      [ReadTags],
    input logic                capture_valid_i,
    input logic [    TagW-1:0] capture_tag_i
);

  localparam int unsigned OutstandingW = $clog2(ReadOrderDepth + 1) + 1;

  // The proof keeps at most four reads in flight, each with a tag from the four lowest, as the
  // pool hands them out
  localparam int unsigned ProofTags = 4;

  `NSP_CHECK_START
  `NSP_CHECK_CHOICE(watch, 1)

  logic r_fire;
  logic [TagW-1:0] r_tag;
  logic [ReadTags-1:0] busy_q;
  logic [BurstW-1:0] remaining_q[ReadTags];
  logic [BurstW-1:0] beats_q[ReadTags];
  logic [NumClients-1:0] done;
  logic [NumClients-1:0][OutstandingW-1:0] outstanding_q;
  logic [OutstandingW-1:0] in_flight_q;
  logic watching_q;
  mem_client_e client_q;
  mem_read_order_t watched_q;
  logic [OutstandingW-1:0] ahead_q;
  logic [BurstW-1:0] delivered_q;
  logic [BurstW:0] arrived_q;
  logic watched_beat;
  logic released_q;
  logic watched_tag;

  assign r_fire = m_axi_rvalid_i && m_axi_rready_o;
  assign r_tag  = TagW'(m_axi_rid_i);

  // Mirror the tags in use and the beats that each still awaits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      for (int unsigned tag = 0; tag < ReadTags; tag++) begin
        remaining_q[tag] <= '0;
        beats_q[tag] <= '0;
      end
    end else begin
      for (int unsigned tag = 0; tag < ReadTags; tag++) begin
        if (order_push_i && !order_i.poison && order_i.tag == TagW'(tag)) begin
          busy_q[tag] <= 1'b1;
          remaining_q[tag] <= order_i.beats;
          beats_q[tag] <= order_i.beats;
        end else begin
          if (release_valid_o && release_tag_o == TagW'(tag)) begin
            busy_q[tag] <= 1'b0;
          end
          if (r_fire && r_tag == TagW'(tag)) begin
            remaining_q[tag] <= remaining_q[tag] - 1'b1;
          end
        end
      end
    end
  end

  // Tie the buffer's beat counts to the mirror. These strengthen the induction and hold anyway.
  for (genvar tag = 0; tag < ReadTags; tag++) begin : gen_tag
    logic capturing;
    logic [BurstW:0] accounted;

    assign capturing = capture_valid_i && capture_tag_i == TagW'(tag);
    assign accounted = (BurstW + 1)'(arrived_i[tag]) + (BurstW + 1)'(capturing)
        + (BurstW + 1)'(remaining_q[tag]);

    `NSP_CHECK(IdleTagEmpty, !busy_q[tag], arrived_i[tag] == '0 && !capturing)
    `NSP_CHECK(BusyTagAccounted, busy_q[tag], accounted == (BurstW + 1)'(beats_q[tag]))
  end

  // Count the reads of each client still to be answered
  for (genvar client = 0; client < NumClients; client++) begin : gen_client
    assign done[client] = read_valid_o[client] && read_ready_i[client] && read_o[client].last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q[client] <= '0;
      end else begin
        outstanding_q[client] <= outstanding_q[client]
            + OutstandingW'(order_push_i && order_client_i == mem_client_e'(client))
            - OutstandingW'(done[client]);
      end
    end

    `NSP_CHECK(AnswerOnlyOutstanding, read_valid_o[client], outstanding_q[client] != '0)
  end

  // Count the reads in flight over every client
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + OutstandingW'(order_push_i) - OutstandingW'($countones(done));
    end
  end

  // Issue the way nsp_mem_read_issue does, and return R beats the way AXI allows
  `NSP_CHECK_ASSUME(PushWithRoom, order_push_i,
                    32'(order_client_i) < NumClients && order_room_o[order_client_i])
  `NSP_CHECK_ASSUME(PushFreeTag, order_push_i && !order_i.poison,
                    !busy_q[order_i.tag] && 32'(order_i.tag) < ProofTags)
  `NSP_CHECK_ASSUME(PushFewReads, order_push_i, 32'(in_flight_q) < ProofTags)
  `NSP_CHECK_ASSUME(PushSomeBeats, order_push_i,
                    order_i.beats != '0 && order_i.beats <= BurstW'(MaxBurstBeats))
  `NSP_CHECK_ASSUME(BeatWithinBurst, r_fire, busy_q[r_tag] && remaining_q[r_tag] != '0)

  // Follow the watched read. Once its tag is released, the tag's beats belong to a later read.
  assign watched_tag = watching_q && !watched_q.poison && !released_q;

  assign watched_beat = watching_q && ahead_q == '0 && read_valid_o[client_q]
      && read_ready_i[client_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      client_q <= ClientFar;
      watched_q <= '0;
      ahead_q <= '0;
      delivered_q <= '0;
      arrived_q <= '0;
      released_q <= 1'b0;
    end else if (watching_q) begin
      if (watched_beat && read_o[client_q].last) begin
        watching_q <= 1'b0;
      end
      if (done[client_q] && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (watched_beat) begin
        delivered_q <= delivered_q + 1'b1;
      end
      if (watched_tag && r_fire && r_tag == watched_q.tag) begin
        arrived_q <= arrived_q + 1'b1;
      end
      if (watched_tag && release_valid_o && release_tag_o == watched_q.tag) begin
        released_q <= 1'b1;
      end
    end else if (order_push_i && watch) begin
      watching_q <= 1'b1;
      client_q <= order_client_i;
      watched_q <= order_i;
      ahead_q <= outstanding_q[order_client_i] - OutstandingW'(done[order_client_i]);
      delivered_q <= '0;
      arrived_q <= '0;
      released_q <= 1'b0;
    end
  end

  // The proof's order queues are shorter than the product's, but hold every read it keeps in flight
  `NSP_CHECK(RoomForFewReads, 32'(in_flight_q) < ProofTags, order_room_o == '1)

  // The registered port valid equals each buffer's own
  `NSP_CHECK(ReadValidFollowsBuffer, 1'b1, read_valid_o == buffer_valid_i)

  // Tags leave once
  `NSP_CHECK(ReleaseBusyTag, release_valid_o, busy_q[release_tag_o])
  `NSP_CHECK(ReleaseWatchedWhenArrived,
             release_valid_o && watched_tag && release_tag_o == watched_q.tag,
             arrived_q == (BurstW + 1)'(watched_q.beats))

  // The watched read is answered in order, whole and after its data
  `NSP_CHECK(WatchedInside, watching_q, ahead_q < outstanding_q[client_q])
  `NSP_CHECK(WatchedLastOnFinalBeat, watched_beat,
             read_o[client_q].last == (delivered_q == BurstW'(watched_q.beats - 1'b1)))
  `NSP_CHECK(WatchedBeatArrived, watched_beat && !watched_q.poison,
             (BurstW + 1)'(delivered_q) < arrived_q)
  `NSP_CHECK(WatchedPoisonMarked, watched_beat && watched_q.poison,
             read_o[client_q].status == MemPoison)

endmodule

bind nsp_mem_reorder nsp_mem_reorder_check u_mem_reorder_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .order_push_i(order_push_i),
    .order_client_i(order_client_i),
    .order_i(order_i),
    .order_room_o(order_room_o),
    .m_axi_rvalid_i(m_axi_rvalid_i),
    .m_axi_rready_o(m_axi_rready_o),
    .m_axi_rid_i(m_axi_rid_i),
    .release_valid_o(release_valid_o),
    .release_tag_o(release_tag_o),
    .read_valid_o(read_valid_o),
    .read_ready_i(read_ready_i),
    .read_o(read_o),
    .buffer_valid_i(out_valid),
    .arrived_i(arrived_q),
    .capture_valid_i(capture_valid_q),
    .capture_tag_i(capture_tag_q)
);
