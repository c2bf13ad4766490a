// Ingest reorder window

`include "nsp_assert.svh"

module nsp_ingest_window
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_ingest_pkg::*;
#(
    parameter int unsigned RecordDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input config_t        config_i,
    input logic    [31:0] flush_cycles_i,

    // Parsed packets
    input  logic           record_valid_i,
    input  packet_record_t record_i,
    output logic           record_pop_o,

    // Buffers of dropped packets
    output logic               free_valid_o,
    output logic [BufferW-1:0] free_buffer_o,

    // Retired positions in global order
    output logic  tile_valid_o,
    input  logic  tile_ready_i,
    output tile_t tile_o,

    // Release finished, with its lookups, span reports and frame boundaries, and no event held
    input logic release_idle_i,
    input logic events_empty_i,

    // Confirmed jump taken by the beam states
    input  logic jump_taken_i,
    output logic jump_wait_o,

    // Counter increments
    output logic         count_valid_o,
    input  logic         count_ready_i,
    output count_event_t count_o,

    // Error events, each covering the grains of one packet
    output logic                          event_valid_o,
    output error_event_t                  event_o,
    output logic         [EventSpanW-1:0] event_span_o
);

  localparam int unsigned OffsetW = RingW + 1;
  localparam int unsigned AgeW = RoundW + 2;

  typedef enum logic [2:0] {
    StIdle,
    StDiffLow,
    StDiffHigh,
    StAct,
    StAdvance,
    StMove,
    StDrain,
    StJump
  } state_e;

  typedef enum logic [1:0] {
    AfterClassify,
    AfterFlush,
    AfterResync,
    AfterGeometry
  } after_e;

  state_e state_q;
  after_e after_q;

  // Applied geometry and the checked packet
  logic geometry_change;
  logic geometry_take;
  window_shape_t shape;
  logic record_out_valid;
  logic pop;
  checked_t checked;

  // Window position
  logic head_valid_q;
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] release_q;
  logic [SeqW-1:0] release_seq_q;
  logic [BeamW-1:0] release_beam_q;
  logic [GroupW-1:0] release_group_q;
  logic [OffsetW-1:0] top_q;
  logic [RoundW-1:0] advance_q;
  logic [DistanceW-1:0] distance;
  logic jump_valid_q;
  logic [DistanceW-1:0] record_distance;
  logic [1:0] record_fresh_q;
  logic [DistanceW-1:0] record_high;
  logic record_stale;
  logic [AgeW-1:0] record_age_q;
  logic [AgeW-1:0] age_limit;
  logic record_aged;
  logic record_live;
  logic record_change;
  logic record_earlier;
  logic [BeamW-1:0] jump_beam_q;
  logic [IndexW-1:0] jump_index_q;
  logic [IndexW-1:0] resync_index_q;
  logic confirm_send;
  logic [31:0] idle_count_q;

  // Slot ring, kept for the released slots behind the head as well
  logic [RingSlots-1:0] ring_filled_q;
  logic [RingSlots-1:0] ring_rejected_q;
  logic [BufferW-1:0] ring_buffer_q[RingSlots];
  logic [SampleCountW-1:0] ring_samples_q[RingSlots];

  // Derived window signals
  logic [OffsetW-1:0] used;
  logic [OffsetW-1:0] room;
  logic chase;
  logic chase_pending;
  logic [RoundW-1:0] step;
  logic [RoundW-1:0] step_q;
  logic [RoundW-1:0] move;
  logic [RingSlots-1:0] move_ones;
  logic [RingW-1:0] enter_slot;
  logic [RingSlots-1:0] enter_mask;
  logic drained;
  logic release_take;
  logic [RingW-1:0] release_slot;
  logic [RingW-1:0] fill_slot;
  logic flush_due;
  logic head_full;
  logic [IndexW-1:0] round_base;
  logic [IndexW-1:0] resync_base;
  logic [SeqW-1:0] head_seq;

  // Distance classes
  logic [DistanceW-1:0] distance_high;
  logic ahead;
  logic in_window;
  logic just_behind;
  logic in_round;

  // Act outcomes
  logic act;
  logic act_done;
  logic act_fill;
  logic act_drop;
  logic act_reject_mark;
  logic act_count;
  counter_e act_count_index;
  logic act_event;
  error_kind_e act_event_kind;
  logic [DetailW-1:0] act_detail;
  logic act_head_grain;
  logic act_jump_record;
  logic count_free;

  // Check in the background that the jump record still meets the jump rule for the head
  nsp_ingest_distance u_record_distance (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .index_i(jump_index_q),
      .head_i(head_q),
      .order_mask_i(shape.order_mask),
      .sign_mask_i(shape.sign_mask),
      .distance_o(record_distance)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_fresh_q <= '0;
    end else begin
      record_fresh_q <= {record_fresh_q[0], 1'b1};
      if (record_change) begin
        record_fresh_q <= '0;
      end
    end
  end

  assign record_high = record_distance & shape.jump_mask;
  assign record_stale  = record_fresh_q[1] && ((record_high == '0) || (record_high == shape.jump_mask));
  assign record_live = jump_valid_q && !record_stale && !record_aged;
  assign record_change = act && act_done && count_free && act_jump_record;
  assign record_earlier = $signed(record_distance) < $signed(distance);

  // Check packets against the applied geometry
  nsp_ingest_check #(
      .RecordDepth(RecordDepth)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .config_i(config_i),
      .geometry_change_o(geometry_change),
      .geometry_take_i(geometry_take),
      .shape_o(shape),
      .record_valid_i(record_valid_i),
      .record_i(record_i),
      .checked_valid_o(record_out_valid),
      .pop_i(pop),
      .checked_o(checked)
  );

  assign record_pop_o = pop;

  // Derive window occupancy
  assign used = OffsetW'(head_q[OffsetW-1:0] - release_q[OffsetW-1:0]);
  assign room = OffsetW'(WindowSlots) - used;
  assign chase = head_valid_q && ring_filled_q[head_q[RingW-1:0]] && (room != '0);
  assign step = (advance_q < RoundW'(room)) ? advance_q : RoundW'(room);
  assign drained = head_q[OffsetW-1:0] == release_q[OffsetW-1:0];
  assign release_slot = release_q[RingW-1:0];
  assign fill_slot = checked.index[RingW-1:0];
  assign round_base = checked.index & shape.round_mask;
  assign resync_base = resync_index_q & shape.round_mask;
  assign head_seq = SeqW'(head_q >> shape.shift);
  assign head_full = head_valid_q && ring_filled_q[head_q[RingW-1:0]];
  assign flush_due = (flush_cycles_i != '0) && (idle_count_q >= flush_cycles_i) && (top_q != '0)
      && !record_out_valid && !record_valid_i && !head_full;
  assign geometry_take = (state_q == StDrain) && drained && !tile_valid_o
      && (after_q == AfterGeometry);

  // Clear the slots that enter the window as the head moves
  always_comb begin
    move = '0;
    if (state_q == StMove) begin
      move = step_q;
    end else if (state_q == StIdle && chase) begin
      move = RoundW'(1);
    end
  end

  assign move_ones = RingSlots'((64'(1) << move) - 1);
  assign enter_slot = head_q[RingW-1:0] + RingW'(WindowSlots);
  assign enter_mask = (move_ones << enter_slot) | (move_ones >> (RingW'(RingSlots - 1) - enter_slot + 1'b1));

  // Age the jump record by the places the head has moved since it was made
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_age_q <= '0;
    end else if (record_change) begin
      record_age_q <= '0;
    end else if (jump_valid_q && !record_aged) begin
      record_age_q <= record_age_q + AgeW'(move);
    end
  end

  // Expire the record once the head has moved 2J places. A record kept longer falls behind the
  // head without limit and reads as ahead once half the order has passed.
  assign age_limit   = AgeW'(shape.jump_mask << 1);
  assign record_aged = (record_age_q & age_limit) != '0;

  // Measure the packet's distance from the head while the state machine passes StDiffLow and
  // StDiffHigh, in which neither index moves
  nsp_ingest_distance u_packet_distance (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .index_i(checked.index),
      .head_i(head_q),
      .order_mask_i(shape.order_mask),
      .sign_mask_i(shape.sign_mask),
      .distance_o(distance)
  );

  // Classify the distance from the head
  assign distance_high = distance & shape.jump_mask;
  assign ahead = !distance[DistanceW-1];
  assign in_window = ahead && (distance < DistanceW'(WindowSlots));
  assign just_behind = !ahead && (&distance[DistanceW-1:$clog2(WindowSlots)]);
  assign in_round = (distance_high == '0) || (distance_high == shape.jump_mask);

  assign count_free = !count_valid_o || count_ready_i;
  assign act = state_q == StAct;

  // Send a confirmed jump only after every released slot has been looked up, reported and has
  // raised its frame boundary, and only into an empty event queue, where it cannot be lost
  assign confirm_send = (state_q == StDrain) && (after_q == AfterResync) && drained
      && !tile_valid_o && release_idle_i && events_empty_i;
  assign jump_wait_o = state_q == StJump;

  always_comb begin
    act_done = 1'b0;
    act_fill = 1'b0;
    act_drop = 1'b0;
    act_reject_mark = 1'b0;
    act_count = 1'b0;
    act_count_index = CountHeaderFail;
    act_event = 1'b0;
    act_event_kind = ErrHeader;
    act_detail = DetailW'(checked.group);
    act_head_grain = 1'b0;
    act_jump_record = 1'b0;
    if (act) begin
      if (checked.cause != CauseNone) begin
        act_done = 1'b1;
        act_drop = 1'b1;
        act_reject_mark = head_valid_q && checked.fields_ok && in_window && !ring_filled_q[fill_slot];
        act_count = 1'b1;
        act_count_index = (checked.cause == CauseCrc) ? CountCrcFail : CountHeaderFail;
        act_event = 1'b1;
        act_event_kind = (checked.cause == CauseCrc) ? ErrCrc
            : ((checked.cause == CauseLength) ? ErrLength : ErrHeader);
        act_detail = checked.detail;
        act_head_grain = !checked.fields_ok;
      end else if (!head_valid_q) begin
        act_done = 1'b0;
      end else if (in_window || just_behind) begin
        act_done = 1'b1;
        if (ring_filled_q[fill_slot]) begin
          act_drop = 1'b1;
          act_count = 1'b1;
          act_count_index = CountDuplicate;
          act_event = 1'b1;
          act_event_kind = ErrDuplicate;
        end else if (in_window) begin
          act_fill = 1'b1;
          act_count = 1'b1;
          act_count_index = CountReceived;
        end else begin
          act_drop = 1'b1;
          act_count = 1'b1;
          act_count_index = CountLate;
          act_event = 1'b1;
          act_event_kind = ErrLate;
        end
      end else if (in_round && !ahead) begin
        act_done = 1'b1;
        act_drop = 1'b1;
        act_count = 1'b1;
        act_count_index = CountLate;
        act_event = 1'b1;
        act_event_kind = ErrLate;
      end else if (in_round) begin
        act_done = 1'b0;
      end else if (shape.geometry.beams_log2 == '0 || (record_live && jump_beam_q != checked.beam)) begin
        act_done = 1'b0;
      end else begin
        act_done = 1'b1;
        act_drop = 1'b1;
        act_count = 1'b1;
        act_count_index = CountHeaderFail;
        act_event = 1'b1;
        act_event_kind = ErrSeqJump;
        act_detail = '0;
        act_jump_record = 1'b1;
      end
    end
  end

  // Take a packet only once the head has moved past every full slot at the head
  assign chase_pending = head_valid_q && ring_filled_q[head_q[RingW-1:0]]
      && !(chase && !ring_filled_q[head_q[RingW-1:0] + 1'b1]);
  assign pop = record_out_valid && (state_q == StIdle) && !geometry_change && !flush_due
      && !chase_pending;

  // Run the window state machine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      after_q <= AfterClassify;
      head_valid_q <= 1'b0;
      head_q <= '0;
      top_q <= '0;
      advance_q <= '0;
      step_q <= '0;
      jump_valid_q <= 1'b0;
      jump_beam_q <= '0;
      jump_index_q <= '0;
      resync_index_q <= '0;
      ring_filled_q <= '0;
      ring_rejected_q <= '0;
      count_valid_o <= 1'b0;
      count_o <= '0;
      free_valid_o <= 1'b0;
      free_buffer_o <= '0;
      event_valid_o <= 1'b0;
      event_o <= '0;
      event_span_o <= '0;
      idle_count_q <= '0;
    end else begin
      free_valid_o  <= 1'b0;
      event_valid_o <= 1'b0;
      if (count_ready_i) begin
        count_valid_o <= 1'b0;
      end

      // Time the window since the last stored packet
      if (idle_count_q != '1) begin
        idle_count_q <= idle_count_q + 1'b1;
      end

      // Drop a jump record that no longer meets the rule or has aged
      if (record_stale || record_aged) begin
        jump_valid_q <= 1'b0;
      end

      // Forget slots as they enter the window again
      ring_filled_q   <= ring_filled_q & ~enter_mask;
      ring_rejected_q <= ring_rejected_q & ~enter_mask;

      unique case (state_q)
        StIdle: begin
          if (chase) begin
            head_q <= head_q + 1'b1;
            top_q  <= (top_q != '0) ? top_q - 1'b1 : '0;
          end
          // Let the head pass its full slots before the window moves on its own
          if (geometry_change && !head_full) begin
            advance_q <= RoundW'(top_q);
            after_q   <= AfterGeometry;
            state_q   <= StAdvance;
          end else if (flush_due) begin
            advance_q <= RoundW'(top_q);
            after_q <= AfterFlush;
            idle_count_q <= '0;
            state_q <= StAdvance;
          end else if (pop) begin
            state_q <= StDiffLow;
          end
        end

        StDiffLow: begin
          state_q <= StDiffHigh;
        end

        StDiffHigh: begin
          state_q <= StAct;
        end

        StAct: begin
          if (act_done) begin
            if (count_free) begin
              count_valid_o <= act_count;
              count_o.beam <= checked.foreign ? '0 : checked.beam;
              count_o.index <= act_count_index;
              count_o.amount <= AmountW'(1);
              free_valid_o <= act_drop;
              free_buffer_o <= checked.buffer;
              event_valid_o <= act_event;
              event_o.kind <= act_event_kind;
              event_o.unit <= UnitIngest;
              event_o.beam <= checked.foreign ? '0 : checked.beam;
              event_o.grain <= act_head_grain ? span_grain(
                  head_seq, shape.geometry.span
              ) : span_grain(
                  checked.seq, shape.geometry.span
              );
              event_o.detail <= act_detail;
              event_span_o <= span_extra_grains(shape.geometry.span);
              if (act_jump_record) begin
                jump_valid_q <= 1'b1;
                jump_beam_q  <= checked.beam;
                jump_index_q <= checked.index;
              end
              if (act_reject_mark) begin
                ring_rejected_q[fill_slot] <= 1'b1;
              end
              if (act_fill) begin
                ring_filled_q[fill_slot] <= 1'b1;
                idle_count_q <= '0;
                if (distance[OffsetW-1:0] >= top_q) begin
                  top_q <= distance[OffsetW-1:0] + 1'b1;
                end
              end
              state_q <= StIdle;
            end
          end else if (!head_valid_q) begin
            head_valid_q <= 1'b1;
            head_q <= round_base;
            top_q <= '0;
            ring_filled_q <= '0;
            ring_rejected_q <= '0;
            state_q <= StDiffLow;
          end else if (in_round) begin
            advance_q <= RoundW'(distance - DistanceW'(WindowSlots - 1));
            after_q   <= AfterClassify;
            state_q   <= StAdvance;
          end else if (count_free) begin
            // Confirm the jump and release every slot, then restart at the earlier round
            resync_index_q <= (record_live && record_earlier) ? jump_index_q : checked.index;
            jump_valid_q <= 1'b0;
            advance_q <= RoundW'(WindowSlots);
            after_q <= AfterResync;
            state_q <= StAdvance;
          end
        end

        StAdvance: begin
          if (advance_q == '0) begin
            unique case (after_q)
              AfterClassify: state_q <= StDiffLow;
              AfterFlush: state_q <= StIdle;
              default: state_q <= StDrain;
            endcase
          end else if (step != '0) begin
            step_q  <= step;
            state_q <= StMove;
          end
        end

        // Move the head in a cycle of its own, because the wide add follows the step choice
        StMove: begin
          head_q <= head_q + IndexW'(step_q);
          advance_q <= advance_q - step_q;
          top_q <= (RoundW'(top_q) > step_q) ? top_q - OffsetW'(step_q) : '0;
          state_q <= StAdvance;
        end

        StDrain: begin
          if (drained && !tile_valid_o && after_q == AfterGeometry) begin
            head_valid_q <= 1'b0;
            jump_valid_q <= 1'b0;
            state_q <= StIdle;
          end else if (confirm_send) begin
            event_valid_o <= 1'b1;
            event_o.kind <= ErrSeqJump;
            event_o.unit <= UnitIngest;
            event_o.beam <= checked.beam;
            event_o.grain <= span_grain(SeqW'(resync_index_q >> shape.shift), shape.geometry.span);
            event_o.detail <= DetailW'(1);
            event_span_o <= span_extra_grains(shape.geometry.span);
            state_q <= StJump;
          end
        end

        // Hold the new head's lookups until the beams have been primed
        StJump: begin
          if (jump_taken_i) begin
            head_q <= resync_base;
            top_q <= '0;
            ring_filled_q <= '0;
            ring_rejected_q <= '0;
            state_q <= StDiffLow;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Store the payload buffer of a filled slot
  always_ff @(posedge clk_i) begin
    if (act && act_done && count_free && act_fill) begin
      ring_buffer_q[fill_slot]  <= checked.buffer;
      ring_samples_q[fill_slot] <= checked.samples;
    end
  end

  // Release positions in order behind the head
  assign release_take = head_valid_q && !drained && (!tile_valid_o || tile_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
      release_seq_q <= '0;
      release_beam_q <= '0;
      release_group_q <= '0;
      tile_valid_o <= 1'b0;
    end else begin
      if (tile_ready_i) begin
        tile_valid_o <= 1'b0;
      end
      if (act && !act_done && !head_valid_q) begin
        release_q <= round_base;
        release_seq_q <= checked.seq;
        release_beam_q <= '0;
        release_group_q <= '0;
      end else if (state_q == StJump && jump_taken_i) begin
        release_q <= resync_base;
        release_seq_q <= SeqW'(resync_index_q >> shape.shift);
        release_beam_q <= '0;
        release_group_q <= '0;
      end else if (release_take) begin
        tile_valid_o <= 1'b1;
        release_q <= release_q + 1'b1;
        if (release_group_q == shape.groups_last) begin
          release_group_q <= '0;
          if (release_beam_q == shape.beams_last) begin
            release_beam_q <= '0;
            release_seq_q  <= release_seq_q + 1'b1;
          end else begin
            release_beam_q <= release_beam_q + 1'b1;
          end
        end else begin
          release_group_q <= release_group_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_take) begin
      tile_o.seq <= release_seq_q;
      tile_o.beam <= release_beam_q;
      tile_o.group <= release_group_q;
      tile_o.last_group <= release_group_q == shape.groups_last;
      tile_o.filled <= ring_filled_q[release_slot];
      tile_o.rejected <= ring_rejected_q[release_slot];
      tile_o.buffer <= ring_buffer_q[release_slot];
      tile_o.samples <= ring_samples_q[release_slot];
      tile_o.span <= shape.geometry.span;
    end
  end

  // Window outcomes, flush expiry and reject causes
  `NSP_COVER(CoverStore, act && act_done && count_free && act_fill)
  `NSP_COVER(CoverDuplicateInWindow,
             act && act_done && in_window && ring_filled_q[fill_slot] && checked.cause == CauseNone)
  `NSP_COVER(
      CoverDuplicateBehind,
      act && act_done && just_behind && ring_filled_q[fill_slot] && checked.cause == CauseNone)
  `NSP_COVER(CoverLate, act && act_done && count_free && act_count_index == CountLate)
  `NSP_COVER(CoverAdvance, act && !act_done && head_valid_q && in_round)
  `NSP_COVER(CoverJumpRejected, act && act_done && count_free && act_jump_record)
  `NSP_COVER(CoverRecordAged, jump_valid_q && record_aged && !record_change)
  `NSP_COVER(CoverJumpConfirmed, act && !act_done && head_valid_q && !in_round && count_free)
  `NSP_COVER(CoverFlush, state_q == StIdle && flush_due && !geometry_change)
  `NSP_COVER(CoverRejectMark, act && act_done && count_free && act_reject_mark)

  `NSP_ASSERT(JumpTakenOnlyWhenWaiting, jump_taken_i |-> state_q == StJump)
  `NSP_ASSERT(RecordAgeLimitSet, age_limit != '0)
  `NSP_ASSERT(RecordAgeBelowTop, !record_age_q[AgeW-1])
  `NSP_ASSERT(AgedRecordDropped, jump_valid_q && record_aged && !record_change |=> !jump_valid_q)
  `NSP_ASSERT(NoReleaseWhileJumping, state_q == StJump |-> drained && !tile_valid_o)
  `NSP_ASSERT(NoMoveWhileChasing, state_q == StIdle && chase |=> state_q != StAdvance)
  `NSP_ASSERT(ReleaseBehindHead, used <= OffsetW'(WindowSlots))
  `NSP_ASSERT(TopWithinWindow, top_q <= OffsetW'(WindowSlots))
  `NSP_ASSERT(FillOnlyEmptySlot,
              act && act_done && count_free && act_fill |-> !ring_filled_q[fill_slot])
  `NSP_ASSERT(EnteringSlotsReleased, move <= RoundW'(room))
  `NSP_ASSERT(TileHeldUntilReady, tile_valid_o && !tile_ready_i |=> tile_valid_o && $stable(tile_o))
  `NSP_ASSERT(CountHeldUntilReady, count_valid_o && !count_ready_i |=> count_valid_o && $stable
                                   (count_o))
  `NSP_ASSERT_KNOWN(TileValidKnown, tile_valid_o)
  `NSP_ASSERT_KNOWN(StateKnown, state_q)

endmodule
