// Beam state checker

`include "nsp_check.svh"

// Follow the flags and lookups of one beam, chosen freely
module nsp_ctrl_beam_check
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       apply_i,
    input logic                       ready_o,
    input logic                       jump_valid_i,
    input logic                       jump_ready_o,
    input logic                       quarantine_valid_i,
    input logic        [   BeamW-1:0] quarantine_beam_i,
    input logic                       rejoin_valid_i,
    input logic        [   BeamW-1:0] rejoin_beam_i,
    input logic        [MaxBeams-1:0] enabled_o,
    input logic        [MaxBeams-1:0] quarantined_o,
    input logic                       entered_o,
    input beam_query_t                query_i,
    input beam_reply_t                reply_o
);

  `NSP_CHECK_START
  `NSP_CHECK_CONSTANT(beam, BeamW)

  logic enabled;
  logic quarantined;
  logic quarantine_hit;
  logic rejoin_hit;
  logic lookup;
  logic rejoin_first;
  logic seen_q;
  logic enabled_q;
  logic quarantined_q;
  logic apply_q;
  logic quarantine_hit_q;
  logic rejoin_hit_q;
  logic entered_q;
  logic rejoined_q;
  logic [BeamLookupLatency-1:0] lookup_q;
  logic [BeamLookupLatency-1:0] off_q;
  logic [BeamLookupLatency-1:0] held_q;
  logic [BeamLookupLatency-1:0] first_q;

  assign enabled = enabled_o[beam];
  assign quarantined = quarantined_o[beam];
  assign quarantine_hit = quarantine_valid_i && quarantine_beam_i == beam;
  assign rejoin_hit = rejoin_valid_i && rejoin_beam_i == beam;
  assign lookup = query_i.valid && query_i.beam == beam;
  // A lookup while the commit walk still stamps the beam takes the commit's prime start, so the
  // rejoin check starts once the walk has ended.
  assign rejoin_first = rejoined_q && enabled && !quarantined && ready_o;

  // Keep the flags and actions of the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      enabled_q <= 1'b0;
      quarantined_q <= 1'b0;
      apply_q <= 1'b0;
      quarantine_hit_q <= 1'b0;
      rejoin_hit_q <= 1'b0;
      entered_q <= 1'b0;
    end else begin
      seen_q <= 1'b1;
      enabled_q <= enabled;
      quarantined_q <= quarantined;
      apply_q <= apply_i;
      quarantine_hit_q <= quarantine_hit;
      rejoin_hit_q <= rejoin_hit;
      entered_q <= entered_o && quarantine_hit;
    end
  end

  // Mark a rejoin until the beam's next lookup, commit or sequence jump
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rejoined_q <= 1'b0;
    end else if (lookup || apply_i || (jump_valid_i && jump_ready_o)) begin
      rejoined_q <= 1'b0;
    end else if (quarantined && rejoin_hit) begin
      rejoined_q <= 1'b1;
    end
  end

  // Delay each lookup of the beam to its reply
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
      off_q <= '0;
      held_q <= '0;
      first_q <= '0;
    end else begin
      lookup_q <= {lookup_q[BeamLookupLatency-2:0], lookup};
      off_q <= {off_q[BeamLookupLatency-2:0], !enabled};
      held_q <= {held_q[BeamLookupLatency-2:0], quarantined};
      first_q <= {first_q[BeamLookupLatency-2:0], rejoin_first};
    end
  end

  // Commit only between walks, as nsp_ctrl does
  `NSP_CHECK_ASSUME(ApplyWhenReady, apply_i, ready_o)

  // Flag transitions
  `NSP_CHECK(EnableOnlyAtCommit, seen_q && enabled != enabled_q, apply_q)
  `NSP_CHECK(QuarantineOnlyEnabled, quarantined, enabled)
  `NSP_CHECK(QuarantineOnlyByFault, seen_q && quarantined && !quarantined_q,
             quarantine_hit_q && entered_q && enabled_q)
  `NSP_CHECK(EnteredQuarantines, seen_q && entered_q, quarantined)
  `NSP_CHECK(QuarantineEndsInRejoinOrCommit, seen_q && quarantined_q && !quarantined,
             rejoin_hit_q || apply_q)

  // Reported states
  `NSP_CHECK(ReplyOff, lookup_q[BeamLookupLatency-1] && off_q[BeamLookupLatency-1],
             reply_o.valid && reply_o.state == BeamOff)
  `NSP_CHECK(
      ReplyQuarantine,
      lookup_q[BeamLookupLatency-1] && !off_q[BeamLookupLatency-1] && held_q[BeamLookupLatency-1],
      reply_o.valid && reply_o.state == BeamQuarantine)
  `NSP_CHECK(
      ReplySearching,
      lookup_q[BeamLookupLatency-1] && !off_q[BeamLookupLatency-1] && !held_q[BeamLookupLatency-1],
      reply_o.valid && (reply_o.state == BeamPrime || reply_o.state == BeamRun || reply_o.state == BeamRejoin))
  `NSP_CHECK(ReplyRejoinAfterRelease, lookup_q[BeamLookupLatency-1] && first_q[BeamLookupLatency-1],
             reply_o.state == BeamRejoin)

endmodule

bind nsp_ctrl_beam nsp_ctrl_beam_check u_ctrl_beam_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .apply_i(apply_i),
    .ready_o(ready_o),
    .jump_valid_i(jump_valid_i),
    .jump_ready_o(jump_ready_o),
    .quarantine_valid_i(quarantine_valid_i),
    .quarantine_beam_i(quarantine_beam_i),
    .rejoin_valid_i(rejoin_valid_i),
    .rejoin_beam_i(rejoin_beam_i),
    .enabled_o(enabled_o),
    .quarantined_o(quarantined_o),
    .entered_o(entered_o),
    .query_i(query_i),
    .reply_o(reply_o)
);
