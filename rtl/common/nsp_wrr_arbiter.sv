// Weighted round-robin arbiter

`include "nsp_assert.svh"

// A client keeps the pointer for up to its weight in accepted grants, then the pointer moves past
// it. A client that stops requesting loses the rest of its turn.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_wrr_arbiter #(
    parameter int unsigned Num = 4,
    parameter int unsigned WeightW = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [Num-1:0]              req_i,
    input  logic [Num-1:0][WeightW-1:0] weight_i,
    input  logic                        ready_i,
    output logic [Num-1:0]              gnt_o
);

  logic [Num-1:0] priority_mask_q;
  logic [Num-1:0] hold_q;
  logic [WeightW-1:0] count_q;
  logic [Num-1:0] masked;
  logic [Num-1:0] masked_grant;
  logic [Num-1:0] plain_grant;
  logic [WeightW-1:0] grant_weight;
  logic [WeightW-1:0] next_count;
  logic grant_done;

  // Grant the lowest request at or above the pointer, else the lowest request
  assign masked = req_i & priority_mask_q;
  assign masked_grant = masked & (~masked + 1'b1);
  assign plain_grant = req_i & (~req_i + 1'b1);
  assign gnt_o = (|masked) ? masked_grant : plain_grant;

  // Select the weight of the granted client
  always_comb begin
    grant_weight = '0;
    for (int unsigned client = 0; client < Num; client++) begin
      grant_weight |= gnt_o[client] ? weight_i[client] : '0;
    end
  end

  // Count consecutive grants. A weight of zero counts as one.
  assign next_count = (gnt_o == hold_q) ? count_q + 1'b1 : WeightW'(1);
  assign grant_done = next_count >= grant_weight;

  // Keep the pointer on the client until its weight is used up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
      hold_q <= '0;
      count_q <= '0;
    end else if (ready_i && (|gnt_o)) begin
      if (grant_done) begin
        priority_mask_q <= ~((gnt_o << 1) - 1'b1);
        hold_q <= '0;
        count_q <= '0;
      end else begin
        priority_mask_q <= ~(gnt_o - 1'b1);
        hold_q <= gnt_o;
        count_q <= next_count;
      end
    end
  end

  `NSP_ASSERT(GrantOneHot, $onehot0(gnt_o))
  `NSP_ASSERT(GrantOnlyRequested, (gnt_o & ~req_i) == '0)
  `NSP_ASSERT(GrantWhenRequested, (|req_i) |-> (|gnt_o))
  `NSP_ASSERT(HoldBelowWeight, (hold_q != '0) |-> $onehot(hold_q))
  `NSP_ASSERT_KNOWN(GrantKnown, gnt_o)

endmodule
