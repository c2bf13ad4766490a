// RAM initialization walk

`include "nsp_assert.svh"

// init_i starts a walk from word 0 that steps one word a cycle up to last_i with busy_o high, and
// is ignored while a walk runs. done_o rises after the last word and falls at the next start.
module nsp_init_walk #(
    parameter int unsigned AddrW = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             init_i,
    input  logic [AddrW-1:0] last_i,
    output logic             busy_o,
    output logic             done_o,
    output logic [AddrW-1:0] addr_o
);

  logic busy_q;
  logic done_q;
  logic [AddrW-1:0] addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      addr_q <= '0;
    end else if (busy_q) begin
      addr_q <= addr_q + 1'b1;
      if (addr_q == last_i) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end else if (init_i) begin
      busy_q <= 1'b1;
      done_q <= 1'b0;
      addr_q <= '0;
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign addr_o = addr_q;

  `NSP_ASSERT(DoneOnlyWhenIdle, done_q |-> !busy_q)

endmodule
