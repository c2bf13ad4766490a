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

    // Counter increments
    output logic         count_valid_o,
    input  logic         count_ready_i,
    output count_event_t count_o,

    // Error events
    output logic         event_valid_o,
    output error_event_t event_o
);

  localparam int unsigned LowW = 24;
  localparam int unsigned HighW = IndexW - LowW;
  localparam int unsigned DistanceW = IndexW + 1;
  localparam int unsigned OffsetW = RingW + 1;
  localparam int unsigned JumpMinLog2 = 5;

  typedef enum logic [2:0] {
    StIdle,
    StDiffLow,
    StDiffHigh,
    StAct,
    StAdvance,
    StMove,
    StDrain
  } state_e;

  typedef enum logic [1:0] {
    AfterClassify,
    AfterFlush,
    AfterResync,
    AfterGeometry
  } after_e;

  typedef enum logic [1:0] {
    CauseNone,
    CauseCrc,
    CauseHeader,
    CauseLength
  } cause_e;

  state_e state_q;
  after_e after_q;

  // Geometry and its derived values
  geometry_t geometry_q;
  geometry_t geometry_new;
  logic geometry_change;
  logic [3:0] groups_log2_new;
  logic [3:0] groups_log2_q;
  logic [ShiftW-1:0] shift_q;
  logic [IndexW-1:0] round_mask_q;
  logic [DistanceW-1:0] jump_mask_q;
  logic [BeamW-1:0] beams_last_q;
  logic [GroupW-1:0] groups_last_q;
  logic [FieldBeamW-1:0] beam_limit_mask_q;
  logic [FieldChannelW-1:0] channel_limit_mask_q;
  logic [SampleCountW-1:0] span_samples_q;

  // Record at the FIFO head and its checks
  logic record_out_valid;
  packet_record_t record_out;
  logic record_in_ready;
  logic pop;
  logic [BeamW-1:0] rec_beam;
  logic [GroupW-1:0] rec_group;
  logic [IndexW-1:0] index_d;
  logic format_ok;
  logic beam_ok;
  logic channel_ok;
  logic samples_ok;
  logic length_ok;
  cause_e cause_d;
  logic [DetailW-1:0] detail_d;

  // Popped record
  logic [BufferW-1:0] rec_buffer_q;
  logic [SeqW-1:0] rec_seq_q;
  logic [BeamW-1:0] rec_beam_q;
  logic [GroupW-1:0] rec_group_q;
  logic [SampleCountW-1:0] rec_samples_q;
  cause_e cause_q;
  logic fields_ok_q;
  logic foreign_q;
  logic [DetailW-1:0] detail_q;
  logic [IndexW-1:0] index_q;

  // Window position
  logic head_valid_q;
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] release_q;
  logic [SeqW-1:0] release_seq_q;
  logic [BeamW-1:0] release_beam_q;
  logic [GroupW-1:0] release_group_q;
  logic [OffsetW-1:0] top_q;
  logic [RoundW-1:0] advance_q;
  logic [LowW:0] distance_low_q;
  logic [DistanceW-1:0] distance_q;
  logic jump_valid_q;
  logic [LowW:0] record_low_q;
  logic [HighW-1:0] record_high_q;
  logic [HighW-1:0] head_high_q;
  logic [DistanceW-1:0] record_distance_q;
  logic [1:0] record_fresh_q;
  logic [DistanceW-1:0] record_high;
  logic record_stale;
  logic record_live;
  logic record_change;
  logic [BeamW-1:0] jump_beam_q;
  logic [IndexW-1:0] jump_index_q;
  logic [IndexW-1:0] resync_index_q;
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_low_q <= '0;
      record_high_q <= '0;
      head_high_q <= '0;
      record_distance_q <= '0;
      record_fresh_q <= '0;
    end else begin
      record_low_q <= {1'b0, jump_index_q[LowW-1:0]} - {1'b0, head_q[LowW-1:0]};
      record_high_q <= jump_index_q[IndexW-1:LowW];
      head_high_q <= head_q[IndexW-1:LowW];
      record_distance_q <= {
        ({1'b0, record_high_q} - {1'b0, head_high_q} - (HighW + 1)'(record_low_q[LowW])),
        record_low_q[LowW-1:0]
      };
      record_fresh_q <= {record_fresh_q[0], 1'b1};
      if (record_change) begin
        record_fresh_q <= '0;
      end
    end
  end

  assign record_high   = record_distance_q & jump_mask_q;
  assign record_stale  = record_fresh_q[1] && ((record_high == '0) || (record_high == jump_mask_q));
  assign record_live   = jump_valid_q && !record_stale;
  assign record_change = act && act_done && count_free && act_jump_record;

  // Keep parsed packets until the window takes them
  nsp_fifo_sync #(
      .Width($bits(packet_record_t)),
      .Depth(RecordDepth)
  ) u_records (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(1'b0),
      .in_valid_i(record_valid_i),
      .in_ready_o(record_in_ready),
      .in_data_i(record_i),
      .out_valid_o(record_out_valid),
      .out_ready_i(pop),
      .out_data_o(record_out),
      .level_o()
  );

  assign record_pop_o = pop;

  // Watch for a new geometry
  assign geometry_new.beams_log2 = config_i.beams_log2;
  assign geometry_new.channels_log2 = config_i.channels_log2;
  assign geometry_new.span = config_i.span;
  assign geometry_change = geometry_new != geometry_q;
  assign groups_log2_new = (geometry_new.channels_log2 > 4'd5)
      ? geometry_new.channels_log2 - 4'd5 : 4'd0;

  // Check the record at the FIFO head
  assign rec_beam = BeamW'(record_out.beam);
  assign rec_group = GroupW'(record_out.channel >> $clog2(GroupChannels));
  assign format_ok = record_out.format == PacketFormat;
  assign beam_ok = (record_out.beam & ~beam_limit_mask_q) == '0;
  assign channel_ok = ((record_out.channel & ~channel_limit_mask_q) == '0)
      && (record_out.channel[$clog2(
      GroupChannels
  )-1:0] == '0);
  assign samples_ok = (record_out.samples != '0)
      && (record_out.samples <= FieldSamplesW'(span_samples_q));
  assign length_ok = record_out.beats == BeatCountW'({record_out.samples, 1'b0}) + BeatCountW'(2);

  always_comb begin
    detail_d = '0;
    if (!record_out.crc_ok) begin
      cause_d = CauseCrc;
    end else if (!format_ok || !beam_ok || !channel_ok || !samples_ok) begin
      cause_d = CauseHeader;
      detail_d[DetailFormatBit] = !format_ok;
      detail_d[DetailCountBit] = !samples_ok;
      detail_d[DetailBeamBit] = !beam_ok;
      detail_d[DetailChannelBit] = !channel_ok;
    end else if (!length_ok) begin
      cause_d  = CauseLength;
      detail_d = DetailW'(record_out.beats);
    end else begin
      cause_d = CauseNone;
    end
    if (!beam_ok) begin
      detail_d[DetailForeignBit] = 1'b1;
    end
  end

  assign index_d = (IndexW'(record_out.seq) << shift_q)
      | (IndexW'(rec_beam) << groups_log2_q)
      | IndexW'(rec_group);

  // Derive window occupancy
  assign used = OffsetW'(head_q[OffsetW-1:0] - release_q[OffsetW-1:0]);
  assign room = OffsetW'(WindowSlots) - used;
  assign chase = head_valid_q && ring_filled_q[head_q[RingW-1:0]] && (room != '0);
  assign step = (advance_q < RoundW'(room)) ? advance_q : RoundW'(room);
  assign drained = head_q[OffsetW-1:0] == release_q[OffsetW-1:0];
  assign release_slot = release_q[RingW-1:0];
  assign fill_slot = index_q[RingW-1:0];
  assign round_base = index_q & round_mask_q;
  assign resync_base = resync_index_q & round_mask_q;
  assign head_seq = SeqW'(head_q >> shift_q);
  assign head_full = head_valid_q && ring_filled_q[head_q[RingW-1:0]];
  assign flush_due = (flush_cycles_i != '0) && (idle_count_q >= flush_cycles_i) && (top_q != '0)
      && !record_out_valid && !record_valid_i && !head_full;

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

  // Classify the distance from the head
  assign distance_high = distance_q & jump_mask_q;
  assign ahead = !distance_q[DistanceW-1];
  assign in_window = ahead && (distance_q < DistanceW'(WindowSlots));
  assign just_behind = !ahead && (&distance_q[DistanceW-1:$clog2(WindowSlots)]);
  assign in_round = (distance_high == '0) || (distance_high == jump_mask_q);

  assign count_free = !count_valid_o || count_ready_i;
  assign act = state_q == StAct;

  always_comb begin
    act_done = 1'b0;
    act_fill = 1'b0;
    act_drop = 1'b0;
    act_reject_mark = 1'b0;
    act_count = 1'b0;
    act_count_index = CountHeaderFail;
    act_event = 1'b0;
    act_event_kind = ErrHeader;
    act_detail = DetailW'(rec_group_q);
    act_head_grain = 1'b0;
    act_jump_record = 1'b0;
    if (act) begin
      if (cause_q != CauseNone) begin
        act_done = 1'b1;
        act_drop = 1'b1;
        act_reject_mark = head_valid_q && fields_ok_q && in_window && !ring_filled_q[fill_slot];
        act_count = 1'b1;
        act_count_index = (cause_q == CauseCrc) ? CountCrcFail : CountHeaderFail;
        act_event = 1'b1;
        act_event_kind = (cause_q == CauseCrc) ? ErrCrc
            : ((cause_q == CauseLength) ? ErrLength : ErrHeader);
        act_detail = detail_q;
        act_head_grain = !fields_ok_q;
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
      end else if (geometry_q.beams_log2 == '0 || (record_live && jump_beam_q != rec_beam_q)) begin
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
      distance_low_q <= '0;
      distance_q <= '0;
      jump_valid_q <= 1'b0;
      jump_beam_q <= '0;
      jump_index_q <= '0;
      resync_index_q <= '0;
      geometry_q <= '0;
      groups_log2_q <= '0;
      shift_q <= '0;
      round_mask_q <= '1;
      jump_mask_q <= '1;
      beams_last_q <= '0;
      groups_last_q <= '0;
      beam_limit_mask_q <= '0;
      channel_limit_mask_q <= '0;
      span_samples_q <= SampleCountW'(8);
      ring_filled_q <= '0;
      ring_rejected_q <= '0;
      count_valid_o <= 1'b0;
      count_o <= '0;
      free_valid_o <= 1'b0;
      free_buffer_o <= '0;
      event_valid_o <= 1'b0;
      event_o <= '0;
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

      // Drop a jump record that no longer meets the rule
      if (record_stale) begin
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
          distance_low_q <= {1'b0, index_q[LowW-1:0]} - {1'b0, head_q[LowW-1:0]};
          state_q <= StDiffHigh;
        end

        StDiffHigh: begin
          distance_q <= {
            ({1'b0, index_q[IndexW-1:LowW]} - {1'b0, head_q[IndexW-1:LowW]}
                          - (HighW + 1)'(distance_low_q[LowW])),
            distance_low_q[LowW-1:0]
          };
          state_q <= StAct;
        end

        StAct: begin
          if (act_done) begin
            if (count_free) begin
              count_valid_o <= act_count;
              count_o.beam <= foreign_q ? '0 : rec_beam_q;
              count_o.index <= act_count_index;
              count_o.amount <= AmountW'(1);
              free_valid_o <= act_drop;
              free_buffer_o <= rec_buffer_q;
              event_valid_o <= act_event;
              event_o.kind <= act_event_kind;
              event_o.unit <= UnitIngest;
              event_o.beam <= foreign_q ? '0 : rec_beam_q;
              event_o.grain <= act_head_grain ? span_grain(
                  head_seq, geometry_q.span
              ) : span_grain(
                  rec_seq_q, geometry_q.span
              );
              event_o.detail <= act_detail;
              if (act_jump_record) begin
                jump_valid_q <= 1'b1;
                jump_beam_q  <= rec_beam_q;
                jump_index_q <= index_q;
              end
              if (act_reject_mark) begin
                ring_rejected_q[fill_slot] <= 1'b1;
              end
              if (act_fill) begin
                ring_filled_q[fill_slot] <= 1'b1;
                idle_count_q <= '0;
                if (distance_q[OffsetW-1:0] >= top_q) begin
                  top_q <= distance_q[OffsetW-1:0] + 1'b1;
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
            advance_q <= RoundW'(distance_q - DistanceW'(WindowSlots - 1));
            after_q   <= AfterClassify;
            state_q   <= StAdvance;
          end else if (count_free) begin
            // Confirm the jump, log it, release every slot and restart at the lower round
            event_valid_o <= 1'b1;
            event_o.kind <= ErrSeqJump;
            event_o.unit <= UnitIngest;
            event_o.beam <= rec_beam_q;
            event_o.grain <= span_grain(rec_seq_q, geometry_q.span);
            event_o.detail <= DetailW'(1);
            resync_index_q <= (record_live && jump_index_q < index_q) ? jump_index_q : index_q;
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
          if (drained && !tile_valid_o) begin
            if (after_q == AfterGeometry) begin
              geometry_q <= geometry_new;
              groups_log2_q <= groups_log2_new;
              shift_q <= ShiftW'(geometry_new.beams_log2) + ShiftW'(groups_log2_new);
              round_mask_q <= '1 << (geometry_new.beams_log2 + groups_log2_new);
              jump_mask_q <= '1 << ((geometry_new.beams_log2 + groups_log2_new > 4'(JumpMinLog2))
                  ? geometry_new.beams_log2 + groups_log2_new : 4'(JumpMinLog2));
              beams_last_q <= BeamW'((32'd1 << geometry_new.beams_log2) - 1);
              groups_last_q <= GroupW'((32'd1 << groups_log2_new) - 1);
              beam_limit_mask_q <= FieldBeamW'((32'd1 << geometry_new.beams_log2) - 1);
              channel_limit_mask_q <= FieldChannelW'((32'd1 << geometry_new.channels_log2) - 1);
              span_samples_q <= span_samples(geometry_new.span);
              head_valid_q <= 1'b0;
              jump_valid_q <= 1'b0;
              state_q <= StIdle;
            end else begin
              head_q <= resync_base;
              top_q <= '0;
              ring_filled_q <= '0;
              ring_rejected_q <= '0;
              state_q <= StDiffLow;
            end
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Latch the popped record and its checks
  always_ff @(posedge clk_i) begin
    if (pop) begin
      rec_buffer_q <= record_out.buffer;
      rec_seq_q <= record_out.seq;
      rec_beam_q <= rec_beam;
      rec_group_q <= rec_group;
      rec_samples_q <= SampleCountW'(record_out.samples);
      cause_q <= cause_d;
      fields_ok_q <= beam_ok && channel_ok;
      foreign_q <= !beam_ok;
      detail_q <= detail_d;
      index_q <= index_d;
    end
  end

  // Store the payload buffer of a filled slot
  always_ff @(posedge clk_i) begin
    if (act && act_done && count_free && act_fill) begin
      ring_buffer_q[fill_slot]  <= rec_buffer_q;
      ring_samples_q[fill_slot] <= rec_samples_q;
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
        release_seq_q <= rec_seq_q;
        release_beam_q <= '0;
        release_group_q <= '0;
      end else if (state_q == StDrain && drained && !tile_valid_o && after_q == AfterResync) begin
        release_q <= resync_base;
        release_seq_q <= SeqW'(resync_index_q >> shift_q);
        release_beam_q <= '0;
        release_group_q <= '0;
      end else if (release_take) begin
        tile_valid_o <= 1'b1;
        release_q <= release_q + 1'b1;
        if (release_group_q == groups_last_q) begin
          release_group_q <= '0;
          if (release_beam_q == beams_last_q) begin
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
      tile_o.last_group <= release_group_q == groups_last_q;
      tile_o.filled <= ring_filled_q[release_slot];
      tile_o.rejected <= ring_rejected_q[release_slot];
      tile_o.buffer <= ring_buffer_q[release_slot];
      tile_o.samples <= ring_samples_q[release_slot];
      tile_o.span <= geometry_q.span;
    end
  end

  // Window outcomes, flush expiry and reject causes
  `NSP_COVER(CoverStore, act && act_done && count_free && act_fill)
  `NSP_COVER(CoverDuplicateInWindow,
             act && act_done && in_window && ring_filled_q[fill_slot] && cause_q == CauseNone)
  `NSP_COVER(CoverDuplicateBehind,
             act && act_done && just_behind && ring_filled_q[fill_slot] && cause_q == CauseNone)
  `NSP_COVER(CoverLate, act && act_done && count_free && act_count_index == CountLate)
  `NSP_COVER(CoverAdvance, act && !act_done && head_valid_q && in_round)
  `NSP_COVER(CoverJumpRejected, act && act_done && count_free && act_jump_record)
  `NSP_COVER(CoverJumpConfirmed, act && !act_done && head_valid_q && !in_round && count_free)
  `NSP_COVER(CoverFlush, state_q == StIdle && flush_due && !geometry_change)
  `NSP_COVER(CoverRejectMark, act && act_done && count_free && act_reject_mark)
  `NSP_COVER(CoverCrc, act && cause_q == CauseCrc)
  `NSP_COVER(CoverHeader, act && cause_q == CauseHeader)
  `NSP_COVER(CoverLength, act && cause_q == CauseLength)

  `NSP_ASSERT(NoMoveWhileChasing, state_q == StIdle && chase |=> state_q != StAdvance)
  `NSP_ASSERT(RecordNeverRefused, record_valid_i |-> record_in_ready)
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
