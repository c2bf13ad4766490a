// Ring descriptor builder

module nsp_cand_descriptor
  import nsp_pkg::*;
  import nsp_cand_pkg::*;
(
    input  cand_entry_t                   entry_i,
    input  logic        [       SeqW-1:0] seq_number_i,
    output logic        [DescriptorW-1:0] descriptor_o
);

  candidate_t candidate;

  assign candidate = entry_i.candidate;

  // Place the fields, little-endian
  always_comb begin
    descriptor_o = '0;
    descriptor_o[DescSequenceLsb+:DescWordW] = seq_number_i;
    if (entry_i.overflow) begin
      descriptor_o[DescTypeLsb+:DescByteW] = DescriptorOverflow;
      descriptor_o[DescLostLsb+:DescWordW] = entry_i.lost;
    end else begin
      descriptor_o[DescTypeLsb+:DescByteW] = DescriptorNormal;
      descriptor_o[DescLevelLsb+:DescByteW] = DescByteW'(candidate.level);
      descriptor_o[DescBeamLsb+:DescHalfW] = DescHalfW'(candidate.beam);
      descriptor_o[DescSnrLsb+:DescHalfW] = candidate.snr;
      descriptor_o[DescWidthLsb+:DescByteW] = DescByteW'(candidate.width);
      descriptor_o[DescFlagsLsb+FlagForcedBit] = candidate.forced;
      descriptor_o[DescFlagsLsb+FlagFlushedBit] = candidate.flushed;
      descriptor_o[DescFlagsLsb+FlagEpochLsb+:EpochW] = candidate.epoch;
      descriptor_o[DescSweepLsb+:DescWordW] = DescWordW'(candidate.sweep);
      descriptor_o[DescTimeLsb+:DescLongW] = DescLongW'(candidate.sample_time);
      descriptor_o[DescSweepLowLsb+:DescWordW] = DescWordW'(candidate.sweep_low);
      descriptor_o[DescSweepHighLsb+:DescWordW] = DescWordW'(candidate.sweep_high);
      descriptor_o[DescTimeLowLsb+:DescLongW] = DescLongW'(candidate.time_low);
      descriptor_o[DescTimeHighLsb+:DescLongW] = DescLongW'(candidate.time_high);
      descriptor_o[DescHitsLsb+:DescWordW] = DescWordW'(candidate.hits);
    end
  end

endmodule
