// Cluster table and item sequencer

`include "nsp_assert.svh"

module nsp_cluster_table
  import nsp_pkg::*;
  import nsp_cluster_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Compare stage
    input  logic                 stage_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The window was used by the compare stage; the table needs the point only.
    input  beat_t                stage_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [Slots-1:0] stage_match_i,
    input  logic     [Slots-1:0] stage_target_i,
    input  logic     [Slots-1:0] stage_target_inverse_i,
    input  logic     [Slots-1:0] stage_pending_i,
    input  logic     [Slots-1:0] stage_source_i,
    input  logic     [Slots-1:0] stage_source_inverse_i,
    output logic                 advance_o,
    output logic                 apply_o,
    output logic                 fold_o,
    output cluster_t [Slots-1:0] clusters_o,
    output logic     [Slots-1:0] open_slot_o,

    // Table store
    input  logic                     ram_ready_i,
    output logic                     ram_req_o,
    output logic                     ram_write_o,
    output logic    [TableAddrW-1:0] ram_addr_o,
    output record_t                  ram_wdata_o,
    input  logic                     ram_rvalid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The record's pad bits carry nothing.
    input  record_t                  ram_rdata_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     ram_rpoison_i,

    // Candidates, triggers and progress events
    output logic           cand_valid_o,
    input  logic           cand_ready_i,
    output candidate_t     cand_o,
    output logic           trigger_valid_o,
    input  logic           trigger_room_i,
    output trigger_event_t trigger_o,

    // Item progress
    output epoch_pulse_t              retire_o,
    output logic         [GrainW-1:0] grain_o
);

  typedef enum logic [3:0] {
    StateRun,
    StateSwap,
    StateStore,
    StateLoad,
    StateSwapDone,
    StateReach,
    StateMinimum,
    StateMinimumLast,
    StateThreshold,
    StateVector,
    StateEmit,
    StateRetire
  } state_e;

  state_e state_q;
  state_e state_d;

  // Resident table and item context
  cluster_t [Slots-1:0] clusters_q;
  cluster_t [Slots-1:0] clusters_d;
  reach_t [NumLevels-1:0] reach_q;
  reach_t [NumLevels-1:0] reach_d;
  logic [BeamW-1:0] resident_beam_q;
  logic resident_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The beam state, prime start and linking lengths of sweep and width play no part here.
  item_header_t item_q;
  settings_t settings_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [BeamCountW-1:0] beams_q;
  logic beams_valid_q;
  logic dropping_q;
  logic flushing_q;
  logic [BeamCountW-1:0] drop_end_q;
  logic [BeamW-1:0] target_beam_q;

  // Swap counters
  logic [SlotW:0] issue_slot_q;
  logic [SlotW:0] return_slot_q;

  // Close sweep
  reach_t minimum_q;
  logic [SampleTimeW-1:0] threshold_q;
  logic [Slots-1:0] close_q;
  logic [Slots-1:0] flushed_q;
  logic [Slots-1:0] close_pick;

  // Slot choice for the next new cluster
  logic [Slots-1:0] open_slot_q;
  logic [Slots-1:0] valid_d;
  logic [Slots-1:0] open_slot_d;
  logic full_q;

  // Trigger snapshot request
  logic trigger_pending_q;
  logic [Slots-1:0] trigger_slot_q;

  // Retire port
  logic retire_idle_q;
  logic [EpochW-1:0] retire_epoch_inverse_q;

  logic stage_hit;
  logic stage_header;
  logic header_take;
  logic flush_start;
  logic final_step;
  logic need_force;
  logic stall;
  logic apply;
  logic fold;
  logic [Slots-1:0] fold_source;
  logic trigger_fire;
  logic [Slots-1:0] trigger_slot;
  cluster_t target_cluster;
  // verilator lint_off UNUSEDSIGNAL
  // A folded cluster's valid bit is known to be set, and the box select serves the box alone.
  cluster_t source_cluster;
  cluster_t source_box;
  // verilator lint_on UNUSEDSIGNAL
  cluster_t updated_cluster;
  cluster_t new_cluster;
  cluster_t forced_cluster;
  cluster_t close_cluster;
  cluster_t trigger_cluster;
  logic [BeamCountW-1:0] header_beams;
  logic drop_start;

  // Return the smaller or larger of two points, edge by edge
  function automatic point_t point_min(point_t a, point_t b);
    point_t result;
    result.sweep = (a.sweep < b.sweep) ? a.sweep : b.sweep;
    result.sample_time = time_before(a.sample_time, b.sample_time) ? a.sample_time : b.sample_time;
    result.width = (a.width < b.width) ? a.width : b.width;
    return result;
  endfunction

  function automatic point_t point_max(point_t a, point_t b);
    point_t result;
    result.sweep = (a.sweep > b.sweep) ? a.sweep : b.sweep;
    result.sample_time = time_before(a.sample_time, b.sample_time) ? b.sample_time : a.sample_time;
    result.width = (a.width > b.width) ? a.width : b.width;
    return result;
  endfunction

  // Rank two hits: higher S/N, then smaller width, smaller sweep, earlier time, lower level.
  // The time order is a subtraction, so it is formed beside the other fields and joined last to
  // keep it off the end of the field compare.
  function automatic logic better(point_t a, logic [SnrW-1:0] a_snr, logic [LevelW-1:0] a_level,
                                  point_t b, logic [SnrW-1:0] b_snr, logic [LevelW-1:0] b_level);
    logic fields_above;
    logic fields_equal;
    logic earlier;
    logic same_time;

    fields_above = {a_snr, ~a.width, ~a.sweep} > {b_snr, ~b.width, ~b.sweep};
    fields_equal = {a_snr, a.width, a.sweep} == {b_snr, b.width, b.sweep};
    earlier = time_before(a.sample_time, b.sample_time);
    same_time = a.sample_time == b.sample_time;
    return fields_above || (fields_equal && (earlier || (same_time && a_level < b_level)));
  endfunction

  // Take the earlier progress of two levels, a level without an item counting as reached
  function automatic reach_t reach_earlier(reach_t a, reach_t b);
    return (!b.seen || (a.seen && !grain_before(b.grain, a.grain))) ? a : b;
  endfunction

  function automatic logic [HitCountW-1:0] saturating_sum(logic [HitCountW-1:0] a,
                                                          logic [HitCountW-1:0] b);
    logic [HitCountW:0] sum;
    sum = (HitCountW + 1)'(a) + (HitCountW + 1)'(b);
    return sum[HitCountW] ? '1 : sum[HitCountW-1:0];
  endfunction

  // Form the candidate of one cluster
  // verilator lint_off UNUSEDSIGNAL
  function automatic candidate_t make_candidate(cluster_t cluster, logic [BeamW-1:0] beam,
                                                logic [EpochW-1:0] epoch, logic forced,
                                                logic flushed);
    candidate_t candidate;
    candidate.beam = beam;
    candidate.level = cluster.peak_level;
    candidate.epoch = epoch;
    candidate.sweep = cluster.peak.sweep;
    candidate.sample_time = cluster.peak.sample_time;
    candidate.width = cluster.peak.width - WidthCodeW'(cluster.peak_level);
    candidate.snr = cluster.peak_snr;
    candidate.sweep_low = cluster.low.sweep;
    candidate.sweep_high = cluster.high.sweep;
    candidate.time_low = cluster.low.sample_time;
    candidate.time_high = cluster.high.sample_time;
    candidate.hits = cluster.hits;
    candidate.forced = forced;
    candidate.flushed = flushed;
    return candidate;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Select one slot by a one-hot mask
  function automatic cluster_t select_cluster(cluster_t [Slots-1:0] clusters,
                                              logic [Slots-1:0] mask);
    cluster_t result;
    result = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      result |= clusters[slot] & {$bits(cluster_t) {mask[slot]}};
    end
    return result;
  endfunction

  assign stage_hit = stage_valid_i && !stage_i.is_header;
  assign stage_header = stage_valid_i && stage_i.is_header;

  // Take a header once its progress event has room in the trigger queue
  assign header_take = (state_q == StateRun) && stage_header && trigger_room_i;

  // Flush the item's beam once, after any drop walk and before its hits
  assign flush_start = (state_q == StateSwapDone) && !dropping_q && item_q.flush && !flushing_q;

  // Fold one merged cluster per cycle, then the hit itself
  assign final_step = stage_pending_i == '0;
  assign need_force = (stage_match_i == '0) && full_q;
  assign stall = (need_force && !cand_ready_i) || !trigger_room_i;
  assign fold = (state_q == StateRun) && stage_hit && !final_step;
  assign apply = (state_q == StateRun) && stage_hit && final_step && !stall;
  assign fold_source = stage_source_i;

  assign target_cluster = select_cluster(clusters_q, ~stage_target_inverse_i);
  assign forced_cluster = select_cluster(clusters_q, open_slot_q);
  assign close_pick = close_q & (~close_q + 1'b1);
  assign close_cluster = select_cluster(clusters_q, close_pick);
  assign trigger_cluster = select_cluster(clusters_q, trigger_slot_q);

  // Select the fold source's box with the inverted copy of its one-hot and its other fields with
  // the plain copy, which also steers the fold, so that the two copies carry similar fanout
  assign source_box = select_cluster(clusters_q, ~stage_source_inverse_i);

  always_comb begin
    source_cluster = select_cluster(clusters_q, fold_source);
    source_cluster.low = source_box.low;
    source_cluster.high = source_box.high;
  end

  // Merge a cluster or the hit into the target
  always_comb begin
    updated_cluster = target_cluster;
    if (fold) begin
      updated_cluster.low  = point_min(target_cluster.low, source_cluster.low);
      updated_cluster.high = point_max(target_cluster.high, source_cluster.high);
      if (better(
              source_cluster.peak,
              source_cluster.peak_snr,
              source_cluster.peak_level,
              target_cluster.peak,
              target_cluster.peak_snr,
              target_cluster.peak_level
          )) begin
        updated_cluster.peak = source_cluster.peak;
        updated_cluster.peak_snr = source_cluster.peak_snr;
        updated_cluster.peak_level = source_cluster.peak_level;
      end
      updated_cluster.hits = saturating_sum(target_cluster.hits, source_cluster.hits);
      updated_cluster.triggered = target_cluster.triggered || source_cluster.triggered;
      updated_cluster.older = target_cluster.older | source_cluster.older;
    end else begin
      updated_cluster.low  = point_min(target_cluster.low, stage_i.point);
      updated_cluster.high = point_max(target_cluster.high, stage_i.point);
      if (better(
              stage_i.point,
              stage_i.snr,
              stage_i.level,
              target_cluster.peak,
              target_cluster.peak_snr,
              target_cluster.peak_level
          )) begin
        updated_cluster.peak = stage_i.point;
        updated_cluster.peak_snr = stage_i.snr;
        updated_cluster.peak_level = stage_i.level;
      end
      updated_cluster.hits = saturating_sum(target_cluster.hits, HitCountW'(1));
    end
  end

  // Open a cluster from the hit alone
  always_comb begin
    new_cluster = '0;
    new_cluster.valid = 1'b1;
    new_cluster.low = stage_i.point;
    new_cluster.high = stage_i.point;
    new_cluster.peak = stage_i.point;
    new_cluster.peak_snr = stage_i.snr;
    new_cluster.peak_level = stage_i.level;
    new_cluster.hits = HitCountW'(1);
  end

  // Fire the trigger the first time the peak reaches the threshold
  always_comb begin
    trigger_fire = 1'b0;
    trigger_slot = '0;
    if (apply && stage_match_i != '0) begin
      trigger_fire = !updated_cluster.triggered
          && (updated_cluster.peak_snr >= settings_q.trigger_threshold);
      trigger_slot = stage_target_i;
    end else if (apply) begin
      trigger_fire = stage_i.snr >= settings_q.trigger_threshold;
      trigger_slot = open_slot_q;
    end
  end

  // Count beams of the new epoch
  always_comb begin
    if (32'(stage_i.settings.beams_log2) > $clog2(MaxBeams)) begin
      header_beams = BeamCountW'(MaxBeams);
    end else begin
      header_beams = BeamCountW'(1) << stage_i.settings.beams_log2;
    end
  end

  assign drop_start = beams_valid_q && (header_beams < beams_q);

  // Next table state
  always_comb begin
    clusters_d = clusters_q;
    reach_d = reach_q;

    // Apply one step of a hit
    if (fold) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (stage_target_i[slot]) begin
          clusters_d[slot] = updated_cluster;
        end
        if (fold_source[slot]) begin
          clusters_d[slot].valid = 1'b0;
        end
        clusters_d[slot].older = clusters_d[slot].older
            & ~(stage_target_i & {Slots{(clusters_q[slot].older & fold_source) == '0}});
      end
    end else if (apply && stage_match_i != '0) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (stage_target_i[slot]) begin
          clusters_d[slot] = updated_cluster;
          clusters_d[slot].triggered = updated_cluster.triggered || trigger_fire;
        end
      end
    end else if (apply) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (open_slot_q[slot]) begin
          clusters_d[slot] = new_cluster;
          clusters_d[slot].triggered = trigger_fire;
        end else begin
          clusters_d[slot].older = clusters_q[slot].older | open_slot_q;
        end
      end
    end

    // Load a stored slot
    if (state_q == StateLoad && ram_rvalid_i) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (return_slot_q == (SlotW + 1)'(slot)) begin
          clusters_d[slot] = ram_rpoison_i ? '0 : ram_rdata_i.cluster;
        end
      end
      for (int unsigned level = 0; level < NumLevels; level++) begin
        if (return_slot_q == (SlotW + 1)'(level)) begin
          reach_d[level] = ram_rpoison_i ? '0 : ram_rdata_i.reach;
        end
      end
    end

    // Restart the progress of every level seen so far at the grain before a flush item
    if (flush_start) begin
      for (int unsigned level = 0; level < NumLevels; level++) begin
        if (reach_q[level].seen) begin
          reach_d[level].grain = item_q.grain - 1'b1;
        end
      end
    end

    // Record the level's progress at the end of the item
    if (state_q == StateReach) begin
      for (int unsigned level = 0; level < NumLevels; level++) begin
        if (item_q.level == LevelW'(level)) begin
          reach_d[level] = '{seen: 1'b1, grain: item_q.grain};
        end
      end
    end

    // Close the emitted cluster
    if (state_q == StateEmit && cand_ready_i) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (close_pick[slot]) begin
          clusters_d[slot].valid = 1'b0;
        end
      end
    end
  end

  // Choose the slot of the next new cluster: the lowest free one, else the oldest
  always_comb begin
    logic [Slots-1:0] free;
    logic [Slots-1:0] oldest;

    for (int unsigned slot = 0; slot < Slots; slot++) begin
      valid_d[slot] = clusters_d[slot].valid;
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      oldest[slot] = valid_d[slot] && (&(clusters_d[slot].older | ~valid_d | (Slots'(1) << slot)));
    end
    free = ~valid_d;
    open_slot_d = (free != '0) ? (free & (~free + 1'b1)) : (oldest & (~oldest + 1'b1));
  end

  // Sequence the item
  always_comb begin
    state_d   = state_q;
    advance_o = 1'b0;
    case (state_q)
      StateRun: begin
        if (!stage_valid_i) begin
          advance_o = 1'b1;
        end else if (header_take) begin
          state_d = StateSwap;
        end else if (apply && stage_i.last) begin
          state_d = StateReach;
        end else if (apply) begin
          advance_o = 1'b1;
        end
      end
      StateSwap: begin
        if (resident_valid_q && resident_beam_q == target_beam_q) begin
          state_d = StateSwapDone;
        end else if (resident_valid_q) begin
          state_d = StateStore;
        end else begin
          state_d = StateLoad;
        end
      end
      StateStore: begin
        if (issue_slot_q == (SlotW + 1)'(Slots - 1) && ram_ready_i) begin
          state_d = StateLoad;
        end
      end
      StateLoad: begin
        if (ram_rvalid_i && return_slot_q == (SlotW + 1)'(Slots - 1)) begin
          state_d = StateSwapDone;
        end
      end
      StateSwapDone: begin
        if (dropping_q || (item_q.flush && !flushing_q)) begin
          state_d = StateVector;
        end else if (stage_i.last) begin
          state_d = StateReach;
        end else begin
          state_d   = StateRun;
          advance_o = 1'b1;
        end
      end
      StateReach: state_d = StateMinimum;
      StateMinimum: state_d = StateMinimumLast;
      StateMinimumLast: state_d = StateThreshold;
      StateThreshold: state_d = StateVector;
      StateVector: state_d = StateEmit;
      StateEmit: begin
        if (close_q != '0) begin
          state_d = StateEmit;
        end else if (dropping_q) begin
          state_d = StateSwap;
        end else if (flushing_q && stage_i.last) begin
          state_d = StateReach;
        end else if (flushing_q) begin
          state_d   = StateRun;
          advance_o = 1'b1;
        end else begin
          state_d = StateRetire;
        end
      end
      StateRetire: begin
        state_d   = StateRun;
        advance_o = 1'b1;
      end
      default: state_d = StateRun;
    endcase
  end

  // Step the sequencer and its counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateRun;
      clusters_q <= '0;
      reach_q <= '0;
      resident_beam_q <= '0;
      resident_valid_q <= 1'b0;
      item_q <= '0;
      settings_q <= '0;
      beams_q <= '0;
      beams_valid_q <= 1'b0;
      dropping_q <= 1'b0;
      flushing_q <= 1'b0;
      drop_end_q <= '0;
      target_beam_q <= '0;
      issue_slot_q <= '0;
      return_slot_q <= '0;
      minimum_q <= '0;
      threshold_q <= '0;
      close_q <= '0;
      flushed_q <= '0;
      open_slot_q <= Slots'(1);
      full_q <= 1'b0;
      trigger_pending_q <= 1'b0;
      trigger_slot_q <= '0;
    end else begin
      state_q <= state_d;
      clusters_q <= clusters_d;
      reach_q <= reach_d;
      open_slot_q <= open_slot_d;
      full_q <= &valid_d;
      trigger_pending_q <= trigger_fire;
      if (trigger_fire) begin
        trigger_slot_q <= trigger_slot;
      end

      // Take the header and plan the swaps
      if (header_take) begin
        item_q <= stage_i.header;
        settings_q <= stage_i.settings;
        beams_q <= header_beams;
        beams_valid_q <= 1'b1;
        dropping_q <= drop_start;
        drop_end_q <= beams_q;
        target_beam_q <= drop_start ? BeamW'(header_beams) : stage_i.header.beam;
      end

      // Store and load one slot a cycle
      if (state_q == StateSwap) begin
        issue_slot_q  <= '0;
        return_slot_q <= '0;
      end
      if (state_q == StateStore && ram_ready_i) begin
        issue_slot_q <= (issue_slot_q == (SlotW + 1)'(Slots - 1)) ? '0 : issue_slot_q + 1'b1;
      end
      if (state_q == StateLoad && ram_ready_i && issue_slot_q != (SlotW + 1)'(Slots)) begin
        issue_slot_q <= issue_slot_q + 1'b1;
      end
      if (state_q == StateLoad && ram_rvalid_i) begin
        return_slot_q <= return_slot_q + 1'b1;
      end
      if (state_q == StateLoad && state_d == StateSwapDone) begin
        resident_beam_q  <= target_beam_q;
        resident_valid_q <= 1'b1;
      end

      // Find the time every level has reached
      if (state_q == StateMinimum) begin
        minimum_q <= reach_earlier(reach_q[0], reach_q[1]);
      end
      if (state_q == StateMinimumLast) begin
        minimum_q <= reach_earlier(minimum_q, reach_q[2]);
      end
      if (state_q == StateThreshold) begin
        threshold_q <= {minimum_q.grain, 3'b111} - SampleTimeW'(settings_q.link_time);
      end

      // Mark the clusters to close
      if (state_q == StateVector) begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          logic passed;
          passed = time_before(clusters_q[slot].high.sample_time, threshold_q);
          if (dropping_q || flushing_q) begin
            close_q[slot]   <= clusters_q[slot].valid;
            flushed_q[slot] <= 1'b1;
          end else begin
            close_q[slot]   <= clusters_q[slot].valid && passed;
            flushed_q[slot] <= 1'b0;
          end
        end
      end
      if (state_q == StateEmit && cand_ready_i) begin
        close_q <= close_q & ~close_pick;
      end

      // Mark the flush of the item's beam
      if (flush_start) begin
        flushing_q <= 1'b1;
      end
      if (state_q == StateEmit && close_q == '0 && !dropping_q) begin
        flushing_q <= 1'b0;
      end

      // Move to the next beam to drop, then to the item's own beam
      if (state_q == StateEmit && close_q == '0 && dropping_q) begin
        if (BeamCountW'(target_beam_q) + 1'b1 < drop_end_q) begin
          target_beam_q <= target_beam_q + 1'b1;
        end else begin
          dropping_q <= 1'b0;
          target_beam_q <= item_q.beam;
        end
      end
    end
  end

  // Drive the store port
  always_comb begin
    logic [SlotW-1:0] slot;

    slot = issue_slot_q[SlotW-1:0];
    ram_req_o = ram_ready_i && ((state_q == StateStore)
        || (state_q == StateLoad && issue_slot_q != (SlotW + 1)'(Slots)));
    ram_write_o = state_q == StateStore;
    ram_addr_o = (state_q == StateStore) ? {resident_beam_q, slot} : {target_beam_q, slot};
    ram_wdata_o = '0;
    ram_wdata_o.cluster = clusters_q[slot];
    if (32'(slot) < NumLevels) begin
      ram_wdata_o.reach = reach_q[slot];
    end
  end

  // Emit candidates, trigger snapshots and progress events
  assign cand_valid_o = (apply && need_force) || (state_q == StateEmit && close_q != '0);
  assign cand_o = (state_q == StateEmit) ? make_candidate(
      close_cluster, resident_beam_q, item_q.epoch, 1'b0, |(flushed_q & close_pick)
  ) : make_candidate(
      forced_cluster, resident_beam_q, item_q.epoch, 1'b1, 1'b0
  );
  assign trigger_valid_o = trigger_pending_q || header_take;

  // A snapshot leaves the cycle after its hit and a progress event as its header is taken. A
  // header follows the last hit of the item before it by the whole close sweep, so the two never
  // meet, and the events of an item follow its progress event.
  always_comb begin
    trigger_o = '0;
    if (trigger_pending_q) begin
      trigger_o.kind = TriggerHit;
      trigger_o.candidate =
          make_candidate(trigger_cluster, resident_beam_q, item_q.epoch, 1'b0, 1'b0);
    end else begin
      trigger_o.kind = TriggerProgress;
      trigger_o.candidate.beam = stage_i.header.beam;
      trigger_o.candidate.epoch = stage_i.header.epoch;
      trigger_o.candidate.sample_time = {stage_i.header.grain, 3'b000};
    end
  end

  // Register the retire pulse from the next state, and keep the item's epoch a second time. Both
  // are held inverted, so that synthesis merges them neither with the retire state's flop nor
  // with item_q, and the port leaves flops that drive nothing else.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_idle_q <= 1'b1;
      retire_epoch_inverse_q <= '1;
    end else begin
      retire_idle_q <= state_d != StateRetire;
      if (header_take) begin
        retire_epoch_inverse_q <= ~stage_i.header.epoch;
      end
    end
  end

  assign retire_o = '{valid: !retire_idle_q, epoch: ~retire_epoch_inverse_q};
  assign grain_o = item_q.grain;
  assign apply_o = apply;
  assign fold_o = fold;
  assign clusters_o = clusters_q;
  assign open_slot_o = open_slot_q;

  // The choice is mixed while a table loads and settles before the first hit
  `NSP_ASSERT(OpenSlotOneHot, state_q == StateRun |-> $onehot(open_slot_q))
  `NSP_ASSERT(ForcedOnlyWhenFull, cand_valid_o && state_q == StateRun |-> full_q)
  `NSP_ASSERT(ReturnOnlyWhileLoading, ram_rvalid_i |-> state_q == StateLoad)
  `NSP_ASSERT(TriggerHasRoom, trigger_pending_q |-> $past(trigger_room_i))
  `NSP_ASSERT(SnapshotOfTakenItem, trigger_pending_q |-> resident_beam_q == item_q.beam)
  `NSP_ASSERT(ProgressApartFromSnapshot, header_take |-> !trigger_pending_q)
  `NSP_ASSERT(TriggerSlotOneHot, trigger_pending_q |-> $onehot(trigger_slot_q))
  `NSP_ASSERT(TriggerClusterOpen, trigger_pending_q |-> trigger_cluster.valid)
  `NSP_ASSERT(HitsOnlyWhileRunning, fold || apply |-> state_q == StateRun)
  `NSP_ASSERT(RetireValidCopy, retire_o.valid == (state_q == StateRetire))
  `NSP_ASSERT(RetireEpochCopy, retire_o.epoch == item_q.epoch)
  `NSP_ASSERT(ResidentBeamInRange, resident_valid_q |-> 32'(resident_beam_q) < MaxBeams)
  `NSP_ASSERT_KNOWN(StateKnown, state_q)
  `NSP_ASSERT_KNOWN(CandValidKnown, cand_valid_o)


  // Merges, closes and triggers
  `NSP_COVER(CoverThreeWayMerge, apply && $countones(stage_match_i) >= 3)
  `NSP_COVER(CoverForceClose, apply && need_force)
  `NSP_COVER(CoverFlushOpen,
             cand_valid_o && cand_ready_i && state_q == StateEmit && (flushed_q & close_pick) != '0)
  `NSP_COVER(CoverTriggerOnMerge, apply && trigger_fire && $countones(stage_match_i) >= 2)
  `NSP_COVER(CoverProgressWait, state_q == StateRun && stage_header && !trigger_room_i)

endmodule
