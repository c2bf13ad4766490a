// Cluster compare stage

`include "nsp_assert.svh"

module nsp_cluster_match
  import nsp_pkg::*;
  import nsp_cluster_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  beat_t                in_i,
    input  cluster_t [Slots-1:0] clusters_i,
    input  logic     [Slots-1:0] open_slot_i,
    input  logic                 apply_i,
    input  logic                 fold_i,
    input  logic                 advance_i,
    output logic                 stage_valid_o,
    output beat_t                stage_o,
    output logic     [Slots-1:0] stage_match_o,
    output logic     [Slots-1:0] stage_target_o,
    output logic     [Slots-1:0] stage_target_inverse_o,
    output logic     [Slots-1:0] stage_pending_o,
    output logic     [Slots-1:0] stage_source_o,
    output logic     [Slots-1:0] stage_source_inverse_o
);

  logic stage_valid_q;
  beat_t stage_q;
  logic [Slots-1:0] match_q;
  logic [Slots-1:0] target_q;
  logic [Slots-1:0] target_inverse_q;
  logic [Slots-1:0] pending_q;
  logic [Slots-1:0] source_q;
  logic [Slots-1:0] source_inverse_q;

  logic [Slots-1:0] above_sweep_low;
  logic [Slots-1:0] above_time_low;
  logic [Slots-1:0] above_width_low;
  logic [Slots-1:0] below_sweep_high;
  logic [Slots-1:0] below_time_high;
  logic [Slots-1:0] below_width_high;
  logic [Slots-1:0] raw_match;
  logic [2:0] above_point;
  logic [2:0] below_point;
  logic [2:0] merged_above;
  logic [2:0] merged_below;
  logic merged_match;
  logic point_match;
  logic forward;
  logic [Slots-1:0] match;
  logic [Slots-1:0] target;
  logic [Slots-1:0] pending;
  logic [Slots-1:0] remaining;

  // Compare the window against every stored box
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      above_sweep_low[slot] = in_i.window_high.sweep >= clusters_i[slot].low.sweep;
      above_time_low[slot] =
          !time_before(in_i.window_high.sample_time, clusters_i[slot].low.sample_time);
      above_width_low[slot] = in_i.window_high.width >= clusters_i[slot].low.width;
      below_sweep_high[slot] = in_i.window_low.sweep <= clusters_i[slot].high.sweep;
      below_time_high[slot] =
          !time_before(clusters_i[slot].high.sample_time, in_i.window_low.sample_time);
      below_width_high[slot] = in_i.window_low.width <= clusters_i[slot].high.width;
      raw_match[slot] = clusters_i[slot].valid && above_sweep_low[slot] && above_time_low[slot]
          && above_width_low[slot] && below_sweep_high[slot] && below_time_high[slot]
          && below_width_high[slot];
    end
  end

  // Compare the window against the hit being applied
  assign above_point[0] = in_i.window_high.sweep >= stage_q.point.sweep;
  assign above_point[1] = !time_before(in_i.window_high.sample_time, stage_q.point.sample_time);
  assign above_point[2] = in_i.window_high.width >= stage_q.point.width;
  assign below_point[0] = in_i.window_low.sweep <= stage_q.point.sweep;
  assign below_point[1] = !time_before(stage_q.point.sample_time, in_i.window_low.sample_time);
  assign below_point[2] = in_i.window_low.width <= stage_q.point.width;

  // The box after a merge bounds its parts and the hit, so each of its edges passes
  // exactly when the same edge of one part passes. Slots already folded keep their boxes.
  assign merged_above[0] = (|(above_sweep_low & match_q)) || above_point[0];
  assign merged_above[1] = (|(above_time_low & match_q)) || above_point[1];
  assign merged_above[2] = (|(above_width_low & match_q)) || above_point[2];
  assign merged_below[0] = (|(below_sweep_high & match_q)) || below_point[0];
  assign merged_below[1] = (|(below_time_high & match_q)) || below_point[1];
  assign merged_below[2] = (|(below_width_high & match_q)) || below_point[2];
  assign merged_match = (&merged_above) && (&merged_below);
  assign point_match = (&above_point) && (&below_point);

  // Forward the hit that is applied in this cycle
  assign forward = apply_i && stage_valid_q && !stage_q.is_header;

  always_comb begin
    match = raw_match;
    if (in_i.is_header) begin
      match = '0;
    end else if (forward && (match_q != '0)) begin
      match = (raw_match & ~match_q) | (merged_match ? target_q : '0);
    end else if (forward) begin
      match = (raw_match & ~open_slot_i) | (point_match ? open_slot_i : '0);
    end
  end

  // Pick the lowest matching slot as the merge target
  assign target = match & (~match + 1'b1);
  assign in_ready_o = advance_i;

  // Find the slots still to fold after an advance or a fold
  assign pending = match & ~target;
  assign remaining = pending_q & (pending_q - 1'b1);

  // Keep the lowest pending slot as the next fold source, and a second copy of the target and
  // of the source, inverted so that synthesis does not merge it with the first. The table selects
  // the target with one copy and steers the updates with the other, and splits the select of the
  // source between its copies, which halves the fanout of each flop on the merge path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      match_q <= '0;
      target_q <= '0;
      target_inverse_q <= '1;
      pending_q <= '0;
      source_q <= '0;
      source_inverse_q <= '1;
    end else if (advance_i) begin
      stage_valid_q <= in_valid_i;
      match_q <= match;
      target_q <= target;
      target_inverse_q <= ~target;
      pending_q <= pending;
      source_q <= pending & (~pending + 1'b1);
      source_inverse_q <= ~(pending & (~pending + 1'b1));
    end else if (fold_i) begin
      pending_q <= remaining;
      source_q <= remaining & (~remaining + 1'b1);
      source_inverse_q <= ~(remaining & (~remaining + 1'b1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      stage_q <= in_i;
    end
  end

  assign stage_valid_o = stage_valid_q;
  assign stage_o = stage_q;
  assign stage_match_o = match_q;
  assign stage_target_o = target_q;
  assign stage_target_inverse_o = target_inverse_q;
  assign stage_pending_o = pending_q;
  assign stage_source_o = source_q;
  assign stage_source_inverse_o = source_inverse_q;

  `NSP_ASSERT(TargetOneHot, $onehot0(target_q))
  `NSP_ASSERT(TargetCopiesAgree, target_inverse_q == ~target_q)
  `NSP_ASSERT(SourceLowestPending, source_q == (pending_q & (~pending_q + 1'b1)))
  `NSP_ASSERT(SourceCopiesAgree, source_inverse_q == ~source_q)
  `NSP_ASSERT(TargetInMatch, (target_q & ~match_q) == '0)
  `NSP_ASSERT(PendingInMatch, (pending_q & (target_q | ~match_q)) == '0)
  `NSP_ASSERT(FoldOnlyPending, fold_i |-> pending_q != '0 && !advance_i)
  `NSP_ASSERT(OpenSlotOneHot, forward && match_q == '0 |-> $onehot(open_slot_i))
  `NSP_ASSERT_KNOWN(StageValidKnown, stage_valid_o)

endmodule
