// Ingest order distance

`include "nsp_assert.svh"

module nsp_ingest_distance
  import nsp_pkg::*;
  import nsp_ingest_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Global indices, and the bits and the top bit of the applied order
    input logic [   IndexW-1:0] index_i,
    input logic [   IndexW-1:0] head_i,
    input logic [DistanceW-1:0] order_mask_i,
    input logic [DistanceW-1:0] sign_mask_i,

    // Distance of the index from the head, two cycles later
    output logic [DistanceW-1:0] distance_o
);

  localparam int unsigned LowW = 24;
  localparam int unsigned HighW = IndexW - LowW;

  logic [LowW:0] low_q;
  logic [HighW:0] high_q;
  logic [HighW:0] high_borrow_q;
  logic [DistanceW-1:0] raw;
  logic sign;

  // Subtract the low half and both outcomes of the high half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
      high_q <= '0;
      high_borrow_q <= '0;
    end else begin
      low_q <= {1'b0, index_i[LowW-1:0]} - {1'b0, head_i[LowW-1:0]};
      high_q <= {1'b0, index_i[IndexW-1:LowW]} - {1'b0, head_i[IndexW-1:LowW]};
      high_borrow_q <= {1'b0, index_i[IndexW-1:LowW]} - {1'b0, head_i[IndexW-1:LowW]}
          - (HighW + 1)'(1);
    end
  end

  // Take the distance modulo the order, whose top bit is the sequence number's top bit
  assign raw  = {low_q[LowW] ? high_borrow_q : high_q, low_q[LowW-1:0]};
  assign sign = (raw & sign_mask_i) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_o <= '0;
    end else begin
      distance_o <= sign ? (raw | ~order_mask_i) : (raw & order_mask_i);
    end
  end

  `NSP_ASSERT(SignInsideOrder, (sign_mask_i & ~order_mask_i) == '0)
  `NSP_ASSERT(OneSignBit, $onehot(sign_mask_i))

endmodule
