// Ingest packet parser

`include "nsp_assert.svh"

module nsp_ingest_parser
  import nsp_pkg::*;
  import nsp_ingest_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Packet input
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [AxisDataW-1:0] s_axis_tdata_i,
    input  logic                 s_axis_tlast_i,

    // Staging buffer for the next packet
    input  logic               start_ready_i,
    input  logic [BufferW-1:0] buffer_i,
    output logic               buffer_take_o,

    // Payload writes
    output logic                    write_valid_o,
    output logic                    write_half_o,
    output logic [PayloadAddrW-1:0] write_addr_o,
    output logic [   AxisDataW-1:0] write_data_o,

    // Parsed packets
    output logic           record_valid_o,
    output packet_record_t record_o
);

  localparam int unsigned PayloadBeats = 2 * MaxSpan;

  logic accept;
  logic in_packet_q;
  logic beat_valid_q;
  logic beat_first_q;
  logic beat_last_q;
  logic [AxisDataW-1:0] beat_data_q;
  logic [BufferW-1:0] take_buffer_q;
  logic [BufferW-1:0] buffer_q;
  logic [BeatCountW-1:0] beats_q;
  logic [FieldFormatW-1:0] format_q;
  logic [FieldSamplesW-1:0] samples_q;
  logic [FieldBeamW-1:0] beam_q;
  logic [FieldChannelW-1:0] channel_q;
  logic [SeqW-1:0] seq_q;
  logic [31:0] crc;
  logic [BeatCountW-1:0] payload_index;
  logic [BeatCountW-1:0] beats_total;
  packet_record_t record_d;

  // Accept a beat mid-packet, or a header when a buffer and a record slot are ready
  assign s_axis_tready_o = in_packet_q || start_ready_i;
  assign accept = s_axis_tvalid_i && s_axis_tready_o;
  assign buffer_take_o = accept && !in_packet_q;

  // Register the accepted beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q  <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= accept;
      if (accept) begin
        in_packet_q  <= !s_axis_tlast_i;
        beat_first_q <= !in_packet_q;
        beat_last_q  <= s_axis_tlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_data_q <= s_axis_tdata_i;
    end
    if (buffer_take_o) begin
      take_buffer_q <= buffer_i;
    end
  end

  // Check the packet CRC over header and payload
  nsp_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(beat_first_q),
      .valid_i(beat_valid_q && !beat_last_q),
      .data_i (beat_data_q),
      .crc_o  (crc)
  );

  // Count beats and latch the header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (beat_valid_q) begin
      if (beat_first_q) begin
        beats_q <= BeatCountW'(1);
      end else if (beats_q != '1) begin
        beats_q <= beats_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_first_q) begin
      format_q <= beat_data_q[7:0];
      samples_q <= beat_data_q[15:8];
      beam_q <= beat_data_q[31:16];
      channel_q <= beat_data_q[47:32];
      seq_q <= beat_data_q[79:48];
      buffer_q <= take_buffer_q;
    end
  end

  // Write payload beats, even beats to the low half and odd beats to the high half
  assign payload_index = beats_q - 1'b1;
  assign write_valid_o = beat_valid_q && !beat_first_q && !beat_last_q
      && (payload_index < BeatCountW'(PayloadBeats));
  assign write_half_o = payload_index[0];
  assign write_addr_o = {buffer_q, payload_index[SpanIndexW:1]};
  assign write_data_o = beat_data_q;

  // Form the record on the trailer. A lone beat is its own trailer over no data, so its CRC is 0.
  assign beats_total = beat_first_q ? BeatCountW'(1) : ((beats_q == '1) ? beats_q : beats_q + 1'b1);

  always_comb begin
    record_d = '0;
    record_d.beats = beats_total;
    if (beat_first_q) begin
      record_d.buffer = take_buffer_q;
      record_d.format = beat_data_q[7:0];
      record_d.samples = beat_data_q[15:8];
      record_d.beam = beat_data_q[31:16];
      record_d.channel = beat_data_q[47:32];
      record_d.seq = beat_data_q[79:48];
      record_d.crc_ok = beat_data_q[31:0] == '0;
    end else begin
      record_d.buffer = buffer_q;
      record_d.format = format_q;
      record_d.samples = samples_q;
      record_d.beam = beam_q;
      record_d.channel = channel_q;
      record_d.seq = seq_q;
      record_d.crc_ok = crc == beat_data_q[31:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_o <= 1'b0;
    end else begin
      record_valid_o <= beat_valid_q && beat_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_last_q) begin
      record_o <= record_d;
    end
  end

  `NSP_ASSERT(HoldWhileStalled, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i)
  `NSP_ASSERT(WriteWithinBuffer, write_valid_o |-> payload_index < BeatCountW'(PayloadBeats))
  `NSP_ASSERT(HeaderTakesBuffer, buffer_take_o |-> start_ready_i)
  `NSP_ASSERT_KNOWN(ReadyKnown, s_axis_tready_o)
  `NSP_ASSERT_KNOWN(RecordValidKnown, record_valid_o)

endmodule
