// Trigger queue with hold-off

`include "nsp_assert.svh"

module nsp_cand_trigger
  import nsp_pkg::*;
  import nsp_cand_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    enable_i,
    input logic                    enable_next_i,
    input config_t [NumEpochs-1:0] config_i,

    // Hold-off state clearing during initialization
    input logic             clear_i,
    input logic [BeamW-1:0] clear_beam_i,

    // Trigger and progress events from the cluster unit
    input  logic           event_valid_i,
    output logic           event_ready_o,
    input  trigger_event_t event_i,

    // Trigger port
    output logic     trig_valid_o,
    input  logic     trig_ready_i,
    output trigger_t trig_data_o,

    // Counter updates
    input  logic              holdoff_room_i,
    output logic              holdoff_o,
    output logic [ BeamW-1:0] holdoff_beam_o,
    input  logic              sent_room_i,
    output logic              sent_o,
    output logic [ BeamW-1:0] sent_beam_o,
    output logic              overflow_o,
    output logic [ BeamW-1:0] overflow_beam_o,
    output logic [GrainW-1:0] overflow_grain_o
);

  localparam int unsigned HoldoffW = $bits(holdoff_t);
  localparam int unsigned LengthW = SweepW + 1;
  localparam int unsigned MarginW = 18;
  localparam int unsigned LengthSumW = (SweepW > MarginW ? SweepW : MarginW) + 1;
  localparam int unsigned FillW = $clog2(Depth + 1);
  localparam int unsigned WaitW = $clog2(WalkWaitCycles + 1);
  localparam int unsigned ForwardDepth = 3;

  // Accepted event with its epoch's settings
  logic accept;
  logic p0_valid_q;
  logic p0_progress_q;
  candidate_t p0_event_q;
  logic [15:0] p0_holdoff_q;
  logic [15:0] p0_dump_pre_q;
  logic [15:0] p0_dump_post_q;
  logic [SampleTimeW-1:0] p0_release;
  logic [SampleTimeW-1:0] p0_start_part;
  logic [MarginW-1:0] p0_length_part;

  // Hold-off word on its way out of the RAM
  logic p1_valid_q;
  logic p1_progress_q;
  logic p1_walk_q;
  logic [BeamW-1:0] p1_beam_q;
  // A trigger record carries no epoch, box, hit count or marks of the event
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t p1_event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SampleTimeW-1:0] p1_release_q;
  logic [SampleTimeW-1:0] p1_start_part_q;
  logic [MarginW-1:0] p1_length_part_q;
  logic [15:0] p1_dump_pre_q;
  holdoff_t ram_read_data;
  logic [SampleTimeW-1:0] p1_start;
  logic [LengthSumW-1:0] p1_length_sum;
  logic [LengthW-1:0] p1_length;

  // Compare stage, whose time is the search's progress for a walk read
  logic p2_valid_q;
  logic p2_progress_q;
  logic p2_walk_q;
  logic [BeamW-1:0] p2_beam_q;
  logic [SampleTimeW-1:0] p2_time_q;
  logic [SampleTimeW-1:0] p2_progress_time_q;
  logic p2_progress_known_q;
  logic [SampleTimeW-1:0] p2_release_q;
  holdoff_t p2_stored_q;
  trigger_t p2_record_q;
  logic [SampleTimeW-1:0] stored_difference;
  logic [SampleTimeW-1:0] stored_progress_difference;
  logic [ForwardDepth-1:0][SampleTimeW-1:0] forward_ends;
  logic [ForwardDepth-1:0][SampleTimeW-1:0] forward_differences;
  logic [ForwardDepth-1:0][SampleTimeW-1:0] forward_progress_differences;

  // Decision stage
  logic p3_valid_q;
  logic p3_progress_q;
  logic p3_walk_q;
  logic [BeamW-1:0] p3_beam_q;
  logic [SampleTimeW-1:0] p3_time_q;
  logic [SampleTimeW-1:0] p3_release_q;
  trigger_t p3_record_q;
  logic p3_stored_held_q;
  logic p3_stored_passed_q;
  logic [ForwardDepth-1:0] p3_forward_held_q;
  logic [ForwardDepth-1:0] p3_forward_passed_q;
  logic held;
  logic passed;
  logic hit;
  logic push;
  logic trigger_write;
  logic walk_drop;
  logic queue_ready;
  logic [FillW-1:0] queue_level;
  logic queue_valid;

  // Search progress
  logic progress_valid_q;
  logic [SampleTimeW-1:0] progress_q;
  logic [SampleTimeW-1:0] progress_ahead;
  logic progress_known;

  // Drop walk
  logic walk_active;
  logic walk_slot;
  logic [BeamW-1:0] walk_beam_q;
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] wait_d;
  logic claim_q;
  logic claim_d;
  logic ready_q;

  // RAM ports, and the writes of the last three cycles, newest first, which a read in flight
  // has not seen
  logic ram_read;
  logic [BeamW-1:0] ram_read_beam;
  logic ram_write;
  logic [BeamW-1:0] ram_write_beam;
  holdoff_t ram_write_data;
  logic [ForwardDepth-1:0] written_valid_q;
  logic [ForwardDepth-1:0][BeamW-1:0] written_beam_q;
  holdoff_t [ForwardDepth-1:0] written_data_q;

  // Take an event when its hold-off count cannot be lost and the walk claims no slot
  // Drive the ready from a flop, because the unit's port budget leaves no time for gates after
  // the clock insertion delay. It takes the next enable and one more hold-off reserve, so it is
  // never late and a count is never lost.
  assign claim_d = accept && (wait_d == WaitW'(WalkWaitCycles - 1));
  assign event_ready_o = ready_q;
  assign accept = event_valid_i && event_ready_o;

  // Give the walk the read port whenever no event holds it. The walk runs only after a progress
  // event has set the progress, so it drops nothing before then and never runs during the clear.
  assign walk_active = enable_i && progress_valid_q;
  assign walk_slot = walk_active && !p0_valid_q;
  assign ram_read = p0_valid_q || walk_slot;
  assign ram_read_beam = p0_valid_q ? p0_event_q.beam : walk_beam_q;

  // Count the cycles the walk goes without a slot
  assign wait_d = (walk_active && p0_valid_q) ? wait_q + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
      p0_progress_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p1_progress_q <= 1'b0;
      p1_walk_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_progress_q <= 1'b0;
      p2_walk_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p3_progress_q <= 1'b0;
      p3_walk_q <= 1'b0;
      walk_beam_q <= '0;
      wait_q <= '0;
      claim_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      p0_valid_q <= accept;
      p0_progress_q <= accept && (event_i.kind == TriggerProgress);
      p1_valid_q <= p0_valid_q;
      p1_progress_q <= p0_progress_q;
      p1_walk_q <= walk_slot;
      p2_valid_q <= p1_valid_q;
      p2_progress_q <= p1_progress_q;
      p2_walk_q <= p1_walk_q;
      p3_valid_q <= p2_valid_q;
      p3_progress_q <= p2_progress_q;
      p3_walk_q <= p2_walk_q;
      wait_q <= wait_d;

      // Claim a slot. When the event taken now makes the next cycle the walk's WalkWaitCycles-th
      // without a slot, hold back the event after it.
      claim_q <= claim_d;
      ready_q <= enable_next_i && holdoff_room_i && !claim_d;

      // Step over every beam of the build
      if (walk_slot) begin
        walk_beam_q <= (walk_beam_q == BeamW'(MaxBeams - 1)) ? '0 : walk_beam_q + 1'b1;
      end
    end
  end

  // Compute the release time and the dump window margins
  assign p0_release = p0_event_q.sample_time + SampleTimeW'(p0_holdoff_q);
  assign p0_start_part = p0_event_q.sample_time - SampleTimeW'(p0_event_q.sweep);
  assign p0_length_part = MarginW'(p0_dump_pre_q) + MarginW'(p0_dump_post_q) + 1'b1;

  // Finish the dump window
  assign p1_start = p1_start_part_q - SampleTimeW'(p1_dump_pre_q);
  assign p1_length_sum = LengthSumW'(p1_event_q.sweep) + LengthSumW'(p1_length_part_q);
  assign p1_length = (p1_length_sum > LengthSumW'({LengthW{1'b1}})) ? '1 : LengthW'(p1_length_sum);

  // Take the progress that the events ahead of an entry leave, so that a trigger and a walk read
  // compare with the progress of their own decision cycle
  assign progress_known = progress_valid_q || (p3_valid_q && p3_progress_q)
      || (p2_valid_q && p2_progress_q);

  always_comb begin
    progress_ahead = progress_q;
    if (p3_valid_q && p3_progress_q) begin
      progress_ahead = p3_time_q;
    end
    if (p2_valid_q && p2_progress_q) begin
      progress_ahead = p2_time_q;
    end
  end

  // Take the settings of the event's own epoch as it enters. Events of two epochs can be in flight
  // together after a commit, and the port lookup has no room for the adds behind it.
  always_ff @(posedge clk_i) begin
    p0_event_q <= event_i.candidate;
    p0_holdoff_q <= config_i[event_i.candidate.epoch].trigger_holdoff;
    p0_dump_pre_q <= config_i[event_i.candidate.epoch].dump_pre;
    p0_dump_post_q <= config_i[event_i.candidate.epoch].dump_post;
    p1_event_q <= p0_event_q;
    p1_beam_q <= ram_read_beam;
    p1_dump_pre_q <= p0_dump_pre_q;
    p1_release_q <= p0_release;
    p1_start_part_q <= p0_start_part;
    p1_length_part_q <= p0_length_part;
    p2_beam_q <= p1_beam_q;
    p2_time_q <= p1_walk_q ? progress_ahead : p1_event_q.sample_time;
    p2_progress_time_q <= progress_ahead;
    p2_progress_known_q <= progress_known;
    p2_release_q <= p1_release_q;
    p2_stored_q <= ram_read_data;
    p2_record_q <= '{
        beam: p1_event_q.beam,
        level: p1_event_q.level,
        sweep: p1_event_q.sweep,
        sample_time: p1_event_q.sample_time,
        width: p1_event_q.width,
        snr: p1_event_q.snr,
        dump_start: p1_start,
        dump_length: p1_length
    };
    p3_beam_q <= p2_beam_q;
    p3_time_q <= p2_time_q;
    p3_release_q <= p2_release_q;
    p3_record_q <= p2_record_q;
  end

  // Last release time per beam
  nsp_ram_1r1w #(
      .Width(HoldoffW),
      .Depth(MaxBeams)
  ) u_holdoff_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .write_i(ram_write),
      .write_addr_i(ram_write_beam),
      .write_data_i(ram_write_data),
      .read_i(ram_read),
      .read_addr_i(ram_read_beam),
      .read_data_o(ram_read_data)
  );

  // Take the ends that the decision stage may forward. They are the end a trigger at the decision
  // stage writes in this cycle and the ends of the two writes before it.
  always_comb begin
    forward_ends[0] = p3_release_q;
    for (int k = 1; k < ForwardDepth; k++) begin
      forward_ends[k] = written_data_q[k-1].release_time;
    end
  end

  // Subtract the stage's time and progress from the stored end and from every end the decision may
  // forward, and register the compares, so that the decision only selects. A trigger also checks
  // the drop bounds itself, so that its outcome does not depend on when the walk drops the end.
  assign stored_difference = p2_stored_q.release_time - p2_time_q;
  assign stored_progress_difference = p2_stored_q.release_time - p2_progress_time_q;

  for (genvar k = 0; k < ForwardDepth; k++) begin : gen_forward_difference
    assign forward_differences[k] = forward_ends[k] - p2_time_q;
    assign forward_progress_differences[k] = forward_ends[k] - p2_progress_time_q;
  end

  always_ff @(posedge clk_i) begin
    p3_stored_held_q <= p2_stored_q.sent && within_holdoff(
        stored_difference
    ) && !(p2_progress_known_q && end_passed(
        stored_progress_difference
    ));
    p3_stored_passed_q <= p2_stored_q.sent && p2_progress_known_q && end_passed(
        stored_progress_difference
    );
    for (int k = 0; k < ForwardDepth; k++) begin
      p3_forward_held_q[k] <= within_holdoff(
          forward_differences[k]
      ) && !(p2_progress_known_q && end_passed(
          forward_progress_differences[k]
      ));
      p3_forward_passed_q[k] <= p2_progress_known_q && end_passed(forward_progress_differences[k]);
    end
  end

  // Forward the latest write to the beam, or take the stored end
  always_comb begin
    held   = p3_stored_held_q;
    passed = p3_stored_passed_q;
    for (int k = ForwardDepth - 1; k >= 0; k--) begin
      if (written_valid_q[k] && (written_beam_q[k] == p3_beam_q)) begin
        held   = written_data_q[k].sent && p3_forward_held_q[k];
        passed = written_data_q[k].sent && p3_forward_passed_q[k];
      end
    end
  end

  // Decide a trigger: held off, queued or lost
  assign hit = p3_valid_q && !p3_progress_q;
  assign push = hit && !held;
  assign holdoff_o = hit && held;
  assign holdoff_beam_o = p3_beam_q;
  assign overflow_o = push && !queue_ready;
  assign overflow_beam_o = p3_beam_q;
  assign overflow_grain_o = p3_time_q[SampleTimeW-1:GrainLsb];
  assign trigger_write = push && queue_ready;

  // Drop a passed end. A walk read that was in flight when a clear began is dropped with it.
  assign walk_drop = p3_walk_q && passed && !clear_i;

  // Set the progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_valid_q <= 1'b0;
      progress_q <= '0;
    end else if (clear_i) begin
      progress_valid_q <= 1'b0;
    end else if (p3_valid_q && p3_progress_q) begin
      progress_valid_q <= 1'b1;
      progress_q <= p3_time_q;
    end
  end

  // Write a clear, a queued trigger's end or a drop. The walk reads only in a cycle whose p0
  // stage is empty, so its decision three cycles later meets an empty p3 stage and never a
  // trigger write.
  assign ram_write = clear_i || trigger_write || walk_drop;
  assign ram_write_beam = clear_i ? clear_beam_i : p3_beam_q;

  always_comb begin
    ram_write_data = '0;
    if (trigger_write && !clear_i) begin
      ram_write_data = '{sent: 1'b1, release_time: p3_release_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= '0;
    end else begin
      written_valid_q <= {written_valid_q[ForwardDepth-2:0], ram_write};
    end
  end

  always_ff @(posedge clk_i) begin
    written_beam_q <= {written_beam_q[ForwardDepth-2:0], ram_write_beam};
    written_data_q <= {written_data_q[ForwardDepth-2:0], ram_write_data};
  end

  // Queue records for the port
  nsp_fifo_sync #(
      .Width(TriggerW),
      .Depth(Depth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(push),
      .in_ready_o(queue_ready),
      .in_data_i(p3_record_q),
      .out_valid_o(queue_valid),
      .out_ready_i(trig_ready_i && sent_room_i),
      .out_data_o(trig_data_o),
      .level_o(queue_level)
  );

  // Offer a record only while its sent count has room
  assign trig_valid_o = queue_valid && sent_room_i;
  assign sent_o = trig_valid_o && trig_ready_i;
  assign sent_beam_o = trig_data_o.beam;

  `NSP_ASSERT(NoEventDuringClear,
              clear_i |-> !p0_valid_q && !p1_valid_q && !p2_valid_q && !p3_valid_q)
  `NSP_ASSERT(TriggerHeld, trig_valid_o && !trig_ready_i |=> trig_valid_o && $stable(trig_data_o))
  `NSP_ASSERT(OneOutcome, hit |-> $onehot({holdoff_o, overflow_o, trigger_write}))
  `NSP_ASSERT(QueueBound, 32'(queue_level) <= Depth)
  `NSP_ASSERT_KNOWN(EventReadyKnown, event_ready_o)
  `NSP_ASSERT(ReadyOnlyWhenEnabled, event_ready_o |-> enable_i)
  `NSP_ASSERT_KNOWN(TrigValidKnown, trig_valid_o)

  // Progress events
  `NSP_ASSERT(ProgressNeverQueued, p3_valid_q && p3_progress_q |-> !push && !holdoff_o)
  `NSP_ASSERT(ProgressNeverWrites, p3_valid_q && p3_progress_q |-> !ram_write)

  // Drop walk
  `NSP_ASSERT(DecisionFreeAfterSlot, !p0_valid_q |-> ##3 !p3_valid_q)
  `NSP_ASSERT(WalkBesideNoEvent, !(p3_walk_q && p3_valid_q))
  `NSP_ASSERT(NoWriteCollision, $onehot0({clear_i, trigger_write, walk_drop}))
  `NSP_ASSERT(WalkSlotBound, 32'(wait_q) <= WalkWaitCycles)
  `NSP_ASSERT(WalkTakesOwnProgress, p3_walk_q |-> p3_time_q == progress_q)
  `NSP_ASSERT(NoDropBeforeProgress, walk_drop |-> progress_valid_q)
  `NSP_ASSERT(WalkBeamInRange, 32'(walk_beam_q) < MaxBeams)

  // Drop an end and claim a slot
  `NSP_COVER(CoverWalkDrop, walk_drop)
  `NSP_COVER(CoverWalkClaim, claim_q && event_valid_i)

endmodule
