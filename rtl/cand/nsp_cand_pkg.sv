// Candidate writer definitions

package nsp_cand_pkg;

  import nsp_pkg::*;

  // Counts and descriptor size
  localparam int unsigned LostW = 32;
  localparam int unsigned CounterW = 32;
  localparam int unsigned DescriptorW = AxiDataW;
  localparam int unsigned GrainLsb = $clog2(GrainSamples);

  // Descriptor types
  localparam logic [7:0] DescriptorNormal = 8'd0;
  localparam logic [7:0] DescriptorOverflow = 8'd1;

  // Descriptor field positions, in bits from the first byte
  localparam int unsigned DescSequenceLsb = 0;
  localparam int unsigned DescTypeLsb = 32;
  localparam int unsigned DescLevelLsb = 40;
  localparam int unsigned DescBeamLsb = 48;
  localparam int unsigned DescSnrLsb = 64;
  localparam int unsigned DescWidthLsb = 80;
  localparam int unsigned DescFlagsLsb = 88;
  localparam int unsigned DescSweepLsb = 96;
  localparam int unsigned DescTimeLsb = 128;
  localparam int unsigned DescSweepLowLsb = 192;
  localparam int unsigned DescSweepHighLsb = 224;
  localparam int unsigned DescTimeLowLsb = 256;
  localparam int unsigned DescTimeHighLsb = 320;
  localparam int unsigned DescHitsLsb = 384;
  localparam int unsigned DescLostLsb = 416;

  // Flag bits within the flags byte
  localparam int unsigned FlagForcedBit = 0;
  localparam int unsigned FlagFlushedBit = 1;
  localparam int unsigned FlagEpochLsb = 4;

  // Field widths in the descriptor
  localparam int unsigned DescByteW = 8;
  localparam int unsigned DescHalfW = 16;
  localparam int unsigned DescWordW = 32;
  localparam int unsigned DescLongW = 64;

  // One queued descriptor before its sequence number is known
  typedef struct packed {
    logic             overflow;
    logic [LostW-1:0] lost;
    candidate_t       candidate;
  } cand_entry_t;

  // Hold-off state of one beam
  typedef struct packed {
    logic                   sent;
    logic [SampleTimeW-1:0] release_time;
  } holdoff_t;

  // Hold-off window and drop bounds, in samples
  localparam int unsigned HoldoffWindowSamples = 1 << 17;
  localparam int unsigned DropBehindSamples = 1 << 16;
  localparam int unsigned DropAheadSamples = 1 << 18;
  localparam logic signed [SampleTimeW-1:0] DropBehindBound = -SampleTimeW'(DropBehindSamples);
  localparam logic signed [SampleTimeW-1:0] DropAheadBound = SampleTimeW'(DropAheadSamples);

  // Cycles the drop walk goes without a read slot before it takes one
  localparam int unsigned WalkWaitCycles = 16;

  // Hold-off counts still on their way when the trigger unit takes an event, one from each of its
  // four stages, one from the event itself and one for the registered ready
  localparam int unsigned HoldoffReserve = 6;

  // Hold a trigger off when the end lies 1 to HoldoffWindowSamples after it
  function automatic logic within_holdoff(logic [SampleTimeW-1:0] end_less_time);
    return (end_less_time != '0) && (end_less_time <= SampleTimeW'(HoldoffWindowSamples));
  endfunction

  // Drop an end that the search's progress has passed
  function automatic logic end_passed(logic [SampleTimeW-1:0] end_less_progress);
    return ($signed(end_less_progress) <= DropBehindBound) ||
        ($signed(end_less_progress) > DropAheadBound);
  endfunction

endpackage
