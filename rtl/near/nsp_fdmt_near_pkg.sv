// Near engine definitions

package nsp_fdmt_near_pkg;

  import nsp_pkg::*;

  // Row and plan geometry
  localparam int unsigned ValueW = RowSampleW;
  localparam int unsigned PlanRowW = 13;
  localparam int unsigned RatioW = 16;
  localparam int unsigned StageW = 3;
  localparam int unsigned SubbandW = 6;
  localparam int unsigned CacheEntries = NearChannels - 1;
  localparam int unsigned CacheIndexW = $clog2(NearChannels);
  localparam int unsigned BufferDepth = MaxDelay + NearChannels;
  localparam int unsigned BufferAddrW = $clog2(BufferDepth);
  localparam int unsigned BlockW = ChannelW - $clog2(NearChannels) + 1;

  // History geometry
  localparam int unsigned Banks = 8;
  localparam int unsigned BankSelectW = $clog2(Banks);
  localparam int unsigned WordSamples = 4;
  localparam int unsigned WindowWords = 3;
  localparam int unsigned TailCountW = 9;
  localparam int unsigned AuxW = 2 * TailCountW;
  localparam int unsigned TailWordsW = PlanRowW - 1;
  localparam int unsigned PositionW = PlanRowW;
  localparam int unsigned AgeW = 14;
  localparam int unsigned SampleWordW = WordSamples * ValueW;
  localparam int unsigned PairRows = 2;

  // Words of every level's share of a history RAM, level 0 lowest
  typedef logic [NumLevels-1:0][31:0] level_sizes_t;

  // History built per level, from the build maximums
  localparam level_sizes_t BuiltLevelWords = {
    32'(NearLevel2Words), 32'(NearLevel1Words), 32'(NearLevel0Words)
  };
  localparam level_sizes_t BuiltLevelSlots = {
    32'(NearLevel2Slots), 32'(NearLevel1Slots), 32'(NearLevel0Slots)
  };

  // First word of each level's share of one of several banks, the levels following one another
  function automatic level_sizes_t level_starts(level_sizes_t sizes, int unsigned banks);
    level_sizes_t starts;
    starts[0] = '0;
    for (int unsigned level = 1; level < NumLevels; level++) begin
      starts[level] = starts[level-1] + sizes[level-1] / 32'(banks);
    end
    return starts;
  endfunction

  function automatic int unsigned level_total(level_sizes_t sizes);
    int unsigned total;
    total = 0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      total += int'(sizes[level]);
    end
    return total;
  endfunction

  // One row of one stage for the current item
  typedef struct packed {
    logic [CountW-1:0]                   count;
    logic [GrainSamples-1:0][ValueW-1:0] value;
  } row_entry_t;

  // Plan entry of one merge, reduced to the item's level
  typedef struct packed {
    logic [RatioW-1:0]      ratio;
    logic [PlanRowW-1:0]    max_row;
    logic [PlanRowW-1:0]    low_row;
    logic [PlanBaseW-1:0]   base;
    logic [BufferAddrW-1:0] offset;
  } cache_entry_t;

  // Write pointer, tail length and items held of one high-half row
  typedef struct packed {
    logic [AgeW-1:0]       fill;
    logic [TailWordsW-1:0] words;
    logic [PositionW-1:0]  position;
  } position_word_t;

  // Row token from the row generator
  typedef struct packed {
    logic                   is_header;
    logic                   header_only;
    item_header_t           header;
    logic [AgeW-1:0]        age;
    logic [3:0]             beams_log2;
    logic [StageW-1:0]      stage;
    logic [BlockW-1:0]      block;
    logic                   item_last;
    logic                   channel_release;
    logic [PlanRowW-1:0]    dt;
    logic [PlanRowW-1:0]    dt_low;
    logic                   pair;
    logic                   visit_first;
    logic                   visit_last;
    logic [PlanBaseW-1:0]   base;
    logic [TailWordsW-1:0]  words_new;
    logic [PlanBaseW-1:0]   slot;
    logic                   channel_half;
    logic [BufferAddrW-1:0] high_addr;
    logic [BufferAddrW-1:0] low_addr;
    logic [BufferAddrW-1:0] write_addr;
  } row_token_t;

  // One history word access
  typedef struct packed {
    logic                   valid;
    logic [BankSelectW-1:0] bank;
    logic [PlanBaseW-1:0]   addr;
  } word_request_t;

  // Row token with its history accesses resolved
  typedef struct packed {
    row_token_t                      row;
    logic                            position_poison;
    logic                            position_corrected;
    logic                            region_error;
    logic                            history_absent;
    logic [AgeW-1:0]                 history_age;
    logic [1:0]                      window_offset;
    logic [WindowWords-1:0][1:0]     window_source;
    logic [1:0]                      modify_source;
    word_request_t [WindowWords-1:0] read;
    logic                            write_single;
    logic [1:0]                      write_offset;
    word_request_t [1:0]             write;
  } access_token_t;

  // Pending history word write
  typedef struct packed {
    logic [BankSelectW-1:0]         bank;
    logic [PlanBaseW-1:0]           addr;
    logic [SampleWordW-1:0] sample;
    logic [AuxW-1:0]                aux;
  } word_write_t;

  // Pending write-pointer write
  typedef struct packed {
    logic                 bank;
    logic [PlanBaseW-1:0] addr;
    position_word_t       data;
  } position_write_t;

  // Cache index of merge sub of a stage within the block
  function automatic logic [CacheIndexW-1:0] cache_index(logic [StageW-1:0] stage,
                                                         logic [SubbandW-1:0] sub);
    return CacheIndexW'(NearChannels - (NearChannels >> (stage - 3'd1))) + CacheIndexW'(sub);
  endfunction

  // Merges per stage of one block
  function automatic logic [SubbandW-1:0] stage_merges(logic [StageW-1:0] stage);
    return SubbandW'((NearChannels / 2) >> (stage - 3'd1));
  endfunction

endpackage
