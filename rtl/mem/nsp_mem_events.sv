// Memory error reporter

`include "nsp_assert.svh"

module nsp_mem_events
  import nsp_pkg::*;
  import nsp_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Region violations from the issue stage
    input  logic         region_valid_i,
    input  error_event_t region_i,
    output logic         region_room_o,

    // Read errors from the reorder buffer
    input  logic         read_valid_i,
    input  error_event_t read_i,
    output logic         read_room_o,

    // Write errors from the response router
    input  logic         write_valid_i,
    output logic         write_ready_o,
    input  error_event_t write_i,

    // Events to the error log
    output logic         error_valid_o,
    input  logic         error_ready_i,
    output error_event_t error_o
);

  localparam int unsigned Sources = 3;
  localparam int unsigned QueueLevelW = $clog2(EventDepth + 1);
  localparam int unsigned SourceRegion = 0;
  localparam int unsigned SourceRead = 1;
  localparam int unsigned SourceWrite = 2;

  logic [Sources-1:0] in_valid;
  logic [Sources-1:0] in_ready;
  error_event_t [Sources-1:0] in_data;
  logic [Sources-1:0][QueueLevelW-1:0] level;
  logic [Sources-1:0] out_valid;
  logic [Sources-1:0] out_ready;
  error_event_t [Sources-1:0] out_data;
  logic [Sources-1:0] pick;
  error_event_t picked;
  logic merged_ready;
  logic merged_valid;
  logic held_valid;
  logic valid_d;
  logic valid_q;

  assign in_valid = {write_valid_i, read_valid_i, region_valid_i};
  assign in_data  = {write_i, read_i, region_i};

  // Queue each source
  for (genvar source = 0; source < Sources; source++) begin : gen_source
    nsp_fifo_sync #(
        .Width($bits(error_event_t)),
        .Depth(EventDepth)
    ) u_queue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(in_valid[source]),
        .in_ready_o(in_ready[source]),
        .in_data_i(in_data[source]),
        .out_valid_o(out_valid[source]),
        .out_ready_i(out_ready[source]),
        .out_data_o(out_data[source]),
        .level_o(level[source])
    );

    assign out_ready[source] = pick[source] && merged_ready;
  end

  // Leave room for every event still in a pipeline
  assign region_room_o = level[SourceRegion] < QueueLevelW'(EventDepth - IssueStages);
  assign read_room_o   = level[SourceRead] < QueueLevelW'(EventDepth - ReturnStages);
  assign write_ready_o = in_ready[SourceWrite];

  // Merge the sources
  nsp_rr_arbiter #(
      .Num(Sources)
  ) u_arbiter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (out_valid),
      .ready_i(merged_ready),
      .gnt_o  (pick)
  );

  always_comb begin
    picked = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      picked |= pick[source] ? out_data[source] : '0;
    end
  end

  assign merged_valid = |out_valid;

  nsp_skid_buffer #(
      .Width($bits(error_event_t))
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(merged_valid),
      .in_ready_o(merged_ready),
      .in_data_i(picked),
      .out_valid_o(held_valid),
      .out_ready_i(error_ready_i),
      .out_data_o(error_o)
  );

  // Register the skid buffer's next valid for the port
  // The skid's own valid drives the load enables of every held bit, a tree too deep for the
  // unit's output budget. The output stays valid while it waits, and otherwise takes the skid
  // register or the incoming event.
  assign valid_d = (held_valid && !error_ready_i) || !merged_ready || merged_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
    end
  end

  assign error_valid_o = valid_q;

  `NSP_ASSERT(RegionNeverLost, region_valid_i |-> in_ready[SourceRegion])
  `NSP_ASSERT(ReadNeverLost, read_valid_i |-> in_ready[SourceRead])
  `NSP_ASSERT(ValidMatchesSkid, error_valid_o == held_valid)
  `NSP_ASSERT(ErrorHeldUntilReady, error_valid_o && !error_ready_i |=> error_valid_o && $stable
                                   (error_o))

endmodule
