// Skid buffer

`include "nsp_assert.svh"

// Both outputs come from registers, so no combinational path runs between the two sides. An item
// is valid at the output one cycle after it is accepted.

// Assertions sample rst_ni in disable iff beside its use as the asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module nsp_skid_buffer #(
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic out_valid_q;
  logic skid_valid_q;
  logic [Width-1:0] out_data_q;
  logic [Width-1:0] skid_data_q;
  logic out_free;

  assign out_free = out_ready_i || !out_valid_q;
  assign in_ready_o = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;

  // Track valid flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Move data into the output or the skid register
  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!out_free && in_ready_o) begin
      skid_data_q <= in_data_i;
    end
  end

  `NSP_ASSERT(OutHeldUntilReady, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `NSP_ASSERT(SkidOnlyWhenOutValid, skid_valid_q |-> out_valid_q)
  `NSP_ASSERT_KNOWN(OutValidKnown, out_valid_o)

endmodule
