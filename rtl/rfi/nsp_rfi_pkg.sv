// RFI cleaning definitions

package nsp_rfi_pkg;

  import nsp_pkg::*;

  // Channel state word
  localparam int unsigned MeanW = 24;
  localparam int unsigned ElapsedW = 16;
  localparam int unsigned SettleMax = 12;
  localparam int unsigned HoldW = 8;

  typedef struct packed {
    logic [6:0]       zero;
    logic             seeded;
    logic [HoldW-1:0] hold;
    logic [MeanW-1:0] spread;
    logic [MeanW-1:0] mean;
  } channel_state_t;

  // Reciprocal counts, round-half-up(2^24 / n)
  localparam int unsigned ReciprocalW = 25;
  localparam int unsigned RecipSplit = 13;
  localparam int unsigned ProductW = 56;

  function automatic logic [ReciprocalW-1:0] reciprocal_count(logic [3:0] count);
    unique case (count)
      4'd1: return 25'd16777216;
      4'd2: return 25'd8388608;
      4'd3: return 25'd5592405;
      4'd4: return 25'd4194304;
      4'd5: return 25'd3355443;
      4'd6: return 25'd2796203;
      4'd7: return 25'd2396745;
      4'd8: return 25'd2097152;
      default: return '0;
    endcase
  endfunction

  // Sigma from the mean absolute deviation, sqrt(pi/2) in Q2.14
  localparam int unsigned SigmaFactorW = 15;
  localparam logic [SigmaFactorW-1:0] SigmaFactor = 15'd20534;
  localparam logic [MeanW-1:0] SigmaLimit = 24'hFF_FFFF;

  // Storage geometry
  localparam int unsigned StateDepth = MaxBeamChannels / GroupChannels;
  localparam int unsigned StateAddrW = $clog2(StateDepth);
  localparam int unsigned SpanDepth = MaxGroups * MaxSpan;
  localparam int unsigned SpanAddrW = $clog2(SpanDepth);
  localparam int unsigned SumW = 24;

  // One cleaned time sample of a channel group in the span buffer
  typedef struct packed {
    logic [GroupChannels-1:0]             weight;
    logic [GroupChannels-1:0][CleanW-1:0] value;
  } clean_word_t;

  localparam int unsigned SpanGranules = ($bits(clean_word_t) + GranuleW - 1) / GranuleW;
  localparam int unsigned SpanCodeW = SpanGranules * (GranuleW + CheckW);

  // A finished span waiting for zero-DM subtraction
  typedef struct packed {
    item_header_t      header;
    logic              header_only;
    logic [2:0]        grains;
    logic [GroupW-1:0] last_group;
  } span_t;

endpackage
