// Boxcar definitions

package nsp_boxcar_pkg;

  import nsp_pkg::*;

  // Window geometry
  localparam int unsigned NarrowWidths = 6;
  localparam int unsigned WideWidths = NumWidths - NarrowWidths;
  localparam int unsigned TailLanes = 5;
  localparam int unsigned RingLanes = 6;
  localparam int unsigned TailKinds = 4;
  localparam int unsigned RingKinds = RingLanes;
  localparam int unsigned NumKinds = TailKinds + RingKinds;
  localparam int unsigned KindW = $clog2(NumKinds);
  localparam int unsigned RingEntries = 9;
  localparam int unsigned RingEntryW = 49;
  localparam int unsigned WideRingBase = 3;

  // Arithmetic widths
  localparam int unsigned PrefixSumW = 24;
  localparam int unsigned PrefixCountW = 25;
  localparam int unsigned BoxW = 24;
  localparam int unsigned NumeratorW = 34;
  localparam int unsigned WindowCountW = 26;
  localparam int unsigned MeanW = 24;
  localparam int unsigned VarianceW = 32;
  localparam int unsigned RestartW = 8;
  localparam int unsigned ElapsedW = 18;
  localparam logic [RestartW-1:0] NoRestart = '1;
  localparam int unsigned AverageShiftW = 4;
  localparam int unsigned AverageShiftMax = 15;
  localparam int unsigned SettleW = 4;
  localparam int unsigned SettleMax = 12;
  localparam int unsigned SettleStartW = 13;
  localparam int unsigned OffsetW = 24;

  // Low bits of the prefix before the lagged item, enough for one item's sum and count
  localparam int unsigned LaggedSumW = RowSampleW + $clog2(GrainSamples);
  localparam int unsigned LaggedW = 1 + CountW + LaggedSumW;

  // Record SRAM, one per level, split into lanes of at most 64 bits
  localparam int unsigned RecordBaseW = PrefixSumW + PrefixCountW + VarianceW + MeanW + RestartW +
      LaggedW;
  localparam int unsigned RecordDepth0 = MaxBeamRows;
  localparam int unsigned RecordAddrW = $clog2(RecordDepth0);
  localparam int unsigned RecordLaneW = 64;

  // Write kinds
  typedef enum logic {
    WriteTail = 1'b0,
    WriteRing = 1'b1
  } write_kind_e;
  localparam int unsigned NumWriteKinds = 2;

  // Items in flight between read issue and the last write response
  localparam int unsigned ItemSlots = 8;
  localparam int unsigned ItemSlotW = $clog2(ItemSlots);

  // Rows between a record read and its write stay below the fewest rows of any item
  localparam int unsigned RowsInFlightMax = 31;

  // Reach of a lost record field, in grains after the item that read the record
  localparam int unsigned WidestWidth = 1 << (NumWidths - 1);
  localparam int unsigned PreviousReach = 0;

  // The noise estimate is an exponential average in integers, so a reseed or a skipped update
  // leaves a difference that need not die out. Give it the largest span an event carries.
  localparam int unsigned EstimateReach = (1 << EventSpanW) - 1;

  // Widest window in items, less the item that read the record
  function automatic int unsigned prefix_reach(int unsigned level);
    return ((WidestWidth / GrainSamples) << level) - 1;
  endfunction

  // Largest reach of the fields of a lost record
  function automatic logic [EventSpanW-1:0] record_loss_span(logic [LevelW-1:0] level);
    int unsigned reach;
    reach = PreviousReach;
    reach = (prefix_reach(32'(level)) > reach) ? prefix_reach(32'(level)) : reach;
    reach = (EstimateReach > reach) ? EstimateReach : reach;
    return EventSpanW'(reach);
  endfunction

  // Tail entry of one row and item
  typedef struct packed {
    logic [CountW-1:0]                       count;
    logic [GrainSamples-1:0][RowSampleW-1:0] samples;
  } tail_entry_t;

  // Prefix at the end of the item before the lagged one, and whether it read back poisoned
  typedef struct packed {
    logic                  poisoned;
    logic [CountW-1:0]     count;
    logic [LaggedSumW-1:0] sum;
  } lagged_t;

  // State record of one row, with its previous item
  typedef struct packed {
    tail_entry_t             previous;
    lagged_t                 lagged;
    logic [RestartW-1:0]     restart;
    logic [MeanW-1:0]        mean;
    logic [VarianceW-1:0]    variance;
    logic [PrefixCountW-1:0] count;
    logic [PrefixSumW-1:0]   sum;
  } record_t;

  // Prefix ring entry of one row
  typedef struct packed {
    logic [PrefixCountW-1:0] count;
    logic [PrefixSumW-1:0]   sum;
  } ring_entry_t;

  // Layout of one level's block, in beats from the beam region
  typedef struct packed {
    logic [OffsetW-1:0] rows;
    logic [OffsetW-1:0] tail_base;
    logic [OffsetW-1:0] tail_beats;
    logic [OffsetW-1:0] ring_base;
    logic [OffsetW-1:0] ring_beats;
  } block_t;

  // Item as the boxcar stages see it
  typedef struct packed {
    item_header_t             header;
    logic [GrainW-1:0]        elapsed;
    logic                     before_prime;
    logic                     header_only;
    logic [ItemSlotW-1:0]     slot;
    logic [SnrW-1:0]          threshold;
    logic [CountW-1:0]        min_count;
    logic [VarianceW-1:0]     variance_seed;
    logic [15:0]              mean_seed;
    logic [AverageShiftW-1:0] noise_shift;
    logic                     settling;
    logic [SettleStartW-1:0]  settle_start;
    logic [SettleW-1:0]       noise_settle;
    logic [ElapsedW-1:0]      settle_samples;
    logic [RowW-1:0]          first_row;
    logic [RecordAddrW-1:0]   record_base;
    logic [BeatAddrW-1:0]     region;
    block_t                   block;
  } item_t;

  // Window gains of one row
  localparam int unsigned NarrowGroups = 5;
  localparam int unsigned GainEntries = 2 * NarrowGroups + WideWidths;
  localparam int unsigned WideGainBase = 2 * NarrowGroups;
  localparam int unsigned GainIndexW = $clog2(GainEntries);
  localparam int unsigned GainShiftW = 6;
  localparam int unsigned RootOpsMax = 1 + GainEntries;
  localparam int unsigned RootUnits = 4;
  localparam int unsigned RootSlots = RootUnits * ((RootOpsMax + RootUnits - 1) / RootUnits);

  // Gain of one count, 1/sqrt(v n) = mant 2^-15 2^-(shift - 20)
  typedef struct packed {
    logic                  zero;
    logic [GainShiftW-1:0] shift;
    logic [15:0]           mant;
  } gain_t;

  // Gains of one row: aligned and unaligned count of each narrow group, then the wide widths
  typedef struct packed {
    logic [NumWidths-1:0]    passed;
    gain_t [GainEntries-1:0] gain;
  } row_gains_t;

  // Row context handed from the gather stage to the search pipeline. Tail lane i holds the item
  // 2^i items back and ring lane j the prefix 2^(j+2) items back.
  typedef struct packed {
    tail_entry_t                 current;
    tail_entry_t [TailLanes-1:0] tail;
    logic [TailLanes-1:0]        tail_poisoned;
    record_t                     record;
    ring_entry_t [RingLanes-1:0] ring;
    logic [RingLanes-1:0]        ring_poisoned;
    logic                        restart;
    logic                        seed;
    logic [RowW-1:0]             row;
    logic [OffsetW-1:0]          index;
    logic                        last;
  } row_context_t;

  // Row result for the record and history writes
  typedef struct packed {
    logic [ItemSlotW-1:0] slot;
    logic [LevelW-1:0]    level;
    logic [OffsetW-1:0]   index;
    logic                 last;
    record_t              record;
    ring_entry_t          ring;
    tail_entry_t          current;
  } row_result_t;

  // Samples per item at a level
  function automatic logic [3:0] level_samples(logic [LevelW-1:0] level);
    return 4'(GrainSamples >> level);
  endfunction

  // Tail slots at a level, twice the largest tail lag
  function automatic logic [5:0] level_tail_slots(logic [LevelW-1:0] level);
    return 6'(8 << level);
  endfunction

  // Prefix ring slots at a level
  function automatic logic [8:0] level_ring_slots(logic [LevelW-1:0] level);
    return 9'(64 << level);
  endfunction

  // Tail entries per beat at a level
  function automatic logic [3:0] level_tail_entries(logic [LevelW-1:0] level);
    case (level)
      2'd0: return 4'd3;
      2'd1: return 4'd5;
      default: return 4'd8;
    endcase
  endfunction

  // Bits of a tail entry at a level
  function automatic int unsigned tail_entry_bits(int unsigned level);
    return (GrainSamples >> level) * RowSampleW + CountW;
  endfunction

  // Tail kinds read at a level, lags 2 to 4 << level, and the tail lane of each kind
  function automatic logic [2:0] level_tail_kinds(logic [LevelW-1:0] level);
    return 3'(2 + 32'(level));
  endfunction

  function automatic int unsigned tail_kind_lane(int unsigned kind);
    return kind + 1;
  endfunction

  // Prefix ring kinds read at a level, lags 4 to 32 << level
  function automatic logic [2:0] level_ring_kinds(logic [LevelW-1:0] level);
    return 3'(4 + 32'(level));
  endfunction

  // Roots per row at a level: the variance, two per narrow group and the wide widths
  function automatic logic [3:0] level_roots(logic [LevelW-1:0] level);
    return 4'(10 + 2 * 32'(level));
  endfunction

  // Cycles of root issue per row at a level
  function automatic logic [3:0] level_root_cycles(logic [LevelW-1:0] level);
    return 4'((32'(level_roots(level)) + RootUnits - 1) >> $clog2(RootUnits));
  endfunction

  // Record lanes and lane width of a level's SRAM
  function automatic int unsigned record_bits(int unsigned level);
    return RecordBaseW + tail_entry_bits(level);
  endfunction

  function automatic int unsigned record_lanes(int unsigned level);
    return (record_bits(level) + RecordLaneW - 1) / RecordLaneW;
  endfunction

  function automatic int unsigned record_lane_bits(int unsigned level);
    return (record_bits(level) + record_lanes(level) - 1) / record_lanes(level);
  endfunction

  // Ceiling quotient of constants, for layout tables only
  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Block layout for every delay code and level
  typedef block_t [15:0][NumLevels-1:0] layout_t;

  function automatic layout_t layout_table();
    layout_t table_out;
    int unsigned delay;
    int unsigned rows;
    int unsigned base;
    int unsigned tail_beats;
    int unsigned ring_beats;
    int unsigned entries;
    table_out = '0;
    for (int unsigned code = 6; code <= 12; code++) begin
      delay = 1 << code;
      base  = 0;
      for (int unsigned level = 0; level < NumLevels; level++) begin
        rows = (level == 0) ? delay : delay / 2;
        entries = 448 / tail_entry_bits(level);
        tail_beats = ceil_div(rows, entries);
        ring_beats = ceil_div(rows, RingEntries);
        table_out[code][level].rows = OffsetW'(rows);
        table_out[code][level].tail_base = OffsetW'(base);
        table_out[code][level].tail_beats = OffsetW'(tail_beats);
        base += tail_beats * (8 << level);
        table_out[code][level].ring_base  = OffsetW'(base);
        table_out[code][level].ring_beats = OffsetW'(ring_beats);
        base += ring_beats * (64 << level);
      end
    end
    return table_out;
  endfunction

  localparam layout_t Layout = layout_table();

endpackage
