// Error event merge

`include "nsp_assert.svh"

module nsp_error_merge
  import nsp_pkg::*;
#(
    parameter int unsigned Sources = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Events from the units, each with the further grains it covers
    input  logic         [Sources-1:0]                 in_valid_i,
    output logic         [Sources-1:0]                 in_ready_o,
    input  error_event_t [Sources-1:0]                 in_event_i,
    input  logic         [Sources-1:0][EventSpanW-1:0] in_span_i,

    // Events to the control unit
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output error_event_t                  out_event_o,
    output logic         [EventSpanW-1:0] out_span_o
);

  typedef struct packed {
    error_event_t          event_data;
    logic [EventSpanW-1:0] span;
  } spanned_event_t;

  logic [Sources-1:0] grant;
  logic merged_valid;
  logic merged_ready;
  spanned_event_t merged_event;
  spanned_event_t out_event;

  // Take one source a cycle in round robin
  nsp_rr_arbiter #(
      .Num(Sources)
  ) u_arbiter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (in_valid_i),
      .ready_i(merged_ready),
      .gnt_o  (grant)
  );

  always_comb begin
    merged_event = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      if (grant[source]) begin
        merged_event = '{event_data: in_event_i[source], span: in_span_i[source]};
      end
    end
  end

  assign merged_valid = |(in_valid_i & grant);
  assign in_ready_o   = grant & {Sources{merged_ready}};

  // Register the merged event
  nsp_skid_buffer #(
      .Width($bits(spanned_event_t))
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (merged_valid),
      .in_ready_o (merged_ready),
      .in_data_i  (merged_event),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_event)
  );

  assign out_event_o = out_event.event_data;
  assign out_span_o  = out_event.span;

  // Check the grant
  `NSP_ASSERT(GrantOneHot, $onehot0(grant))
  `NSP_ASSERT(GrantOnlyToRequests, (grant & ~in_valid_i) == '0)

endmodule
