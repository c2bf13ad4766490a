// Boxcar definitions

package nsp_boxcar_pkg;

  import nsp_pkg::*;

  // Window geometry
  localparam int unsigned NarrowWidths = 6;
  localparam int unsigned WideWidths = NumWidths - NarrowWidths;
  localparam int unsigned TailSamples = 32;
  localparam int unsigned RowSamples = TailSamples + GrainSamples;
  localparam int unsigned MaxSlots = 16;
  localparam int unsigned CountItems = MaxSlots + 1;
  localparam int unsigned RingSlotsMax = 128;

  // Arithmetic widths
  localparam int unsigned PrefixW = 32;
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

  // Beat packing
  localparam int unsigned RecordW = 128;
  localparam int unsigned RecordRows = 3;
  localparam int unsigned RingEntryW = 64;
  localparam int unsigned RingRows = 7;
  localparam int unsigned CountRows = 24;
  localparam int unsigned OffsetW = 24;
  localparam int unsigned TailBase = BeatWords * RowSampleW;

  // Read kinds, one data buffer each
  typedef enum logic [2:0] {
    KindRecord = 3'd0,
    KindTail   = 3'd1,
    KindCount  = 3'd2,
    KindRing0  = 3'd3,
    KindRing1  = 3'd4,
    KindRing2  = 3'd5
  } read_kind_e;
  localparam int unsigned NumKinds = 6;

  // Write kinds
  typedef enum logic [1:0] {
    WriteRecord = 2'd0,
    WriteTail   = 2'd1,
    WriteCount  = 2'd2,
    WriteRing   = 2'd3
  } write_kind_e;
  localparam int unsigned NumWriteKinds = 4;

  // Items in flight between read issue and the last write response
  localparam int unsigned ItemSlots = 8;
  localparam int unsigned ItemSlotW = $clog2(ItemSlots);

  // State record of one row
  typedef struct packed {
    logic [RestartW-1:0]  restart;
    logic [MeanW-1:0]     mean;
    logic [VarianceW-1:0] variance;
    logic [PrefixW-1:0]   count;
    logic [PrefixW-1:0]   sum;
  } record_t;

  // Prefix ring entry of one row
  typedef struct packed {
    logic [PrefixW-1:0] count;
    logic [PrefixW-1:0] sum;
  } ring_entry_t;

  // Layout of one level's block, in beats from the beam region
  typedef struct packed {
    logic [OffsetW-1:0] rows;
    logic [OffsetW-1:0] record_base;
    logic [OffsetW-1:0] record_beats;
    logic [OffsetW-1:0] tail_base;
    logic [OffsetW-1:0] tail_beats;
    logic [OffsetW-1:0] count_base;
    logic [OffsetW-1:0] count_beats;
    logic [OffsetW-1:0] ring_base;
    logic [OffsetW-1:0] ring_beats;
  } block_t;

  // Item as the boxcar stages see it
  typedef struct packed {
    item_header_t             header;
    logic [GrainW-1:0]        elapsed;
    logic                     header_only;
    logic [ItemSlotW-1:0]     slot;
    logic [SnrW-1:0]          threshold;
    logic [CountW-1:0]        min_count;
    logic [VarianceW-1:0]     variance_seed;
    logic [15:0]              mean_seed;
    logic [AverageShiftW-1:0] noise_shift;
    logic [RowW-1:0]          first_row;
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

  // Row context handed from the gather stage to the search pipeline
  typedef struct packed {
    logic [RowSamples-1:0][RowSampleW-1:0] samples;
    logic [CountItems-1:0][CountW-1:0]     counts;
    logic [MaxSlots:1]                     poisoned;
    record_t                               record;
    logic [WideWidths-1:0][RingEntryW-1:0] ring;
    logic [WideWidths-1:0]                 ring_poisoned;
    logic                                  restart;
    logic                                  seed;
    logic [RowW-1:0]                       row;
    logic [OffsetW-1:0]                    index;
    logic                                  last;
  } row_context_t;

  // Row result for the write assembler
  typedef struct packed {
    logic [ItemSlotW-1:0]                    slot;
    logic [BeamW-1:0]                        beam;
    logic [LevelW-1:0]                       level;
    logic [GrainW-1:0]                       grain;
    block_t                                  block;
    logic [OffsetW-1:0]                      index;
    logic                                    last;
    record_t                                 record;
    ring_entry_t                             ring;
    logic [GrainSamples-1:0][RowSampleW-1:0] samples;
    logic [CountW-1:0]                       count;
  } row_result_t;

  // Write beat with its request
  typedef struct packed {
    logic [ItemSlotW-1:0] slot;
    logic [BeamW-1:0]     beam;
    logic [LevelW-1:0]    level;
    logic [GrainW-1:0]    grain;
    logic [BeatAddrW-1:0] region;
    logic [OffsetW-1:0]   addr;
    logic [BeatDataW-1:0] data;
  } write_beat_t;

  // Samples per item at a level
  function automatic logic [3:0] level_samples(logic [LevelW-1:0] level);
    return 4'(GrainSamples >> level);
  endfunction

  // Tail slots per row group at a level
  function automatic logic [4:0] level_slots(logic [LevelW-1:0] level);
    return 5'(4 << level);
  endfunction

  // Ring slots at a level
  function automatic logic [7:0] level_ring_slots(logic [LevelW-1:0] level);
    return 8'(32 << level);
  endfunction

  // Rows per sample beat at a level
  function automatic logic [3:0] level_rows(logic [LevelW-1:0] level);
    return 4'(3 << level);
  endfunction

  // Root pairs per row at a level: the variance, two per narrow group and the wide widths
  function automatic logic [3:0] level_root_pairs(logic [LevelW-1:0] level);
    return 4'(5 + level);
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
    int unsigned slots;
    int unsigned base;
    int unsigned tail_groups;
    int unsigned count_groups;
    // The table is a constant of about 10,000 bits, built once at elaboration
    /* verilator lint_off WIDTHCONCAT */
    table_out = '0;
    /* verilator lint_on WIDTHCONCAT */
    for (int unsigned code = 6; code <= 13; code++) begin
      delay = 1 << code;
      base  = 0;
      for (int unsigned level = 0; level < NumLevels; level++) begin
        rows = (level == 0) ? delay : delay / 2;
        slots = 4 << level;
        tail_groups = ceil_div(rows, 3 << level);
        count_groups = (level == 0) ? 0 : ceil_div(rows, CountRows);
        table_out[code][level].rows = OffsetW'(rows);
        table_out[code][level].record_base = OffsetW'(base);
        table_out[code][level].record_beats = OffsetW'(ceil_div(rows, RecordRows));
        base += ceil_div(rows, RecordRows);
        table_out[code][level].tail_base  = OffsetW'(base);
        table_out[code][level].tail_beats = OffsetW'(tail_groups * slots);
        base += tail_groups * slots;
        table_out[code][level].count_base  = OffsetW'(base);
        table_out[code][level].count_beats = OffsetW'(count_groups * slots);
        base += count_groups * slots;
        table_out[code][level].ring_base  = OffsetW'(base);
        table_out[code][level].ring_beats = OffsetW'(ceil_div(rows, RingRows));
        base += ceil_div(rows, RingRows) * (32 << level);
      end
    end
    return table_out;
  endfunction

  localparam layout_t Layout = layout_table();

endpackage
