// Work-item tally for epoch tracking

`include "nsp_assert.svh"

module nsp_item_tally
  import nsp_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  // Span headers accepted by nsp_rfi
  input  logic         header_i,
  input  item_header_t header_data_i,
  input  logic         header_only_i,
  input  config_t      config_i [NumEpochs],

  // One pulse per work item that will reach the cluster
  output epoch_pulse_t issue_o
);

  localparam int unsigned PendingW = 8;

  logic [PendingW-1:0] pending_q;
  logic [EpochW-1:0] epoch_q;
  logic [PendingW-1:0] items;

  // Count three level items per grain of the span, or one header-only item
  always_comb begin
    unique case (config_i[header_data_i.epoch].span)
      Span16: items = PendingW'(NumLevels * 2);
      Span32: items = PendingW'(NumLevels * 4);
      default: items = PendingW'(NumLevels);
    endcase
    if (header_only_i) begin
      items = PendingW'(1);
    end
  end

  // Issue the pending items one a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      epoch_q <= '0;
    end else if (header_i) begin
      pending_q <= items;
      epoch_q <= header_data_i.epoch;
    end else if (pending_q != '0) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  assign issue_o.valid = (pending_q != '0);
  assign issue_o.epoch = epoch_q;

  // A new span header arrives only after the last one's items are issued
  `NSP_ASSERT(TallyDrainedBeforeNextSpan, header_i |-> pending_q <= PendingW'(1))

endmodule
