// Ladder error event merge

`include "nsp_assert.svh"

// Each source has room for its depth in events, counting the one at the port. The port register
// takes the next event in the cycle that frees it, straight from a source when that source's queue
// is empty, so an event reaches the port in the cycle after its push. A level buffer event goes
// ahead of a grain buffer event, and an event at the port stays there until it is taken.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_ladder_events
  import nsp_pkg::*;
#(
    parameter  int unsigned LevelDepth  = 2,
    parameter  int unsigned BufferDepth = 2,
    localparam int unsigned LevelCountW = $clog2(LevelDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Level buffer events
    input  logic                           level_valid_i,
    output logic                           level_ready_o,
    input  error_event_t                   level_event_i,
    output logic         [LevelCountW-1:0] level_count_o,

    // Grain buffer events
    input  logic         buffer_valid_i,
    output logic         buffer_ready_o,
    input  error_event_t buffer_event_i,

    // Merged events
    output logic         error_valid_o,
    input  logic         error_ready_i,
    output error_event_t error_o
);

  localparam int unsigned Sources = 2;
  localparam int unsigned LevelSource = 0;
  localparam int unsigned BufferSource = 1;
  localparam int unsigned MaxDepth = (LevelDepth > BufferDepth) ? LevelDepth : BufferDepth;
  localparam int unsigned HeldW = $clog2(MaxDepth + 1);

  // Port register
  logic port_valid_q;
  logic port_source_q;
  error_event_t port_event_q;
  logic port_free;

  // Source queues
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0] source_room;
  logic [Sources-1:0] source_push;
  error_event_t [Sources-1:0] source_event;
  logic [Sources-1:0][HeldW-1:0] held;
  logic [Sources-1:0] queue_push;
  logic [Sources-1:0] queue_pop;
  logic [Sources-1:0] queue_valid;
  error_event_t [Sources-1:0] queue_head;

  // Next port event
  logic [Sources-1:0] offered;
  error_event_t [Sources-1:0] offer;
  logic [Sources-1:0] take;

  assign source_valid = {buffer_valid_i, level_valid_i};
  assign source_event = {buffer_event_i, level_event_i};

  for (genvar source = 0; source < Sources; source++) begin : gen_source
    localparam int unsigned Depth = (source == LevelSource) ? LevelDepth : BufferDepth;
    localparam int unsigned QueueLevelW = $clog2(Depth + 1);

    logic [QueueLevelW-1:0] queue_level;

    // Count the source's events in its queue and at the port
    assign held[source] = HeldW'(queue_level)
        + HeldW'(port_valid_q && (port_source_q == 1'(source)));
    assign source_room[source] = held[source] < HeldW'(Depth);
    assign source_push[source] = source_valid[source] && source_room[source];

    // Offer the queue head, or a push that finds the queue empty
    assign offered[source] = queue_valid[source] || source_push[source];
    assign offer[source] = queue_valid[source] ? queue_head[source] : source_event[source];
    assign queue_pop[source] = take[source] && queue_valid[source];
    assign queue_push[source] = source_push[source] && !(take[source] && !queue_valid[source]);

    nsp_fifo_sync #(
        .Width($bits(error_event_t)),
        .Depth(Depth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (queue_push[source]),
        .in_ready_o (),
        .in_data_i  (source_event[source]),
        .out_valid_o(queue_valid[source]),
        .out_ready_i(queue_pop[source]),
        .out_data_o (queue_head[source]),
        .level_o    (queue_level)
    );

    `NSP_ASSERT(HeldInRange, held[source] <= HeldW'(Depth))
  end

  assign level_ready_o = source_room[LevelSource];
  assign buffer_ready_o = source_room[BufferSource];
  assign level_count_o = LevelCountW'(held[LevelSource]);

  // Take the next event when the port frees, level buffer events first
  assign port_free = !port_valid_q || error_ready_i;
  assign take[LevelSource] = port_free && offered[LevelSource];
  assign take[BufferSource] = port_free && !offered[LevelSource] && offered[BufferSource];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q  <= 1'b0;
      port_source_q <= 1'(LevelSource);
    end else if (port_free) begin
      port_valid_q  <= |take;
      port_source_q <= take[BufferSource];
    end
  end

  always_ff @(posedge clk_i) begin
    if (|take) begin
      port_event_q <= take[LevelSource] ? offer[LevelSource] : offer[BufferSource];
    end
  end

  assign error_valid_o = port_valid_q;
  assign error_o = port_event_q;

  // Check the handshakes and the merge order
  `NSP_ASSERT(ErrorHoldsWhileStalled, error_valid_o && !error_ready_i |=> error_valid_o && $stable
                                      (error_o) && $stable(port_source_q))
  `NSP_ASSERT(QueuesEmptyBehindIdlePort, !port_valid_q |-> !(|queue_valid))
  `NSP_ASSERT(
      LevelEventsFirst,
      port_free && offered[LevelSource] |=> error_valid_o && (port_source_q == 1'(LevelSource)))
  `NSP_ASSERT(BufferHoldsWhileStalled,
              buffer_valid_i && !buffer_ready_o |=> buffer_valid_i && $stable(buffer_event_i))

endmodule
