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
