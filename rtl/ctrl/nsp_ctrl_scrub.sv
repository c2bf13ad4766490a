// Patrol scrub scheduler

`include "nsp_assert.svh"

module nsp_ctrl_scrub
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input logic        enable_i,
    input logic [31:0] interval_i,

    // One request and answer per target
    output logic          [NumScrubTargets-1:0] req_o,
    input  scrub_answer_t [NumScrubTargets-1:0] answer_i,

    // Words scrubbed
    output logic [31:0] words_o
);

  localparam int unsigned TargetW = $clog2(NumScrubTargets);

  logic [31:0] timer_q;
  logic [31:0] interval_last_q;
  logic interval_on_q;
  logic [TargetW-1:0] target_q;
  logic [NumScrubTargets-1:0] pending_q;
  logic [NumScrubTargets-1:0] granted;
  logic [NumScrubTargets-1:0] granted_q;
  logic [$clog2(NumScrubTargets+1)-1:0] granted_count_q;
  logic [31:0] words_q;
  logic step;

  // Request one word every SCRUB_INTERVAL cycles, from the targets in turn. The timer counts up,
  // so a smaller interval takes effect at once.
  assign step = enable_i && interval_on_q && (timer_q >= interval_last_q);

  always_comb begin
    for (int t = 0; t < NumScrubTargets; t++) begin
      granted[t] = pending_q[t] && answer_i[t].gnt;
    end
  end

  // Count the grants two cycles late. A grant depends on the functional requests that reach the
  // target RAM in the same cycle, so it arrives late, and the count is added a cycle after it is
  // formed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      interval_last_q <= '0;
      interval_on_q <= 1'b0;
      target_q <= '0;
      pending_q <= '0;
      granted_q <= '0;
      granted_count_q <= '0;
      words_q <= '0;
    end else begin
      pending_q <= pending_q & ~granted;
      interval_last_q <= interval_i - 1'b1;
      interval_on_q <= interval_i != '0;
      if (step || !interval_on_q) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
      end
      if (step) begin
        pending_q[target_q] <= 1'b1;
        target_q <= (target_q == TargetW'(NumScrubTargets - 1)) ? '0 : target_q + 1'b1;
      end
      granted_q <= granted;
      granted_count_q <= $bits(granted_count_q)'($countones(granted_q));
      words_q <= words_q + 32'(granted_count_q);
    end
  end

  assign req_o   = pending_q;
  assign words_o = words_q;

  // A target answers only a request
  for (genvar t = 0; t < NumScrubTargets; t++) begin : gen_check
    `NSP_ASSERT(GrantNeedsRequest, answer_i[t].gnt |-> req_o[t])
  end
  `NSP_ASSERT_KNOWN(RequestKnown, req_o)

endmodule
