// Ingest packet checks

`include "nsp_assert.svh"

module nsp_ingest_check
  import nsp_pkg::*;
  import nsp_reg_pkg::*;
  import nsp_ingest_pkg::*;
#(
    parameter int unsigned RecordDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Applied configuration and the window's switch to it
    input  config_t       config_i,
    output logic          geometry_change_o,
    input  logic          geometry_take_i,
    output window_shape_t shape_o,

    // Parsed packets
    input logic           record_valid_i,
    input packet_record_t record_i,

    // Checked packet at the head and the one taken
    output logic     checked_valid_o,
    input  logic     pop_i,
    output checked_t checked_o
);

  localparam int unsigned JumpMinLog2 = 5;

  geometry_t geometry_new;
  logic [3:0] groups_log2_new;
  logic [ShiftW-1:0] shift_new;
  logic [3:0] groups_log2_q;
  logic [FieldBeamW-1:0] beam_limit_mask_q;
  logic [FieldChannelW-1:0] channel_limit_mask_q;
  logic [SampleCountW-1:0] span_samples_q;

  logic record_in_ready;
  packet_record_t record_out;
  logic [BeamW-1:0] rec_beam;
  logic [GroupW-1:0] rec_group;
  logic format_ok;
  logic beam_ok;
  logic channel_ok;
  logic samples_ok;
  logic length_ok;
  cause_e cause_d;
  logic [DetailW-1:0] detail_d;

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
      .out_valid_o(checked_valid_o),
      .out_ready_i(pop_i),
      .out_data_o(record_out),
      .level_o()
  );

  // Watch for a new geometry
  assign geometry_new.beams_log2 = config_i.beams_log2;
  assign geometry_new.channels_log2 = config_i.channels_log2;
  assign geometry_new.span = config_i.span;
  assign geometry_change_o = geometry_new != shape_o.geometry;
  assign groups_log2_new = (geometry_new.channels_log2 > 4'd5)
      ? geometry_new.channels_log2 - 4'd5 : 4'd0;
  assign shift_new = ShiftW'(geometry_new.beams_log2) + ShiftW'(groups_log2_new);

  // Derive the window order once the window has drained under the old geometry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shape_o <= '0;
      shape_o.round_mask <= '1;
      shape_o.jump_mask <= '1;
      shape_o.order_mask <= (DistanceW'(1) << SeqW) - 1'b1;
      shape_o.sign_mask <= DistanceW'(1) << (SeqW - 1);
      groups_log2_q <= '0;
      beam_limit_mask_q <= '0;
      channel_limit_mask_q <= '0;
      span_samples_q <= SampleCountW'(8);
    end else if (geometry_take_i) begin
      shape_o.geometry <= geometry_new;
      shape_o.shift <= shift_new;
      shape_o.round_mask <= '1 << (geometry_new.beams_log2 + groups_log2_new);
      shape_o.jump_mask <= '1 << ((geometry_new.beams_log2 + groups_log2_new > 4'(JumpMinLog2))
          ? geometry_new.beams_log2 + groups_log2_new : 4'(JumpMinLog2));
      shape_o.order_mask <= (DistanceW'(1) << (SeqW + 32'(shift_new))) - 1'b1;
      shape_o.sign_mask <= DistanceW'(1) << (SeqW - 1 + 32'(shift_new));
      shape_o.beams_last <= BeamW'((32'd1 << geometry_new.beams_log2) - 1);
      shape_o.groups_last <= GroupW'((32'd1 << groups_log2_new) - 1);
      groups_log2_q <= groups_log2_new;
      beam_limit_mask_q <= FieldBeamW'((32'd1 << geometry_new.beams_log2) - 1);
      channel_limit_mask_q <= FieldChannelW'((32'd1 << geometry_new.channels_log2) - 1);
      span_samples_q <= span_samples(geometry_new.span);
    end
  end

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

  // Latch the popped record and its checks
  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      checked_o.buffer <= record_out.buffer;
      checked_o.seq <= record_out.seq;
      checked_o.beam <= rec_beam;
      checked_o.group <= rec_group;
      checked_o.samples <= SampleCountW'(record_out.samples);
      checked_o.cause <= cause_d;
      checked_o.fields_ok <= beam_ok && channel_ok;
      checked_o.foreign <= !beam_ok;
      checked_o.detail <= detail_d;
      checked_o.index <= (IndexW'(record_out.seq) << shape_o.shift)
          | (IndexW'(rec_beam) << groups_log2_q)
          | IndexW'(rec_group);
    end
  end

  `NSP_COVER(CoverCrc, pop_i && cause_d == CauseCrc)
  `NSP_COVER(CoverHeader, pop_i && cause_d == CauseHeader)
  `NSP_COVER(CoverLength, pop_i && cause_d == CauseLength)

  `NSP_ASSERT(RecordNeverRefused, record_valid_i |-> record_in_ready)
  `NSP_ASSERT(PopOnlyValid, pop_i |-> checked_valid_o)
  `NSP_ASSERT(NoPopDuringChange, pop_i |-> !geometry_change_o)

endmodule
