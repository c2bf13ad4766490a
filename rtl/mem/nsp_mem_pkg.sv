// Memory port definitions

package nsp_mem_pkg;

  import nsp_pkg::*;

  // Pipeline lengths
  localparam int unsigned IssueStages = 6;
  localparam int unsigned ReturnStages = 3;

  // Queue depths
  localparam int unsigned AddressQueueDepth = 8;
  localparam int unsigned WriteOrderDepth = 16;
  localparam int unsigned ResponseOrderDepth = 32;
  localparam int unsigned ReadOrderDepth = 64;
  localparam int unsigned ReadOutDepth = 8;
  localparam int unsigned EventDepth = 16;

  // Reorder buffer geometry
  localparam int unsigned TagW = $clog2(ReadTags);
  localparam int unsigned BeatIndexW = $clog2(MaxBurstBeats);
  localparam int unsigned ReorderSlots = ReadTags * MaxBurstBeats;
  localparam int unsigned TagCountW = $clog2(ReadTags + 1);
  localparam int unsigned StatW = 32;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned ByteShift = $clog2(BeatBytes);

  // Event detail fields
  localparam int unsigned DetailGranuleLsb = 0;
  localparam int unsigned DetailRespLsb = 7;
  localparam int unsigned DetailClientLsb = 12;
  localparam int unsigned DetailLevelLsb = 14;

  // AXI response codes
  localparam logic [1:0] RespOkay = 2'b00;

  // Request held at the arbiter input
  typedef struct packed {
    mem_request_t request;
    logic         stale;
  } mem_held_t;

  // Request leaving the region check
  typedef struct packed {
    mem_request_t        request;
    logic                stale;
    logic                violation;
    logic [AxiAddrW-1:0] address;
  } mem_issue_t;

  // Queued read address
  typedef struct packed {
    mem_client_e         client;
    logic [TagW-1:0]     tag;
    logic [AxiAddrW-1:0] address;
    logic [AxiLenW-1:0]  len;
  } mem_read_address_t;

  // Queued write address
  typedef struct packed {
    mem_client_e         client;
    logic [AxiAddrW-1:0] address;
    logic [AxiLenW-1:0]  len;
  } mem_write_address_t;

  // Write burst in W order
  typedef struct packed {
    mem_client_e       client;
    logic [BurstW-1:0] beats;
    logic              encode;
    logic              drop;
  } mem_write_order_t;

  // Write awaiting its response
  typedef struct packed {
    logic              drop;
    logic              search;
    logic [BeamW-1:0]  beam;
    logic [LevelW-1:0] level;
    logic [GrainW-1:0] grain;
  } mem_response_order_t;

  // Read awaiting its data, in client order
  typedef struct packed {
    logic              poison;
    logic [TagW-1:0]   tag;
    logic [BurstW-1:0] beats;
    logic              raw;
    logic              search;
    logic              stale;
    logic [BeamW-1:0]  beam;
    logic [LevelW-1:0] level;
    logic [GrainW-1:0] grain;
  } mem_read_order_t;

  // Beat in the return pipeline
  typedef struct packed {
    mem_client_e       client;
    logic              poison;
    logic              last;
    logic              raw;
    logic              search;
    logic              stale;
    logic [BeamW-1:0]  beam;
    logic [LevelW-1:0] level;
    logic [GrainW-1:0] grain;
  } mem_return_meta_t;

  // Traffic counters of one client
  typedef struct packed {
    logic [StatW-1:0] read_transactions;
    logic [StatW-1:0] read_beats;
    logic [StatW-1:0] write_transactions;
    logic [StatW-1:0] write_beats;
  } mem_stats_t;

  // Build an event detail word
  function automatic logic [DetailW-1:0] event_detail(logic [BeatGranules-1:0] granules,
                                                      logic [1:0] resp, mem_client_e client,
                                                      logic [LevelW-1:0] level);
    logic [DetailW-1:0] detail;
    detail = '0;
    detail[DetailGranuleLsb+:BeatGranules] = granules;
    detail[DetailRespLsb+:2] = resp;
    detail[DetailClientLsb+:2] = client;
    detail[DetailLevelLsb+:LevelW] = level;
    return detail;
  endfunction

endpackage
