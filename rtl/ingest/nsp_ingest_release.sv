// Ingest tile release

`include "nsp_assert.svh"

module nsp_ingest_release
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_ingest_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Retired positions
    input  logic  tile_valid_i,
    output logic  tile_ready_o,
    input  tile_t tile_i,

    // Beam state lookup and epoch
    output beam_query_t              beam_query_o,
    input  beam_reply_t              beam_reply_i,
    input  logic        [EpochW-1:0] epoch_i,

    // Round starts for the frame counter
    output logic              frame_start_o,
    output logic [GrainW-1:0] frame_grain_o,
    output logic [       2:0] frame_step_o,
    input  logic              frame_ready_i,

    // Output beats before payload
    output logic        desc_valid_o,
    input  logic        desc_ready_i,
    output descriptor_t desc_o,

    // Payload reads
    output logic                    read_valid_o,
    input  logic                    read_ready_i,
    output logic [PayloadAddrW-1:0] read_addr_o,

    // Counter increments, flagged samples and dropped packets
    output logic         [1:0] count_valid_o,
    input  logic         [1:0] count_ready_i,
    output count_event_t [1:0] count_o,

    // Gap events, each covering the grains of one tile
    output logic                          event_valid_o,
    output error_event_t                  event_o,
    output logic         [EventSpanW-1:0] event_span_o,

    // Arrival status of each beam span
    output logic              span_valid_o,
    output logic [ BeamW-1:0] span_beam_o,
    output logic [GrainW-1:0] span_grain_o,
    output logic              span_missing_o,
    output logic              span_complete_o
);

  localparam int unsigned ChannelShift = $clog2(GroupChannels);

  // Steps of a beam span's first tile
  typedef enum logic [2:0] {
    PhBody,
    PhFrame,
    PhFrameWait,
    PhQuery,
    PhReply,
    PhHeader
  } phase_e;

  logic active_q;
  phase_e phase_q;
  // verilator lint_off UNUSEDSIGNAL
  // The sequence number is taken as the span's first grain when the tile arrives.
  tile_t tile_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [SampleCountW-1:0] sample_q;
  beam_state_e state_q;
  logic [GrainW-1:0] prime_start_q;
  item_header_t header_q;
  logic [MaxBeams-1:0] searching_q;
  logic span_any_q;
  logic span_all_q;

  logic tile_take;
  logic query_next;
  logic searching_now;
  logic searching_span;
  item_header_t header_d;
  logic [GrainW-1:0] span_first_grain_q;
  logic [SampleCountW-1:0] span_length;
  logic desc_free;
  logic [1:0] count_free;
  logic use_data;
  logic first_step;
  logic last_step;
  logic header_emit;
  logic header_step;
  logic body_step;
  logic [1:0] count_needed;
  count_event_t [1:0] tile_count;
  logic [SampleCountW-1:0] flagged_samples;
  logic gap_logged;

  assign span_length = span_samples(tile_q.span);
  assign desc_free = !desc_valid_o || desc_ready_i;
  assign count_free = ~count_valid_o | count_ready_i;
  assign tile_ready_o = !active_q;
  assign tile_take = tile_valid_i && tile_ready_o;

  // Start each round on the frame counter, then look up the beam of each span
  assign frame_start_o = active_q && (phase_q == PhFrame) && frame_ready_i;
  assign frame_grain_o = span_first_grain_q;
  assign frame_step_o = 3'(span_length >> 3);

  // Register the lookup as the walk enters PhQuery, so that the port leaves flops. The beam and
  // grain change only with a lookup.
  assign query_next = (tile_take && (tile_i.group == '0) && (tile_i.beam != '0))
      || ((phase_q == PhFrameWait) && frame_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beam_query_o <= '0;
    end else begin
      beam_query_o.valid <= query_next;
      if (query_next) begin
        beam_query_o.beam  <= tile_take ? tile_i.beam : tile_q.beam;
        beam_query_o.grain <= tile_take ? span_grain(tile_i.seq, tile_i.span) : span_first_grain_q;
      end
    end
  end

  // Form the work-item header from the looked-up state
  assign searching_now = searching(state_q);

  always_comb begin
    header_d.beam = tile_q.beam;
    header_d.grain = span_first_grain_q;
    header_d.level = '0;
    header_d.epoch = epoch_i;
    header_d.state = state_q;
    header_d.prime_start = prime_start_q;
    header_d.flush = searching_now ? (span_first_grain_q == prime_start_q) : searching_q[tile_q.beam];
  end

  // Send a header for a searching beam, or one flush item when a beam leaves the search
  assign header_emit = searching_now || searching_q[tile_q.beam];
  assign header_step = active_q && (phase_q == PhHeader) && (desc_free || !header_emit);

  // Walk the tile body, one beat per sample while searching and one silent step otherwise
  assign searching_span = searching(header_q.state);
  assign first_step = sample_q == '0;
  assign last_step = !searching_span || (sample_q == span_length - 1'b1);
  assign use_data = searching_span && tile_q.filled && (sample_q < tile_q.samples);

  always_comb begin
    tile_count = '0;
    tile_count[0].beam = tile_q.beam;
    tile_count[1].beam = tile_q.beam;
    tile_count[1].index = CountDroppedOff;
    tile_count[1].amount = AmountW'(1);
    count_needed = 2'b01;
    flagged_samples = span_length;
    gap_logged = 1'b0;
    if (!tile_q.filled) begin
      tile_count[0].index = tile_q.rejected ? CountFlaggedReject : CountFlaggedGap;
      gap_logged = searching_span && !tile_q.rejected;
    end else if (header_q.state == BeamOff) begin
      tile_count[0].index = CountFlaggedOff;
      count_needed = 2'b11;
    end else if (header_q.state == BeamQuarantine) begin
      tile_count[0].index = CountFlaggedQuar;
    end else begin
      tile_count[0].index = CountFlaggedShort;
      flagged_samples = span_length - tile_q.samples;
      count_needed = {1'b0, tile_q.samples != span_length};
    end
    tile_count[0].amount = AmountW'(flagged_samples) << ChannelShift;
  end

  assign body_step = active_q && (phase_q == PhBody) && desc_free && (!use_data || read_ready_i)
      && (!first_step || ((count_needed & ~count_free) == '0));

  // Track the tile walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q <= PhBody;
      sample_q <= '0;
      state_q <= BeamOff;
      prime_start_q <= '0;
      searching_q <= '0;
      header_q <= '0;
      span_any_q <= 1'b0;
      span_all_q <= 1'b1;
      desc_valid_o <= 1'b0;
      count_valid_o <= '0;
      event_valid_o <= 1'b0;
      span_valid_o <= 1'b0;
      span_missing_o <= 1'b0;
      span_complete_o <= 1'b0;
    end else begin
      event_valid_o <= 1'b0;
      span_valid_o  <= 1'b0;
      if (desc_ready_i) begin
        desc_valid_o <= 1'b0;
      end
      count_valid_o <= count_valid_o & ~count_ready_i;

      if (tile_take) begin
        active_q <= 1'b1;
        sample_q <= '0;
        if (tile_i.group != '0) begin
          phase_q <= PhBody;
        end else if (tile_i.beam == '0) begin
          phase_q <= PhFrame;
        end else begin
          phase_q <= PhQuery;
        end
      end

      unique case (phase_q)
        PhFrame: begin
          if (active_q && frame_ready_i) begin
            phase_q <= PhFrameWait;
          end
        end

        PhFrameWait: begin
          if (frame_ready_i) begin
            phase_q <= PhQuery;
          end
        end

        PhQuery: begin
          if (active_q) begin
            phase_q <= PhReply;
          end
        end

        PhReply: begin
          if (beam_reply_i.valid) begin
            state_q <= beam_reply_i.state;
            prime_start_q <= beam_reply_i.prime_start;
            phase_q <= PhHeader;
          end
        end

        PhHeader: begin
          if (header_step) begin
            header_q <= header_d;
            searching_q[tile_q.beam] <= searching_now;
            if (header_emit) begin
              desc_valid_o <= 1'b1;
            end
            span_any_q <= 1'b0;
            span_all_q <= 1'b1;
            phase_q <= PhBody;
          end
        end

        default: begin
          if (body_step) begin
            desc_valid_o <= 1'b1;
            sample_q <= sample_q + 1'b1;
            if (first_step) begin
              count_valid_o <= (count_valid_o & ~count_ready_i) | count_needed;
              event_valid_o <= gap_logged;
              if (tile_q.last_group) begin
                span_valid_o <= 1'b1;
                span_missing_o <= !span_any_q && !tile_q.filled;
                span_complete_o <= span_all_q && tile_q.filled;
              end else begin
                span_any_q <= span_any_q || tile_q.filled;
                span_all_q <= span_all_q && tile_q.filled;
              end
            end
            if (last_step) begin
              active_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_take) begin
      tile_q <= tile_i;
      span_first_grain_q <= span_grain(tile_i.seq, tile_i.span);
    end
    if (header_step && header_emit) begin
      desc_o <= '0;
      desc_o.is_header <= 1'b1;
      desc_o.header <= header_d;
      desc_o.items <= searching_now ? span_items(tile_q.span) : ItemCountW'(1);
      desc_o.last_group <= !searching_now;
      desc_o.last <= !searching_now;
    end
    if (body_step) begin
      desc_o.is_header <= 1'b0;
      desc_o.header <= header_q;
      desc_o.group <= tile_q.group;
      desc_o.sample <= SpanIndexW'(sample_q);
      desc_o.needs_data <= use_data;
      desc_o.last_group <= tile_q.last_group;
      desc_o.last <= tile_q.last_group && last_step;
      desc_o.silent <= !searching_span;
      desc_o.tile_end <= last_step;
      desc_o.free <= tile_q.filled && last_step;
      desc_o.buffer <= tile_q.buffer;
    end
    if (body_step && first_step) begin
      for (int port = 0; port < 2; port++) begin
        if (count_needed[port]) begin
          count_o[port] <= tile_count[port];
        end
      end
      event_o.kind   <= ErrGap;
      event_o.unit   <= UnitIngest;
      event_o.beam   <= tile_q.beam;
      event_o.grain  <= header_q.grain;
      event_o.detail <= DetailW'(tile_q.group);
      event_span_o   <= span_extra_grains(tile_q.span);
    end

    // Load the span report's beam and grain only with the report, so that these flops stay apart
    // from the gap event's
    if (body_step && first_step && tile_q.last_group) begin
      span_beam_o  <= tile_q.beam;
      span_grain_o <= header_q.grain;
    end
  end

  // Read both halves of each present sample
  assign read_valid_o = body_step && use_data;
  assign read_addr_o  = {tile_q.buffer, SpanIndexW'(sample_q)};

  `NSP_ASSERT(DescHeldUntilReady, desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(desc_o))
  for (genvar port = 0; port < 2; port++) begin : gen_count_check
    `NSP_ASSERT(CountHeldUntilReady,
                count_valid_o[port] && !count_ready_i[port] |=> count_valid_o[port] && $stable(
                    count_o[port]
                ))
  end
  `NSP_ASSERT(SamplesWithinSpan, active_q && tile_q.filled |-> tile_q.samples <= span_length)
  `NSP_ASSERT(ReadOnlyWhenReady, read_valid_o |-> read_ready_i)
  `NSP_ASSERT(QueryInPhase, beam_query_o.valid == (active_q && (phase_q == PhQuery)))
  `NSP_ASSERT(QueryBeam, beam_query_o.valid |-> beam_query_o.beam == tile_q.beam)
  `NSP_ASSERT(QueryGrain, beam_query_o.valid |-> beam_query_o.grain == span_first_grain_q)
  `NSP_ASSERT(ReplyAnswersQuery, beam_query_o.valid |-> ##BeamLookupLatency beam_reply_i.valid)
  `NSP_ASSERT(OneQueryInFlight, phase_q == PhReply && !beam_reply_i.valid |=> phase_q == PhReply)
  // Spans, flush items and silent tiles
  `NSP_COVER(CoverSpan8, header_step && header_emit && tile_q.span == Span8)
  `NSP_COVER(CoverSpan16, header_step && header_emit && tile_q.span == Span16)
  `NSP_COVER(CoverSpan32, header_step && header_emit && tile_q.span == Span32)
  `NSP_COVER(CoverFlushItem, header_step && header_emit && !searching_now)
  `NSP_COVER(CoverSilentTile, body_step && !searching_span && tile_q.filled)
  `NSP_ASSERT_KNOWN(DescValidKnown, desc_valid_o)

endmodule
