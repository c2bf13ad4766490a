// RFI error event queues

`include "nsp_assert.svh"

// Each source queues up to Depth events in a shift register whose first entry is its head. The
// port shows the state source's head when it has one and the drain source's head otherwise, so a
// state event also goes ahead of a drain event that waits at the port. The port register is loaded
// from the queues' next state, so it shows in every cycle what a select between the two heads
// would.

module nsp_rfi_events
  import nsp_pkg::*;
#(
    parameter  int unsigned Depth       = 4,
    localparam int unsigned EventLevelW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel state and span buffer scrub events
    input  logic                           state_valid_i,
    output logic                           state_ready_o,
    input  error_event_t                   state_event_i,
    output logic         [EventLevelW-1:0] state_level_o,

    // Span buffer read events
    input  logic                           drain_valid_i,
    output logic                           drain_ready_o,
    input  error_event_t                   drain_event_i,
    output logic         [EventLevelW-1:0] drain_level_o,

    // Merged events
    output logic         error_valid_o,
    input  logic         error_ready_i,
    output error_event_t error_o
);

  localparam int unsigned Sources = 2;
  localparam int unsigned StateSource = 0;
  localparam int unsigned DrainSource = 1;

  if (Depth < 2) begin : gen_depth_check
    $fatal(1, "Depth must be at least 2");
  end

  // Source queues
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0] source_ready;
  error_event_t [Sources-1:0] source_event;
  logic [Sources-1:0][EventLevelW-1:0] level_q;
  logic [Sources-1:0] head_valid;
  error_event_t [Sources-1:0] head;
  logic [Sources-1:0] take;

  // Next heads
  logic [Sources-1:0] head_valid_d;
  error_event_t [Sources-1:0] head_d;

  // Port register
  logic port_valid_q;
  error_event_t port_q;

  assign source_valid = {drain_valid_i, state_valid_i};
  assign source_event = {drain_event_i, state_event_i};

  // Pop the state head whenever the port is taken, and the drain head only behind no state head
  assign take[StateSource] = error_ready_i && head_valid[StateSource];
  assign take[DrainSource] = error_ready_i && !head_valid[StateSource] && head_valid[DrainSource];

  for (genvar source = 0; source < Sources; source++) begin : gen_source
    error_event_t [Depth-1:0] entry_q;
    error_event_t [Depth-1:0] entry_d;
    logic [EventLevelW-1:0] level_d;
    logic [EventLevelW-1:0] kept;
    logic push;

    // Take an event while the queue holds fewer than Depth
    assign source_ready[source] = level_q[source] < EventLevelW'(Depth);
    assign push = source_valid[source] && source_ready[source];
    assign kept = level_q[source] - EventLevelW'(take[source]);
    assign level_d = kept + EventLevelW'(push);

    // Shift the queue on a pop and write a push behind the events kept
    always_comb begin
      entry_d = entry_q;
      if (take[source]) begin
        entry_d = {error_event_t'('0), entry_q[Depth-1:1]};
      end
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (push && (kept == EventLevelW'(slot))) begin
          entry_d[slot] = source_event[source];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[source] <= '0;
      end else begin
        level_q[source] <= level_d;
      end
    end

    always_ff @(posedge clk_i) begin
      entry_q <= entry_d;
    end

    assign head_valid[source] = level_q[source] != '0;
    assign head[source] = entry_q[0];
    assign head_valid_d[source] = level_d != '0;
    assign head_d[source] = entry_d[0];

    `NSP_ASSERT(LevelInRange, level_q[source] <= EventLevelW'(Depth))
  end

  assign state_ready_o = source_ready[StateSource];
  assign drain_ready_o = source_ready[DrainSource];
  assign state_level_o = level_q[StateSource];
  assign drain_level_o = level_q[DrainSource];

  // Load the port with the head that shows next, state events first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
    end else begin
      port_valid_q <= |head_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    port_q <= head_valid_d[StateSource] ? head_d[StateSource] : head_d[DrainSource];
  end

  assign error_valid_o = port_valid_q;
  assign error_o = port_q;

  // Check that the port shows the first head
  `NSP_ASSERT(PortValidMatchesHeads, error_valid_o == (|head_valid))
  `NSP_ASSERT(PortShowsStateFirst, head_valid[StateSource] |-> error_o == head[StateSource])
  `NSP_ASSERT(PortShowsDrainBehind,
              !head_valid[StateSource] && head_valid[DrainSource] |-> error_o == head[DrainSource])

endmodule
