// Error event merge

`include "nsp_assert.svh"

module nsp_cand_events
  import nsp_pkg::*;
#(
    parameter int unsigned NumSources  = 3,
    parameter int unsigned SourceDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Events, dropped and counted when their queue is full
    input  logic         [NumSources-1:0] event_valid_i,
    input  error_event_t [NumSources-1:0] event_i,
    output logic         [          31:0] error_lost_o,

    // Event port to the control unit
    output logic         error_valid_o,
    input  logic         error_ready_i,
    output error_event_t error_o
);

  localparam int unsigned EventW = $bits(error_event_t);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutLevelW = $clog2(OutDepth + 1);
  localparam int unsigned LostW = $clog2(NumSources + 1);

  logic [NumSources-1:0] source_ready;
  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_pop;
  logic [NumSources-1:0] grant;
  error_event_t [NumSources-1:0] source_event;
  error_event_t granted;
  logic out_ready;
  logic [OutLevelW-1:0] out_level;

  // Queue each source
  for (genvar source = 0; source < NumSources; source++) begin : gen_source
    nsp_fifo_sync #(
        .Width(EventW),
        .Depth(SourceDepth)
    ) u_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i(event_valid_i[source]),
        .in_ready_o(source_ready[source]),
        .in_data_i(event_i[source]),
        .out_valid_o(source_valid[source]),
        .out_ready_i(source_pop[source]),
        .out_data_o(source_event[source]),
        .level_o()
    );
  end

  logic [NumSources-1:0] dropped;
  logic [NumSources-1:0] dropped_q;
  logic [LostW-1:0] lost_now;

  assign dropped = event_valid_i & ~source_ready;

  // Register the drops before their count. A candidate's drop follows a late input port, and
  // synthesis, which sees no port delays, can put it at the far end of the count's carry chain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= dropped;
    end
  end

  // Count the drops, saturating
  always_comb begin
    lost_now = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      lost_now = lost_now + LostW'(dropped_q[source]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_lost_o <= '0;
    end else if (error_lost_o > ~32'(lost_now)) begin
      error_lost_o <= '1;
    end else begin
      error_lost_o <= error_lost_o + 32'(lost_now);
    end
  end

  // Take one source a cycle into the output queue
  nsp_rr_arbiter #(
      .Num(NumSources)
  ) u_arbiter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (source_valid),
      .ready_i(out_ready),
      .gnt_o  (grant)
  );

  assign source_pop = out_ready ? grant : '0;

  always_comb begin
    granted = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (grant[source]) begin
        granted = source_event[source];
      end
    end
  end

  nsp_fifo_sync #(
      .Width(EventW),
      .Depth(OutDepth)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(|grant),
      .in_ready_o(out_ready),
      .in_data_i(granted),
      .out_valid_o(error_valid_o),
      .out_ready_i(error_ready_i),
      .out_data_o(error_o),
      .level_o(out_level)
  );

  `NSP_ASSERT(ErrorHeld, error_valid_o && !error_ready_i |=> error_valid_o && $stable(error_o))
  `NSP_ASSERT(PopOnlyValid, (source_pop & ~source_valid) == '0)
  `NSP_ASSERT(OutBound, 32'(out_level) <= OutDepth)
  `NSP_ASSERT_KNOWN(ErrorValidKnown, error_valid_o)


  // Drop an event at a full queue
  `NSP_COVER(CoverEventDropped, dropped != '0)

endmodule
