// Ingest internal definitions

package nsp_ingest_pkg;

  import nsp_pkg::*;
  import nsp_reg_pkg::*;

  // Payload buffers and the slot ring
  localparam int unsigned BufferCount = 32;
  localparam int unsigned BufferW = $clog2(BufferCount);
  localparam int unsigned RingSlots = 2 * WindowSlots;
  localparam int unsigned RingW = $clog2(RingSlots);
  localparam int unsigned SampleCountW = $clog2(MaxSpan + 1);
  localparam int unsigned PayloadDepth = BufferCount * MaxSpan;
  localparam int unsigned PayloadAddrW = $clog2(PayloadDepth);
  localparam int unsigned WordW = 64;
  localparam int unsigned HalfWords = AxisDataW / WordW;
  localparam int unsigned ItemCountW = $clog2(NumLevels * MaxSpan / GrainSamples + 1);

  // Header fields as they sit on the wire
  localparam int unsigned FieldFormatW = 8;
  localparam int unsigned FieldSamplesW = 8;
  localparam int unsigned FieldBeamW = 16;
  localparam int unsigned FieldChannelW = 16;
  localparam int unsigned BeatCountW = 16;

  // Global packet order
  localparam int unsigned IndexW = SeqW + BeamW + GroupW;
  localparam int unsigned DistanceW = IndexW + 1;
  localparam int unsigned RoundW = BeamW + GroupW + 1;
  localparam int unsigned ShiftW = $clog2(BeamW + GroupW + 1);

  // Counters kept per beam
  localparam int unsigned CounterSlots = 16;
  localparam int unsigned CounterSlotW = $clog2(CounterSlots);
  localparam int unsigned CounterW = 32;
  localparam int unsigned AmountW = $clog2(GroupChannels * MaxSpan + 1);
  localparam int unsigned KeptCounters = 11;

  // Header check failures, as logged in the detail field
  localparam int unsigned DetailFormatBit = 0;
  localparam int unsigned DetailCountBit = 1;
  localparam int unsigned DetailBeamBit = 2;
  localparam int unsigned DetailChannelBit = 3;
  localparam int unsigned DetailForeignBit = 15;

  // Parsed packet, one per tlast
  typedef struct packed {
    logic [BufferW-1:0]       buffer;
    logic [FieldFormatW-1:0]  format;
    logic [FieldSamplesW-1:0] samples;
    logic [FieldBeamW-1:0]    beam;
    logic [FieldChannelW-1:0] channel;
    logic [SeqW-1:0]          seq;
    logic [BeatCountW-1:0]    beats;
    logic                     crc_ok;
  } packet_record_t;

  // Window geometry of one configuration
  typedef struct packed {
    logic [3:0] beams_log2;
    logic [3:0] channels_log2;
    span_e      span;
  } geometry_t;

  // Reason a parsed packet is rejected
  typedef enum logic [1:0] {
    CauseNone,
    CauseCrc,
    CauseHeader,
    CauseLength
  } cause_e;

  // Window order of the applied geometry
  typedef struct packed {
    geometry_t         geometry;
    logic [ShiftW-1:0] shift;
    logic [IndexW-1:0] round_mask;
    logic [IndexW:0]   jump_mask;
    logic [IndexW:0]   order_mask;
    logic [IndexW:0]   sign_mask;
    logic [BeamW-1:0]  beams_last;
    logic [GroupW-1:0] groups_last;
  } window_shape_t;

  // Checked packet taken by the window
  typedef struct packed {
    logic [BufferW-1:0]      buffer;
    logic [SeqW-1:0]         seq;
    logic [BeamW-1:0]        beam;
    logic [GroupW-1:0]       group;
    logic [SampleCountW-1:0] samples;
    cause_e                  cause;
    logic                    fields_ok;
    logic                    foreign;
    logic [DetailW-1:0]      detail;
    logic [IndexW-1:0]       index;
  } checked_t;

  // Retired window position, in global order
  typedef struct packed {
    logic [SeqW-1:0]         seq;
    logic [BeamW-1:0]        beam;
    logic [GroupW-1:0]       group;
    logic                    last_group;
    logic                    filled;
    logic                    rejected;
    logic [BufferW-1:0]      buffer;
    logic [SampleCountW-1:0] samples;
    span_e                   span;
  } tile_t;

  // Output beat before its payload is read
  typedef struct packed {
    logic                          is_header;
    item_header_t                  header;
    logic [ItemCountW-1:0]         items;
    logic [GroupW-1:0]             group;
    logic [SpanIndexW-1:0] sample;
    logic                          needs_data;
    logic                          last_group;
    logic                          last;
    logic                          silent;
    logic                          tile_end;
    logic                          free;
    logic [BufferW-1:0]            buffer;
  } descriptor_t;

  // One counter increment
  typedef struct packed {
    logic [BeamW-1:0]   beam;
    counter_e           index;
    logic [AmountW-1:0] amount;
  } count_event_t;

  // Read return of one half sample
  typedef struct packed {
    logic [HalfWords-1:0]            corrected;
    logic [HalfWords-1:0]            poison;
    logic [HalfWords-1:0][WordW-1:0] data;
  } half_data_t;

  // Span length in samples
  function automatic logic [SampleCountW-1:0] span_samples(span_e span);
    unique case (span)
      Span16:  return SampleCountW'(16);
      Span32:  return SampleCountW'(32);
      default: return SampleCountW'(8);
    endcase
  endfunction

  // Work items of one beam span, one per level and grain
  function automatic logic [ItemCountW-1:0] span_items(span_e span);
    unique case (span)
      Span16:  return ItemCountW'(NumLevels * 2);
      Span32:  return ItemCountW'(NumLevels * 4);
      default: return ItemCountW'(NumLevels);
    endcase
  endfunction

  // Grains of a packet span after its first
  function automatic logic [EventSpanW-1:0] span_extra_grains(span_e span);
    unique case (span)
      Span16:  return EventSpanW'(1);
      Span32:  return EventSpanW'(3);
      default: return EventSpanW'(0);
    endcase
  endfunction

  // First grain of a packet span
  function automatic logic [GrainW-1:0] span_grain(logic [SeqW-1:0] seq, span_e span);
    unique case (span)
      Span16:  return GrainW'({seq, 1'b0});
      Span32:  return GrainW'({seq, 2'b0});
      default: return GrainW'(seq);
    endcase
  endfunction

  // Beam states that take part in the search
  function automatic logic searching(beam_state_e state);
    return state == BeamPrime || state == BeamRun || state == BeamRejoin;
  endfunction

endpackage
