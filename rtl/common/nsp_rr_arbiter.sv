// Round-robin arbiter

`include "nsp_assert.svh"

// gnt_o follows req_i in the same cycle. The pointer moves past the granted client when ready_i
// accepts the grant.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_rr_arbiter #(
    parameter int unsigned Num = 4
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic [Num-1:0] req_i,
    input  logic           ready_i,
    output logic [Num-1:0] gnt_o
);

  logic [Num-1:0] priority_mask_q;
  logic [Num-1:0] masked;
  logic [Num-1:0] masked_grant;
  logic [Num-1:0] plain_grant;

  // Grant the lowest request at or above the pointer, else the lowest request
  assign masked = req_i & priority_mask_q;
  assign masked_grant = masked & (~masked + 1'b1);
  assign plain_grant = req_i & (~req_i + 1'b1);
  assign gnt_o = (|masked) ? masked_grant : plain_grant;

  // Move the pointer past the accepted grant. The mask holds ones from the pointer upward.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
    end else if (ready_i && (|gnt_o)) begin
      priority_mask_q <= ~((gnt_o << 1) - 1'b1);
    end
  end

  `NSP_ASSERT(GrantOneHot, $onehot0(gnt_o))
  `NSP_ASSERT(GrantOnlyRequested, (gnt_o & ~req_i) == '0)
  `NSP_ASSERT(GrantWhenRequested, (|req_i) |-> (|gnt_o))
  `NSP_ASSERT_KNOWN(GrantKnown, gnt_o)

endmodule
